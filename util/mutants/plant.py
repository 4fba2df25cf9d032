#!/usr/bin/env python3
"""Plants one row of the mutant table in a copy of an RTL file."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

# A line that moved since the draw is still the drawn fault. Where several lines hold its text,
# the one nearest the drawn line is taken, and a tie counts as gone.
if number <= len(lines) and lines[number - 1].strip() == old:
    index = number - 1
else:
    matches = sorted((abs(i + 1 - number), i) for i, text in enumerate(lines) if text.strip() == old)
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        sys.exit(f"line {number} is gone ({len(matches)} lines now hold the drawn text)")
    index = matches[0][1]
    print(f"moved from line {number} to {index + 1}"
          + (f", the nearest of {len(matches)} with its text" if len(matches) > 1 else ""))

text = lines[index]
lines[index] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
