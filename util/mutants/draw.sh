#!/usr/bin/env bash
# Draws rows of the mutant table: one-line faults in the units' RTL, half in control logic.
set -euo pipefail

cd "$(dirname "$0")/../.."

usage="usage: draw.sh SEED [TOTAL [SINCE [UNTIL]]]"
seed=${1:?$usage}
total=${2:-30}
since=${3:-}
until=${4:-HEAD}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
units="lsu tag data mshr pf txn conflict wb snoop fabric regs"
[[ $seed =~ ^[0-9]+$ ]] || { echo "SEED must be a non-negative integer, not '$seed'"; exit 1; }
[[ $total =~ ^[1-9][0-9]*$ ]] || { echo "TOTAL must be a positive integer, not '$total'"; exit 1; }

# A draw for one feature takes only the lines that the commits after SINCE, up to UNTIL, wrote
# and that still stand. Blame needs the tree committed.
range_commits=""
if [ -n "$since" ]; then
  git rev-parse --verify -q "$since^{commit}" >/dev/null || { echo "SINCE '$since' is no commit"; exit 1; }
  git rev-parse --verify -q "$until^{commit}" >/dev/null || { echo "UNTIL '$until' is no commit"; exit 1; }
  if [ -n "$(git status --porcelain -- rtl)" ]; then
    echo "rtl/ has uncommitted changes; commit them before a draw with SINCE"
    exit 1
  fi
  range_commits=$(mktemp)
  git rev-list "$since..$until" > "$range_commits"
  [ -s "$range_commits" ] || { echo "no commits in $since..$until"; exit 1; }
fi

