#!/usr/bin/env bash
# Usage: tools/equiv.sh UNIT UNIT_DIR OUT_DIR FILELIST PLATFORM_DIR
# Proves the routed netlist of one laid-out unit (UNIT_DIR, from make pnr) equal to its RTL with
# eqcheck. Only exit 0 of eqcheck passes.
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "usage: tools/equiv.sh UNIT UNIT_DIR OUT_DIR FILELIST PLATFORM_DIR" >&2
  exit 2
fi
unit=$1
unit_dir=$2
out_dir=$3
filelist=$4
platform=$5

GATESYN=${GATESYN:-gatesyn}
EQCHECK=${EQCHECK:-eqcheck}
EQ_BUDGET=${EQ_BUDGET:-1800}

netlist=$(ls "$unit_dir"/results/*/*/*/6_final.v 2>/dev/null || true)
if [ -z "$netlist" ] || [ ! -f "$netlist" ]; then
  echo "equiv: $unit: no routed netlist under $unit_dir (run make pnr first)" >&2
  exit 1
fi
if [ ! -d "$unit_dir/syn/stages" ]; then
  echo "equiv: $unit: no synthesis stages in $unit_dir/syn/stages" >&2
  exit 1
fi

# INPUTS
# eqcheck refuses inputs in its working folder, so they go one folder below it.
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
libdir=$platform/lib/NLDM
libs=(
  "$libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

# The macros' simulation models are left out, as in synthesis, so that each macro is compared at
# its pins as a box of its Liberty cell.
sources=()
while read -r word; do
  case $word in
    "") ;;
    +incdir+*) sources+=("$word") ;;
    */models/*)
      name=$(basename "$word" .sv)
      if [ -f "$libdir/$name.lib" ]; then
        libs+=("$libdir/$name.lib")
      fi
      ;;
    *) sources+=("$word") ;;
  esac
done < "$filelist"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

"$GATESYN" ref --top "$unit" "${lib_args[@]}" -o "$out_dir/in/ref.v" \
  --findings "$out_dir/in/findings.txt" "${sources[@]}" > "$out_dir/ref.log" 2>&1 || {
  echo "equiv: $unit: the reference was not written (see $out_dir/ref.log)" >&2
  exit 1
}
cp "$netlist" "$out_dir/in/net.v"
cp -r "$unit_dir/syn/stages" "$out_dir/in/stages"

# Where the reference holds an x (a read past the end of an array), any value of the netlist
# passes there; elsewhere the netlist must agree whatever the x holds.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out_dir/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  sep=""
  for lib in "${libs[@]}"; do
    printf "%s'%s'" "$sep" "$(realpath "$lib")"
    sep=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $EQ_BUDGET"
  echo "threads: ${EQ_THREADS:-1}"
  echo "report_json: 'report.json'"
} > "$out_dir/job.yaml"

# CHECK
start=$(date +%s)
status=0
(cd "$out_dir" && "$EQCHECK" --config job.yaml > eq.log 2>&1) || status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -m1 'Verdict:' "$out_dir/eq.log" | sed 's/.*Verdict: //' || true)
echo "equiv: $unit: exit $status in $seconds s, golden_x $golden_x: ${verdict:-no verdict in $out_dir/eq.log}"
exit $status
