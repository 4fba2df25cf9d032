#!/usr/bin/env python3
"""Plants one row of the mutant table in a copy of an RTL file."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

# A line that moved since the draw is still the drawn fault, if its text is unique in the file.
if number <= len(lines) and lines[number - 1].strip() == old:
    index = number - 1
else:
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(f"line {number} is gone ({len(matches)} lines now hold the drawn text)")
    index = matches[0]
    print(f"moved from line {number} to {index + 1}")

text = lines[index]
lines[index] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
