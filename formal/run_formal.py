#!/usr/bin/env python3
"""Run every task of every formal job (formal/<job>/<job>.sby) with sby and summarize each job."""

import argparse
import concurrent.futures
import configparser
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_sby(path):
    """Return {section: [lines]} of an sby file."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        header = re.fullmatch(r"\s*\[(\w+)\]\s*", line)
        if header:
            name = header.group(1)
            sections[name] = []
        elif name and line.strip() and not line.strip().startswith("#"):
            sections[name].append(line.strip())
    return sections


def task_value(lines, task, key, tasks):
    """Value of an option or engine line for one task, honoring 'task:' and '~task:' prefixes."""
    for line in lines:
        prefix, _, rest = line.partition(":")
        name = prefix.strip().lstrip("~")
        if rest and name in tasks:
            if (prefix.strip() == name) != (name == task):
                continue
            line = rest.strip()
        if key is None or line.split()[0] == key:
            return line if key is None else " ".join(line.split()[1:])
    return None


def run_task(sby, task, build, timeout):
    job = sby.parent.name
    workdir = build / f"{job}_{task}"
    sections = read_sby(sby)
    tasks = sections.get("tasks", [])
    result = {
        "job": job,
        "task": task,
        "mode": task_value(sections.get("options", []), task, "mode", tasks),
        "depth": task_value(sections.get("options", []), task, "depth", tasks),
        "engine": task_value(sections.get("engines", []), task, None, tasks),
    }
    start = time.monotonic()
    try:
        proc = subprocess.run(
            ["sby", "-f", "-d", str(workdir), sby.name, task],
            cwd=sby.parent,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
        )
        output = proc.stdout
        returncode = proc.returncode
    except subprocess.TimeoutExpired as timed_out:
        output = timed_out.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        returncode = None
    result["seconds"] = time.monotonic() - start
    result["returncode"] = returncode
    (build / f"{job}_{task}.log").write_text(output)

    done = re.search(r"DONE \((\w+), rc=(\d+)\)", output)
    result["status"] = done.group(1) if done else ("TIMEOUT" if returncode is None else "ERROR")
    result["induction"] = "successful proof by k-induction" in output
    result["pdr"] = bool(re.search(r"returned pass\b", output)) and "abc pdr" in (result["engine"] or "")
    result["reached"] = len(set(re.findall(r"Reached cover statement in step \d+ at (.+)", output)))
    result["unreached"] = len(set(re.findall(r"Unreached cover statement at (.+)", output)))
    return result


def verdict(results):
    """Return (ok, problems) for the tasks of one job."""
    problems = []
    proofs = [r for r in results if r["mode"] in ("prove", "bmc")]
    covers = [r for r in results if r["mode"] == "cover"]
    if not proofs:
        problems.append("no proof task")
    if not covers:
        problems.append("no cover task")
    for r in results:
        if r["mode"] not in ("prove", "bmc", "cover"):
            problems.append(f"{r['task']}: mode {r['mode']} not run by this script")
    for r in proofs:
        if r["status"] != "PASS":
            problems.append(f"{r['task']} {r['status']}")
        elif r["mode"] == "prove" and not (r["induction"] or r["pdr"]):
            problems.append(f"{r['task']} without an unbounded result")
    for r in covers:
        if r["status"] != "PASS" or r["unreached"] or not r["reached"]:
            problems.append(f"{r['task']} {r['status']}, {r['unreached']} unreached")
    return not problems, problems


def describe(results):
    """Engine and kind of proof, per proof task."""
    engines = sorted({r["engine"] or "-" for r in results if r["mode"] != "cover"})
    kinds = []
    for r in results:
        if r["mode"] == "bmc":
            kinds.append(f"{r['task']}: bounded, depth {r['depth']}")
        elif r["mode"] == "prove" and r["pdr"]:
            kinds.append(f"{r['task']}: pdr")
        elif r["mode"] == "prove":
            kinds.append(f"{r['task']}: k-induction, depth {r['depth']}")
    return ", ".join(engines) or "-", "; ".join(kinds) or "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    parser.add_argument("only", nargs="*", help="job names to run (default: all)")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    files = sorted(ROOT.glob("formal/*/*.sby"))
    files = [f for f in files if f.stem == f.parent.name]
    if args.only:
        files = [f for f in files if f.parent.name in args.only]
        missing = set(args.only) - {f.parent.name for f in files}
        if missing:
            print(f"formal: no job named {', '.join(sorted(missing))}")
            return 1
    if not files:
        print("formal: no jobs found")
        return 1

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run_task, sby, task, build, args.timeout): (sby.parent.name, task)
            for sby in files
            for task in read_sby(sby).get("tasks", [])
        }
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    passed = failed = 0
    for sby in files:
        job = sby.parent.name
        job_results = [r for (name, _), r in sorted(results.items()) if name == job]
        ok, problems = verdict(job_results)
        engine, kind = describe(job_results)
        reached = sum(r["reached"] for r in job_results if r["mode"] == "cover")
        seconds = sum(r["seconds"] for r in job_results)
        line = f"{job:<10} {'PASS' if ok else 'FAIL'}  {engine}  {kind}  covers reached {reached}"
        line += f"  {seconds:.0f} s"
        if problems:
            line += "  (" + "; ".join(problems) + ")"
        print(line)
        passed += ok
        failed += not ok

    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
