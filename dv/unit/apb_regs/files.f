+incdir+rtl
rtl/erm_apb_regs.v
rtl/sva/erm_sva_warm.sv
rtl/sva/erm_apb_regs_sva.sv
dv/unit/apb_regs/tb_apb_regs.sv
