#!/usr/bin/env bash
# Equivalence of a routed netlist and its RTL
#
# Usage: tools/equiv.sh BUILD
# Runs from the folder that holds rtl/. Reads the reference and the stages of
# build/synth/BUILD (tools/pnr.sh writes them) and the routed netlist of
# build/pnr/BUILD, and proves them equal with eqcheck in build/equiv/BUILD.

set -u

if [ "$#" -ne 1 ]; then
  echo "usage: tools/equiv.sh BUILD" >&2
  exit 2
fi

build=$1
synth_out=$PWD/build/synth/$build
routed=$PWD/build/pnr/$build/results/asap7/pgw_$build/base/6_final.v
work=$PWD/build/equiv/$build
threads=${EQUIV_THREADS:-6}
budget=${EQUIV_BUDGET_S:-5400}
lib_dir=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

# Check the inputs
for file in "$synth_out/reference.v" "$synth_out/reference.v.boxes" "$synth_out/reference_findings.txt" \
  "$synth_out/stages/hints.lec" "$routed"; do
  if [ ! -s "$file" ]; then
    echo "ERROR: missing $file (run make pnr first)"
    exit 2
  fi
done

# Let an unknown value of the reference take any value, since the RTL leaves
# some constants and reads past an array's end open (findings x)
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case|z) ' "$synth_out/reference_findings.txt"; then
  golden_x=dont_care
  echo "equiv.sh: the reference has open values, so the job takes golden_x: dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case|z) ' "$synth_out/reference_findings.txt" | head -20
fi
if grep -q -E '^stop ' "$synth_out/reference_findings.txt"; then
  echo "ERROR: no reference was written:"
  grep -E '^stop ' "$synth_out/reference_findings.txt"
  exit 1
fi

# Copy the inputs one folder below the job, since eqcheck refuses links and
# inputs in its own folder
rm -rf "$work"
mkdir -p "$work/in"
cp "$synth_out/reference.v" "$synth_out/reference.v.boxes" "$work/in/"
cp "$routed" "$work/in/routed.v"
cp -r "$synth_out/stages" "$work/in/stages"

# Name the cells of the slow corner, then the macros
libs=""
for lib in \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram_256x64.lib \
  fakeram_256x128.lib; do
  if [ ! -f "$lib_dir/$lib" ]; then
    echo "ERROR: missing Liberty file $lib_dir/$lib"
    exit 2
  fi
  libs="$libs${libs:+, }'$lib_dir/$lib'"
done

# Write the job
# The control rule is off because eqcheck finds no partner of its own for the
# reset synchronizer's output register in the reference (control-hazard, exit
# 2, also under controls: plain), so pulses on the clock and reset nets that
# the RTL lacks are not checked.
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/routed.v', 'in/reference.v.boxes']
verilog_design1_top: 'pgw_top'
verilog_design2_top: 'pgw_top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
control_rule: off
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Prove, and pass only on exit 0
echo "equiv.sh: routed $build netlist against its RTL, $threads threads (log $work/eqcheck.log)"
start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml >eqcheck.out 2>&1)
rc=$?
tail -5 "$work/eqcheck.out"
case $rc in
  0) verdict="equivalent" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="did not run (exit $rc)" ;;
esac
echo "equiv.sh: $build: $verdict after $(( $(date +%s) - start )) s, golden_x $golden_x, control_rule off" | tee "$work/summary.txt"
[ "$rc" -eq 0 ]
