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
rtl/erm_chk.v
rtl/erm_drain.v
rtl/erm_apb_regs.v
rtl/erm_ctl.v
rtl/erm_dpas.v
