#!/usr/bin/env python3
"""Summarize the synthesis reports of one build and check its setup slack."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
RESULT_KEYS = {
    "cells": re.compile(rf"^cells ({NUMBER})$"),
    "registers": re.compile(rf"^registers ({NUMBER})$"),
    "area": re.compile(rf"^area ({NUMBER})$"),
    "worst slack": re.compile(rf"^worst slack ({NUMBER})$"),
    "total negative slack": re.compile(rf"^total negative slack ({NUMBER})$"),
}
ENDPOINT_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
MODULE_LINE = re.compile(rf"^Module (\S+): period ({NUMBER}), of which the aim leaves ({NUMBER}) unused$")
PATH_LINE = re.compile(
    rf"^Path from (\S+) to (\S+): starts at ({NUMBER}), arrives at ({NUMBER}), "
    rf"is needed at ({NUMBER}), slack ({NUMBER})$"
)
SECTION_LINE = re.compile(r"^=== (\S+(?: \S+)*) ===$")
CELL_TOTAL_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}) cells$")
CELL_ROW_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER})\s+\S+$")
PORT_LINE = re.compile(r"^\s*\d+\s+- port(?: bit)?s$")
CHIP_AREA_LINE = re.compile(rf"^\s*Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})$")
SEQUENTIAL_LINE = re.compile(rf"^\s*of which used for sequential elements: ({NUMBER}) \(({NUMBER})%\)$")
SUBMODULE_COUNT_LINE = re.compile(r"^\s*\d+\s+- submodules$")
SUBMODULE_LINE = re.compile(r"^\s*(\d+)\s+-\s+(\S+)$")
SLACK_TOLERANCE = 0.15


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: report empty")
    return lines


def parse_results(path):
    values = {}
    for line in read_lines(path):
        for key, pattern in RESULT_KEYS.items():
            if line.startswith(key + " "):
                match = pattern.match(line)
                if not match:
                    raise ReportError(f"{path}: cannot parse '{line}'")
                values[key] = float(match.group(1))
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return values


def unit_of(name):
    # Top-level instance of a register pin, or "ports" for an output port
    if "/" not in name:
        return "ports"
    return re.sub(r"\[\d+\]", "", name.split("/", 1)[0])


def parse_endpoints(path):
    units = defaultdict(lambda: {"count": 0, "worst": None, "tns": 0.0})
    for line in read_lines(path):
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        slack = float(match.group(2))
        unit = units[unit_of(match.group(1))]
        unit["count"] += 1
        unit["worst"] = slack if unit["worst"] is None else min(unit["worst"], slack)
        unit["tns"] += min(slack, 0.0)
    return units


def parse_estimate(path):
    lines = read_lines(path)
    period = None
    unused = None
    slacks = []
    for line in lines:
        match = MODULE_LINE.match(line)
        if match:
            period = float(match.group(2))
            unused = float(match.group(3))
            continue
        if line.startswith("Path from "):
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            slacks.append(float(match.group(6)))
    if period is None:
        raise ReportError(f"{path}: no module line with the period")
    if not slacks:
        raise ReportError(f"{path}: no paths")
    # Path slacks count against the aimed period, so add back what the aim left unused
    return period, min(slacks) + unused


def module_of(name):
    # Variants by parameters (__hash) and by place ($N) count as one module
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", name)


def parse_cells(path, top):
    own = {}
    children = defaultdict(list)
    total = None
    section = None
    for line in read_lines(path) + ["=== end ==="]:
        match = SECTION_LINE.match(line)
        if match:
            if section is not None and section not in own:
                raise ReportError(f"{path}: no cell total for {section}")
            section = match.group(1)
            continue
        if section is None:
            raise ReportError(f"{path}: cannot parse '{line}' before the first module")
        if not line.strip() or PORT_LINE.match(line) or SEQUENTIAL_LINE.match(line):
            continue
        if SUBMODULE_COUNT_LINE.match(line):
            continue
        match = SUBMODULE_LINE.match(line)
        if match:
            children[section] += [match.group(2)] * int(match.group(1))
            continue
        if CELL_ROW_LINE.match(line) and not line.endswith(" cells"):
            continue
        match = CHIP_AREA_LINE.match(line)
        if match:
            if section not in own or abs(float(match.group(2)) - own[section][1]) > 0.01:
                raise ReportError(f"{path}: area of {section} does not match its cell total")
            continue
        match = CELL_TOTAL_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        own[section] = (int(match.group(1)), float(match.group(2)))
    total = own.pop("design hierarchy", None)
    if total is None:
        raise ReportError(f"{path}: no design hierarchy total")
    if top not in own:
        raise ReportError(f"{path}: no section for {top}")

    def inclusive(module, depth=0):
        if module not in own or depth > 32:
            raise ReportError(f"{path}: submodule {module} has no section")
        cells, area = own[module]
        for child in children[module]:
            child_cells, child_area = inclusive(child, depth + 1)
            cells += child_cells
            area += child_area
        return cells, area

    if inclusive(top)[0] != total[0]:
        raise ReportError(f"{path}: modules do not add up to the design total")

    # Units are the modules below the top, each with what it contains
    units = defaultdict(lambda: {"instances": 0, "cells": 0, "area": 0.0})
    units[f"{top} (glue)"] = {"instances": 1, "cells": own[top][0], "area": own[top][1]}
    for child in children[top]:
        cells, area = inclusive(child)
        unit = units[module_of(child)]
        unit["instances"] += 1
        unit["cells"] += cells
        unit["area"] += area
    return units, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report_dir", type=Path, help="folder of one build's synthesis reports")
    parser.add_argument("--name", default=None, help="build name for the printout")
    parser.add_argument("--top", default="dnd_top", help="top module of the build")
    args = parser.parse_args()
    name = args.name or args.report_dir.name

    try:
        results = parse_results(args.report_dir / "results.txt")
        endpoints = parse_endpoints(args.report_dir / "endpoints.txt")
        period, estimate_slack = parse_estimate(args.report_dir / "estimate.txt")
        modules, (total_cells, total_area) = parse_cells(args.report_dir / "cells.txt", args.top)
    except ReportError as error:
        print(f"synthesis report {name}: {error}", file=sys.stderr)
        return 1

    worst = min(unit["worst"] for unit in endpoints.values())
    tns = sum(unit["tns"] for unit in endpoints.values())
    problems = []
    if abs(worst - results["worst slack"]) > SLACK_TOLERANCE:
        problems.append(f"endpoint worst slack {worst} differs from the summary {results['worst slack']}")
    if abs(tns - results["total negative slack"]) > SLACK_TOLERANCE * max(1, len(endpoints)):
        problems.append(f"endpoint total negative slack {tns:.1f} differs from the summary")
    if int(results["cells"]) != total_cells or abs(results["area"] - total_area) > 0.01:
        problems.append("cell count or area differs between the summary and the cell report")
    if worst < 0:
        problems.append(f"worst setup slack {worst:.1f} ps is negative at {period:.0f} ps")
    if estimate_slack < 0:
        problems.append(f"worst setup slack by the layout estimate {estimate_slack:.1f} ps is negative")

    print(f"== {name}: clock period {period:.0f} ps")
    print(f"worst setup slack            {worst:10.1f} ps")
    print(f"total negative setup slack   {tns:10.1f} ps")
    print(f"worst slack, layout estimate {estimate_slack:10.1f} ps")
    print(f"cells                        {int(results['cells']):10d}")
    print(f"registers                    {int(results['registers']):10d}")
    print(f"area                         {results['area']:10.1f} um2")
    print()
    print(f"{'instance':32s} {'endpoints':>9s} {'worst ps':>9s} {'tns ps':>9s}")
    for unit in sorted(endpoints, key=lambda unit: endpoints[unit]["worst"]):
        figures = endpoints[unit]
        print(f"{unit:32s} {figures['count']:9d} {figures['worst']:9.1f} {figures['tns']:9.1f}")
    print()
    print(f"{'module':32s} {'copies':>9s} {'cells':>9s} {'area um2':>9s}")
    for module in sorted(modules, key=lambda module: -modules[module]["area"]):
        figures = modules[module]
        print(f"{module:32s} {figures['instances']:9d} {figures['cells']:9d} {figures['area']:9.1f}")

    for problem in problems:
        print(f"synthesis report {name}: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
