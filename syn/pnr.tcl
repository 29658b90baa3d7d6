# Routed figures of one layout part, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] cut_ports.tcl]
load_design 6_final.odb 6_final.sdc

# The run target pipes through tee and loses the exit status, so every figure
# goes out as a marked line and syn/pnr_check.py fails on any that is missing
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if { ![file exists $spef] } {
  error "erm_pnr: no $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [file join $::env(REPORTS_DIR) erm_pnr.rpt]
set channel [open $report w]

# Cells, macros and area
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]] } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
  set cell_area [expr { $cell_area + $area }]
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
}
set die [$block getDieArea]
set core [$block getCoreArea]
set die_area [expr { double([$die dx]) * [$die dy] / $micron / $micron }]
set core_area [expr { double([$core dx]) * [$core dy] / $micron / $micron }]
puts $channel "erm_pnr cells $cells"
puts $channel "erm_pnr macros $macros"
puts $channel [format "erm_pnr die_area %.1f" $die_area]
puts $channel [format "erm_pnr utilization %.3f" [expr { $cell_area / $core_area }]]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $channel "erm_pnr unrouted $unrouted"
close $channel

# Worst slack of every path group, setup and hold at both corners, and
# recovery and removal of the reset pins on their own
foreach scene {WC BC} {
  foreach {check delay group} {setup max {} hold min {} recovery max asynchronous
    removal min asynchronous} {
    set channel [open $report a]
    puts $channel "erm_pnr slack $check $scene begin"
    close $channel
    if { $group eq "" } {
      report_checks -path_delay $delay -scenes [get_scenes $scene] -format slack_only >> $report
    } else {
      report_checks -path_delay $delay -path_group $group -scenes [get_scenes $scene] \
        -format slack_only >> $report
    }
    set channel [open $report a]
    puts $channel "erm_pnr slack $check $scene end"
    close $channel
  }
}

# Worst setup at WC and hold at both corners from a cut input and to a cut output
lassign [erm_cut_ports [file join $::env(REPORTS_DIR) erm_pnr_constraints.sdc]] \
  cut_inputs cut_outputs
set channel [open $report a]
puts $channel "erm_pnr cut ports [llength $cut_inputs] inputs [llength $cut_outputs] outputs"
close $channel
foreach {check delay scene} {setup max WC hold min WC hold min BC} {
  foreach {side ports} [list from $cut_inputs to $cut_outputs] {
    set channel [open $report a]
    puts $channel "erm_pnr cut $check $scene $side begin"
    close $channel
    if { [llength $ports] > 0 } {
      report_checks -path_delay $delay -scenes [get_scenes $scene] -$side $ports -digits 1 \
        >> $report
    }
    set channel [open $report a]
    puts $channel "erm_pnr cut $check $scene $side end"
    close $channel
  }
}

# Endpoints or ports without a clock or a delay
set channel [open $report a]
puts $channel "erm_pnr check_setup begin"
close $channel
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock \
  >> $report
set channel [open $report a]
puts $channel "erm_pnr check_setup end"
puts $channel "erm_pnr done"
close $channel
puts "erm_pnr: wrote $report"
