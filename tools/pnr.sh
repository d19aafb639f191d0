#!/usr/bin/env bash
# Layout of one build
#
# Usage: tools/pnr.sh BUILD
# Runs from the folder that holds rtl/ and syn/. Synthesizes the build into
# build/synth/BUILD, lays it out with the stock flow and laypnr under
# build/pnr/BUILD, and judges the reports with tools/pnr_check.py.

set -u

if [ "$#" -ne 1 ]; then
  echo "usage: tools/pnr.sh BUILD" >&2
  exit 2
fi

build=$1
config=$PWD/syn/$build/config.mk
synth_out=build/synth/$build
work=$PWD/build/pnr/$build
cores=${NUM_CORES:-6}
laypnr_exe=$(command -v laypnr || true)

# Check the inputs
if [ ! -f "$config" ]; then
  echo "ERROR: missing layout settings $config"
  exit 2
fi
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "ERROR: FLOW_HOME does not lead to the flow scripts"
  exit 2
fi
if [ -z "$laypnr_exe" ]; then
  echo "ERROR: laypnr is not on PATH"
  exit 2
fi

# Synthesize with the stages that the equivalence check reads
if [ "${PNR_SKIP_SYNTH:-0}" != 1 ]; then
  echo "pnr.sh: synthesis of the $build build"
  SYNTH_THREADS=$cores SYNTH_STAGES=1 bash tools/synth.sh "$build" "$synth_out"
  if [ "$?" -ne 0 ]; then
    echo "ERROR: synthesis of $build failed, so no layout was run"
    exit 1
  fi
fi
netlist=$PWD/$synth_out/pgw_top.v
if [ ! -s "$netlist" ]; then
  echo "ERROR: missing netlist $netlist"
  exit 2
fi

# Lay out from an empty folder
rm -rf "$work"
mkdir -p "$work"
echo "pnr.sh: layout of the $build build, $cores cores (log $work/flow.log)"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" \
  WORK_HOME="$work" \
  SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$laypnr_exe" \
  POST_DETAIL_ROUTE_TCL="$PWD/tools/route_repair.tcl" \
  NUM_CORES="$cores" \
  finish >"$work/flow.log" 2>&1
rc=$?
echo "pnr.sh: the flow exited $rc after $(( $(date +%s) - start )) s"
grep -E '^(\[ERROR|Error|ERROR)' "$work/flow.log" | head -20

# Judge the reports
python3 tools/pnr_check.py --work "$work" --build "$build" --flow-exit "$rc"
