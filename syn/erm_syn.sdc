# Clock and port timing of every synthesis part, in ps
set clk_period 2500

# Block ports, budgeted against the flops of the host
set io_max 500
set in_min 50
set out_min 0

# Cuts between layout parts. The driving part must deliver by the period
# less cut_out_max and hold its output for cut_hold_out after the clock, and
# the receiving part assumes arrival at cut_in_max and no change before
# cut_hold_in. The 200 ps that the setup budgets overlap pay for the wire
# between parts, and the 20 ps between the hold budgets for clock skew
# between them. Every cut is driven from flops, so the driver gets the
# smaller share.
set cut_out_max 1700
set cut_in_max 1000
set cut_hold_out 30
set cut_hold_in 10

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays are counted from the clock pin of a register of the part, so
# that they move with the clock tree. The registers on the other side of a
# port sit on the same tree, and an ideal reference would take the whole
# insertion delay out of every port's hold margin.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# A stage part has cut ports only, and its rst_n stands for the synchronized
# reset of the control part. The control part's cut ports are those that do
# not belong to the block's interface.
if { $::env(DESIGN_NAME) eq "erm_syn_stage" } {
  set cut_pattern {.}
} elseif { $::env(DESIGN_NAME) eq "erm_ctl" } {
  set cut_pattern {^(drn_.*|stg_rec_.*|sbuf_.*|seq_sb|rst_n_sync)(\[[0-9]+\])?$}
} else {
  set cut_pattern {^$}
}

foreach kind {inputs outputs} {
  set block_$kind {}
  set cut_$kind {}
}
foreach port [all_inputs -no_clocks] {
  if { [regexp $cut_pattern [get_full_name $port]] } {
    lappend cut_inputs $port
  } else {
    lappend block_inputs $port
  }
}
foreach port [all_outputs] {
  if { [regexp $cut_pattern [get_full_name $port]] } {
    lappend cut_outputs $port
  } else {
    lappend block_outputs $port
  }
}

if { [llength $block_inputs] > 0 } {
  set_input_delay -max $io_max -clock clk -reference_pin $reference $block_inputs
  set_input_delay -min $in_min -clock clk -reference_pin $reference $block_inputs
}
if { [llength $block_outputs] > 0 } {
  set_output_delay -max $io_max -clock clk -reference_pin $reference $block_outputs
  set_output_delay -min $out_min -clock clk -reference_pin $reference $block_outputs
}
if { [llength $cut_inputs] > 0 } {
  set_input_delay -max $cut_in_max -clock clk -reference_pin $reference $cut_inputs
  set_input_delay -min $cut_hold_in -clock clk -reference_pin $reference $cut_inputs
}
if { [llength $cut_outputs] > 0 } {
  set_output_delay -max $cut_out_max -clock clk -reference_pin $reference $cut_outputs
  set_output_delay -min [expr { -$cut_hold_out }] -clock clk -reference_pin $reference \
    $cut_outputs
}

# Reset. In the control part and the full-size tops rst_n only clears the
# synchronizer chains, and their release is synchronized, so the port is a
# false path. In every other part rst_n stands for the synchronized reset of
# the control part, so it keeps its port delays and its recovery and removal
# at the part's registers are timed. Before placement the reset net is
# unbuffered, so syn/sta.tcl leaves recovery and removal to the layout.
if { $::env(DESIGN_NAME) in {erm_ctl erm_dpas} } {
  set_false_path -from [get_ports rst_n]
}
