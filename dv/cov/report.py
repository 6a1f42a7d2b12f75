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

# Builds of Bichir-LRP by run name prefix
BUILDS = (
    ("full", ("full-", "perf-", "corner-", "cover-", "sweep-", "time-")),
    ("noecho", ("noecho-",)),
    ("norcorr", ("norcorr-",)),
    ("unit benches", ("unit-", "fmt-")),
)

# Runs of the SPAD histogram processor, whose build is the model named in the first line of sim.log
SPAD_PREFIXES = ("spad-",)
SPAD_MODEL = re.compile(r"^coverage: model spad(\d+),")

# Blocks: name, file list, cover-point files. A file that both lists hold counts with Bichir-LRP.
BLOCKS = (
    ("Bichir-LRP", "blr.f", "blr_cover_*.sv"),
    ("SPAD", "blr_spad.f", "blr_spad_cover_*.sv"),
)

COVER_LABEL = re.compile(r"^\s*(cov_\w+)\s*:\s*$")
SHIPPED = re.compile(r"(?:^|/)rtl/(blr_\w+\.sv)$")


class ReportError(Exception):
    pass


def build_of(folder):
    """Return (block, build) of a run folder."""
    run = os.path.basename(os.path.normpath(folder))
    if run.startswith(SPAD_PREFIXES):
        log = os.path.join(folder, "sim.log")
        try:
            with open(log) as text:
                match = SPAD_MODEL.match(text.readline())
        except OSError as exc:
            raise ReportError(f"{log}: not readable ({exc})")
        if not match:
            raise ReportError(f"{log}: first line names no SPAD model")
        channels = int(match.group(1))
        return "SPAD", f"{channels} channel{'s' if channels > 1 else ''}"
    for name, prefixes in BUILDS:
        if run.startswith(prefixes):
            return "Bichir-LRP", name
    raise ReportError(f"run {run} belongs to no build")


def build_order(block, build):
    """Builds in the order of BUILDS, and SPAD builds from the most channels down."""
    if block == "SPAD":
        return -int(build.split()[0])
    return [name for name, _ in BUILDS].index(build)


def file_list(path):
    """Return the names of the RTL files of a file list."""
    try:
        with open(path) as listing:
            names = [line.split("//")[0].strip() for line in listing]
    except OSError as exc:
        raise ReportError(f"{path}: not readable ({exc})")
    names = [os.path.basename(name) for name in names if name]
    if not names or any(not name.endswith(".sv") for name in names):
        raise ReportError(f"{path}: not a list of .sv files")
    return set(names)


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

    def __init__(self, files):
        self.files = files
        self.code = collections.Counter()
        self.cover = collections.Counter()

    def add(self, points):
        for (path, line, column, kind, comment, span), count in points.items():
            if kind == "user":
                self.cover[comment] += count
                continue
            shipped = SHIPPED.search(os.path.normpath(path))
            if shipped and shipped.group(1) in self.files:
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


