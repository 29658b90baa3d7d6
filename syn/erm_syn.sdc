# Clock and port timing of every synthesis part, in ps
set clk_period 2500
set io_max 500
set in_min 50
set out_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays are counted from the clock pin of a register of the part, so
# that they move with the clock tree. The registers on the other side of a
# port sit on the same tree, and an ideal reference would take the whole
# insertion delay out of every port's hold margin.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $in_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $reference [all_outputs]

# Reset. In the control part and the full-size tops rst_n only clears the
# synchronizer chains, and their release is synchronized, so the port is a
# false path. In every other part rst_n stands for the synchronized reset of
# the control part, so it keeps its port delays and its recovery and removal
# at the part's registers are timed. Before placement the reset net is
# unbuffered, so syn/sta.tcl leaves recovery and removal to the layout.
if { $::env(DESIGN_NAME) in {erm_ctl erm_dpas} } {
  set_false_path -from [get_ports rst_n]
}
