+incdir+rtl
rtl/erm_ram_1r1w.v
rtl/erm_drain.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_drain_sva.sv
dv/unit/drain/tb_drain.sv
