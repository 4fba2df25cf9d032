#!/usr/bin/env python3
"""Check that the committed SDC gives every port path into a register its capture window.

The check reads the budgets back from syn/tn_l1d.sdc and the captures from syn/feedthroughs.txt,
without the arithmetic of budgets.py, and fails on a captured input bit that arrives later than
the period less the window, or that has no budget at all.
"""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from budgets import CAPTURE_WINDOW, PERIOD  # noqa: E402


def read_budgets(path):
    text = path.read_text()
    match = re.search(r"^set port_budgets \{\n(.*?)^\}\n", text, re.M | re.S)
    if not match:
        raise ValueError(f"{path}: no port_budgets table")
    arrivals = {}
    unit = kind = delay = None
    for number, line in enumerate(match.group(1).splitlines(), 1):
        words = line.split()
        if words == ["}"]:
            continue
        if len(words) == 2 and words[1] == "{":
            if words[0] in ("input", "output"):
                kind = words[0]
            elif re.fullmatch(r"[0-9.]+", words[0]):
                delay = float(words[0])
            else:
                unit, kind, delay = words[0], None, None
            continue
        if unit is None or kind is None or delay is None:
            raise ValueError(f"{path}: port_budgets line {number}: cannot read '{line}'")
        if kind != "input":
            continue
        for name in words:
            bit = re.fullmatch(r"(\w+)\\\[(\d+)\\\]", name)
            key = (unit, bit.group(1), int(bit.group(2))) if bit else (unit, name, None)
            arrivals[key] = delay
    return arrivals


def read_captures(path):
    captures = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "capture":
            match = re.fullmatch(r"(\w+)\[(\d+):(\d+)\]", words[3])
            if not match:
                raise ValueError(f"{path}: cannot read the bits '{words[3]}'")
            for bit in range(int(match.group(3)), int(match.group(2)) + 1):
                captures.append((words[1], match.group(1), bit))
    if not captures:
        raise ValueError(f"{path}: no capture lines")
    return captures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sdc", default="syn/tn_l1d.sdc", type=Path)
    parser.add_argument("--feedthroughs", default="syn/feedthroughs.txt", type=Path)
    args = parser.parse_args()

    try:
        arrivals = read_budgets(args.sdc)
        captures = read_captures(args.feedthroughs)
    except (OSError, ValueError) as error:
        print(f"check_budgets.py: {error}", file=sys.stderr)
        return 1

    window = PERIOD * CAPTURE_WINDOW
    short = []
    for unit, port, bit in captures:
        arrival = arrivals.get((unit, port, bit), arrivals.get((unit, port, None)))
        if arrival is None:
            short.append((float("-inf"), unit, port, bit))
        elif PERIOD - arrival < window:
            short.append((PERIOD - arrival, unit, port, bit))

    for time, unit, port, bit in sorted(short)[:20]:
        told = "no budget" if time == float("-inf") else f"{time:.1f} ps"
        print(f"{unit}.{port}[{bit}]: {told} to its registers, below the window of {window:.1f} ps")
    print(f"captured input bits: {len(captures)}, below the window: {len(short)}")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
