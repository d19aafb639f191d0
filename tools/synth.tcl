# Synthesis of one build
#
# Run by tools/synth.sh as: gatesyn tools/synth.tcl BUILD OUT PLATFORM THREADS

lassign $argv build out platform threads

# Read the slow-corner RVT cells, then the macro
foreach lib $env(SYNTH_SLOW_LIBS) {
  puts "synth.tcl: read_liberty [file tail $lib]"
  read_liberty $lib
}

# Read the wires and cell sizes
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram_256x64.lef
read_lef $platform/lef/fakeram_256x128.lef
flow_source $platform/setRC.tcl

# Bar the cells that the router's platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

# Read the build's file list
set sources {}
set list [open rtl/pgw_$build.f r]
foreach line [split [read $list] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $word -> dir]} {
    read_rtl -include $dir
  } elseif {[regexp {^-G(.+)$} $word -> param]} {
    read_rtl -parameter $param
  } elseif {[string match "-*" $word] || [string match "+*" $word]} {
    error "synth.tcl: rtl/pgw_$build.f: option not understood: $word"
  } else {
    lappend sources $word
  }
}
close $list
puts "synth.tcl: [llength $sources] source files from rtl/pgw_$build.f"
read_rtl -top pgw_top -language 1364-2005 {*}$sources

read_sdc syn/constraints.sdc

# Take the clock uncertainty of the constraints
set sdc [open syn/constraints.sdc r]
set sdc_text [read $sdc]
close $sdc
if {![regexp -line {^\s*set_clock_uncertainty\s+([0-9.]+)\s} $sdc_text -> uncertainty]} {
  error "synth.tcl: no set_clock_uncertainty line in syn/constraints.sdc"
}

# Aim synthesis at a setup margin inside the clock. The area recovery of
# synthesis spends every picosecond that the constraints leave, so without
# the margin the worst paths land within a few picoseconds of the clock and
# move from run to run. The reports below time at the constraints as written.
set margin $env(SYNTH_MARGIN)
if {![string is double -strict $margin] || $margin < 0} {
  error "synth.tcl: SYNTH_MARGIN must be a time of 0 ps or more, not '$margin'"
}
puts "synth.tcl: setup margin $margin ps over the uncertainty of $uncertainty ps"
set_clock_uncertainty -setup [expr {$uncertainty + $margin}] [get_clocks clk]

# Keep the eye engine nets that the top-level testbench reads by name, so
# that the netlist can run under the same testbench
set_dont_touch [get_nets {
  chan_eye_row_we* chan_eye_row_addr* chan_eye_row_data* chan_eye_row_clear*
  chan_eye_req* chan_eye_trials* chan_eye_cancel* eye_row_lock* eye_done*
  eye_res_row* eye_res_col* eye_res_max* eye_res_no_eye*
}]

# Write the stages and the reference for the equivalence check on request
set stages {}
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) eq "1"} {
  set stages [list -stages $out/stages]
}
synthesize -removed $out/removed_registers.tsv {*}$stages
if {$stages ne {}} {
  write_reference -findings $out/reference_findings.txt $out/reference.v
}

# Time the reports at the uncertainty of the constraints
set_clock_uncertainty -setup $uncertainty [get_clocks clk]

# Write the netlist and the reports
write_netlist $out/pgw_top.v
write_register_record $out/registers.tsv
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cell_usage.txt
report_worst_slack -max -digits 1 > $out/worst_slack.txt
report_tns -max -digits 1 > $out/tns.txt
report_checks -path_count 10 -digits 1 > $out/setup_paths.txt
report_checks -path_count 1000 -format end -digits 1 > $out/setup_ends.txt
report_estimate > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/design_rules.txt
report_self_check > $out/self_check.txt
puts "synth.tcl: $build done"
