-f rtl/erm_dpas_lp.f
-f rtl/sva/erm_dpas_lp_sva.f
dv/formal/sym/sym_lane_swap.sv
dv/formal/sym/sym_check.sv
dv/unit/sym/tb_sym.sv
