#!/usr/bin/env bash
# Draws the mutant table: one-line faults in the units' RTL, half in control logic.
set -euo pipefail

cd "$(dirname "$0")/../.."

seed=${1:?usage: draw.sh SEED [COUNT]}
count=${2:-30}
table=dv/mutants/table.tsv
units="lsu tag data mshr pf txn conflict wb snoop fabric regs"

# CANDIDATE LINES
# A candidate is a statement line of a unit (not a declaration, comment or assertion, and not
# inside the parentheses of an assertion macro that spans lines) that holds
# one of the operators below. It is control when it decides a condition, a handshake or a state.
candidates=$(mktemp)
trap 'rm -f "$candidates" "$candidates".*' EXIT
for unit in $units; do
  for file in rtl/"$unit"/*.sv; do
    awk -v file="$file" '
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
        printf "%s\t%d\t%s\n", file, NR, class
      }' "$file"
  done
done > "$candidates"

# DRAW
# shuf reads a fixed byte stream made from the seed, so a draw can be repeated exactly.
half=$((count / 2))
for class in control data; do
  grep -P "\t$class\$" "$candidates" \
    | shuf --random-source=<(yes "tn-mutants-$seed")
done > "$candidates".drawn

# FAULTS
# The operators in order; each line takes the first of them, in a rotation that starts at a
# position derived from its place in the draw, that changes the line. Lines are taken in draw
# order until each class has its half; a line that no operator changes is passed over.
mkdir -p "$(dirname "$table")"
{
  printf '# Deliberate test bugs: each row plants one fault in a copy of the RTL, never in the product.\n'
  printf '# Drawn by util/mutants/draw.sh with seed %s. Columns: id, file, line, class, operator, old text, new text, test, waiver.\n' "$seed"
  printf 'id\tfile\tline\tclass\toperator\told\tnew\ttest\twaiver\n'
  python3 - "$candidates".drawn "$half" <<'PY'
import re
import sys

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

rows = [line.rstrip("\n").split("\t") for line in open(sys.argv[1]) if line.strip()]
half = int(sys.argv[2])
taken = {"control": 0, "data": 0}
number = 0
for index, (path, line_no, klass) in enumerate(rows):
    if taken[klass] == half:
        continue
    text = open(path).read().splitlines()[int(line_no) - 1]
    code, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        name, pattern, repl = OPERATORS[(index + step) % len(OPERATORS)]
        if re.search(pattern, code):
            new = re.sub(pattern, repl, code, count=1) + (("//" + comment) if comment else "")
            number += 1
            taken[klass] += 1
            print("\t".join([f"M{number:02d}", path, line_no, klass, name, text.strip(), new.strip(), "-", "-"]))
            break
PY
} > "$table"

echo "$(grep -c '^M' "$table") mutants written to $table"
