#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90.0

# Exit codes: a missed percentage is a known issue, anything else that is wrong fails
EXIT_PASS = 0
EXIT_FAIL = 1
EXIT_MISSED = 2

# Line points that stand for one arm of a decision
ARM_COMMENTS = {"if", "else", "elsif", "case"}

# Builds by run name prefix
BUILDS = (
    ("full", ("full-", "perf-", "corner-", "cover-", "sweep-", "time-")),
    ("noecho", ("noecho-",)),
    ("norcorr", ("norcorr-",)),
    ("unit benches", ("unit-", "fmt-")),
)

COVER_LABEL = re.compile(r"^\s*(cov_\w+)\s*:\s*$")
SHIPPED = re.compile(r"(?:^|/)rtl/(blr_\w+\.sv)$")


class ReportError(Exception):
    pass


def build_of(run):
    for name, prefixes in BUILDS:
        if run.startswith(prefixes):
            return name
    raise ReportError(f"run {run} belongs to no build")


def parse_dat(path):
    """Return {key: count} for the points of one coverage file, keyed by their fields."""
    points = {}
    try:
        with open(path, errors="strict") as data:
            lines = data.read().splitlines()
    except (OSError, UnicodeDecodeError) as exc:
        raise ReportError(f"{path}: not readable ({exc})")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: no coverage header")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                raise ReportError(f"{path}:{number}: unparsed field {item!r}")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point without field {key}")
        point = (fields["f"], fields["l"], fields.get("n", ""), fields["t"], fields["o"], fields.get("S", ""))
        points[point] = points.get(point, 0) + int(match.group(2))
    return points


def span_lines(line, span):
    if not span:
        return [int(line)]
    result = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


class Figures:
    """Line, branch and cover-point figures of a set of runs."""

    def __init__(self):
        self.code = collections.Counter()
        self.cover = collections.Counter()

    def add(self, points):
        for (path, line, column, kind, comment, span), count in points.items():
            if kind == "user":
                self.cover[comment] += count
                continue
            shipped = SHIPPED.search(os.path.normpath(path))
            if shipped:
                self.code[(shipped.group(1), int(line), column, kind, comment, span)] += count

    def measure(self, exclusions):
        kept = {point: count for point, count in self.code.items() if not exclusions.match(point)}
        lines = {}
        branches = {}
        for (name, line, column, kind, comment, span), count in kept.items():
            for number in span_lines(line, span):
                lines[(name, number)] = max(lines.get((name, number), 0), count)
            if kind == "branch" or comment in ARM_COMMENTS:
                key = (name, line, column, comment)
                branches[key] = branches.get(key, 0) + count
        return lines, branches


