#!/usr/bin/env bash
# Verilator run of one test
#
# Usage: tools/verilate.sh ROOT OUT BUILD TOP FILELIST SEED [+PLUSARG ...]
# Same arguments and exit codes as tools/sim.sh: runs from ROOT, writes
# OUT/sim.log, exits 0 when the model ran and passed its own checks, 1 when it
# ran and failed, 3 when it did not build. The model of one BUILD, TOP and
# FILELIST is built once into VERILATOR_MODELS/BUILD_TOP (by default
# OUT/../verilator) and reused by every later test that names the same folder.

set -u

if [ "$#" -lt 6 ]; then
  echo "usage: tools/verilate.sh ROOT OUT BUILD TOP FILELIST SEED [+PLUSARG ...]" >&2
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
rm -f "$log"

cd "$root" || exit 3

# Check the inputs
for list in "rtl/pgw_${build}.f" rtl/pgw_sim_models.f "$filelist"; do
  if [ ! -f "$list" ]; then
    echo "ERROR: missing file list $list" | tee "$log"
    exit 3
  fi
done
if ! command -v verilator >/dev/null 2>&1; then
  echo "ERROR: verilator is not on PATH" | tee "$log"
  exit 3
fi

# Build the model once per build, top and file list, again when a source or an option changes.
# COVERAGE=1 in the environment builds a separate model that counts lines,
# branches and cover points and writes them to OUT/coverage.dat.
coverage=${COVERAGE:-0}
suffix=""
coverage_opts=()
coverage_args=()
if [ "$coverage" = "1" ]; then
  suffix=_coverage
  coverage_opts=(--coverage-line --coverage-user)
  coverage_args=("+verilator+coverage+file+$out/coverage.dat")
  rm -f "$out/coverage.dat"
fi

# Compile at -O0 when VERILATOR_QUICK=1 asks for it. A caller sets it for a
# model whose rows run for a second or two, where the C++ compile is nearly all
# of the cost. Every row of one model must agree, or the model is built anew.
opt_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
if [ "${VERILATOR_QUICK:-0}" = "1" ]; then
  opt_flags="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
fi
models=${VERILATOR_MODELS:-$(dirname "$out")/verilator}
model_dir=$models/${build}_${top}_$(echo "$filelist" | tr '/.' '__')$suffix
mkdir -p "$model_dir"
binary=$model_dir/obj/V$top

# Keep every testbench task out of line. Inlined, the test process of the
# top-level testbench became one coroutine so large that the build took up to
# 19 minutes at -O0 and ran out of memory beside other runs. Out of line, a task
# reads the testbench's own signals, which Verilator flags as IMPURE but runs
# correctly.
build_cmd=(
  verilator
  --binary
  --timing
  --assert
  --timescale 1ns/1ps
  --x-assign unique
  --x-initial unique
  "${coverage_opts[@]}"
  -Wno-fatal
  -Wno-lint
  -Wno-style
  -Wno-TIMESCALEMOD
  -Wno-IMPURE
  --output-split 20000
  --output-split-cfuncs 5000
  -f "rtl/pgw_${build}.f"
  -f rtl/pgw_sim_models.f
  -f "$filelist"
  --top-module "$top"
  -Mdir "$model_dir/obj"
  -j 2
  -MAKEFLAGS "$opt_flags"
)

(
  flock 9
  stamp=$model_dir/sources.md5
  sources=$({
    find -L rtl dv -type f \( -name '*.v' -o -name '*.sv' -o -name '*.svh' -o -name '*.vh' \
      -o -name '*.c' -o -name '*.h' -o -name '*.f' \) | sort | xargs cat
    echo "${build_cmd[*]}"
  } | md5sum)
  if [ -x "$binary" ] && [ -f "$stamp" ] && [ "$(cat "$stamp")" = "$sources" ]; then
    echo "verilate.sh: reusing $binary" >"$model_dir/build.log"
    exit 0
  fi
  rm -f "$stamp" "$binary"
  echo "verilate.sh: ${build_cmd[*]}" >"$model_dir/build.log"
  "${build_cmd[@]}" >>"$model_dir/build.log" 2>&1
  if [ ! -x "$binary" ]; then
    exit 1
  fi
  echo "$sources" >"$stamp"
) 9>"$model_dir/build.lock"
built=$?

cat "$model_dir/build.log" >"$log"
if [ "$built" -ne 0 ]; then
  grep -E '^%Error' "$model_dir/build.log" | head -5 >>"$log"
  echo "ERROR: Verilator did not build the model" >>"$log"
  exit 3
fi

# Start every register from a random state drawn from the seed. Verilator
# takes a seed of 0 as a request for a random one, so pass the seed plus one.
run_cmd=(
  "$binary"
  +verilator+rand+reset+2
  "+verilator+seed+$((seed + 1))"
  "${coverage_args[@]}"
  "$@"
)

echo "verilate.sh: ${run_cmd[*]}" >>"$log"
"${run_cmd[@]}" >>"$log" 2>&1
rc=$?

# Mark errors and failed assertions with a plain ERROR line
if grep -q -E '^(\[[0-9]+\] )?%Error|Assertion failed' "$log"; then
  echo "ERROR: Verilator reported an error or a failed assertion" >>"$log"
  [ "$rc" -eq 0 ] && rc=1
fi

echo "verilate.sh: model exit $rc" >>"$log"
if [ "$rc" -ne 0 ]; then
  exit 1
fi
exit 0
