#!/usr/bin/env bash
# Runs eqy with dv/mutants/<id>.eqy on the design and on a copy with that row planted.
set -euo pipefail

cd "$(dirname "$0")/../.."

id=${1:?usage: prove.sh ID}
table=dv/mutants/table.tsv
config=dv/mutants/$id.eqy
work=${MUTANT_BUILD:-build/mutants}/eqy/$id

[ -f "$config" ] || { echo "missing $config"; exit 1; }
row=$(grep -P "^$id\t" "$table") || { echo "no row $id in $table"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ _ <<<"$row"

# PLANT
rm -rf "$work"
mkdir -p "$work"
mutant=$work/$(basename "$file")
cp "$file" "$mutant"
python3 util/mutants/plant.py "$mutant" "$line" "$old" "$new"
sed "s#MUTANT#$mutant#" "$config" > "$work/$id.eqy"

# PROVE
# eqy exits non-zero on any partition that it does not prove.
eqy -f -j "${JOBS:-$(nproc)}" -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1 || {
  grep -E "Failed|ERROR|DONE" "$work/eqy.log" | tail -20
  echo "$id: eqy fails, see $work/eqy.log"
  exit 1
}
grep "DONE" "$work/eqy.log"
echo "$id: eqy passes"
