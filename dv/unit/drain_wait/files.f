+incdir+rtl
rtl/erm_seq_slots.v
rtl/erm_seq.v
rtl/erm_chk.v
rtl/erm_ram_1r1w.v
rtl/erm_drain.v
rtl/erm_apb_regs.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_seq_sva.sv
rtl/sva/erm_chk_sva.sv
rtl/sva/erm_drain_sva.sv
rtl/sva/erm_apb_regs_sva.sv
dv/unit/drain_wait/tb_drain_wait.sv
