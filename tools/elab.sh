#!/usr/bin/env bash
# Synthesis lint of one build
#
# Usage: tools/elab.sh BUILD OUT
# Runs from the folder that holds rtl/, writes OUT/elab.log and exits non-zero
# on any finding. The RAM macros stay black boxes, declared by their models.

set -u

if [ "$#" -ne 2 ]; then
  echo "usage: tools/elab.sh BUILD OUT" >&2
  exit 2
fi

build=$1
out=$2
list=rtl/pgw_${build}.f
log=$out/elab.log
mkdir -p "$out"

if [ ! -f "$list" ]; then
  echo "ERROR: missing file list $list"
  exit 2
fi

cmd=(
  gatesyn lint
  --top pgw_top
  --rules chip
  --no-latches
  --blackbox fakeram_256x64
  --blackbox fakeram_256x128
  --ours rtl/model/fakeram_256x64.v
  --ours rtl/model/fakeram_256x128.v
  --elab "$out/pgw_top_${build}.v"
  -f "$list"
)

echo "elab.sh: ${cmd[*]}"
"${cmd[@]}" >"$log" 2>&1
rc=$?

# Count every warning or error as a finding
findings=$(grep -c -E '^(Warning|ERROR|Error|error|warning)' "$log")
grep -E '^(Warning|ERROR|Error|error|warning)' "$log"
if [ "$rc" -ne 0 ] || [ "$findings" -ne 0 ]; then
  echo "elab.sh: $build failed, exit $rc, $findings findings (log $log)"
  exit 1
fi
if [ ! -s "$out/pgw_top_${build}.v" ]; then
  echo "elab.sh: $build wrote no elaborated design (log $log)"
  exit 1
fi
echo "elab.sh: $build clean"
