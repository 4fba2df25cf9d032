#!/usr/bin/env bash
# Applies each mutant of the table to its own copy of the tree and runs the test named for it.
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
work=${MUTANT_BUILD:-build/mutants}
pattern=${1:-M*}

[ -f "$table" ] || { echo "missing $table"; exit 1; }
mkdir -p "$work"
summary=$work/summary.tsv
printf 'id\ttest\tresult\n' > "$summary"

killed=0
survived=0
undecided=0
ran=0

while IFS=$'\t' read -r id file line class operator old new test; do
  case "$id" in M*) ;; *) continue ;; esac
  # shellcheck disable=SC2053
  [[ $id == $pattern ]] || continue
  if [ "$test" = "-" ]; then
    echo "SKIP  $id  no test assigned yet"
    continue
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"

  # COPY AND PLANT
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(f"line {number} of {path} no longer holds the drawn text")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "GONE  $id  line changed since the draw"
    printf '%s\t%s\tline gone\n' "$id" "$test" >> "$summary"
    continue
  fi

  # RUN
  ran=$((ran + 1))
  output=$(make -C "$copy" --no-print-directory test TESTS="$test" BUILD=build 2>&1 || true)
  result_line=$(grep -E "^(PASS|FAIL) +$test " <<<"$output" | head -1 || true)
  if [[ $result_line == PASS* ]]; then
    result=survived
    survived=$((survived + 1))
  elif grep -q "timeout after" <<<"$result_line"; then
    result="time-out, not a kill"
    undecided=$((undecided + 1))
  elif grep -qE ": error:|compile" <<<"$result_line" || [ -z "$result_line" ]; then
    result="did not build"
    undecided=$((undecided + 1))
  else
    result=killed
    killed=$((killed + 1))
  fi
  printf '%-5s %s  %s  %s\n' "$( [ "$result" = killed ] && echo KILL || echo LIVE )" "$id" "$test" "$result"
  printf '%s\t%s\t%s\n' "$id" "$test" "$result" >> "$summary"
  rm -rf "$copy"
done < "$table"

echo "$killed killed, $survived survived, $undecided undecided, of $ran run"
[ "$ran" -gt 0 ] || { echo "no mutant ran"; exit 1; }
[ "$survived" -eq 0 ] && [ "$undecided" -eq 0 ]
