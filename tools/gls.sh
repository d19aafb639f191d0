#!/usr/bin/env bash
# Netlist simulation of one top-level test
#
# Usage: tools/gls.sh TEST
# Runs from the folder that holds rtl/ and dv/. Takes the build, seed and
# plusargs of the row TEST of dv/tests/tests.txt, and runs the synthesized
# netlist of build/synth/BUILD under the same testbench, with the bound RTL
# checkers left out (dv/tb_top_gls.f), from unknown values. Writes
# build/gls/TEST/sim.log.

set -u

if [ "$#" -ne 1 ]; then
  echo "usage: tools/gls.sh TEST" >&2
  exit 2
fi

test=$1
row=$(awk -v name="$test" '$1 == name' dv/tests/tests.txt)
if [ -z "$row" ]; then
  echo "ERROR: no row $test in dv/tests/tests.txt"
  exit 2
fi
read -r _ build top filelist seed _ plusargs <<<"$row"
if [ "$top" != tb_top ] || [ "$filelist" != dv/tb_top.f ]; then
  echo "ERROR: $test is not a top-level test of dv/tb_top.f"
  exit 2
fi
case " $plusargs " in
  *" verilator "*) plusargs=${plusargs/verilator/} ;;
esac
case " $plusargs " in
  *" +mirror_chk "*)
    echo "ERROR: $test turns on the mirror check, which reads channel nets that the netlist does not keep"
    exit 2
    ;;
esac
case " $plusargs " in
  *" +test=race_trk_len "* | *" +test=leave_store_abort "* | *" +test=redo_finish "*)
    echo "ERROR: $test times a unit inside a channel (tracking windows, the result store write or the sequencer's finish), which the netlist does not keep"
    exit 2
    ;;
esac

netlist=build/synth/$build/pgw_top.v
out=$PWD/build/gls/$test
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
num_ch=$(sed -n 's/^-GNUM_CH=//p' "rtl/pgw_$build.f")
num_rank=$(sed -n 's/^-GNUM_RANK=//p' "rtl/pgw_$build.f")

# Check the inputs
if [ ! -s "$netlist" ]; then
  echo "ERROR: missing netlist $netlist (run make synth-$build or make pnr-$build first)"
  exit 2
fi
if [ ! -d "$cells" ]; then
  echo "ERROR: missing ASAP7 cell models in $cells"
  exit 2
fi
if [ -z "$num_ch" ] || [ -z "$num_rank" ]; then
  echo "ERROR: no -GNUM_CH or -GNUM_RANK line in rtl/pgw_$build.f"
  exit 2
fi

rm -rf "$out"
mkdir -p "$out"
log=$out/sim.log
status=$out/sim.status

# Wrap the netlist for the testbench
python3 tools/gls_wrap.py "$netlist" --num-ch "$num_ch" --num-rank "$num_rank" \
  --gates "$out/pgw_top_gates.v" --wrapper "$out/pgw_top_wrap.v" || exit 3

# Keep the C models optimized, as in the RTL runs
export CFLAGS="-O2"

# Run from unknown values with the cell models untimed
# shellcheck disable=SC2086
cmd=(
  poppy sim
  --timescale 1ns/1ps
  -nospecify
  +incdir+rtl/include
  "-GNUM_CH=$num_ch"
  "-GNUM_RANK=$num_rank"
  "$cells"/asap7sc7p5t_*_RVT_TT_*.v
  "$cells/empty.v"
  -f rtl/pgw_sim_models.f
  "$out/pgw_top_gates.v"
  "$out/pgw_top_wrap.v"
  -f dv/tb_top_gls.f
  --top tb_top
  --seed "$seed"
  --violations error
  --stop-after-errors 10
  --threads "${GLS_THREADS:-1}"
  --status "$status"
  --status-ended
  $plusargs
)
echo "gls.sh: $test, $build netlist $netlist, seed $seed (log $log)"
echo "gls.sh: ${cmd[*]}" >"$log"
start=$(date +%s)
"${cmd[@]}" >>"$log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))

# Judge the run as the test runner does
if [ ! -s "$status" ] || grep -q '^refused' "$status"; then
  echo "ERROR: the simulator did not build the netlist (exit $rc)" | tee -a "$log"
  exit 3
fi
if grep -q -E '\[ProcAssertFail\]|assertion failed' "$log"; then
  echo "ERROR: the simulator reported a failed assertion" | tee -a "$log"
  [ "$rc" -eq 0 ] && rc=1
fi
grep -E '^(known_chk|tb_top: test)' "$log"
if [ "$rc" -ne 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q -E '^(ERROR|FATAL)' "$log"; then
  grep -m 10 -E '^(ERROR|FATAL)' "$log"
  echo "gls.sh: $test FAILED on the netlist after $seconds s (exit $rc)"
  exit 1
fi
echo "gls.sh: $test passed on the netlist after $seconds s"
