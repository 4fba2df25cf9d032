#!/usr/bin/env python3
"""Runs the tests of dv/tests.tsv in Poppy, compiling each top and file list once."""

import argparse
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

POPPY = os.environ.get("POPPY", "poppy")
COLUMNS = ["name", "top", "filelist", "plusargs", "seed", "status"]
STATUSES = ("pass", "known")
FAILURE_LINE = re.compile(r"^\s*(ERROR|FATAL)\b|^\S+:\d+: error:|TEST FAILED|assertion failed")
PASS_LINE = "TEST PASSED"
RANDOM_START = "+RANDOM_INIT"
RUNNING = set()


@dataclass
class Test:
    name: str
    top: str
    filelist: str
    plusargs: list
    seed: int
    status: str
    result: str = "not run"
    reason: str = ""
    seconds: float = 0.0
    log: Path = field(default=None)


def list_files(filelist, seen=None):
    """Source files named by a file list, with nested -f lists; paths count from the repo root."""
    seen = seen if seen is not None else set()
    missing = []
    files = []
    if filelist in seen:
        return files, missing
    seen.add(filelist)
    words = Path(filelist).read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = str(Path(filelist).parent / nested)
            if Path(nested).is_file():
                more, gone = list_files(nested, seen)
                files += more
                missing += gone
            else:
                missing.append(nested)
            index += 2
            continue
        if not word.startswith(("+", "-", "//", "#")):
            if Path(word).is_file():
                files.append(word)
            else:
                missing.append(word)
        index += 1
    return files, missing


