#!/usr/bin/env bash
# Plants each mutant of the table in its own copy of the tree and runs the test named for it.
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
work=${MUTANT_BUILD:-build/mutants}
jobs=${JOBS:-$(nproc)}
timeout=${TEST_TIMEOUT:-600}
pattern=${1:-M*}
max_waivers=2
over_limit=dv/mutants/over_limit
columns=9

[ -f "$table" ] || { echo "missing $table"; exit 1; }
[[ $jobs =~ ^[1-9][0-9]*$ ]] || { echo "JOBS must be a positive integer, not '$jobs'"; exit 1; }
started=$(date +%s)

# The copies run their own make, which must not take this make's flags or variables.
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

# ROWS
ids=()
declare -A file line old new test waiver
errors=0
waived=0
while IFS= read -r raw; do
  case "$raw" in M*) ;; *) continue ;; esac
  IFS=$'\t' read -r -a fields <<<"$raw"
  if [ "${#fields[@]}" -ne "$columns" ]; then
    echo "ERROR $table: expected $columns tab-separated columns, found ${#fields[@]}: ${raw%%$'\t'*}"
    errors=$((errors + 1))
    continue
  fi
  id=${fields[0]}
  # A row proved equivalent is not a waiver
  case ${fields[8]} in
    -|"proved equivalent"*) ;;
    *) waived=$((waived + 1)) ;;
  esac
  # shellcheck disable=SC2053
  [[ $id == $pattern ]] || continue
  ids+=("$id")
  file[$id]=${fields[1]}
  line[$id]=${fields[2]}
  old[$id]=${fields[5]}
  new[$id]=${fields[6]}
  test[$id]=${fields[7]}
  waiver[$id]=${fields[8]}
done < "$table"

# WAIVER LIMIT
# Waivers above the limit are a missed target. They pass only when dv/mutants/over_limit
# names exactly that many waived rows, so that the README's known issue and the table agree
# and any further waiver fails.
if [ "$waived" -gt "$max_waivers" ]; then
  over=$(grep -v '^#' "$over_limit" 2>/dev/null | cut -f1 | grep -c '^M' || true)
  listed_waived=1
  for id in $(grep -v '^#' "$over_limit" 2>/dev/null | cut -f1 | grep '^M' || true); do
    row=$(grep -P "^$id\t" "$table" || true)
    case $(cut -f9 <<<"$row") in
      ""|-|"proved equivalent"*) listed_waived=0 ;;
    esac
  done
  if [ "$over" -eq $((waived - max_waivers)) ] && [ "$listed_waived" -eq 1 ]; then
    echo "KNOWN $table waives $waived rows, above the limit of $max_waivers ($over_limit)"
  else
    echo "ERROR $table waives $waived rows, at most $max_waivers are allowed, and $over_limit lists $over"
    errors=$((errors + 1))
  fi
fi
[ "$errors" -eq 0 ] || exit 1
[ "${#ids[@]}" -gt 0 ] || { echo "no row of $table matches $pattern"; exit 1; }

# CLEAN TREE
# Only tracked files are copied, so that no build output of the tree travels with a copy.
rm -rf "$work"
mkdir -p "$work/tree"
git ls-files -z | while IFS= read -r -d '' path; do
  [ -e "$path" ] && printf '%s\0' "$path"
done | xargs -0 cp --parents -t "$work/tree"

# BASELINE
# A test that fails without a fault cannot kill one, so its rows stay undecided.
mapfile -t tests < <(for id in "${ids[@]}"; do [ "${test[$id]}" = "-" ] || echo "${test[$id]}"; done | sort -u)
declare -A clean
if [ "${#tests[@]}" -gt 0 ]; then
  cp -a "$work/tree" "$work/base"
  echo "baseline: ${tests[*]}"
  make -C "$work/base" --no-print-directory test TESTS="${tests[*]}" BUILD=build JOBS="$jobs" \
    TEST_TIMEOUT="$timeout" > "$work/base.log" 2>&1 || true
  for name in "${tests[@]}"; do
    if grep -qE "^PASS +$name " "$work/base.log"; then clean[$name]=1; fi
  done
  rm -rf "$work/base"
fi

