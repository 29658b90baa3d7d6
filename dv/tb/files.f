+incdir+rtl
+incdir+dv/tb
+define+ERM_TB_VOTED_CTL
dv/tb/erm_tb_pkg.sv
dv/tb/erm_tb_feeder.sv
dv/tb/erm_tb_sink.sv
dv/tb/erm_tb_scoreboard.sv
dv/tb/erm_tb_apb.sv
dv/tb/erm_tb_fault.sv
dv/tb/erm_tb_top.sv
