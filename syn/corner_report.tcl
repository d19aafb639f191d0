# Corner timing and wiring report

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Report the slack of each corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -corner $corner -max] \
    [total_negative_slack -corner $corner -max] \
    [worst_slack -corner $corner -min] \
    [total_negative_slack -corner $corner -min]]
}

# Count signal nets that have pins to join but no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $report "unrouted_net [$net getName]"
  }
}
puts $report "signal_nets $nets"
puts $report "unrouted_nets $unrouted"

# Count the instances and the standard cells
set cells 0
set instances 0
foreach inst [$block getInsts] {
  incr instances
  if {[[$inst getMaster] getType] eq "CORE"} {
    incr cells
  }
}
puts $report "instances $instances"
puts $report "core_cells $cells"
close $report
