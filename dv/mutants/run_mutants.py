#!/usr/bin/env python3
"""Applies each listed mutant to a copy of the sources and runs the test named in its row."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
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


def locate(lines, row):
    """Index of the row's old text: its own line if that still matches, else the one match."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1, ""
    hits = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) == 1:
        return hits[0], f"moved from line {number} to {hits[0] + 1}"
    if not hits:
        return None, f"LINE GONE: no line of {row['file']} reads '{row['old']}'"
    places = ", ".join(str(hit + 1) for hit in hits)
    return None, f"LINE GONE: '{row['old']}' is ambiguous in {row['file']} (lines {places})"


def apply_mutant(row, copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))

    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index, note = locate(lines, row)
    if index is None:
        return note
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    if note:
        print(f"{row['id']} {note}", flush=True)
    return ""


def rtl_files(base, row):
    # the egress block has a file list of its own
    listing = "rtl/egress/dnd_egress.f" if row["unit"].startswith("egress_") else "rtl/dnd.f"
    files = []
    for line in (base / listing).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            files.append(base / line)
    return files


def proof_jobs(row, copy):
    """The row's proof of the original against the mutant, and, where its [script] rewrites
    both designs, the check of that rewrite against each design on its own."""
    jobs = [(row["id"], None, ROOT, copy)]
    check = HERE / "eqy" / f"{row['id']}.rewrite.eqy"
    if check.exists():
        jobs += [(f"{row['id']}.original", check, ROOT, ROOT),
                 (f"{row['id']}.mutant", check, copy, copy)]
    return jobs


def write_proof(row, name, check, gold, gate, args):
    """Writes one equivalence job of a row: the shell around the unit on each side, then its proof."""
    proof = HERE / "eqy" / f"{row['id']}.eqy"
    module = Path(row["file"]).stem
    # A shell around the mutated module itself, else one around the row's unit, for a
    # fault that is equivalent only at the ports of the unit that holds it
    shell = HERE / "eqy" / f"eq_{module.removeprefix('dnd_')}.sv"
    if not shell.exists():
        shell = HERE / "eqy" / f"eq_{row['unit']}.sv"
    for needed in (proof, shell):
        if not needed.exists():
            return None, f"missing {needed.relative_to(ROOT)}"

    work = (ROOT / args.build / "eqy").resolve()
    work.mkdir(parents=True, exist_ok=True)
    job = work / f"{name}.eqy"
    text = []
    for side, base in (("gold", gold), ("gate", gate)):
        sources = " ".join(os.path.relpath(path, work) for path in rtl_files(base, row) + [shell])
        text += [f"[{side}]",
                 "plugin -i slang",
                 f"read_slang {sources} --top {shell.stem}",
                 f"prep -top {shell.stem}",
                 "memory_map",
                 "flatten",
                 # interface fields the unit does not read are left undriven by the shell
                 "setundef -undriven -zero",
                 # Zero power-up state in both designs. Every register a proof follows is reset.
                 "setundef -zero -init",
                 "opt_clean",
                 ""]
    if check is None:
        text.append(proof.read_text())
    else:
        # the check takes the rewrite from the proof, so the two cannot drift apart
        script = re.search(r"^\[script\]\n.*?(?=^\[|\Z)", proof.read_text(), re.M | re.S)
        if script is None:
            return None, f"no [script] section in {proof.relative_to(ROOT)}"
        text += [check.read_text(), script.group(0)]
    job.write_text("\n".join(text))
    return job, ""


def stop_session(leader):
    # The solvers run in process groups of their own, so every process of the session goes
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                if os.getsid(int(entry.name)) == leader:
                    os.kill(int(entry.name), signal.SIGKILL)
            except (ProcessLookupError, PermissionError):
                pass


def prove(row, copy, args):
    if shutil.which("eqy") is None:
        return "PROOF ERROR", "eqy is not on PATH"
    for name, check, gold, gate in proof_jobs(row, copy):
        job, error = write_proof(row, name, check, gold, gate, args)
        if job is None:
            return "PROOF ERROR", error
        shutil.rmtree(job.parent / name, ignore_errors=True)
        command = ["eqy", "-f", job.name, "-d", name, "-j", "1"]
        process = subprocess.Popen(command, cwd=job.parent, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=args.proof_timeout)
        except subprocess.TimeoutExpired:
            stop_session(process.pid)
            output, _ = process.communicate()
            return f"NOT PROVED ({name} time-out)", output
        if process.returncode != 0 or not re.search(r"DONE \(PASS, rc=0\)", output):
            return f"NOT PROVED ({name})", output
    return "PROVED", ""


