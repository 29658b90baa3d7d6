dv/unit/stage/flip_dp.vlt
+incdir+rtl
+incdir+dv/unit
rtl/erm_mod3.v
rtl/erm_mod3_prefix_dp.v
rtl/erm_csa_32.v
rtl/erm_csa_tree.v
rtl/erm_lzc.v
rtl/erm_booth8_enc.v
rtl/erm_booth8_pp.v
rtl/erm_fma_dp_triple.v
rtl/erm_mul_dp.v
rtl/erm_fma_dp_unpack.v
rtl/erm_fma_dp_align.v
rtl/erm_fma_dp_add.v
rtl/erm_fma_dp_norm.v
rtl/erm_fma_dp_round.v
rtl/erm_cell_dp.v
rtl/erm_stage.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_cell_dp_sva.sv
rtl/sva/erm_stage_sva.sv
dv/unit/stage/stage_bench.sv
dv/unit/stage/tb_stage.sv
--vpi
dv/fault/erm_flip.cpp
