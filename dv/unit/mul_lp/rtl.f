+incdir+rtl
rtl/erm_mod3.v
rtl/erm_csa_32.v
rtl/erm_csa_tree.v
rtl/erm_booth_enc.v
rtl/erm_booth_pp.v
rtl/erm_mul_slice.v
rtl/erm_dot4_lp.v
rtl/erm_mul_lp.v
