# Clock and port timing of every synthesis part, in ps
set clk_period 2500
set io_max 500
set in_min 50
set out_min 0

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset net is not buffered before placement, so only data pins are
# timed here. Recovery and removal are checked after the reset tree is built.
set_false_path -from [get_ports rst_n]
