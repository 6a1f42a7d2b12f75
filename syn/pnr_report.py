#!/usr/bin/env python3
"""Layout sign-off figures: area, cells, macros, slack per corner, DRC, routing."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = (("setup", "max_delay/setup"), ("hold", "min_delay/hold"))
SIGNOFF_KEYS = {
    "area": ("die_area", "core_area", "cell_area", "macro_area"),
    "cells": ("cells", "macros", "physical"),
    "routing": ("signal_nets", "unrouted_nets", "design_is_routed"),
    "parasitics": ("extracted",),
}

NUMBER = r"-?\d+(?:\.\d+)?"
ENDPOINT_RE = re.compile(
    rf"^(\S+)(?: \((\S+)\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((VIOLATED|MET)\)$"
)
GROUP_RE = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
HEADER_LINES = (
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
    re.compile(r"^generated-by: .*$"),
)
DRC_START_RE = re.compile(r"^violation type: (.+)$")
DRC_DETAIL_RE = re.compile(r"^\s+(srcs|bbox|congestion information)\b.*$")


PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;$")
GET_PORTS = r"\[get_ports\s+(?:\{([^}]*)\}|([^\s{}]+))\]"
DELAY_RE = re.compile(rf"^set_(input|output)_delay\s+(.*){GET_PORTS}$")
CLOCK_PORT_RE = re.compile(rf"^create_clock\s.*{GET_PORTS}$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"report {path} is missing")
    return path.read_text().splitlines()


def parse_signoff(path):
    """Read the sections of key and value lines that the sign-off hook writes."""
    sections = {}
    current = None
    for line in read_lines(path):
        words = line.split()
        if not words:
            continue
        if len(words) == 2 and words[0] == "section":
            current = sections.setdefault(words[1], {})
        elif len(words) == 2 and current is not None and re.fullmatch(NUMBER, words[1]):
            current[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path.name}: line not understood: {line}")
    for section, keys in SIGNOFF_KEYS.items():
        if section not in sections:
            raise ReportError(f"{path.name}: section {section} is missing")
        missing = [key for key in keys if key not in sections[section]]
        if missing:
            raise ReportError(f"{path.name}: section {section} lacks {', '.join(missing)}")
    return sections


def parse_endpoints(path, group, allow_none):
    """Read a report of endpoints and return their slacks."""
    slacks = []
    seen_group = False
    for line in read_lines(path):
        text = line.strip()
        if not text or any(header.match(text) for header in HEADER_LINES):
            continue
        match = GROUP_RE.match(text)
        if match:
            if match.group(1) != group:
                raise ReportError(f"{path.name}: group {match.group(1)} where {group} is due")
            seen_group = True
            continue
        if text == "No paths found.":
            if not allow_none:
                raise ReportError(f"{path.name}: no path found")
            continue
        match = ENDPOINT_RE.match(text)
        if not match or not seen_group:
            raise ReportError(f"{path.name}: line not understood: {line}")
        slacks.append(float(match.group(5)))
    if not slacks and not allow_none:
        raise ReportError(f"{path.name}: no endpoint listed")
    return slacks


def parse_drc(path):
    """Count the violations in the router's DRC report; an empty report has none."""
    count = 0
    kinds = {}
    for line in read_lines(path):
        if not line.strip():
            continue
        match = DRC_START_RE.match(line)
        if match:
            count += 1
            kinds[match.group(1)] = kinds.get(match.group(1), 0) + 1
        elif count == 0 or not DRC_DETAIL_RE.match(line):
            raise ReportError(f"{path.name}: line not understood: {line}")
    return count, kinds


def parse_ports(path):
    """List the bits of the top-level ports of a netlist by direction."""
    ports = {"input": [], "output": [], "inout": []}
    for line in read_lines(path):
        match = PORT_RE.match(line)
        if not match:
            continue
        direction, msb, lsb, name = match.groups()
        if msb is None:
            ports[direction].append(name)
        else:
            low, high = sorted((int(msb), int(lsb)))
            ports[direction].extend(f"{name}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{path.name}: no input or output port found")
    return ports


def parse_port_delays(path):
    """Collect the clock ports and the minimum and maximum delays set on ports."""
    clocks = set()
    delays = {"input": {}, "output": {}}
    for line in read_lines(path):
        text = line.strip()
        match = CLOCK_PORT_RE.match(text)
        if match:
            clocks.update((match.group(1) or match.group(2)).split())
            continue
        if not text.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = DELAY_RE.match(text)
        if not match:
            raise ReportError(f"{path.name}: line not understood: {line}")
        direction, options, braced, bare = match.groups()
        words = options.split()
        kinds = {kind for kind in ("min", "max") if f"-{kind}" in words} or {"min", "max"}
        for name in (braced or bare).split():
            delays[direction].setdefault(name, set()).update(kinds)
    return clocks, delays


