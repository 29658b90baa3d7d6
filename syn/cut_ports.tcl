# Cut ports of the loaded design, for syn/sta.tcl and syn/pnr.tcl
#
# The flow loads a canonical copy of syn/erm_syn.sdc without its variables, so
# we find the cut ports by their delays. The constraints as loaded are written
# to sdc_copy, and a port whose max delay is the cut budget of its direction is
# a cut port. The budgets are read from SDC_FILE, and the block budget must
# differ from both, because otherwise the delays would not tell the ports apart.
proc erm_cut_ports { sdc_copy } {
  set channel [open $::env(SDC_FILE)]
  set text [read $channel]
  close $channel
  foreach name {io_max cut_in_max cut_out_max} {
    if { ![regexp -line "^set $name (-?\[0-9.\]+)\$" $text -> budget($name)] } {
      error "erm_cut_ports: no value of $name in $::env(SDC_FILE)"
    }
  }
  if { $budget(io_max) == $budget(cut_in_max) || $budget(io_max) == $budget(cut_out_max) } {
    error "erm_cut_ports: a cut budget equals the block budget, so the delays do not tell the ports apart"
  }

  # Max delay of every port as loaded
  write_sdc -no_timestamp $sdc_copy
  set channel [open $sdc_copy]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    if { [regexp {^set_(input|output)_delay (\S+) (.*)\[get_ports \{(\S+)\}\]$} $line -> \
        direction delay options name] && ![regexp { -min } $options] } {
      set delays($direction,$name) $delay
    }
  }

  # Ports of the design whose max delay is a cut budget
  set inputs {}
  set outputs {}
  foreach port [all_inputs -no_clocks] {
    set key input,[get_full_name $port]
    if { [info exists delays($key)] && $delays($key) == $budget(cut_in_max) } {
      lappend inputs $port
    }
  }
  foreach port [all_outputs] {
    set key output,[get_full_name $port]
    if { [info exists delays($key)] && $delays($key) == $budget(cut_out_max) } {
      lappend outputs $port
    }
  }
  return [list $inputs $outputs]
}
