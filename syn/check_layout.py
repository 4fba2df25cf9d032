#!/usr/bin/env python3
"""Judge a laid-out unit from the reports of OpenROAD-flow-scripts.

A unit passes when the router left no open net and no DRC violation, and setup and hold slack
are not negative at every corner of CORNERS, each timed with the virtual clock at that corner's
own register clock arrival. A missing report, section or line fails the unit.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def flow_dir(unit_dir, kind):
    found = sorted((unit_dir / kind).glob("*/*/*"))
    if len(found) != 1:
        raise Missing(f"{unit_dir}: expected one {kind} folder of the flow, found {len(found)}")
    return found[0]


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    if not path.is_file():
        raise Missing(f"missing metrics {path}")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in metrics:
            raise Missing(f"{path}: no metric {key}")
        values[key] = metrics[key]
    return values


def section(text, title, path):
    # Sections of the flow's reports start with a rule, the title and a dashed line.
    match = re.search(r"^=+\n" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)", text, re.M | re.S)
    if not match:
        raise Missing(f"{path}: no section '{title}'")
    return match.group(1)


def number(pattern, text, where):
    match = re.search(pattern, text, re.M)
    if not match:
        raise Missing(f"{where}: no line matching '{pattern}'")
    return float(match.group(1))


def judge(unit_dir):
    unit = unit_dir.name
    reports = flow_dir(unit_dir, "reports")
    logs = flow_dir(unit_dir, "logs")
    result = {"unit": unit}

    # SLACK BY CORNER
    corners_path = reports / "6_corners.rpt"
    corners = read_text(corners_path)
    for corner in CORNERS:
        match = re.search(rf"^corner {corner} setup (\S+) hold (\S+) latency (\S+) (\S+)$", corners, re.M)
        if not match:
            raise Missing(f"{corners_path}: no line for corner {corner}")
        result[f"{corner}_setup"] = float(match.group(1))
        result[f"{corner}_hold"] = float(match.group(2))
        match = re.search(rf"^spanning {corner} setup (\S+) hold (\S+)$", corners, re.M)
        if not match:
            raise Missing(f"{corners_path}: no spanning line for corner {corner}")
        result[f"{corner}_span_setup"] = float(match.group(1))
        result[f"{corner}_span_hold"] = float(match.group(2))
    result["unrouted"] = int(number(r"^unrouted nets (\d+)$", corners, corners_path))

    # FINAL REPORT
    finish_path = reports / "6_finish.rpt"
    finish = read_text(finish_path)
    worst = section(finish, "finish report_worst_slack", finish_path)
    result["worst_setup"] = number(r"^worst slack max (\S+)", worst, finish_path)
    result["setup_violations"] = int(number(r"^setup violation count (\d+)", finish, finish_path))
    result["hold_violations"] = int(number(r"^hold violation count (\d+)", finish, finish_path))

    # ROUTER DRC
    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    result["drc"] = int(route["detailedroute__route__drc_errors"])
    drc_path = reports / "5_route_drc.rpt"
    drc_listed = read_text(drc_path).count("violation type")
    if drc_listed != result["drc"]:
        raise Missing(f"{drc_path}: lists {drc_listed} violations, the route metrics {result['drc']}")

    # AREA AND CELLS
    final = read_metrics(logs / "6_report.json", [
        "finish__design__instance__area__stdcell",
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__core__area",
    ])
    result["stdcell_area"] = final["finish__design__instance__area__stdcell"]
    result["stdcells"] = int(final["finish__design__instance__count__stdcell"])
    result["macros"] = int(final["finish__design__instance__count__macros"])
    result["core_area"] = final["finish__design__core__area"]

    wall_path = unit_dir / "wall_seconds"
    result["wall_s"] = int(read_text(wall_path).strip())

    # The final report times every corner under the flow's one latency of the virtual clock, so
    # it must agree with the spanning figures. Its violation counts are kept for the record, and
    # the unit is judged by the slack of each corner under that corner's own latency.
    failures = []
    span_worst = min(result[f"{corner}_span_setup"] for corner in CORNERS)
    if abs(span_worst - result["worst_setup"]) > 0.01:
        failures.append("the corner report disagrees with the final report's worst setup slack")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if result[f"{corner}_{check}"] < 0:
                failures.append(f"{check} slack at {corner}")
    if result["unrouted"]:
        failures.append("unrouted nets")
    if result["drc"]:
        failures.append("router DRC violations")
    result["failures"] = failures
    return result


def row(result):
    if "error" in result:
        return f"{result['unit']:<12} FAIL  {result['error']}"
    status = "FAIL" if result["failures"] else "pass"
    line = (f"{result['unit']:<12} {status}  "
            f"WC {result['WC_setup']:8.1f} / {result['WC_hold']:6.1f}  "
            f"BC {result['BC_setup']:8.1f} / {result['BC_hold']:6.1f}  "
            f"spanning WC {result['WC_span_setup']:.1f} / {result['WC_span_hold']:.1f}  "
            f"BC {result['BC_span_setup']:.1f} / {result['BC_span_hold']:.1f}  "
            f"violations {result['setup_violations']} / {result['hold_violations']}  "
            f"drc {result['drc']}  unrouted {result['unrouted']}  "
            f"cells {result['stdcells']}  macros {result['macros']}  "
            f"area {result['stdcell_area']:.0f}  core {result['core_area']:.0f}  "
            f"wall {result['wall_s']} s")
    if result["failures"]:
        line += "  (" + ", ".join(result["failures"]) + ")"
    return line


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--summary", action="store_true", help="one line per unit and a total")
    parser.add_argument("units", nargs="+", type=Path, help="folders of laid-out units")
    args = parser.parse_args()

    results = []
    for unit_dir in args.units:
        try:
            results.append(judge(unit_dir))
        except (Missing, ValueError, json.JSONDecodeError) as error:
            results.append({"unit": unit_dir.name, "error": str(error)})

    if args.summary:
        print("unit         result  setup / hold slack (ps) by corner, router checks, size, wall time")
    for result in results:
        print(row(result))

    failed = [r["unit"] for r in results if "error" in r or r["failures"]]
    if args.summary:
        print(f"{len(results) - len(failed)} of {len(results)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