def simulate(row, copy, args):
    # A row's test is a suite, or SUITE:LIST for a shorter list of that suite
    suite, _, test_list = row["test"].partition(":")
    command = [sys.executable, str(copy / "dv/scripts/run_tests.py"), suite,
               f"--sim={args.sim}", f"--random-init={args.random_init}", f"--param={args.param}",
               "--build", "build/test", "--jobs", "1", "--known", "dv/mutants/none.txt",
               "--timeout", "600"]
    if test_list:
        command += ["--list", test_list]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    logs = "".join(path.read_text(errors="replace")
                   for path in (copy / "build/test").glob("*.log"))
    if re.search(args.build_error, logs, re.M):
        return "NO BUILD", result.stdout
    # a wall-clock limit is no kill; only the testbench's own cycle watchdog counts
    if "wall-clock limit of" in logs:
        return "TIMEOUT", result.stdout
    summary = re.search(r"^(\d+) passed, (\d+) failed$", result.stdout, re.M)
    if summary is None:
        return "ERROR", result.stdout + result.stderr
    if int(summary.group(2)) > 0:
        return "KILLED", result.stdout
    if result.returncode == 0:
        return "SURVIVED", result.stdout
    return "ERROR", result.stdout + result.stderr


def run_mutant(row, args, waived, proved):
    copy = (ROOT / args.build / row["id"]).resolve()
    error = apply_mutant(row, copy)
    if error:
        return row["id"], "LINE GONE", error
    verdict, output = simulate(row, copy, args)

    # A waiver holds while the row survives; its reason stands in place of a proof, so no
    # proof of it is run or counted
    if row["id"] in waived:
        if verdict == "SURVIVED":
            return row["id"], f"SURVIVED, waived: {waived[row['id']]}", ""
        return row["id"], f"{verdict}, but listed in waived.txt (remove it)", output

    # A row of proved.txt holds only while its proof passes
    if row["id"] in proved:
        proof, log = prove(row, copy, args)
        if verdict == "SURVIVED" and proof == "PROVED":
            return row["id"], "SURVIVED, proved equivalent", ""
        if verdict == "SURVIVED":
            return row["id"], f"SURVIVED, proof {proof}", log
        return row["id"], f"{verdict}, but listed in proved.txt (remove it)", output
    return row["id"], verdict, output


def prove_only(args):
    rows = {row["id"]: row for row in load_rows()}
    bad = 0
    for mutant in args.prove:
        if mutant not in rows:
            print(f"{mutant} is not a row of mutants.tsv")
            bad += 1
            continue
        copy = (ROOT / args.build / mutant).resolve()
        error = apply_mutant(rows[mutant], copy)
        verdict, log = ("LINE GONE", error) if error else prove(rows[mutant], copy, args)
        print(f"{mutant} {verdict}", flush=True)
        if verdict != "PROVED":
            print(log[-2000:])
            bad += 1
    print(f"{len(args.prove) - bad} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random-init", required=True)
    parser.add_argument("--param", required=True)
    parser.add_argument("--build-error", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--all", action="store_true", help="also units not yet in CI")
    parser.add_argument("--only", nargs="+", metavar="ID", help="run these rows alone")
    parser.add_argument("--prove", nargs="+", metavar="ID",
                        help="run only the equivalence proofs of these rows")
    parser.add_argument("--proof-timeout", type=int, default=3600, metavar="SECONDS")
    args = parser.parse_args()

    if args.prove:
        return prove_only(args)

    units = load_list("ci_units.txt")
    waived = load_list("waived.txt")
    proved = load_list("proved.txt")
    known = {key.split("/", 1)[1]: reason
             for key, reason in load_list(ROOT / "doc/known_issues.txt").items()
             if key.startswith("mutant/")}
    rows = [row for row in load_rows() if args.all or row["unit"] in units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("no mutant to run: check dv/mutants/ci_units.txt and --only")
        return 1
    if len(waived) > 2:
        print(f"waived.txt lists {len(waived)} mutants, at most two may be waived")
        return 1
    for mutant in waived:
        if mutant in known or mutant in proved:
            print(f"{mutant} of waived.txt must be neither proved nor listed as a known issue")
            return 1
    for mutant in proved:
        if mutant in known:
            print(f"{mutant} of proved.txt must not be listed as a known issue")
            return 1

    counts = {"killed": 0, "proved": 0, "waived": 0, "known": 0}
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, verdict, output in pool.map(lambda r: run_mutant(r, args, waived, proved), rows):
            if verdict == "KILLED":
                counts["killed"] += 1
            elif verdict == "SURVIVED, proved equivalent":
                counts["proved"] += 1
            elif verdict.startswith("SURVIVED, waived:"):
                counts["waived"] += 1
            elif verdict == "SURVIVED" and mutant in known:
                verdict = f"{verdict}, listed as a known issue: {known[mutant]}"
                counts["known"] += 1
            else:
                bad += 1
            print(f"{mutant} {verdict}", flush=True)
            if output and verdict != "KILLED" and not verdict.startswith("SURVIVED"):
                print(output[-2000:])
            elif verdict.startswith("SURVIVED, proof"):
                print(output[-2000:])
    print(f"mutants: {len(rows)} run, {counts['killed']} killed, {counts['proved']} proved "
          f"equivalent, {counts['waived']} waived, {counts['known']} listed as known issues, "
          f"{bad} failed")
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
