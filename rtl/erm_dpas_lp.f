+incdir+rtl
rtl/erm_ram_1r1w.v
rtl/erm_rst_sync.v
rtl/erm_stage_buf_vote.v
rtl/erm_skid.v
rtl/erm_seq_slots.v
rtl/erm_seq.v
rtl/erm_stage_buf_frame.v
rtl/erm_stage_buf_port.v
rtl/erm_stage_buf.v
rtl/erm_bhold.v
rtl/erm_booth_enc.v
rtl/erm_booth_pp.v
rtl/erm_mod3.v
rtl/erm_csa_32.v
rtl/erm_csa_tree.v
rtl/erm_mul_slice.v
rtl/erm_dot4_lp.v
rtl/erm_mul_lp.v
rtl/erm_unpack_lp.v
rtl/erm_align_lp.v
rtl/erm_add_lp.v
rtl/erm_lzc.v
rtl/erm_sr_lp.v
rtl/erm_round_lp.v
rtl/erm_cell_lp.v
rtl/erm_stage.v
rtl/erm_chk.v
rtl/erm_drain.v
rtl/erm_apb_regs.v
rtl/erm_ctl.v
rtl/erm_dpas.v
