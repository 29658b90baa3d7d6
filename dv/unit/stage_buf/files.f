-f dv/unit/stage_buf/rtl.f
-f dv/unit/stage_buf/rst.f
rtl/erm_bhold.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_skid_sva.sv
rtl/sva/erm_stage_buf_sva.sv
rtl/sva/erm_bhold_sva.sv
dv/unit/stage_buf/tb_stage_buf.sv
--vpi
--public-flat-rw
dv/fault/erm_flip.cpp