def cover_labels(folder, pattern):
    labels = []
    for path in sorted(glob.glob(os.path.join(folder, pattern))):
        with open(path) as source:
            labels.extend(match.group(1) for match in map(COVER_LABEL.match, source) if match)
    return labels


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of both blocks.")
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
    try:
        exclusions = Exclusions(args.exclusions, args.rtl)
        counted = set()
        blocks = collections.OrderedDict()
        for name, listing, pattern in BLOCKS:
            files = file_list(os.path.join(args.rtl, listing)) - counted
            counted |= files
            blocks[name] = {"files": files, "pattern": pattern, "merged": Figures(files), "builds": {}}
        # Every build of Bichir-LRP must have runs
        for name, _ in BUILDS:
            blocks["Bichir-LRP"]["builds"][name] = Figures(blocks["Bichir-LRP"]["files"])
        for run in args.runs:
            path = os.path.join(run, "coverage.dat")
            if not os.path.isfile(path):
                problems.append(f"{path}: missing")
                continue
            block_name, build = build_of(run)
            block = blocks[block_name]
            points = parse_dat(path)
            block["builds"].setdefault(build, Figures(block["files"])).add(points)
            block["merged"].add(points)
    except (OSError, ReportError) as exc:
        print(f"coverage: {exc}")
        return EXIT_FAIL
    print(f"coverage: read {len(args.runs)} runs")
    shared = sorted(blocks["Bichir-LRP"]["files"] & file_list(os.path.join(args.rtl, "blr_spad.f")))
    say(f"shared files counted with Bichir-LRP only: {', '.join(shared)}")

    status = EXIT_PASS
    folder = os.path.dirname(os.path.abspath(__file__))
    summary = []
    for rule in exclusions.rules:
        rule["used"] = 0
    for block_name, block in blocks.items():
        # Figures per build, then merged over every run of the block
        say("")
        say(f"{block_name}: {len(block['files'])} RTL files")
        say(f"{'build':<14} {'lines':>20} {'branches':>20}")
        lines, branches = {}, {}
        builds = sorted(block["builds"].items(), key=lambda item: build_order(block_name, item[0]))
        for name, figures in builds + [("merged", block["merged"])]:
            if not figures.code:
                problems.append(f"{block_name} build {name}: no line or branch points")
                if name == "merged":
                    lines, branches = {}, {}
                continue
            used = [rule["used"] for rule in exclusions.rules]
            lines, branches = figures.measure(exclusions)
            if name != "merged":
                for rule, count in zip(exclusions.rules, used):
                    rule["used"] = count
            line_hit = sum(1 for count in lines.values() if count)
            branch_hit = sum(1 for count in branches.values() if count)
            say(f"{name:<14} {line_hit:>6}/{len(lines):<6} {percent(line_hit, len(lines)):5.1f} %"
                f" {branch_hit:>6}/{len(branches):<6} {percent(branch_hit, len(branches)):5.1f} %")
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        line_pct = percent(line_hit, len(lines))
        branch_pct = percent(branch_hit, len(branches))

        # Missed points, for the full report
        say(f"{block_name} missed lines:", full_only=True)
        for (name, number), count in sorted(lines.items()):
            if not count:
                say(f"  {name}:{number}", full_only=True)
        say(f"{block_name} missed branches:", full_only=True)
        for (name, line, column, comment), count in sorted(branches.items()):
            if not count:
                say(f"  {name}:{line} {comment} (column {column})", full_only=True)

        # Cover points by name
        labels = cover_labels(folder, block["pattern"])
        merged = block["merged"]
        if not labels:
            problems.append(f"{block_name}: no cover points in {block['pattern']}")
        say(f"{block_name} cover points:")
        unhit = []
        for label in labels:
            if label not in merged.cover:
                problems.append(f"{block_name} cover point {label} is not in the coverage data")
                continue
            count = merged.cover[label]
            say(f"  {label:<32} {count}")
            if not count:
                unhit.append(label)
        for label in sorted(set(merged.cover) - set(labels)):
            problems.append(f"{block_name} cover point {label} is in the data but not in the sources")
        for label in unhit:
            problems.append(f"{block_name} cover point {label} never hit")

        for what, value in (("line", line_pct), ("branch", branch_pct)):
            if value < TARGET:
                say(f"KNOWN {block_name} {what} coverage {value:.1f} % is below the target of {TARGET:.0f} %")
                status = EXIT_MISSED
        hit = sum(1 for label in labels if merged.cover.get(label, 0))
        summary.append(f"{block_name} lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
                       f"{hit} of {len(labels)} cover points hit")

    # Every exclusion must still match a point of a merged figure
    say("")
    for rule in exclusions.rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no point")
    say(f"{len(exclusions.rules)} exclusions")

    for problem in problems:
        say(f"PROBLEM {problem}")
    if problems:
        status = EXIT_FAIL
    verdict = {EXIT_PASS: "target met", EXIT_FAIL: "failed", EXIT_MISSED: "target missed"}[status]
    for line in summary:
        say(f"coverage: {line}")
    say(f"coverage: {verdict}")

    with open(args.out, "w") as report:
        report.write("\n".join(out) + "\n")
    print(f"coverage: full report in {args.out}")
    return status


if __name__ == "__main__":
    sys.exit(main())
