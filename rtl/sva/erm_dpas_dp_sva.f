rtl/sva/erm_sva_warm.sv
rtl/sva/erm_apb_regs_sva.sv
rtl/sva/erm_bhold_sva.sv
rtl/sva/erm_cell_dp_sva.sv
rtl/sva/erm_chk_sva.sv
rtl/sva/erm_drain_sva.sv
rtl/sva/erm_mul_dp_sva.sv
rtl/sva/erm_seq_sva.sv
rtl/sva/erm_skid_sva.sv
rtl/sva/erm_stage_buf_sva.sv
rtl/sva/erm_stage_sva.sv
