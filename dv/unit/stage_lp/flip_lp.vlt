`verilator_config
// Registers of the flip sweep, written through VPI
public_flat_rw -module "erm_stage" -var "stg_*"
public_flat_rw -module "erm_round_lp" -var "rnd_*"
