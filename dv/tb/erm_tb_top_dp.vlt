`verilator_config
// Cell submodules of the DP build
//
// Inlined into erm_cell_dp, every lane's code carries temporaries numbered for its own
// instance, so Verilator emits the whole cell once per lane. As classes of their own, most
// of their functions are the same for every lane and are emitted once. erm_mod3 is kept
// out of line as well, because inlined it made the generated C++ 324 MB instead of 229 MB.
no_inline -module "erm_fma_dp_unpack"
no_inline -module "erm_fma_dp_triple"
no_inline -module "erm_mul_dp"
no_inline -module "erm_fma_dp_align"
no_inline -module "erm_fma_dp_add"
no_inline -module "erm_fma_dp_norm"
no_inline -module "erm_fma_dp_round"
no_inline -module "erm_mod3"