# ONE ROW
# Writes id, test, result and detail to the row's file. The result is killed, survived,
# undecided (time-out, crash, failing baseline or no test), no build, line gone, not killed or
# proof failed.
run_row() {
  local id=$1 name=${test[$1]} copy=$work/$1 out=$work/$1.result
  local log moved result detail

  # A row that names a proof holds only while the proof passes. A row whose column starts
  # with "proved equivalent" is an equivalence; any other is a waiver that the proof supports.
  if [[ ${waiver[$1]} =~ (dv/mutants/[A-Za-z0-9_]+\.(eqy|sby)) ]]; then
    if JOBS=$jobs bash util/mutants/prove.sh "$id" > "$work/$id.prove.log" 2>&1; then
      if [[ ${waiver[$1]} == "proved equivalent"* ]]; then
        printf '%s\t%s\tequivalent\tproved by %s\n' "$id" "$name" "${BASH_REMATCH[1]}" > "$out"
      else
        printf '%s\t%s\tnot killed\t%s passes\n' "$id" "$name" "${BASH_REMATCH[1]}" > "$out"
      fi
    else
      printf '%s\t%s\tproof failed\tsee %s\n' "$id" "$name" "$work/$id.prove.log" > "$out"
    fi
    return 0
  fi
  if [ "$name" = "-" ]; then
    printf '%s\t-\tundecided\tno test assigned\n' "$id" > "$out"
    return 0
  fi
  if [ -z "${clean[$name]:-}" ]; then
    printf '%s\t%s\tundecided\ttest fails without the fault\n' "$id" "$name" > "$out"
    return 0
  fi
  cp -a "$work/tree" "$copy"

  # PLANT
  if ! moved=$(python3 util/mutants/plant.py "$copy/${file[$id]}" "${line[$id]}" "${old[$id]}" "${new[$id]}" 2>&1); then
    printf '%s\t%s\tline gone\t%s\n' "$id" "$name" "$moved" > "$out"
    rm -rf "$copy"
    return 0
  fi

  # RUN
  make -C "$copy" --no-print-directory test TESTS="$name" BUILD=build JOBS=1 \
    TEST_TIMEOUT="$timeout" > "$work/$id.make.log" 2>&1 || true
  log=$(find "$copy/build/sim" -name "$name.log" -print -quit 2>/dev/null || true)
  [ -n "$log" ] && cp "$log" "$work/$id.log"

  # JUDGE
  # Only a failure that the testbench reports (TEST FAILED, an $error, a failed assertion or
  # the cycle watchdog) kills. A compile error, a time-out or a crash decides nothing.
  detail=$(grep -E "^(PASS|FAIL|KNOWN) +$name " "$work/$id.make.log" | head -1 || true)
  if [ -z "$detail" ] || [ -z "$log" ]; then
    result=undecided
    detail="no result from the runner"
  elif [[ $detail == PASS* ]]; then
    result=survived
  elif grep -qE "^\S+:[0-9]+: error:" "$work/$id.log"; then
    result="no build"
  elif grep -q "timeout after" <<<"$detail"; then
    result=undecided
  elif grep -qE "TEST FAILED|^\s*(ERROR|FATAL)\b|assertion failed" "$work/$id.log"; then
    result=killed
  else
    result=undecided
  fi
  detail=$(sed -E "s/^(PASS|FAIL|KNOWN) +$name +//" <<<"$detail")
  [ -z "$moved" ] || detail="$detail; $moved"
  printf '%s\t%s\t%s\t%s\n' "$id" "$name" "$result" "$detail" > "$out"
  rm -rf "$copy"
  return 0
}

# ROWS IN PARALLEL
for id in "${ids[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run_row "$id" &
done
wait

rm -rf "$work/tree"

# SUMMARY
summary=$work/summary.tsv
printf 'id\ttest\tresult\twaiver\tdetail\n' > "$summary"
killed=0
survived=0
undecided=0
excused=0
proved=0
lost=0
for id in "${ids[@]}"; do
  if [ -f "$work/$id.result" ]; then
    IFS=$'\t' read -r _ name result detail < "$work/$id.result"
  else
    name=${test[$id]} result=undecided detail="no result written"
  fi
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    equivalent) proved=$((proved + 1)) ;;
    "no build"|"line gone") lost=$((lost + 1)) ;;
    "proof failed") undecided=$((undecided + 1)) ;;
    *)
      if [ "${waiver[$id]}" != "-" ]; then
        excused=$((excused + 1))
        result="$result, waived"
      elif [ "$result" = survived ]; then
        survived=$((survived + 1))
      else
        undecided=$((undecided + 1))
      fi
      ;;
  esac
  printf '%-4s  %-26s %-18s %s\n' "$id" "$name" "$result" "$detail"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$name" "$result" "${waiver[$id]}" "$detail" >> "$summary"
done

echo "$killed killed, $proved proved equivalent, $survived survived, $excused waived, $undecided undecided, $lost to leave the table, of ${#ids[@]} in $(( $(date +%s) - started )) s with $jobs jobs"
[ "$lost" -eq 0 ] || echo "a row that does not build or whose line is gone must leave $table"
[ "$survived" -eq 0 ] && [ "$undecided" -eq 0 ] && [ "$lost" -eq 0 ]
