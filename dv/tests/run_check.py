#!/usr/bin/env python3
# Test results summary

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ET

# Failed design assertions are printed by the simulator, not reported to the tests
ASSERTION = re.compile(r"\bassertion\b.*\bfail", re.IGNORECASE)


def read_results(path):
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError) as exc:
        print(f"{path}: no readable results ({exc})")
        return None
    cases = list(root.iter("testcase"))
    if not cases:
        print(f"{path}: no test ran")
        return None
    return cases


def scan_log(path):
    try:
        with open(path, errors="replace") as log:
            hits = [line.rstrip() for line in log if ASSERTION.search(line)]
    except OSError as exc:
        print(f"{path}: no readable log ({exc})")
        return None
    for line in hits[:10]:
        print(f"ASSERT {line}")
    return len(hits)


def read_status(path):
    try:
        with open(path) as status:
            return int(status.read().strip())
    except (OSError, ValueError) as exc:
        print(f"{path}: no simulator status ({exc})")
        return None


def read_known(path):
    known = {}
    if not path:
        return known
    with open(path) as listing:
        for line in listing:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def check_run(path, logs):
    """Check one results file or run folder; return (passed, failed, skipped, problems)."""
    if os.path.isdir(path):
        results = os.path.join(path, "results.xml")
        logs = logs + [os.path.join(path, "sim.log")]
        status = read_status(os.path.join(path, "status"))
    else:
        results, status = path, 0
    problems = []
    passed = failed = skipped = 0
    cases = read_results(results)
    if cases is None:
        problems.append("no results")
        cases = []
    for case in cases:
        name = f"{case.get('classname', '')}.{case.get('name', '')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            print(f"FAIL {name}")
        elif case.find("skipped") is not None:
            skipped += 1
            print(f"SKIP {name}")
        else:
            passed += 1
            print(f"PASS {name}")
    for log in logs:
        count = scan_log(log)
        if count is None:
            problems.append("no log")
        elif count:
            problems.append(f"{count} failed design assertions")
    if status is None:
        problems.append("no simulator status")
    elif status != 0:
        problems.append(f"simulator exit status {status}")
    if cases and passed == 0 and failed == 0:
        problems.append("no test passed")
    return passed, failed, skipped, problems


def main():
    parser = argparse.ArgumentParser(description="Summarize test results and fail on any failure.")
    parser.add_argument("results", nargs="+", help="results.xml files or run folders")
    parser.add_argument("--log", action="append", default=[], help="simulator output to scan for failed assertions")
    parser.add_argument("--known", help="listing of runs that fail as known issues")
    args = parser.parse_args()

    known = read_known(args.known)
    passed = failed = skipped = 0
    known_failed = []
    bad_runs = []
    for path in args.results:
        run = os.path.basename(os.path.normpath(path))
        run_passed, run_failed, run_skipped, problems = check_run(path, args.log)
        for problem in problems:
            print(f"PROBLEM {run}: {problem}")
        broken = run_failed or problems
        if broken and run in known:
            known_failed.append(run)
            print(f"KNOWN {run}: {known[run]}")
        else:
            passed += run_passed
            failed += run_failed
            skipped += run_skipped
            if problems and not run_failed:
                failed += 1
            if broken:
                bad_runs.append(run)
        if run in known and not broken:
            print(f"NOTE {run} is listed as a known issue but passed")

    for run in bad_runs:
        print(f"failed run: {run}")
    if known_failed:
        print(f"{len(known_failed)} known issues failed as listed: {' '.join(known_failed)}")
    tail = f", {skipped} skipped" if skipped else ""
    print(f"{passed} passed, {failed} failed{tail}")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
