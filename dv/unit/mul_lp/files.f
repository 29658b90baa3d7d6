+incdir+rtl
rtl/erm_csa_32.v
rtl/erm_csa_tree.v
rtl/erm_booth_enc.v
rtl/erm_booth_pp.v
rtl/erm_mul_slice.v
rtl/erm_mul_lp.v
rtl/sva/erm_mul_lp_sva.sv
dv/unit/mul_lp/tb_mul_lp.sv
