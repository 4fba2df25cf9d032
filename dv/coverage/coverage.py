#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

COLUMNS = ["name", "top", "filelist", "plusargs", "seed", "status"]
TOP = "tn_tb_top"
FILELIST = "dv/tb/tn_tb.f"
RANDOM_START = "+RANDOM_INIT"
COVER_FILE = "dv/tb/tn_tb_cover.sv"
TARGET = 90.0
SUMMARY_LINE = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
SUMMARY_TITLE = "Coverage Summary:"
FAILURE_LINE = re.compile(r"TEST FAILED|%Error|%Fatal")
POINT = re.compile(r"^C '(.*)' (\d+)$")
DESIGN_COVER = re.compile(r"`TN_COVER\(\s*(\w+)\s*,")
MANGLED = (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", "."))


# TEST LIST
def parse_tests(tsv):
    tests, errors = [], []
    for number, raw in enumerate(Path(tsv).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [word.strip() for word in raw.split("\t")]
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS) or not re.fullmatch(r"\d+", fields[4]) or fields[5] not in ("pass", "known"):
            errors.append(f"{tsv}:{number}: line does not parse")
            continue
        name, top, filelist, plusargs, seed, status = fields
        if top != TOP:
            continue
        if filelist != FILELIST:
            errors.append(f"{tsv}:{number}: {name} uses {filelist}, but the coverage build reads {FILELIST}")
            continue
        words = [] if plusargs in ("", "-") else plusargs.split()
        tests.append({"name": name, "args": words, "seed": int(seed), "status": status})
    return tests, errors


# RUNS
def run_test(test, binary, out, timeout):
    args = list(test["args"])
    if RANDOM_START in args:
        # The whole model starts from random values here, the testbench included
        args.append("+verilator+rand+reset+2")
    dat = out / "dat" / f"{test['name']}.dat"
    log = out / "logs" / f"{test['name']}.log"
    command = [str(binary), *args, f"+verilator+seed+{test['seed']}", "+verilator+error+limit+100",
               f"+verilator+coverage+file+{dat}"]
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout).returncode
        reason = None
    except subprocess.TimeoutExpired:
        code, reason = None, f"timeout after {timeout} s"
    test["seconds"] = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()
    failure = next((line.strip() for line in lines if FAILURE_LINE.search(line)), None)
    if reason is None and code != 0:
        reason = f"exit code {code}" + (f": {failure}" if failure else "")
    if reason is None and failure:
        reason = failure
    if reason is None and not any(line.strip() == "TEST PASSED" for line in lines):
        reason = "no 'TEST PASSED' line"
    if reason is None and not dat.is_file():
        reason = "no coverage file written"
    test["reason"] = reason
    return test


# COVERAGE DATABASE
def fields_of(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if part)


