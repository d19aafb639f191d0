# Hold check of a synthesized netlist at the fast corner
#
# Run by tools/synth.sh as: sta -no_init -exit tools/hold.tcl
# with SYNTH_OUT and SYNTH_FAST_LIBS in the environment.

set out $env(SYNTH_OUT)

# Read the fast-corner RVT cells, then the macro
foreach lib $env(SYNTH_FAST_LIBS) {
  puts "hold.tcl: read_liberty [file tail $lib]"
  read_liberty $lib
}

read_verilog $out/pgw_top.v
link_design pgw_top
read_sdc syn/constraints.sdc

# Report hold and removal with ideal clocks
report_checks -path_delay min -group_path_count 10 -digits 1 > $out/hold_paths.txt
report_checks -path_delay min -group_path_count 1000 -format end -digits 1 > $out/hold_ends.txt
set summary [open $out/hold_summary.txt w]
puts $summary "worst_hold_slack [format %.1f [worst_slack -min]]"
puts $summary "total_hold_slack [format %.1f [total_negative_slack -min]]"
puts $summary "hold_violations [sta::endpoint_violation_count min]"
close $summary
puts "hold.tcl: done"
