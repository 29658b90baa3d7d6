+incdir+dv/unit
-f dv/unit/mul_lp/rtl.f
--vpi
dv/unit/mul_lp/tb_mul_lp.vlt
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_mul_lp_sva.sv
dv/unit/mul_lp/tb_mul_lp.sv
dv/fault/erm_flip.cpp
