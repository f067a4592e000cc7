#!/usr/bin/env python3
"""Summarizes the layout reports of each unit and fails on a miss or an unreadable report."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_LINE = re.compile(r"^(?P<endpoint>\S+)( \([^)]*\))?\s+(?P<required>-?[\d.]+)\s+"
                       r"(?P<actual>-?[\d.]+)\s+(?P<slack>-?[\d.]+) \((?P<state>MET|VIOLATED)\)$")
HEADER_LINES = (
    re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$"),
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)
AREA_LINE = re.compile(r"^Design area (?P<area>[\d.]+) um\^2 (?P<util>[\d.]+)% utilization\.$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def path_slacks(path):
    """Slack of every path in a report_checks -format end file; [] for 'No paths found.'"""
    slacks = []
    lines = [line.strip() for line in read(path) if line.strip()]
    if lines == ["No paths found."]:
        return slacks
    for line in lines:
        match = PATH_LINE.match(line)
        if match:
            slacks.append(float(match["slack"]))
        elif not any(header.match(line) for header in HEADER_LINES):
            raise ReportError(f"{path}: unparsed line: {line}")
    if not slacks:
        raise ReportError(f"{path}: no path and no 'No paths found.'")
    return slacks


def summary(path):
    figures = {}
    for line in read(path):
        line = line.strip()
        if not line:
            continue
        match = AREA_LINE.match(line)
        if match:
            figures["area_um2"] = float(match["area"])
            figures["utilization_pct"] = float(match["util"])
            continue
        name, _, value = line.partition(" ")
        if name not in ("cells", "unrouted_nets") or not value.isdigit():
            raise ReportError(f"{path}: unparsed line: {line}")
        figures[name] = int(value)
    for name in ("cells", "unrouted_nets", "area_um2", "utilization_pct"):
        if name not in figures:
            raise ReportError(f"{path}: no {name}")
    return figures


def drc_count(reports, logs):
    metrics = logs / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"missing report {metrics}")
    count = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    if not isinstance(count, int):
        raise ReportError(f"{metrics}: no detailedroute__route__drc_errors")
    listed = sum(1 for line in read(reports / "5_route_drc.rpt") if line.startswith("violation type"))
    if listed != count:
        raise ReportError(f"router counts {count} DRC violations, its report lists {listed}")
    return count


def proof(eq_dir, netlist):
    """Verdict of the equivalence proof; only an exit of 0 with EQUIVALENT passes."""
    path = eq_dir / "report.json"
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    if not netlist.is_file():
        raise ReportError(f"missing netlist {netlist}")
    if path.stat().st_mtime < netlist.stat().st_mtime:
        raise ReportError(f"{path} is older than the routed netlist")
    report = json.loads(path.read_text())
    if "verdict" not in report or "exit_code" not in report:
        raise ReportError(f"{path}: no verdict")
    return "proved" if report["verdict"] == "EQUIVALENT" and report["exit_code"] == 0 \
        else str(report["verdict"]).lower()


def unit_figures(unit_dir):
    """Figures of one unit and the errors met while reading them."""
    name = unit_dir.name
    reports = unit_dir / "reports" / "asap7" / name / "base"
    logs = unit_dir / "logs" / "asap7" / name / "base"
    results = unit_dir / "results" / "asap7" / name / "base"
    figures = {"unit": name}
    errors = []
    for corner in CORNERS:
        for check in CHECKS:
            try:
                worst = path_slacks(reports / f"6_{corner}_{check}_worst.rpt")
                violators = path_slacks(reports / f"6_{corner}_{check}_violators.rpt")
                if not worst:
                    raise ReportError(f"{reports}: no {check} path at {corner}")
                # One path per group (clk, asynchronous), so the worst is the least of them
                figures[f"{corner}_{check}_wns"] = min(worst)
                figures[f"{corner}_{check}_tns"] = sum(slack for slack in violators if slack < 0)
            except ReportError as error:
                errors.append(str(error))
    sections = (("drc", lambda: drc_count(reports, logs)),
                ("proof", lambda: proof(unit_dir / "eq", results / "6_final.v")),
                ("summary", lambda: summary(reports / "6_summary.rpt")))
    for key, reader in sections:
        try:
            value = reader()
        except ReportError as error:
            errors.append(str(error))
            continue
        if key == "summary":
            figures.update(value)
        else:
            figures[key] = value
    return figures, errors


def misses(figures):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            if figures.get(f"{corner}_{check}_wns", 0) < 0:
                found.append(f"{check} slack {figures[f'{corner}_{check}_wns']:.2f} ps at {corner}")
    if figures.get("drc"):
        found.append(f"{figures['drc']} DRC violations")
    if figures.get("proof", "proved") != "proved":
        found.append(f"equivalence {figures['proof']}")
    if figures.get("unrouted_nets"):
        found.append(f"{figures['unrouted_nets']} unrouted nets")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", type=Path, help="layout work folders, one per unit")
    parser.add_argument("--json", type=Path, help="also write the figures here")
    args = parser.parse_args()

    header = ("unit", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "unrouted",
              "cells", "area um2", "util %", "proof")
    print("{:<16}{:>20}{:>20}{:>20}{:>20}{:>6}{:>10}{:>8}{:>10}{:>8} {:>18}".format(*header))
    print("{:<16}{:>20}{:>20}{:>20}{:>20}".format("", *["WNS / TNS ps"] * 4))
    failed = 0
    table = []
    for unit_dir in args.units:
        figures, errors = unit_figures(unit_dir)
        table.append(figures)
        pairs = [f"{figures[f'{c}_{k}_wns']:.1f} / {figures[f'{c}_{k}_tns']:.1f}"
                 if f"{c}_{k}_wns" in figures else "-" for c in CORNERS for k in CHECKS]
        rest = [figures.get(key, "-") for key in ("drc", "unrouted_nets", "cells")]
        area = [f"{figures[key]:.1f}" if key in figures else "-"
                for key in ("area_um2", "utilization_pct")]
        print("{:<16}{:>20}{:>20}{:>20}{:>20}{:>6}{:>10}{:>8}{:>10}{:>8} {:>18}".format(
            figures["unit"], *pairs, *rest, *area, figures.get("proof", "-")))
        for problem in errors + misses(figures):
            print(f"{figures['unit']}: FAIL: {problem}")
            failed += 1
    if args.json:
        args.json.write_text(json.dumps(table, indent=2) + "\n")
    print(f"layout: {len(args.units)} units, {failed} failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
