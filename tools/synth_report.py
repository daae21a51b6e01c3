#!/usr/bin/env python3
"""Summarize one or more synthesis folders and fail on a missing report or a missed clock."""

import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

PERIOD_PS = 2500.0
REPORTS = ("synth.log", "results.txt", "estimate.txt", "paths.txt", "cells.txt",
           "design_rules.txt", "self_check.txt", "memories.txt")

NUMBER = r"-?\d+(?:\.\d+)?"
RESULT_RE = re.compile(rf"^(cells|registers|area|worst slack|total negative slack) ({NUMBER}|none)$")
ESTIMATE_RE = re.compile(
    rf"FLOW-040\] (\d+) cells, (\d+) of them registers, area ({NUMBER}); the clock of ({NUMBER}) ps "
    rf"is (met with|missed by) ({NUMBER}) ps")
LATEST_RE = re.compile(r"FLOW-046\] the latest path runs from (\S+) to ([^\s;,]+)(, by a timing of the whole)?")
MODULE_RE = re.compile(r"^Module (\S+): period ")
PATH_RE = re.compile(
    rf"^Path from (\S+) to (\S+): starts at ({NUMBER}), arrives at ({NUMBER}), "
    rf"is needed at ({NUMBER}), slack ({NUMBER})$")
PATH_CELL_RE = re.compile(rf"^\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+(\d+)\s+(\S+) \((.*)\)$")
ENDPOINT_RE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+), ")
CHECK_CELL_RE = re.compile(rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+(\d+)\s+{NUMBER}\s+{NUMBER}\s+\S+ -> \S+ \((\S+)\) \S+$")
CHECK_PORT_RE = re.compile(rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+(\d+)\s+{NUMBER}\s+{NUMBER}\s+\S+ \((port|\S+)\) \S+$")
CHECK_OTHER_RE = re.compile(
    rf"^(\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net"
    rf"|\s+{NUMBER}\s+{NUMBER}\s+input delay and latency"
    rf"|\s+{NUMBER}\s+arrival at \S+ \(\S+\)"
    rf"|\s+{NUMBER}\s+required"
    rf"|\s+{NUMBER}\s+slack \((met|violated)\)|)$")
RULE_RE = re.compile(r"^(max_slew|max_capacitance|max_fanout): (\d+) nets are over the limit$")
REFERENCE_PIN_RE = re.compile(r"\[SDC-002\] \S+: set_(input|output)_delay: -reference_pin is read as the clock at that pin$")
SELF_CHECK_RE = re.compile(r"^self-check (proved|simulated|open)$")


class ReportError(Exception):
    pass


def clean(name):
    """Register pin names as in the RTL: drop the cell tag and the pin."""
    name = re.sub(r"/[A-Z0-9_]+$", "", name)
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


def parse_log(text, path):
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError(f"{path}: {errors[0]}")

    # A constraint that was dropped or a register left untimed is no pass.
    # The one exception is gatesyn's note that a port delay's -reference_pin
    # is read as the clock at that pin: the SDC counts the port budgets from
    # a flop's clock pin, which is what gatesyn times them against.
    constraints = [line for line in text.splitlines()
                   if re.search(r"\[SDC-\d+\]", line) and not REFERENCE_PIN_RE.search(line)]
    if constraints:
        raise ReportError(f"{path}: {constraints[0]}")
    found = [ESTIMATE_RE.search(line) for line in text.splitlines() if "FLOW-040]" in line]
    if len(found) != 1 or found[0] is None:
        raise ReportError(f"{path}: no single FLOW-040 result line that can be read")
    match = found[0]
    period = float(match.group(4))
    if period != PERIOD_PS:
        raise ReportError(f"{path}: timed at {period} ps, not {PERIOD_PS} ps")
    slack = float(match.group(6)) * (1 if match.group(5) == "met with" else -1)
    latest = [LATEST_RE.search(line) for line in text.splitlines() if "FLOW-046]" in line]
    if len(latest) != 1 or latest[0] is None:
        raise ReportError(f"{path}: no single FLOW-046 line with the latest path that can be read")
    return {"cells": int(match.group(1)), "registers": int(match.group(2)),
            "area": float(match.group(3)), "slack": slack,
            "latest": (clean(latest[0].group(1)), clean(latest[0].group(2))),
            "whole": latest[0].group(3) is not None}


def parse_results(text, path):
    values = {}
    for line in text.splitlines():
        if line.startswith("#") or line.startswith("slacks are") or \
                line.startswith("cpu") or line.startswith("peak memory"):
            continue
        match = RESULT_RE.match(line)
        if match is None:
            raise ReportError(f"{path}: unparsed line '{line}'")
        value = match.group(2)
        values[match.group(1)] = None if value == "none" else float(value)
    missing = {"cells", "registers", "area", "worst slack", "total negative slack"} - set(values)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    if values["worst slack"] is None:
        raise ReportError(f"{path}: no path was timed")
    return values


def through(cells):
    """Name the logic on a path by its commonest cell kinds and its largest fan-out."""
    kinds = Counter(re.sub(r"x\d+(p\d+)?_ASAP7_75t_\w+$", "", cell) for cell, _ in cells[1:])
    common = ", ".join(f"{count} {kind}" for kind, count in kinds.most_common(3))
    fanout = max(cells, key=lambda cell: cell[1])
    return f"{len(cells) - 1} cells ({common}), fan-out {fanout[1]} at most"


def parse_estimate(text, path):
    """The top and the paths of its own section, the worst first.

    The top's section comes first, and modules that are built apart follow
    with sections of their own.
    """
    paths = []
    lines = text.splitlines()
    index = 0
    top = module = None
    while index < len(lines):
        heading = MODULE_RE.match(lines[index])
        if heading:
            module = heading.group(1)
            top = top or module
        match = PATH_RE.match(lines[index])
        index += 1
        if match is None or module != top:
            continue
        if index >= len(lines) or not lines[index].split()[:1] == ["arrival"]:
            raise ReportError(f"{path}: path without its table at line {index}")
        index += 1
        cells = []
        while index < len(lines) and lines[index].strip():
            cell = PATH_CELL_RE.match(lines[index])
            if cell is None:
                raise ReportError(f"{path}: unparsed line {index + 1} in a path table")
            cells.append((cell.group(5), int(cell.group(4))))
            index += 1
        if not cells:
            raise ReportError(f"{path}: empty path table at line {index}")
        paths.append({"start": clean(match.group(1)), "end": clean(match.group(2)),
                      "arrival": float(match.group(4)), "slack": float(match.group(6)),
                      "through": through(cells)})
    if top is None or not paths:
        raise ReportError(f"{path}: no module or no path")
    paths.sort(key=lambda entry: entry["slack"])
    return top, paths


def parse_checks(text, path):
    """Paths of the netlist timed with an ideal clock, the worst endpoint first."""
    paths = []
    entry = None
    for line in text.splitlines():
        endpoint = ENDPOINT_RE.match(line)
        if endpoint:
            entry = {"end": clean(endpoint.group(1)), "slack": float(endpoint.group(2)),
                     "start": None, "cells": []}
            paths.append(entry)
            continue
        if entry is None:
            if line.strip():
                raise ReportError(f"{path}: unparsed line '{line}' ahead of the first endpoint")
            continue
        start = STARTPOINT_RE.match(line)
        if start:
            entry["start"] = clean(start.group(1))
            continue
        cell = CHECK_CELL_RE.match(line)
        if cell:
            entry["cells"].append((cell.group(2), int(cell.group(1))))
            continue
        port = CHECK_PORT_RE.match(line)
        if port:
            entry["cells"].append((port.group(2), int(port.group(1))))
            continue
        if not CHECK_OTHER_RE.match(line):
            raise ReportError(f"{path}: unparsed line '{line}'")
    if not paths:
        raise ReportError(f"{path}: no endpoint")
    for entry in paths:
        if entry["start"] is None or not entry["cells"]:
            raise ReportError(f"{path}: the path to {entry['end']} has no start or no cells")
        entry["through"] = through(entry.pop("cells"))
    paths.sort(key=lambda entry: entry["slack"])
    return paths


def parse_rules(text, path):
    counts = {}
    for line in text.splitlines():
        match = RULE_RE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"max_slew", "max_capacitance", "max_fanout"}:
        raise ReportError(f"{path}: not all three limits are reported")
    return counts


def parse_self_check(text, path):
    for line in text.splitlines():
        match = SELF_CHECK_RE.match(line)
        if match:
            return match.group(1)
    raise ReportError(f"{path}: no self-check verdict")


def summarize(folder):
    log = parse_log(read(folder, "synth.log"), folder / "synth.log")
    for name in REPORTS:
        read(folder, name)
    results = parse_results(read(folder, "results.txt"), folder / "results.txt")
    top, estimated = parse_estimate(read(folder, "estimate.txt"), folder / "estimate.txt")
    checked = parse_checks(read(folder, "paths.txt"), folder / "paths.txt")

    # Where modules are built apart and the whole sets the slack, its paths are
    # those of the ideal-clock report, which times them with longer wires
    if log["whole"]:
        source, paths = "ideal clock", checked[:3]
    else:
        source, paths = "layout estimate", estimated[:3]
        worst = paths[0]
        if abs(worst["slack"] - log["slack"]) > 1.0 or (worst["start"], worst["end"]) != log["latest"]:
            raise ReportError(f"{folder}: the worst estimated path ({worst['start']} to {worst['end']}, "
                              f"{worst['slack']} ps) is not that of FLOW-040 and FLOW-046 "
                              f"({log['latest'][0]} to {log['latest'][1]}, {log['slack']} ps)")

    return {
        "top": top,
        "cells": log["cells"],
        "registers": log["registers"],
        "area_um2": log["area"],
        "wns_ps": log["slack"],
        "ideal_wns_ps": results["worst slack"],
        "ideal_tns_ps": results["total negative slack"],
        "over_limits": parse_rules(read(folder, "design_rules.txt"), folder / "design_rules.txt"),
        "self_check": parse_self_check(read(folder, "self_check.txt"), folder / "self_check.txt"),
        "paths_from": source,
        "worst_paths": paths,
    }


def show(summary):
    print(f"{summary['top']}: {summary['cells']} cells ({summary['registers']} registers), "
          f"area {summary['area_um2']:.1f} um2")
    print(f"  worst setup slack at {PERIOD_PS:.0f} ps: {summary['wns_ps']:.0f} ps (layout estimate), "
          f"{summary['ideal_wns_ps']:.0f} ps (ideal clock, before repair)")
    print(f"  worst paths ({summary['paths_from']}):")
    for number, entry in enumerate(summary["worst_paths"], 1):
        print(f"    {number}. slack {entry['slack']:.0f} ps, {entry['start']} -> {entry['end']}, "
              f"through {entry['through']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="synthesis folders, one per top")
    parser.add_argument("--json", type=Path, help="write the summaries here")
    args = parser.parse_args()

    summaries = []
    failed = []
    for folder in args.folders:
        try:
            summary = summarize(folder)
        except ReportError as error:
            print(f"{folder.name}: FAILED, {error}", file=sys.stderr)
            failed.append(folder.name)
            continue
        summaries.append(summary)
        show(summary)
        if summary["wns_ps"] < 0:
            print(f"{folder.name}: FAILED, the clock is missed by {-summary['wns_ps']:.0f} ps",
                  file=sys.stderr)
            failed.append(folder.name)

    if args.json:
        args.json.write_text(json.dumps(summaries, indent=2) + "\n")
    if failed:
        print(f"synth: FAILED ({', '.join(failed)})", file=sys.stderr)
        return 1
    print("synth: clock met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