class Exclusions:
    """Points left out of the figures, each found by the text of its first
    line and given with its reason."""

    def __init__(self, path, rtl):
        self.rules = []
        self.sources = {}
        with open(path) as listing:
            for number, text in enumerate(listing, start=1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                match = re.fullmatch(r'(blr_\w+\.sv)\s+"([^"]+)"(?::(\w+))?\s+(\S.*)', text)
                if not match:
                    raise ReportError(f'{path}:{number}: not FILE "TEXT"[:ARM] REASON')
                name, anchor, arm, reason = match.groups()
                source = os.path.join(rtl, name)
                if name not in self.sources:
                    try:
                        with open(source) as rtl_file:
                            self.sources[name] = rtl_file.read().splitlines()
                    except OSError as exc:
                        raise ReportError(f"{path}:{number}: {exc}")
                self.rules.append({"where": f"{path}:{number}", "file": name, "anchor": anchor, "arm": arm,
                                   "reason": reason, "used": 0})

    def match(self, point):
        name, line, _, _, comment, _ = point
        for rule in self.rules:
            if rule["file"] != name or rule["arm"] not in (None, comment):
                continue
            lines = self.sources[name]
            if line <= len(lines) and rule["anchor"] in lines[line - 1]:
                rule["used"] += 1
                return True
        return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cover_labels(folder):
    labels = []
    for path in sorted(glob.glob(os.path.join(folder, "*.sv"))):
        with open(path) as source:
            labels.extend(match.group(1) for match in map(COVER_LABEL.match, source) if match)
    return labels


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of the shipped RTL.")
    parser.add_argument("runs", nargs="+", help="run folders, each holding coverage.dat")
    parser.add_argument("--exclusions", required=True, help="listing of excluded points with reasons")
    parser.add_argument("--out", required=True, help="file for the full report with every missed point")
    parser.add_argument("--rtl", required=True, help="folder of the shipped RTL, for the exclusions")
    args = parser.parse_args()

    out = []

    def say(text, full_only=False):
        out.append(text)
        if not full_only:
            print(text)

    problems = []
    merged = Figures()
    builds = collections.OrderedDict((name, Figures()) for name, _ in BUILDS)
    try:
        exclusions = Exclusions(args.exclusions, args.rtl)
        for run in args.runs:
            path = os.path.join(run, "coverage.dat")
            if not os.path.isfile(path):
                problems.append(f"{path}: missing")
                continue
            points = parse_dat(path)
            name = build_of(os.path.basename(os.path.normpath(run)))
            builds[name].add(points)
            merged.add(points)
    except (OSError, ReportError) as exc:
        print(f"coverage: {exc}")
        return EXIT_FAIL
    print(f"coverage: read {len(args.runs)} runs")

    # Figures per build, then merged over every run
    say(f"{'build':<14} {'lines':>20} {'branches':>20}")
    for name, figures in list(builds.items()) + [("merged", merged)]:
        if not figures.code:
            problems.append(f"build {name}: no line or branch points")
            continue
        for rule in exclusions.rules:
            rule["used"] = 0
        lines, branches = figures.measure(exclusions)
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        say(f"{name:<14} {line_hit:>6}/{len(lines):<6} {percent(line_hit, len(lines)):5.1f} %"
            f" {branch_hit:>6}/{len(branches):<6} {percent(branch_hit, len(branches)):5.1f} %")
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))

    # Every exclusion must still match a point
    for rule in exclusions.rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no point")
    say(f"{len(exclusions.rules)} exclusions")

    # Missed points, for the full report
    say("missed lines:", full_only=True)
    for (name, number), count in sorted(lines.items()):
        if not count:
            say(f"  {name}:{number}", full_only=True)
    say("missed branches:", full_only=True)
    for (name, line, column, comment), count in sorted(branches.items()):
        if not count:
            say(f"  {name}:{line} {comment} (column {column})", full_only=True)

    # Cover points by name
    folder = os.path.dirname(os.path.abspath(__file__))
    labels = cover_labels(folder)
    say("cover points:")
    unhit = []
    for label in labels:
        if label not in merged.cover:
            problems.append(f"cover point {label} is not in the coverage data")
            continue
        count = merged.cover[label]
        say(f"  {label:<32} {count}")
        if not count:
            unhit.append(label)
    for label in sorted(set(merged.cover) - set(labels)):
        problems.append(f"cover point {label} is in the data but not in the sources")
    for label in unhit:
        problems.append(f"cover point {label} never hit")

    status = EXIT_PASS
    for what, value in (("line", line_pct), ("branch", branch_pct)):
        if value < TARGET:
            say(f"KNOWN {what} coverage {value:.1f} % is below the target of {TARGET:.0f} %")
            status = EXIT_MISSED
    for problem in problems:
        say(f"PROBLEM {problem}")
    if problems:
        status = EXIT_FAIL
    say(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
        f"{len(labels) - len(unhit)} of {len(labels)} cover points hit, "
        + {EXIT_PASS: "target met", EXIT_FAIL: "failed", EXIT_MISSED: "target missed"}[status])

    with open(args.out, "w") as report:
        report.write("\n".join(out) + "\n")
    print(f"coverage: full report in {args.out}")
    return status


if __name__ == "__main__":
    sys.exit(main())
