`verilator_config
// The DP cell submodules stay out of line, as the LP ones do in
// dv/unit/cell_lp/cell_split.vlt, and erm_mod3 with them
no_inline -module "erm_mul_dp"
no_inline -module "erm_fma_dp_unpack"
no_inline -module "erm_fma_dp_align"
no_inline -module "erm_fma_dp_add"
no_inline -module "erm_fma_dp_norm"
no_inline -module "erm_fma_dp_round"
no_inline -module "erm_fma_dp_triple"
no_inline -module "erm_mod3"
