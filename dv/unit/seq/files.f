+incdir+rtl
rtl/erm_seq_slots.v
rtl/erm_seq.v
rtl/erm_chk.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_seq_sva.sv
rtl/sva/erm_chk_sva.sv
dv/unit/seq/tb_seq.sv
