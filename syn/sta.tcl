# Pre-placement timing of one synthesized part, run through the flow's run
# target, or by OpenSTA alone on a netlist that holds lane cell timing models
if { [info exists ::env(ERM_STA_NETLIST)] } {
  define_corners WC
  foreach lib $::env(ERM_STA_LIBS) {
    read_liberty -corner WC $lib
  }
  read_verilog $::env(ERM_STA_NETLIST)
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
  set report $::env(ERM_STA_REPORT)
} else {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc
  set report [file join $::env(REPORTS_DIR) erm_sta.rpt]
}

source [file join [file dirname [file normalize [info script]]] cut_ports.tcl]

proc erm_mark { file text } {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# Reset nets, printed and not counted
# The reset nets have no buffers before placement, so their recovery and
# removal checks are switched off here and left to the layout, which times
# them after the reset tree is built. An output on a reset net (rst_n_sync of
# ctl) carries the same unbuffered load, and its path is left to the layout
# too.
set reset_ports [get_ports -quiet rst_n_sync]
close [open $report w]
erm_mark $report "reset begin, [llength [all_registers -async_pins]] asynchronous pins,\
 [llength $reset_ports] ports"
report_checks -path_delay max -path_group asynchronous -scenes [get_scenes WC] \
  -format slack_only >> $report
if { [llength $reset_ports] > 0 } {
  report_checks -path_delay max -to $reset_ports -scenes [get_scenes WC] -format slack_only \
    >> $report
  set_false_path -to $reset_ports
}
erm_mark $report "reset end"
set sta_recovery_removal_checks_enabled 0

# Setup at the slow corner, ten worst endpoints in full
puts "erm_sta: setup scene WC"
report_worst_slack -max -digits 1 >> $report
report_tns -max -digits 1 >> $report
set violators [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0.0]
erm_mark $report "violating endpoints [llength $violators]"
report_checks -path_delay max -scenes [get_scenes WC] -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report

# Port delays dominate the list above, so also the worst internal paths
erm_mark $report "reg2reg begin"
report_checks -path_delay max -scenes [get_scenes WC] -from [all_registers] \
  -to [all_registers] -group_path_count 3 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 >> $report
erm_mark $report "reg2reg end"

# Worst setup path from a cut input and to a cut output. Hold of the cuts is
# left to the layout, where the clock tree is built.
lassign [erm_cut_ports [file join [file dirname $report] erm_sta_constraints.sdc]] \
  cut_inputs cut_outputs
foreach {side ports} [list from $cut_inputs to $cut_outputs] {
  erm_mark $report "cut $side begin, [llength $ports] ports"
  if { [llength $ports] > 0 } {
    report_checks -path_delay max -scenes [get_scenes WC] -$side $ports -fields {fanout} \
      -digits 1 >> $report
  }
  erm_mark $report "cut $side end"
}

# Worst path through each instance named in ERM_STA_THROUGH
if { [info exists ::env(ERM_STA_THROUGH)] } {
  foreach name $::env(ERM_STA_THROUGH) {
    set cells [get_cells -hierarchical -quiet *${name}*]
    if { [llength $cells] == 0 } {
      error "erm_sta: no cells under $name"
    }
    set pins [get_pins -of_objects $cells -filter "direction == output"]
    erm_mark $report "through $name begin, [llength $cells] cells"
    report_checks -path_delay max -scenes [get_scenes WC] -through $pins -fields {fanout} \
      -digits 1 >> $report
    erm_mark $report "through $name end"
  }
}

# Port inputs through a named net into registers, setup and hold. The path
# goes through the net's driver pin, because -through on the net itself
# crashes this OpenROAD build.
if { [info exists ::env(ERM_STA_PORTS)] } {
  foreach pair $::env(ERM_STA_PORTS) {
    lassign [split $pair :] ports net
    set inputs [get_ports -quiet $ports]
    set driver [get_pins -quiet -of_objects [get_nets -quiet $net] -filter "direction == output"]
    if { [llength $inputs] == 0 || [llength $driver] != 1 } {
      error "erm_sta: no port $ports or no single driver of $net"
    }
    foreach {delay scene} {max WC min BC} {
      erm_mark $report "port $delay $ports $net begin"
      report_checks -path_delay $delay -scenes [get_scenes $scene] -from $inputs -through $driver \
        -to [all_registers -data_pins] -fields {fanout} -digits 1 >> $report
      erm_mark $report "port $delay $ports $net end"
    }
  }
}

# Endpoints without a clock or port delay would pass silently
erm_mark $report "check_setup begin"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay \
  -no_clock >> $report
erm_mark $report "check_setup end"
puts "erm_sta: wrote $report"

# Lane cell timing model for the full-size tops, at the slow corner
if { [info exists ::env(ERM_TIMING_MODEL)] } {
  write_timing_model -scene WC -library_name $::env(DESIGN_NAME)_model \
    -cell_name $::env(DESIGN_NAME) $::env(ERM_TIMING_MODEL)
  puts "erm_sta: wrote $::env(ERM_TIMING_MODEL)"
}
