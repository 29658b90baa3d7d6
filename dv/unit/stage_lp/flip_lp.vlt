`verilator_config
// Registers of the flip sweep, written through VPI
public_flat_rw -module "erm_stage" -var "stg_*"
public_flat_rw -module "erm_round_lp" -var "rnd_*"
public_flat_rw -module "erm_sr_lp" -var "sr_*"
public_flat_rw -module "erm_dot4_lp" -var "*"