def check_port_delays(ports, clocks, delays):
    """Return the port bits that lack a minimum or a maximum delay."""
    missing = []
    for direction in ("input", "output"):
        for name in ports[direction]:
            if name in clocks:
                continue
            lacking = {"min", "max"} - delays[direction].get(name, set())
            if lacking:
                missing.append(f"{name} ({', '.join(sorted(lacking))})")
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow", type=Path, help="work folder of the layout flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="blr")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--macros", type=int, help="macro count that the layout must hold")
    args = parser.parse_args()

    reports = args.flow / "reports" / args.platform / args.design / args.variant
    results = args.flow / "results" / args.platform / args.design / args.variant
    print(f"pnr report: reading {reports}")
    try:
        signoff = parse_signoff(reports / "5_signoff.rpt")
        timing = {}
        for corner in CORNERS:
            for check, group in CHECKS:
                base = reports / "signoff" / f"{corner}_{check}"
                worst = parse_endpoints(Path(f"{base}_worst.rpt"), group, False)
                failing = parse_endpoints(Path(f"{base}_failing.rpt"), group, True)
                if any(slack > 0 for slack in failing):
                    raise ReportError(f"{base.name}_failing.rpt lists a positive slack")
                timing[corner, check] = (min(worst), sum(failing), len(failing))
        reset = parse_endpoints(reports / "signoff" / "reset_setup.rpt", "max_delay/setup", True)
        if not reset:
            raise ReportError("no timed path from the reset: its cut was not taken back")
        drc_count, drc_kinds = parse_drc(reports / "5_route_drc.rpt")
        ports = parse_ports(results / "5_2_route.v")
        clocks, delays = parse_port_delays(results / "5_1_grt.sdc")
        if not clocks:
            raise ReportError("5_1_grt.sdc: no clock port")
        port_missing = check_port_delays(ports, clocks, delays)
    except ReportError as error:
        print(f"pnr report: FAILED, {error}", file=sys.stderr)
        return 1

    area = signoff["area"]
    cells = signoff["cells"]
    routing = signoff["routing"]
    print(f"  die area              {area['die_area']:12.1f} um2")
    print(f"  core area             {area['core_area']:12.1f} um2")
    print(f"  standard cell area    {area['cell_area']:12.1f} um2")
    print(f"  macro area            {area['macro_area']:12.1f} um2")
    print(f"  standard cells        {int(cells['cells']):12d}  (taps and fillers apart: {int(cells['physical'])})")
    print(f"  macros                {int(cells['macros']):12d}")
    if args.macros is not None:
        print(f"  macros expected       {args.macros:12d}")
    print("  corner check  worst slack ps   TNS ps  failing endpoints")
    for (corner, check), (worst, total, failing) in timing.items():
        print(f"  {corner:6s} {check:5s} {worst:12.1f}  {total:12.1f}  {failing:8d}")
    print(f"  reset setup slack     {min(reset):12.1f} ps")
    port_bits = len(ports["input"]) + len(ports["output"]) - len(clocks & set(ports["input"]))
    print(f"  port bits with minimum and maximum delays {port_bits - len(port_missing)} of {port_bits}")
    for name in port_missing[:10]:
        print(f"    lacking: {name}")
    print(f"  router DRC violations {drc_count:12d}")
    for kind, count in sorted(drc_kinds.items()):
        print(f"    {kind}: {count}")
    print(f"  signal nets           {int(routing['signal_nets']):12d}")
    print(f"  unrouted nets         {int(routing['unrouted_nets']):12d}")
    print(f"  design routed         {'yes' if routing['design_is_routed'] == 1 else 'no':>12s}")
    extracted = signoff["parasitics"]["extracted"] == 1
    print(f"  timed on              {'extraction' if extracted else 'global route estimate':>12s}")

    failures = []
    if args.macros is not None and int(cells["macros"]) != args.macros:
        failures.append(f"{int(cells['macros'])} macros, expected {args.macros}")
    for (corner, check), (worst, _total, _failing) in timing.items():
        if worst < 0:
            failures.append(f"{check} slack {worst:.1f} ps at {corner}")
    if signoff["parasitics"]["extracted"] != 1:
        failures.append("timing not on extracted parasitics")
    if ports["inout"]:
        failures.append(f"{len(ports['inout'])} bidirectional port bits, which the constraints do not cover")
    if port_missing:
        failures.append(f"{len(port_missing)} port bits without a minimum or maximum delay")
    if drc_count:
        failures.append(f"{drc_count} DRC violations")
    if routing["unrouted_nets"]:
        failures.append(f"{int(routing['unrouted_nets'])} unrouted nets")
    if routing["design_is_routed"] != 1:
        failures.append("routing not complete (opens or shorts)")
    if failures:
        print(f"pnr report: FAILED, {'; '.join(failures)}", file=sys.stderr)
        return 1
    print("pnr report: signed off")
    return 0


if __name__ == "__main__":
    sys.exit(main())