def read_points(path):
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = POINT.match(raw)
        if not match:
            sys.exit(f"coverage: {path}:{number}: line does not parse")
        points.append((raw, fields_of(match.group(1)), int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for raw, _, _ in points:
            handle.write(raw + "\n")


def summarize(tool, path, kinds, required=True):
    result = subprocess.run([tool, "--report", "summary", str(path)], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: {tool} --report summary {path} exited {result.returncode}: {result.stderr.strip()}")
    figures = {}
    for line in result.stdout.splitlines():
        if not line.strip() or line.strip() == SUMMARY_TITLE:
            continue
        match = SUMMARY_LINE.match(line)
        if not match:
            sys.exit(f"coverage: the report of {path} has a line that does not parse: {line.strip()}")
        figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    # A unit may hold no point of a kind (the top has no branch), but the total must hold both
    missing = [kind for kind in kinds if kind not in figures or figures[kind][2] == 0]
    if missing and required:
        sys.exit(f"coverage: the report of {path} counts no {' or '.join(missing)} points")
    for kind in missing:
        figures[kind] = (100.0, 0, 0)
    return figures


# DESIGN COVER PROPERTIES
def read_design_covers(root):
    """Every TN_COVER use in rtl/, as (file, name) with the line of the macro."""
    uses = {}
    for path in sorted((root / "rtl").rglob("*.sv")):
        file = str(path.relative_to(root))
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            for name in DESIGN_COVER.findall(raw):
                uses[(file, name)] = number
    return uses


def readable(hierarchy):
    for mangled, plain in MANGLED:
        hierarchy = hierarchy.replace(mangled, plain)
    return hierarchy


def design_cover_rows(points, uses):
    """The design cover properties of the database, each with its macro line, and the problems found."""
    rows, problems = [], []
    for _, fields, count in points:
        if not fields.get("f", "").startswith("rtl/") or fields.get("t") != "user":
            continue
        if not fields.get("h") or not fields.get("o") or not fields.get("l"):
            problems.append(f"a design cover point of {fields.get('f')} lacks its name, hierarchy or line")
            continue
        line = uses.get((fields["f"], fields["o"]), int(fields["l"]))
        rows.append({"file": fields["f"], "line": line, "name": fields["o"], "hier": readable(fields["h"]),
                     "count": count})
    seen = {(row["file"], row["name"]) for row in rows}
    for (file, name), line in sorted(uses.items()):
        if (file, name) not in seen:
            problems.append(f"design cover property {name} ({file}:{line}) is not in the database")
    if not rows:
        problems.append("no design cover property of rtl/ in the database")
    return sorted(rows, key=lambda row: (row["file"], row["line"], row["hier"])), problems


# EXCLUSIONS
def read_known(path, tests):
    """Tests that pass in the simulator but fail in the coverage build, each with its reason."""
    known, errors = {}, []
    names = {test["name"] for test in tests}
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [word.strip() for word in raw.split("\t")]
        if len(fields) != 2 or not fields[1] or fields[0] not in names:
            errors.append(f"{path}:{number}: line does not parse or names no test")
            continue
        known[fields[0]] = fields[1]
    return known, errors


def read_exclusions(path, root):
    rules, errors = [], []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 5 or not re.fullmatch(r"rtl/\S+\.sv:\d+", fields[0]) or fields[1] not in ("line", "branch"):
            errors.append(f"{path}:{number}: expected location, kind, point, text and reason separated by tabs")
            continue
        location, kind, point, text, reason = (field.strip() for field in fields)
        file, line = location.rsplit(":", 1)
        if not reason or not text:
            errors.append(f"{path}:{number}: the text on the line and the reason are required")
            continue
        source = (root / file).read_text().splitlines() if (root / file).is_file() else []
        if int(line) > len(source) or text not in source[int(line) - 1]:
            errors.append(f"{path}:{number}: {location} no longer holds '{text}'")
            continue
        rules.append({"file": file, "line": line, "kind": kind, "point": point, "where": f"{path}:{number}",
                      "matched": 0, "hit": 0})
    return rules, errors


def excluded(rules, fields, count):
    for rule in rules:
        if (fields.get("f"), fields.get("l"), fields.get("t"), fields.get("o")) == \
                (rule["file"], rule["line"], rule["kind"], rule["point"]):
            rule["matched"] += 1
            rule["hit"] += count > 0
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", default="dv/tests.tsv")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--known", default="dv/coverage/known_failures")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build-seconds", default=None)
    parser.add_argument("--tool", default="verilator_coverage")
    options = parser.parse_args()

    root = Path.cwd()
    out = Path(options.out)
    binary = Path(options.binary)
    problems = []
    if not binary.is_file():
        sys.exit(f"coverage: no build at {binary}")
    tests, errors = parse_tests(options.tests)
    rules, rule_errors = read_exclusions(options.exclusions, root)
    if errors or rule_errors:
        sys.exit("\n".join(errors + rule_errors))
    if not tests:
        sys.exit(f"coverage: no {TOP} test in {options.tests}")

    # RUN EVERY TEST
    for folder in ("dat", "logs"):
        (out / folder).mkdir(parents=True, exist_ok=True)
        for stale in (out / folder).iterdir():
            stale.unlink()
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        done = list(pool.map(lambda test: run_test(test, binary, out, options.timeout), tests))
    run_seconds = time.monotonic() - start
    listed, known_errors = read_known(options.known, tests)
    problems.extend(known_errors)
    for test in done:
        if test["name"] in listed:
            test["status"] = "known"
            if test["reason"]:
                test["reason"] += f" (listed: {listed[test['name']]})"
            else:
                print(f"coverage: {test['name']} passes now, take it out of {options.known}")
    failed = [test for test in done if test["reason"] and test["status"] == "pass"]
    known = [test for test in done if test["reason"] and test["status"] == "known"]
    for test in failed:
        problems.append(f"test {test['name']} fails: {test['reason']}")

    # MERGE
    # A run from random values counts the logic that it evaluates before reset, with states that
    # reset never leaves, so such runs must pass but stay out of the merge.
    random_starts = {test["name"] for test in done if RANDOM_START in test["args"]}
    merged = out / "merged.dat"
    dats = sorted(str(path) for path in (out / "dat").glob("*.dat") if path.stem not in random_starts)
    if not dats:
        sys.exit("coverage: no test wrote a coverage file")
    merge = subprocess.run([options.tool, "--write", str(merged), *dats], capture_output=True, text=True)
    if merge.returncode != 0 or not merged.is_file():
        sys.exit(f"coverage: {options.tool} --write exited {merge.returncode}: {merge.stderr.strip()}")
    points = read_points(merged)
    if not points:
        sys.exit(f"coverage: {merged} holds no coverage point")

    # RTL POINTS, LESS THE EXCLUSIONS
    rtl = [p for p in points if p[1].get("f", "").startswith("rtl/") and p[1].get("t") in ("line", "branch")]
    kept = [p for p in rtl if not excluded(rules, p[1], p[2])]
    for rule in rules:
        if not rule["matched"]:
            problems.append(f"{rule['where']}: exclusion matches no {rule['kind']} point")
        if rule["hit"]:
            problems.append(f"{rule['where']}: excluded {rule['kind']} point was reached")
    units = sorted({p[1]["f"].split("/")[1] for p in kept})
    rows = []
    for unit in units:
        path = out / f"unit_{unit}.dat"
        write_points(path, [p for p in kept if p[1]["f"].split("/")[1] == unit])
        rows.append((unit, summarize(options.tool, path, ("line", "branch"), required=False)))
    write_points(out / "rtl.dat", kept)
    total = summarize(options.tool, out / "rtl.dat", ("line", "branch"))

    # COVER POINTS OF THE TESTBENCH
    bins = [p for p in points if p[1].get("f") == COVER_FILE and p[1].get("t") in ("covergroup", "user")]
    missed = sorted(p[1]["h"] for p in bins if p[2] == 0)
    if not bins:
        problems.append(f"no cover point of {COVER_FILE} in the database")
    design_covers, cover_problems = design_cover_rows(points, read_design_covers(root))
    problems.extend(cover_problems)
    unhit = [row for row in design_covers if row["count"] == 0]

    # UNCOVERED RTL POINTS
    with open(out / "uncovered.txt", "w") as handle:
        for _, fields, count in sorted(kept, key=lambda p: (p[1]["f"], int(p[1]["l"]))):
            if count == 0:
                handle.write(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}\n")

    # SUMMARY
    lines = []
    build = f"{float(options.build_seconds):.0f} s" if options.build_seconds else "not measured"
    lines.append(f"build {build}, runs {run_seconds:.0f} s for {len(done)} tests on {options.jobs} jobs")
    lines.append(f"tests: {len(done) - len(failed) - len(known)} passed, {len(failed)} failed, "
                 f"{len(known)} known issues failing")
    for test in failed + known:
        lines.append(f"  {test['name']} ({test['status']}): {test['reason']}")
    lines.append(f"left out of the merge, as they start from random values: {len(random_starts)} tests")
    lines.append(f"exclusions read from {options.exclusions}: {len(rules)}")
    lines.append("")
    lines.append(f"{'unit':<10} {'line':>22} {'branch':>22}")
    for unit, figures in rows + [("total", total)]:
        cells = [f"{figures[kind][0]:5.1f}% ({figures[kind][1]}/{figures[kind][2]})" if figures[kind][2]
                 else "no points" for kind in ("line", "branch")]
        lines.append(f"{unit:<10} {cells[0]:>22} {cells[1]:>22}")
    lines.append("")
    lines.append(f"cover points of {COVER_FILE}: {len(bins) - len(missed)} of {len(bins)} hit")
    for name in missed:
        lines.append(f"  missed {name}")
    lines.append(f"design cover properties (information): "
                 f"{len(design_covers) - len(unhit)} of {len(design_covers)} hit")
    for row in unhit:
        lines.append(f"  unhit {row['hier']} ({row['file']}:{row['line']})")
    for kind in ("line", "branch"):
        if total[kind][0] < TARGET:
            problems.append(f"{kind} coverage {total[kind][0]:.1f}% is below {TARGET:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points missed")
    lines.append("")
    lines.extend(f"FAIL {problem}" for problem in problems)
    lines.append("coverage: " + ("FAILED" if problems else "PASSED"))
    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
