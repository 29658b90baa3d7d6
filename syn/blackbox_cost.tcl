# Gate cost of the black-box lane cell, sourced by the flow's canonicalize step
# keep_hierarchy -min_cost needs a cost for every instanced module, and a
# black box has none. We give the lane cell the cell count of its own part
# (ERM_BLACKBOX_COST), which keeps every module that holds a cell.
set cost [env_var_or_empty ERM_BLACKBOX_COST]
if { ![string is integer -strict $cost] || $cost <= 0 } {
  error "erm: ERM_BLACKBOX_COST '$cost' is not a cell count"
}
foreach module $::env(SYNTH_BLACKBOXES) {
  if { [llength [tee -q -s result.string select -list-mod =$module]] != 1 } {
    error "erm: no black box $module in the design"
  }
  rtlil::set_attr -mod -uint $module gate_cost_equivalent $cost
  puts "erm: $module costs $cost gates"
}
