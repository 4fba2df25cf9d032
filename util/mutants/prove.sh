#!/usr/bin/env bash
# Proves one row of the mutant table equivalent to the design: dv/mutants/<id>.eqy runs eqy on
# the design and a planted copy, dv/mutants/<id>.sby runs a SymbiYosys miter of the two.
set -euo pipefail

cd "$(dirname "$0")/../.."

id=${1:?usage: prove.sh ID}
table=dv/mutants/table.tsv
work=${MUTANT_BUILD:-build/mutants}/prove/$id

if [ -f "dv/mutants/$id.eqy" ]; then
  config=dv/mutants/$id.eqy
elif [ -f "dv/mutants/$id.sby" ]; then
  config=dv/mutants/$id.sby
else
  echo "missing dv/mutants/$id.eqy or dv/mutants/$id.sby"
  exit 1
fi
row=$(grep -P "^$id\t" "$table") || { echo "no row $id in $table"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ _ <<<"$row"

# PLANT
rm -rf "$work"
mkdir -p "$work"
mutant=$(realpath "$work")/$(basename "$file")
cp "$file" "$mutant"
python3 util/mutants/plant.py "$mutant" "$line" "$old" "$new"

# PROVE
# Either tool exits non-zero on anything that it does not prove.
case $config in
  *.eqy)
    sed "s#MUTANT#$mutant#" "$config" > "$work/$id.eqy"
    eqy -f -j "${JOBS:-$(nproc)}" -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1 || {
      grep -E "Failed|ERROR|DONE" "$work/eqy.log" | tail -20
      echo "$id: eqy fails, see $work/eqy.log"
      exit 1
    }
    grep "DONE" "$work/eqy.log"
    echo "$id: eqy passes"
    ;;
  *.sby)
    # The miter reads the planted module under its own name, and the small package of the proofs.
    module=$(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$mutant" | head -1)
    [ -n "$module" ] || { echo "$id: no module in $mutant"; exit 1; }
    sed -i "s/^module $module\b/module ${module}_mutant/" "$mutant"
    sed -f dv/formal/tn_pkg_small.sed -f dv/formal/tn_pkg_tables.sed rtl/pkg/tn_pkg.sv \
      > "$work/tn_pkg_tables.sv"
    mkdir -p "$work/build/formal"
    cp "$work/tn_pkg_tables.sv" "$work/build/formal/"
    sed -e "s#MUTANT#$mutant#" -e "s#ROOT/build/formal#$(realpath "$work")/build/formal#" \
        -e "s#ROOT#$(pwd)#" "$config" > "$work/$id.sby"
    sby -f -d "$work/run" "$work/$id.sby" > "$work/sby.log" 2>&1 || {
      grep -E "DONE|ERROR|failed|Assert" "$work/sby.log" | tail -20
      echo "$id: the miter is not proved, see $work/sby.log"
      exit 1
    }
    grep "DONE" "$work/sby.log"
    echo "$id: the miter is proved"
    ;;
esac
