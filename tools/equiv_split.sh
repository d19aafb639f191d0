#!/usr/bin/env bash
# Equivalence of a module split
#
# Usage: tools/equiv_split.sh OLD.f NEW.f TOP [OUT]
# Proves that the synthesized NEW.f equals OLD.f at the ports of TOP, with the
# RAM macros compared at their pins. OLD.f is the reference. Exits 0 only when
# the equivalence checker exits 0.

set -u

if [ "$#" -lt 3 ] || [ "$#" -gt 4 ]; then
  echo "usage: tools/equiv_split.sh OLD.f NEW.f TOP [OUT]" >&2
  exit 2
fi

old_list=$1
new_list=$2
top=$3
out=${4:-build/equiv/$top}
threads=${EQUIV_THREADS:-4}
wall=${EQUIV_WALL_S:-1800}

for list in "$old_list" "$new_list"; do
  if [ ! -f "$list" ]; then
    echo "ERROR: missing file list $list"
    exit 2
  fi
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "ERROR: FLOW_HOME does not lead to the ASAP7 platform"
  exit 2
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
$lib_dir/fakeram_256x64.lib
$lib_dir/fakeram_256x128.lib"
lib_args=()
for lib in $libs; do
  if [ ! -f "$lib" ]; then
    echo "ERROR: missing Liberty file $lib"
    exit 2
  fi
  lib_args+=(--lib "$lib")
done

# Start from an empty folder, inputs one folder below the job
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)

# Write the reference from the old RTL
echo "equiv_split.sh: reference of $top from $old_list"
gatesyn ref --top "$top" --blackbox fakeram_256x64 --blackbox fakeram_256x128 \
  --findings "$out/in/ref.findings" -o "$out/in/ref.v" -f "$old_list" \
  >"$out/ref.log" 2>&1
rc=$?
if [ "$rc" -ne 0 ] || [ ! -s "$out/in/ref.v" ]; then
  echo "ERROR: the reference failed, exit $rc (log $out/ref.log)"
  exit 1
fi
touch "$out/in/ref.v.boxes"

# Synthesize the new RTL with its stage record
echo "equiv_split.sh: synthesis of $top from $new_list"
gatesyn --top "$top" "${lib_args[@]}" --same-polarity --threads "$threads" \
  --stages "$out/in/st" -o "$out/in/net.v" -f "$new_list" >"$out/synth.log" 2>&1
rc=$?
if [ "$rc" -ne 0 ] || [ ! -s "$out/in/net.v" ]; then
  echo "ERROR: synthesis failed, exit $rc (log $out/synth.log)"
  exit 1
fi

# Stop on findings that need a rule of their own
if grep -E -q '^(z|undriven|full_case|parallel_case|stop)\b' "$out/in/ref.findings"; then
  echo "ERROR: the reference has findings that the job does not handle:"
  grep -E '^(z|undriven|full_case|parallel_case|stop)\b' "$out/in/ref.findings"
  exit 1
fi

# An x of the reference comes from a case without a default, so the netlist may fill it
golden_x=free
if grep -E -q '^x\b' "$out/in/ref.findings"; then
  golden_x=dont_care
  echo "equiv_split.sh: the reference holds x values, proof with golden_x dont_care:"
  grep -E '^x\b' "$out/in/ref.findings"
fi

# Write the job, the macros as the reference's boxes rather than Liberty cells
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  sep=""
  for lib in $libs; do
    case $lib in
      */fakeram_*) continue ;;
    esac
    printf "%s'%s'" "$sep" "$lib"
    sep=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 1"
  echo "hints: ['in/st']"
  echo "budget_wall_s: $wall"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$out/job.yaml"

# Prove the netlist against the reference
echo "equiv_split.sh: proof of $top (job $out/job.yaml)"
start=$(date +%s)
(cd "$out" && eqcheck --config job.yaml) >"$out/proof.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
tail -n 5 "$out/proof.log"
case $rc in
  0) echo "equiv_split.sh: $top equivalent, ${seconds} s" ;;
  1) echo "equiv_split.sh: $top NOT equivalent, ${seconds} s (log $out/proof.log)" ;;
  *) echo "equiv_split.sh: $top undecided or refused, exit $rc, ${seconds} s (log $out/proof.log)" ;;
esac
exit "$rc"
