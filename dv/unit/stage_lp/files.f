dv/unit/stage_lp/flip_lp.vlt
+incdir+dv/unit
-f dv/unit/cell_lp/cell.f
rtl/erm_stage.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_cell_lp_sva.sv
rtl/sva/erm_stage_sva.sv
dv/unit/stage/stage_bench.sv
dv/unit/stage_lp/tb_stage_lp.sv
--vpi
dv/fault/erm_flip.cpp
