+incdir+dv/unit
-f dv/unit/mul_dp/rtl.f
--vpi
--public-flat-rw
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_mul_dp_sva.sv
dv/unit/mul_dp/tb_mul_dp.sv
dv/fault/erm_flip.cpp
