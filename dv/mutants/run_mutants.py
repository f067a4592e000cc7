#!/usr/bin/env python3
"""Applies each listed mutant to a copy of the sources and runs the test named in its row."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent


def load_rows():
    lines = (HERE / "mutants.tsv").read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_list(name):
    path = HERE / name if isinstance(name, str) else name
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def run_mutant(row, args):
    copy = (ROOT / args.build / row["id"]).resolve()
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row["id"], "LINE GONE", ""
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    command = [sys.executable, str(copy / "dv/scripts/run_tests.py"), row["test"],
               f"--sim={args.sim}", f"--random-init={args.random_init}", f"--param={args.param}",
               "--build", "build/test", "--jobs", "1", "--known", "dv/mutants/none.txt",
               "--timeout", "600"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    logs = "".join(path.read_text(errors="replace")
                   for path in (copy / "build/test").glob("*.log"))
    if re.search(args.build_error, logs, re.M):
        return row["id"], "NO BUILD", result.stdout
    # a wall-clock limit is no kill; only the testbench's own cycle watchdog counts
    if "wall-clock limit of" in logs:
        return row["id"], "TIMEOUT", result.stdout
    summary = re.search(r"^(\d+) passed, (\d+) failed$", result.stdout, re.M)
    if summary is None:
        return row["id"], "ERROR", result.stdout + result.stderr
    if int(summary.group(2)) > 0:
        return row["id"], "KILLED", result.stdout
    if result.returncode == 0:
        return row["id"], "SURVIVED", result.stdout
    return row["id"], "ERROR", result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random-init", required=True)
    parser.add_argument("--param", required=True)
    parser.add_argument("--build-error", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--all", action="store_true", help="also units not yet in CI")
    args = parser.parse_args()

    units = load_list("ci_units.txt")
    waived = load_list("waived.txt")
    known = {key.split("/", 1)[1]: reason
             for key, reason in load_list(ROOT / "doc/known_issues.txt").items()
             if key.startswith("mutant/")}
    rows = [row for row in load_rows() if args.all or row["unit"] in units]
    if not rows:
        print("no mutant belongs to a unit in dv/mutants/ci_units.txt")
        return 1

    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, verdict, output in pool.map(lambda r: run_mutant(r, args), rows):
            if verdict == "SURVIVED" and mutant in waived:
                verdict = f"SURVIVED, waived: {waived[mutant]}"
            elif verdict == "SURVIVED" and mutant in known:
                verdict = f"SURVIVED, listed as a known issue: {known[mutant]}"
            elif verdict != "KILLED":
                bad += 1
            print(f"{mutant} {verdict}", flush=True)
            if verdict in ("ERROR", "NO BUILD", "LINE GONE", "TIMEOUT"):
                print(output[-2000:])
    print(f"mutants: {len(rows)} run, {len(rows) - bad} killed, waived or listed as known")
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
