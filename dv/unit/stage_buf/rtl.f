+incdir+rtl
rtl/erm_ram_1r1w.v
rtl/erm_stage_buf_vote.v
rtl/erm_skid.v
rtl/erm_stage_buf_frame.v
rtl/erm_stage_buf_port.v
rtl/erm_stage_buf.v
