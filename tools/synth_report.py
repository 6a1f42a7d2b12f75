#!/usr/bin/env python3
"""Summary of a synthesis run: slack, worst paths, cells, macros and latches."""

import argparse
import gzip
import re
import sys
from pathlib import Path

RESULT_KEYS = ("cells", "registers", "area", "worst slack")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
ESTIMATE_RE = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$")
CELL_RE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
TOTAL_RE = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LATCH_RE = re.compile(r"^\s*latch(_bank)?\s*\(")


class ReportError(Exception):
    pass


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"report {path} is missing")
    return path.read_text().splitlines()


def parse_results(lines):
    results = {}
    for line in lines:
        for key in RESULT_KEYS:
            match = re.match(rf"^{key} (-?[\d.]+)$", line)
            if match:
                results[key] = float(match.group(1))
    missing = [key for key in RESULT_KEYS if key not in results]
    if missing:
        raise ReportError(f"results report lacks {', '.join(missing)}")
    return results


def parse_endpoints(lines):
    paths = []
    for line in lines:
        if line.startswith("#") or not line.strip():
            continue
        match = ENDPOINT_RE.match(line)
        if not match:
            raise ReportError(f"path report line not understood: {line}")
        end, slack, start = match.groups()
        paths.append((start, end, float(slack)))
    if not paths:
        raise ReportError("path report lists no endpoint")
    return paths


def parse_estimate(lines):
    paths = []
    for line in lines:
        match = ESTIMATE_RE.match(line)
        if match:
            start, end, slack = match.groups()
            paths.append((start, end, float(slack)))
    if not paths:
        raise ReportError("layout estimate lists no path")
    return paths


def parse_cells(lines):
    cells = {}
    total = None
    for line in lines:
        match = TOTAL_RE.match(line)
        if match:
            if total is not None:
                raise ReportError("cell report has more than one total")
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = CELL_RE.match(line)
        if match and total is not None:
            count, _area, name = match.groups()
            cells[name] = cells.get(name, 0) + int(count)
    if total is None:
        raise ReportError("cell report has no total")
    if sum(cells.values()) != total[0]:
        raise ReportError(
            f"cell report lists {sum(cells.values())} cells, total says {total[0]}"
        )
    return total, cells


def latch_cells(libraries):
    names = set()
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            cell = None
            for line in handle:
                match = LIB_CELL_RE.match(line)
                if match:
                    cell = match.group(1)
                elif cell and LATCH_RE.match(line):
                    names.add(cell)
    return names


def format_path(start, end, slack):
    return f"  {slack:10.1f}  {start}  ->  {end}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="folder of the run's reports")
    parser.add_argument("--lib", action="append", default=[], help="Liberty file")
    parser.add_argument(
        "--macro", action="append", default=[], help="NAME=COUNT expected"
    )
    parser.add_argument("--paths", type=int, default=10, help="paths to list")
    args = parser.parse_args()

    name = args.folder.name
    try:
        if not args.lib:
            raise ReportError("no Liberty file given for the latch check")
        results = parse_results(read_report(args.folder, "results.rpt"))
        endpoints = parse_endpoints(read_report(args.folder, "paths.rpt"))
        estimate = parse_estimate(read_report(args.folder, "estimate.rpt"))
        (cell_count, area), cells = parse_cells(
            read_report(args.folder, "cells.rpt")
        )
        latch_names = latch_cells(args.lib)
        latches = {cell: count for cell, count in cells.items() if cell in latch_names}
    except (ReportError, OSError) as error:
        print(f"synth report {name}: FAILED, {error}", file=sys.stderr)
        return 1

    failures = []
    worst = results["worst slack"]
    worst_estimate = min(slack for _start, _end, slack in estimate)
    state = "met" if worst >= 0 else "VIOLATED"
    state_estimate = "met" if worst_estimate >= 0 else "VIOLATED"

    print(f"synth report {name}")
    print(f"  worst setup slack       {worst:10.1f} ps  ({state}, ideal clock, before repair)")
    print(f"  worst slack by estimate {worst_estimate:10.1f} ps  ({state_estimate}, with clock tree and port buffers)")
    print(f"  cells                   {cell_count:10d}")
    print(f"  registers               {int(results['registers']):10d}")
    print(f"  area                    {area:10.1f} um2")

    for expected in args.macro:
        macro, _, count = expected.partition("=")
        found = cells.get(macro, 0)
        print(f"  macros {macro:16s} {found:10d}  (expected {count})")
        if found != int(count):
            failures.append(f"{found} {macro} macros, expected {count}")

    latch_total = sum(latches.values())
    print(f"  latches                 {latch_total:10d}")
    if latch_total:
        failures.append(f"latches: {', '.join(sorted(latches))}")

    print(f"  worst {min(args.paths, len(endpoints))} endpoints (slack ps, start -> end):")
    for start, end, slack in endpoints[: args.paths]:
        print(format_path(start, end, slack))
    print(f"  worst {min(args.paths, len(estimate))} paths by estimate:")
    for start, end, slack in sorted(estimate, key=lambda path: path[2])[: args.paths]:
        print(format_path(start, end, slack))

    if failures:
        print(f"synth report {name}: FAILED, {'; '.join(failures)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
