#!/usr/bin/env python3
"""Runs the testbench suites listed on the command line and prints one line per run."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def expand(token, seed, templates):
    # @random_init=MODULE and @param=NAME=VALUE are simulator-neutral; tools.mk gives the form
    if token.startswith("@random_init="):
        module = token.split("=", 1)[1]
        return shlex.split(templates["random_init"].format(seed=seed, module=module))
    if token.startswith("@param="):
        name, value = token.split("=", 1)[1].split("=", 1)
        return shlex.split(templates["param"].format(name=name, value=value))
    return [token]


def collect(suites, templates, list_names=("tests.txt",)):
    runs = []
    for suite in suites:
        suite_dir = ROOT / suite
        # The first list that the suite has
        tests = next((suite_dir / name for name in list_names if (suite_dir / name).exists()),
                     None)
        filelist = suite_dir / "tb.f"
        if tests is None or not filelist.exists():
            raise SystemExit(f"suite {suite}: {' or '.join(list_names)} or tb.f missing")
        top = "tb_" + suite_dir.name
        for number, line in enumerate(tests.read_text().splitlines(), 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) < 2 or not fields[1].isdigit():
                raise SystemExit(f"{tests}:{number}: expected '<test> <seed> [options]'")
            name, seed = fields[0], fields[1]
            extra = []
            check = None
            params = []
            plusargs = []
            random_init = False
            others = []
            for token in fields[2:]:
                # @check_trace[=OPTION,...]: replay the run's trace through the reference model
                if token.startswith("@check_trace"):
                    options = token.partition("=")[2]
                    check = [option for option in options.split(",") if option]
                    continue
                if token.startswith("@param="):
                    params.append(token.split("=", 1)[1])
                elif token.startswith("@random_init="):
                    random_init = True
                elif token.startswith("+"):
                    plusargs.append(token)
                else:
                    others.append(token)
                extra += expand(token, seed, templates)
            tag = f"{suite_dir.name}/{name}"
            if any(r["tag"] == tag for r in runs):
                tag = f"{tag}.{number}"
            runs.append(
                {
                    "tag": tag,
                    "args": ["-f", str(filelist.relative_to(ROOT)), "--top", top,
                             "--seed", seed, f"+test={name}"] + extra,
                    "check": check,
                    "suite": suite_dir.relative_to(ROOT).as_posix(),
                    "top": top,
                    "name": name,
                    "seed": seed,
                    "params": tuple(sorted(params)),
                    "plusargs": plusargs,
                    "random_init": random_init,
                    "others": others,
                }
            )
    return runs


def build_key(run):
    return run["suite"], run["params"]


def build_name(key):
    suite, params = key
    name = Path(suite).name
    for param in params:
        name += "__" + param.replace("=", "_")
    return name


def source_bytes(filelist):
    """Size of the sources a file list names, to start the largest builds first."""
    total = 0
    for line in filelist.read_text().splitlines():
        fields = line.split("//", 1)[0].split()
        if len(fields) == 2 and fields[0] == "-f":
            total += source_bytes(ROOT / fields[1])
        elif len(fields) == 1 and not fields[0].startswith(("+", "-")):
            total += (ROOT / fields[0]).stat().st_size
    return total


def verilate(key, top, verilator, build, large_opt=None):
    """Builds one simulation binary per suite and parameter set."""
    suite, params = key
    name = build_name(key)
    obj = build / "obj" / name
    log = build / (name + ".build.log")
    obj.parent.mkdir(parents=True, exist_ok=True)
    command = verilator + ["-f", f"{suite}/tb.f", "--top-module", top,
                           "-Mdir", str(obj), "-o", "sim"]
    command += ["-G" + param for param in params]
    if large_opt:
        command += ["-MAKEFLAGS", f"-f {ROOT / 'dv/scripts/large_files.mk'}",
                    "-MAKEFLAGS", f"OPT_LARGE={large_opt}"]
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    log.write_text(" ".join(command) + "\n" + result.stdout)
    binary = obj / "sim"
    ok = result.returncode == 0 and binary.exists()
    return key, ok, time.time() - start, log, binary


def verilator_args(run, coverage):
    # Random init covers every variable of the model, not only the named module
    args = [f"+test={run['name']}", f"+verilator+seed+{run['seed']}"] + run["plusargs"]
    if run["random_init"]:
        args.append("+verilator+rand+reset+2")
    if coverage is not None:
        folder = coverage / ("__".join(p.replace("=", "_") for p in run["params"]) or "default")
        folder.mkdir(parents=True, exist_ok=True)
        args.append(f"+verilator+coverage+file+{folder / (run['tag'].replace('/', '__') + '.dat')}")
    return args


def run_one(run, sim, build, timeout):
    log = build / (run["tag"].replace("/", "__") + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    trace = log.with_suffix(".trace")
    trace_args = [f"+trace={trace}"] if run["check"] is not None else []
    try:
        result = subprocess.run(
            sim + trace_args + [f"+build_dir={build}"],
            cwd=ROOT,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            timeout=timeout,
            text=True,
            errors="replace",
        )
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    lines = output.splitlines()
    passed = (code == 0 and any(l.strip().startswith("TEST PASSED") for l in lines)
              and not any("TEST FAILED" in l for l in lines))
    if passed and run["check"] is not None:
        checker = subprocess.run(
            [sys.executable, str(ROOT / "dv/model/check_trace.py"), str(trace)] + run["check"],
            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
            errors="replace")
        output += "\nreference model on the trace:\n" + checker.stdout
        passed = checker.returncode == 0
    log.write_text(output)
    return run["tag"], passed, time.time() - start, log


def submit_runs(pool, runs, args, build):
    """Submits every run to the pool and yields its future."""
    if args.verilator is None:
        sim = shlex.split(args.sim)
        for run in runs:
            yield pool.submit(run_one, run, sim + run["args"], build, args.timeout)
        return

    # Verilator: one build per suite and parameter set, then every run from its binary
    verilator = shlex.split(args.verilator)
    coverage = None
    if args.coverage is not None:
        coverage = (ROOT / args.coverage).resolve()
        coverage.mkdir(parents=True, exist_ok=True)
    groups = {}
    for run in runs:
        if run["others"]:
            raise SystemExit(f"{run['tag']}: no Verilator form for {' '.join(run['others'])}")
        groups.setdefault(build_key(run), []).append(run)
    # Each build runs two compile jobs, so half the jobs build, rounded up
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, (args.jobs + 1) // 2))
    order = sorted(groups, key=lambda key: -source_bytes(ROOT / key[0] / "tb.f"))
    builds = [builders.submit(verilate, key, groups[key][0]["top"], verilator, build,
                              args.large_opt)
              for key in order]
    for done in concurrent.futures.as_completed(builds):
        key, ok, seconds, log, binary = done.result()
        print(f"{'BUILT' if ok else 'BROKEN':6} {build_name(key)} {seconds:7.1f} s  "
              f"{os.path.relpath(log, ROOT)}", flush=True)
        for run in groups[key]:
            if ok:
                yield pool.submit(run_one, run, [str(binary)] + verilator_args(run, coverage),
                                  build, args.timeout)
            else:
                yield pool.submit(lambda run=run, log=log: (run["tag"], False, 0.0, log))
    builders.shutdown()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suites", nargs="+")
    parser.add_argument("--sim", help="simulator command line")
    parser.add_argument("--verilator", help="Verilator build command line (Verilator mode)")
    parser.add_argument("--coverage", help="folder for the coverage data of each run")
    parser.add_argument("--large-opt",
                        help="compiler optimisation of the large generated files (Verilator)")
    parser.add_argument("--random-init", default="", help="template with {seed} {module}")
    parser.add_argument("--param", default="", help="template with {name} {value}")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--known", default="doc/known_issues.txt")
    parser.add_argument("--list", nargs="+", default=["tests.txt"], metavar="NAME",
                        help="test list of each suite, the first of these names it has")
    parser.add_argument("--skip", nargs="+", default=[], metavar="TEST",
                        help="leave out every run of these test names")
    args = parser.parse_args()
    if (args.sim is None) == (args.verilator is None):
        parser.error("give exactly one of --sim and --verilator")
    if args.sim is not None and not (args.random_init and args.param):
        parser.error("--sim needs --random-init and --param")

    templates = {"random_init": args.random_init, "param": args.param}
    runs = [run for run in collect(args.suites, templates, args.list)
            if run["name"] not in args.skip]
    if not runs:
        raise SystemExit("no test runs found")
    known = read_known(ROOT / args.known)
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    start = time.time()
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = list(submit_runs(pool, runs, args, build))
        for future in concurrent.futures.as_completed(futures):
            tag, ok, seconds, log = future.result()
            base = tag.split(".")[0]
            if ok:
                passed += 1
                state = "PASS"
                if base in known:
                    state = "PASS (listed as a known issue)"
            elif base in known:
                known_failed += 1
                state = f"KNOWN ({known[base]})"
            else:
                failed += 1
                state = "FAIL"
            print(f"{state:6} {tag} {seconds:7.1f} s  {os.path.relpath(log, ROOT)}", flush=True)

    print(f"known issues failing: {known_failed}")
    print(f"wall clock: {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
