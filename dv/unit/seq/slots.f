+incdir+rtl
rtl/erm_seq_slots.v