# ROWS ALREADY DRAWN
# A later draw never rewrites the table. It appends rows after the last id until the table
# holds TOTAL rows, half of them control, and skips lines that a row already names.
control_rows=0
data_rows=0
last_id=0
if [ -f "$table" ]; then
  control_rows=$(awk -F'\t' '/^M[0-9]/ && $4 == "control"' "$table" | wc -l)
  data_rows=$(awk -F'\t' '/^M[0-9]/ && $4 == "data"' "$table" | wc -l)
  # Ids of rows that left the table stay in its comments and are never given again
  last_id=$(grep -oE '\bM[0-9]+\b' "$table" | sed 's/^M//' | sort -n | tail -1 || true)
  last_id=$((10#${last_id:-0}))
  if grep -q "seed $seed\b" "$table"; then
    echo "seed $seed was already used for $table; pick a new one"
    exit 1
  fi
fi
want_control=$(( total / 2 - control_rows ))
want_data=$(( total - total / 2 - data_rows ))
(( want_control < 0 )) && want_control=0
(( want_data < 0 )) && want_data=0
if (( want_control + want_data == 0 )); then
  echo "$table already holds $((control_rows + data_rows)) rows; nothing drawn"
  exit 0
fi

# CANDIDATE LINES
# A candidate is a statement line of a unit (not a declaration, comment or assertion, and not
# inside the parentheses of an assertion macro that spans lines) that holds
# one of the operators below. It is control when it decides a condition, a handshake or a state.
candidates=$(mktemp)
trap 'rm -f "$candidates" "$candidates".* ${range_commits:+"$range_commits"}' EXIT
for unit in $units; do
  for file in rtl/"$unit"/*.sv; do
    # Line numbers that the range wrote, or every line
    written=$(mktemp)
    if [ -n "$range_commits" ]; then
      git blame --line-porcelain "$file" \
        | awk 'FILENAME == ARGV[1] { mine[$1] = 1; next }
               /^[0-9a-f]{40} [0-9]+ [0-9]+/ { if ($1 in mine) print $3 }' "$range_commits" - > "$written"
    else
      seq 1 "$(wc -l < "$file")" > "$written"
    fi
    awk -v file="$file" '
      FILENAME == ARGV[1] { wanted[$1] = 1; next }
      function balance(text,  opened, closed) {
        opened = gsub(/\(/, "(", text)
        closed = gsub(/\)/, ")", text)
        return opened - closed
      }
      depth > 0 { depth += balance($0); next }
      /`TN_/ { depth = balance($0); next }
      /^\s*\/\// { next }
      /\|->|\|=>|\$onehot|\$isunknown|\$past/ { next }
      /^\s*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|function|endfunction|task|endtask|genvar|`include)\b/ { next }
      /(==|!=|&&|\|\||<[^=]| >|[^&]& |[^|]\| |\+ |- |!|~|1.b0|1.b1|.0;|.1;)/ {
        class = ($0 ~ /(^|[^a-z_])(if|else|case|unique|valid|ready|state|busy|full|empty|gnt|grant|req|ack|done|count|ptr|hit|stall|block|en)([^a-z]|$)/) ? "control" : "data"
        if (FNR in wanted) printf "%s\t%d\t%s\n", file, FNR, class
      }' "$written" "$file"
    rm -f "$written"
  done
done > "$candidates"

# DRAW
# shuf reads a fixed byte stream made from the seed, so a draw can be repeated exactly.
for class in control data; do
  grep -P "\t$class\$" "$candidates" \
    | shuf --random-source=<(yes "tn-mutants-$seed")
done > "$candidates".drawn

# FAULTS
# The operators in order; each line takes the first of them, in a rotation that starts at a
# position derived from its place in the draw, that changes the line. Lines are taken in draw
# order until each class has its share; a line that no operator changes is passed over.
python3 - "$candidates".drawn "$want_control" "$want_data" "$last_id" "$table" > "$candidates".rows <<'PY'
import re
import sys
from pathlib import Path

OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-plus", r"(?<=\s)-(?=\s)", "+"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~", ""),
    ("bitand-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("zero-one", r"1'b0", "1'b1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("fill-zero-one", r"'0\b", "'1"),
]

drawn, want_control, want_data, last_id, table = sys.argv[1:6]
wanted = {"control": int(want_control), "data": int(want_data)}
taken = {"control": 0, "data": 0}
number = int(last_id)

# Lines that a row of the table already names, by file and text
named = set()
if Path(table).is_file():
    for raw in Path(table).read_text().splitlines():
        fields = raw.split("\t")
        if raw.startswith("M") and len(fields) > 5:
            named.add((fields[1], fields[5]))

rows = [line.rstrip("\n").split("\t") for line in open(drawn) if line.strip()]
for index, (path, line_no, klass) in enumerate(rows):
    if taken[klass] == wanted[klass]:
        continue
    text = open(path).read().splitlines()[int(line_no) - 1]
    if (path, text.strip()) in named:
        continue
    code, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        name, pattern, repl = OPERATORS[(index + step) % len(OPERATORS)]
        if re.search(pattern, code):
            new = re.sub(pattern, repl, code, count=1) + (("//" + comment) if comment else "")
            number += 1
            taken[klass] += 1
            named.add((path, text.strip()))
            print("\t".join([f"M{number:02d}", path, line_no, klass, name, text.strip(), new.strip(), "-", "-"]))
            break

for klass in taken:
    if taken[klass] < wanted[klass]:
        sys.exit(f"only {taken[klass]} of {wanted[klass]} {klass} lines could be drawn")
PY

# WRITE
# The first draw writes the header. A later draw appends a line that records its seed, then
# its rows, so the table only ever grows.
mkdir -p "$(dirname "$table")"
if [ ! -f "$table" ]; then
  {
    printf '# Deliberate test bugs: each row plants one fault in a copy of the RTL, never in the product.\n'
    printf '# Drawn by util/mutants/draw.sh with seed %s. Columns: id, file, line, class, operator, old text, new text, test, waiver.\n' "$seed"
    printf 'id\tfile\tline\tclass\toperator\told\tnew\ttest\twaiver\n'
  } > "$table"
else
  printf '# Rows from M%02d on drawn by util/mutants/draw.sh with seed %s%s.\n' "$((last_id + 1))" "$seed" \
    "${since:+ over the lines written by $(git rev-parse --short "$since")..$(git rev-parse --short "$until")}" >> "$table"
fi
cat "$candidates".rows >> "$table"

echo "$(grep -c . "$candidates".rows) rows added to $table, which now holds $(grep -c '^M[0-9]' "$table")"
