#!/usr/bin/env python3
"""Print the layout figures of one or more units and fail unless each one passes."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?"
SLACK_RE = re.compile(rf"^(setup|hold) (\w+) ({NUMBER}) (\S+) (\S+)$")
COUNT_RE = re.compile(r"^(unrouted|cells|macros) (\d+)$")
AREA_RE = re.compile(rf"^area ({NUMBER})$")
EQUIVALENCE_RE = re.compile(r"^equivalence exit (\d+)$")
PORT_DECL_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
CLOCK_RE = re.compile(r"^create_clock .*\[get_ports \{(\S+)\}\]")
PORT_DELAY_RE = re.compile(r"^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^}]*)\}\]$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def parse_signoff(path):
    """Slack by corner, unrouted nets, cells, area and macros from the hook's report."""
    figures = {"slack": {}, "ends": {}}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        slack = SLACK_RE.match(line)
        count = COUNT_RE.match(line)
        area = AREA_RE.match(line)
        if slack:
            key = (slack.group(1), slack.group(2))
            figures["slack"][key] = float(slack.group(3))
            figures["ends"][key] = (slack.group(4), slack.group(5))
        elif count:
            figures[count.group(1)] = int(count.group(2))
        elif area:
            figures["area"] = float(area.group(1))
        else:
            raise ReportError(f"{path}: cannot read the line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
    for name in ("unrouted", "cells", "macros", "area"):
        if name not in figures:
            raise ReportError(f"{path}: no {name} line")
    return figures


def count_drc(path):
    """Violations left by the detailed router; the report is empty when there are none."""
    count = 0
    for line in read(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"^\s+(srcs:|bbox =|comment:)", line):
            raise ReportError(f"{path}: cannot read the line '{line}'")
    return count


def parse_equivalence(path):
    lines = [line for line in read(path).splitlines() if line.strip()]
    match = EQUIVALENCE_RE.match(lines[0]) if len(lines) == 1 else None
    if match is None:
        raise ReportError(f"{path}: cannot read '{' '.join(lines)}'")
    return int(match.group(1))


def ports_without_delays(netlist, sdc):
    """Data ports of the routed netlist that lack a minimum or a maximum delay in the final SDC."""
    ports = {"input": set(), "output": set()}
    for line in read(netlist).splitlines():
        declaration = PORT_DECL_RE.match(line)
        if declaration:
            kind, high, low, name = declaration.groups()
            if high is None:
                ports[kind].add(name)
            else:
                step = 1 if int(high) >= int(low) else -1
                ports[kind].update(f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{netlist}: no input or no output ports found")
    delays = {(kind, bound): set() for kind in ports for bound in ("min", "max")}
    clocks = set()
    for line in read(sdc).splitlines():
        clock = CLOCK_RE.match(line)
        if clock:
            clocks.add(clock.group(1))
        delay = PORT_DELAY_RE.match(line)
        if delay:
            delays[(delay.group(1), delay.group(2))].update(delay.group(3).split())
    missing = []
    for kind, names in ports.items():
        for name in sorted(names - clocks):
            if name not in delays[(kind, "min")] or name not in delays[(kind, "max")]:
                missing.append(name)
    return missing


def unit_figures(folder):
    unit = folder.name
    reports = folder / "reports" / "asap7" / unit / "base"
    figures = parse_signoff(reports / "6_signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["equivalence"] = parse_equivalence(folder / "equivalence.rpt")
    results = folder / "results" / "asap7" / unit / "base"
    figures["undelayed"] = ports_without_delays(results / "6_final.v", results / "6_final.sdc")
    misses = []
    for (check, corner), slack in sorted(figures["slack"].items()):
        if slack < 0:
            start, end = figures["ends"][(check, corner)]
            misses.append(f"{check} at {corner} by {-slack:.1f} ps, {start} -> {end}")
    if figures["drc"]:
        misses.append(f"{figures['drc']} DRC violations")
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if figures["undelayed"]:
        misses.append(f"{len(figures['undelayed'])} ports without a minimum and a maximum delay, "
                      f"first {figures['undelayed'][0]}")
    if figures["equivalence"] != 0:
        misses.append(f"not proved equal to the RTL (exit {figures['equivalence']})")
    figures["misses"] = misses
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="one layout folder per unit")
    args = parser.parse_args()

    header = ["unit", "cells", "area um2", "macros"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "equal", "state"]
    rows = [header]
    failed = False
    for folder in args.folders:
        try:
            figures = unit_figures(folder)
        except ReportError as error:
            # A layout that the router left with faults stops before sign-off,
            # so its DRC count is all that can be shown
            row = [folder.name] + ["-"] * (len(header) - 2) + ["fails"]
            try:
                row[header.index("DRC")] = str(count_drc(folder / "reports" / "asap7" / folder.name / "base"
                                                         / "5_route_drc.rpt"))
            except ReportError:
                pass
            rows.append(row)
            print(f"{folder.name}: {error}")
            failed = True
            continue
        row = [folder.name, f"{figures['cells']:,}", f"{figures['area']:,.0f}", str(figures["macros"])]
        row += [f"{figures['slack'][(check, corner)]:.1f}" for corner in CORNERS for check in CHECKS]
        row += [str(figures["drc"]), str(figures["unrouted"]),
                "yes" if figures["equivalence"] == 0 else "no",
                "fails" if figures["misses"] else "passes"]
        rows.append(row)
        for miss in figures["misses"]:
            print(f"{folder.name}: {miss}")
        failed = failed or bool(figures["misses"])

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
