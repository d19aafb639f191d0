# Timing repair on the routed wires

# Read the margins of the layout settings, since the route step drops the
# flow's own repair margins
set setup_margin 0
set hold_margin 0
if {[info exists ::env(ROUTED_SETUP_MARGIN)] && $::env(ROUTED_SETUP_MARGIN) ne ""} {
  set setup_margin $::env(ROUTED_SETUP_MARGIN)
}
if {[info exists ::env(ROUTED_HOLD_MARGIN)] && $::env(ROUTED_HOLD_MARGIN) ne ""} {
  set hold_margin $::env(ROUTED_HOLD_MARGIN)
}

# Repair setup and hold on extracted wires, then route the changed nets again
puts "route_repair.tcl: repair on extracted wires, setup margin $setup_margin ps, hold margin $hold_margin ps"
set repair_start [clock seconds]
repair_routed_timing \
  -setup_margin $setup_margin \
  -hold_margin $hold_margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
puts "route_repair.tcl: repair done after [expr {[clock seconds] - $repair_start}] s"

# Report the slack of each corner after the repair
foreach corner $::env(CORNERS) {
  puts [format "route_repair.tcl: corner %s setup %.1f ps hold %.1f ps" $corner \
    [worst_slack -corner $corner -max] [worst_slack -corner $corner -min]]
}