def parse(tsv):
    tests = []
    errors = []
    names = set()
    for number, raw in enumerate(Path(tsv).read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = raw.split("\t")
        if [word.strip() for word in fields] == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            errors.append(f"{tsv}:{number}: expected {len(COLUMNS)} tab-separated columns, found {len(fields)}")
            continue
        name, top, filelist, plusargs, seed, status = (word.strip() for word in fields)
        words = [] if plusargs in ("", "-") else plusargs.split()
        bad = [word for word in words if not word.startswith("+")]
        if not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
            errors.append(f"{tsv}:{number}: bad test name '{name}'")
        elif name in names:
            errors.append(f"{tsv}:{number}: test '{name}' is listed twice")
        elif not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", top):
            errors.append(f"{tsv}:{number}: bad top module '{top}'")
        elif bad:
            errors.append(f"{tsv}:{number}: plusargs must start with '+': {' '.join(bad)}")
        elif not re.fullmatch(r"\d+", seed):
            errors.append(f"{tsv}:{number}: seed '{seed}' is not a non-negative integer")
        elif status not in STATUSES:
            errors.append(f"{tsv}:{number}: status '{status}' is neither pass nor known")
        else:
            names.add(name)
            tests.append(Test(name, top, filelist, words, int(seed), status))
    return tests, errors


def judge(test, code, timed_out):
    if timed_out:
        return "fail", f"timeout after {test.seconds:.0f} s"
    text = test.log.read_text(errors="replace") if test.log.is_file() else ""
    lines = text.splitlines()
    failure = next((line.strip() for line in lines if FAILURE_LINE.search(line)), None)
    if code != 0:
        return "fail", f"exit code {code}" + (f": {failure}" if failure else "")
    if failure:
        return "fail", failure
    if not any(line.strip() == PASS_LINE for line in lines):
        return "fail", f"no '{PASS_LINE}' line"
    return "pass", ""


def run(test, cache, timeout, lock):
    try:
        simulate(test, cache, timeout)
    except OSError as error:
        test.result, test.reason = "fail", f"could not run: {error}"
    with lock:
        report(test)


def simulate(test, cache, timeout):
    test.log = Path(args.build) / test.top / f"{test.name}.log"
    test.log.parent.mkdir(parents=True, exist_ok=True)
    command = [POPPY, "sim"]
    if cache is not None:
        command += ["--cache", str(cache)]
    command += ["-f", test.filelist, "--top", test.top, "--seed", str(test.seed)] + test.plusargs
    # A test that asks for a random start runs the design two-state from random values
    if RANDOM_START in test.plusargs:
        command += [f"--two-state=random:{test.seed}", f"--two-state-module={args.dut}"]
    start = time.monotonic()
    timed_out = False
    with open(test.log, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        RUNNING.add(process)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            code = process.wait()
        finally:
            RUNNING.discard(process)
    test.seconds = time.monotonic() - start
    test.result, test.reason = judge(test, code, timed_out)


def report(test):
    if test.result == "pass":
        word, note = "PASS", "known issue now passes, promote it to pass" if test.status == "known" else ""
    elif test.status == "known":
        word, note = "KNOWN", "known issue still failing: " + test.reason
    else:
        word, note = "FAIL", test.reason
    print(f"{word:5} {test.name}  ({test.seconds:.1f} s, seed {test.seed})  {note}".rstrip(), flush=True)


def main():
    if not Path(args.list).is_file():
        print(f"ERROR missing test list {args.list}")
        print("0 passed, 1 failed")
        return 1
    tests, errors = parse(args.list)
    if args.names:
        tests = [test for test in tests if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in args.names)]

    # MISSING FILES
    runnable = []
    for test in tests:
        if not Path(test.filelist).is_file():
            errors.append(f"{test.name}: missing file list {test.filelist}")
            continue
        _, missing = list_files(test.filelist)
        if missing:
            errors.append(f"{test.name}: {test.filelist} names missing files: {' '.join(missing)}")
            continue
        runnable.append(test)
    for error in errors:
        print(f"ERROR {error}", flush=True)

    # GROUPS BY BUILD
    groups = {}
    for test in runnable:
        groups.setdefault((test.top, test.filelist, RANDOM_START in test.plusargs), []).append(test)

    lock = threading.Lock()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:

        def start_group(members):
            folder = members[0].filelist.removesuffix(".f").replace("/", "_")
            if RANDOM_START in members[0].plusargs:
                folder += "_random_start"
            cache = Path(args.build) / members[0].top / folder
            cache.mkdir(parents=True, exist_ok=True)
            first = pool.submit(run, members[0], cache, args.timeout, lock)

            # The others load the first run's image; without one they compile alone, so that no
            # two runs write one cache entry.
            def release(_):
                shared = cache if any(cache.glob("*.image")) else None
                for test in members[1:]:
                    pool.submit(run, test, shared, args.timeout, lock)

            first.add_done_callback(release)

        for members in groups.values():
            start_group(members)

        while any(test.result == "not run" for test in runnable):
            time.sleep(0.2)

    # SUMMARY
    passed = [test for test in runnable if test.result == "pass"]
    failed = [test for test in runnable if test.result != "pass" and test.status == "pass"]
    known = [test for test in runnable if test.result != "pass" and test.status == "known"]
    promoted = [test for test in passed if test.status == "known"]
    if promoted:
        print(f"{len(promoted)} known issue now passing: {' '.join(test.name for test in promoted)}")
    if known:
        print(f"{len(known)} known issue still failing: {' '.join(test.name for test in known)}")
    if errors:
        print(f"{len(errors)} errors in the test list or its files")
    print(f"{len(passed)} passed, {len(failed) + len(errors)} failed")
    if not passed and not failed and not known:
        print("no test ran", file=sys.stderr)
        return 1
    return 1 if failed or errors else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*", help="run only tests whose names match these patterns")
    parser.add_argument("--list", default="dv/tests.tsv")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--dut", default="tn_l1d", help="the module that a random start applies to")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=float(os.environ.get("TEST_TIMEOUT", 600)))
    args = parser.parse_args()
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        for process in list(RUNNING):
            os.killpg(process.pid, signal.SIGKILL)
        sys.exit(130)
