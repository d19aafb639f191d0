#!/usr/bin/env bash
# Synthesis of one build
#
# Usage: tools/synth.sh BUILD OUT
# Runs from the folder that holds rtl/. Writes the netlist, the reports and
# summary.txt to OUT, and exits non-zero when a check fails or cannot run.

set -u

if [ "$#" -ne 2 ]; then
  echo "usage: tools/synth.sh BUILD OUT" >&2
  exit 2
fi

build=$1
out=$2
list=rtl/pgw_${build}.f
threads=${SYNTH_THREADS:-$(nproc)}
SYNTH_MARGIN=${SYNTH_MARGIN:-80}
export SYNTH_MARGIN

if [ ! -f "$list" ]; then
  echo "ERROR: missing file list $list"
  exit 2
fi

# Take the period from the constraints
period=$(awk '$1 == "set" && $2 == "clk_period" {print $3}' syn/constraints.sdc)
if [ -z "$period" ]; then
  echo "ERROR: no 'set clk_period' line in syn/constraints.sdc"
  exit 2
fi
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "ERROR: FLOW_HOME does not lead to the ASAP7 platform"
  exit 2
fi
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM

# Name the RVT cells of each corner, the macros last
corner_libs() {
  local corner=$1
  echo "$lib_dir/asap7sc7p5t_AO_RVT_${corner}_nldm_211120.lib.gz" \
    "$lib_dir/asap7sc7p5t_INVBUF_RVT_${corner}_nldm_220122.lib.gz" \
    "$lib_dir/asap7sc7p5t_OA_RVT_${corner}_nldm_211120.lib.gz" \
    "$lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib" \
    "$lib_dir/asap7sc7p5t_SIMPLE_RVT_${corner}_nldm_211120.lib.gz" \
    "$lib_dir/fakeram_256x64.lib" \
    "$lib_dir/fakeram_256x128.lib"
}
SYNTH_SLOW_LIBS=$(corner_libs SS)
SYNTH_FAST_LIBS=$(corner_libs FF)
export SYNTH_SLOW_LIBS SYNTH_FAST_LIBS
for lib in $SYNTH_SLOW_LIBS $SYNTH_FAST_LIBS; do
  if [ ! -f "$lib" ]; then
    echo "ERROR: missing Liberty file $lib"
    exit 2
  fi
done

# Start from an empty folder
rm -rf "$out"
mkdir -p "$out"

# Synthesize at the slow corner
echo "synth.sh: synthesis of the $build build, $threads threads (log $out/gatesyn.log)"
gatesyn --run-record "$out/run.json" tools/synth.tcl "$build" "$out" "$platform" "$threads" \
  >"$out/gatesyn.log" 2>&1
rc=$?
grep -E '^(synth\.tcl:|Note: \[FLOW-04|Warning|ERROR)' "$out/gatesyn.log"
if [ "$rc" -ne 0 ] || [ ! -s "$out/pgw_top.v" ]; then
  echo "ERROR: synthesis of $build failed, exit $rc (log $out/gatesyn.log)"
  exit 1
fi

# Check hold at the fast corner
echo "synth.sh: hold check at the fast corner (log $out/hold.log)"
hold=run
SYNTH_OUT=$out sta -no_init -exit tools/hold.tcl >"$out/hold.log" 2>&1
hold_rc=$?
if [ "$hold_rc" -ne 0 ] || ! grep -q '^hold.tcl: done' "$out/hold.log"; then
  echo "ERROR: the hold check failed, exit $hold_rc (log $out/hold.log)"
  hold=failed
fi

# Summarize and judge
echo "synth.sh: summary of $build"
# shellcheck disable=SC2086
python3 tools/synth_summary.py --out "$out" --build "$build" --period "$period" \
  --hold "$hold" --libs $SYNTH_SLOW_LIBS
status=$?
if [ "$status" -ne 0 ]; then
  echo "synth.sh: $build failed its checks (summary $out/summary.txt)"
  exit 1
fi
echo "synth.sh: $build clean"
