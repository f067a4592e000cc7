#!/usr/bin/env python3
"""Simulated cycles per CPU second of finished top-level Verilator runs."""

import argparse
import re
import sys
from pathlib import Path

# Verilator's closing report, as in "- Verilator: cpu 127.873 s on 1 threads; ..."
CPU_RE = re.compile(r"^- Verilator: cpu ([0-9.]+) s on (\d+) threads", re.MULTILINE)


def last_cycle(trace):
    for line in reversed(trace.read_text(errors="replace").splitlines()):
        field = line.split(" ", 1)[0]
        if field.isdigit():
            return int(field)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="+", help="run logs; each trace sits beside its log")
    args = parser.parse_args()

    status = 0
    for log in map(Path, args.logs):
        trace = log.with_suffix(".trace")
        match = CPU_RE.search(log.read_text(errors="replace"))
        cycles = last_cycle(trace) if trace.exists() else None
        # A run without the closing report or a trace gives no figure
        if match is None or cycles is None:
            print(f"{log}: no closing report or no trace")
            status = 1
            continue
        cpu, threads = float(match.group(1)), int(match.group(2))
        print(f"{log}: {cycles} cycles, {cpu:.1f} s of CPU on {threads} threads, "
              f"{cycles / cpu:.0f} cycles per CPU second")
    return status


if __name__ == "__main__":
    sys.exit(main())
