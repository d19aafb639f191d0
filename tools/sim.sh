#!/usr/bin/env bash
# Simulation of one test
#
# Usage: tools/sim.sh ROOT OUT BUILD TOP FILELIST SEED [+PLUSARG ...]
# Runs from ROOT, which holds rtl/ and dv/, and writes OUT/sim.log.
# Exit 0 when the simulator ran and passed its own checks, 1 when it ran and
# failed, 3 when the design or testbench did not build.

set -u

if [ "$#" -lt 6 ]; then
  echo "usage: tools/sim.sh ROOT OUT BUILD TOP FILELIST SEED [+PLUSARG ...]" >&2
  exit 3
fi

root=$1
out=$2
build=$3
top=$4
filelist=$5
seed=$6
shift 6

mkdir -p "$out"
out=$(cd "$out" && pwd)
log=$out/sim.log
status=$out/sim.status
rm -f "$log" "$status"

cd "$root" || exit 3

# Check the inputs
for list in "rtl/pgw_${build}.f" rtl/pgw_sim_models.f "$filelist"; do
  if [ ! -f "$list" ]; then
    echo "ERROR: missing file list $list" | tee "$log"
    exit 3
  fi
done

# Keep C models portable and optimized
export CFLAGS="-O2"

# Start every register and memory of the DUT from a random state drawn from the seed
cmd=(
  poppy sim
  --timescale 1ns/1ps
  -f "rtl/pgw_${build}.f"
  -f rtl/pgw_sim_models.f
  -f "$filelist"
  --top "$top"
  --seed "$seed"
  --two-state="random:${seed}"
  --two-state-scope "${top}.dut"
  --violations error
  --stop-after-errors 10
  --threads 1
  --build-threads 1
  --status "$status"
  --status-ended
  "$@"
)

echo "sim.sh: ${cmd[*]}" >"$log"
"${cmd[@]}" >>"$log" 2>&1
rc=$?

# Tell a build failure from a failed run
if [ ! -s "$status" ] || grep -q '^refused' "$status"; then
  echo "ERROR: the simulator did not build the design (exit $rc)" >>"$log"
  exit 3
fi

# Mark failed assertions with a plain ERROR line
if grep -q -E '\[ProcAssertFail\]|assertion failed' "$log"; then
  echo "ERROR: the simulator reported a failed assertion" >>"$log"
  [ "$rc" -eq 0 ] && rc=1
fi

echo "sim.sh: simulator exit $rc, status $(tr '\n' ' ' <"$status")" >>"$log"
if [ "$rc" -ne 0 ]; then
  exit 1
fi
exit 0
