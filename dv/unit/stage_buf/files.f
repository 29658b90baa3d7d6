+incdir+rtl
rtl/erm_ram_1r1w.v
rtl/erm_skid.v
rtl/erm_stage_buf_frame.v
rtl/erm_stage_buf_port.v
rtl/erm_stage_buf.v
rtl/erm_bhold.v
rtl/sva/erm_skid_sva.sv
rtl/sva/erm_stage_buf_sva.sv
rtl/sva/erm_bhold_sva.sv
dv/unit/stage_buf/tb_stage_buf.sv
