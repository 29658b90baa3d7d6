`verilator_config
// The LP cell submodules stay out of line, so that every lane and every slice
// shares one copy of their code instead of an inlined copy each. erm_mod3 must
// stay in the list. Without it Verilator 5.052 cannot resolve the references
// between its generate levels (g_level[level-1].mod3_sum) inside the dot unit.
no_inline -module "erm_unpack_lp"
no_inline -module "erm_align_lp"
no_inline -module "erm_add_lp"
no_inline -module "erm_sr_lp"
no_inline -module "erm_round_lp"
no_inline -module "erm_mul_lp"
no_inline -module "erm_dot4_lp"
no_inline -module "erm_mul_slice"
no_inline -module "erm_mod3"
