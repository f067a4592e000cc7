#!/usr/bin/env python3
"""Merges the Verilator coverage data of make coverage and checks it against its limits."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0

# Verilator tags every point with its type t: "line" for a block of statements (S lists its
# source lines), "branch" for one arm of an if or a ?: (o names the arm), "user" for a cover
# property (o is its label). Continuous assignments carry no line points, only branch
# points for their ?: operators.
KINDS = ("line", "branch")


def read_points(path):
    """Yields (fields, count) for every point of one coverage.dat file."""
    text = path.read_text(errors="replace")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise SystemExit(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        yield fields, int(match.group(2))


def span(key):
    # S lists the source lines of a point, as in 21-22,30
    lines = []
    for part in (key[5] or str(key[2])).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_filelist(path):
    """RTL sources of a file list, following -f lines."""
    sources = set()
    for line in path.read_text().splitlines():
        fields = line.split("//", 1)[0].split()
        if len(fields) == 2 and fields[0] == "-f":
            sources |= read_filelist(ROOT / fields[1])
        elif len(fields) == 1 and fields[0].startswith("rtl/"):
            sources.add(fields[0])
    return sources


def merge(files, sources=None):
    """Sums the counts of every point over the runs, across instances of a module."""
    code = defaultdict(int)
    user = defaultdict(int)
    for path in files:
        for fields, count in read_points(path):
            kind = fields.get("t")
            source = fields.get("f", "")
            if kind in KINDS:
                if not source.startswith("rtl/") or (sources and source not in sources):
                    continue
                key = (kind, source, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""),
                       fields.get("S", ""))
                code[key] += count
            elif kind == "user":
                module = fields.get("page", "").split("/", 1)[-1].split("__")[0]
                user[(module, fields.get("o", ""))] += count
    return code, user


def read_waivers(path):
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(line|branch)\s+(\S.*)", line)
        if not match:
            raise SystemExit(f"{path}:{number}: expected 'FILE:LINE[-LINE] line|branch REASON'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        waivers.append({"file": match.group(1), "first": first, "last": last,
                        "kind": match.group(4), "where": f"{path.name}:{number}", "used": 0})
    return waivers


def waived(key, waivers):
    kind, source, line = key[0], key[1], key[2]
    for waiver in waivers:
        if waiver["kind"] == kind and waiver["file"] == source and \
                waiver["first"] <= line <= waiver["last"]:
            waiver["used"] += 1
            return True
    return False


def unit_of(source):
    return Path(source).stem.removeprefix("dnd_")


def ranges(numbers):
    numbers = sorted(set(numbers))
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_cover_points(plan):
    """Cover point names from the Cover points table of the test plan (first column)."""
    text = plan.read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        raise SystemExit(f"{plan}: no Cover points section")
    section = text[start + 1:]
    following = re.search(r"\n[^\n]+\n[-=~^]{3,}\n", section[section.index("\n") + 1:])
    if following:
        section = section[:section.index("\n") + 1 + following.start()]
    names = re.findall(r"^   \* - ``(\w+)\.(\w+)``$", section, re.M)
    rows = re.findall(r"^   \* - ", section, re.M)
    if not names or len(rows) != len(names) + 1:
        raise SystemExit(f"{plan}: Cover points table has rows that are not MODULE.LABEL")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="folder with one subfolder of .dat files per build")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--plan", default="dv/test_plan.rst")
    parser.add_argument("--files", help="file list of the RTL that counts (default: all of rtl/)")
    parser.add_argument("--report", help="file for the report besides standard output")
    args = parser.parse_args()

    data = ROOT / args.data
    builds = {folder.name: sorted(folder.glob("*.dat")) for folder in sorted(data.iterdir())
              if folder.is_dir()} if data.is_dir() else {}
    if not builds.get("default"):
        raise SystemExit(f"{args.data}: no coverage data of the default build")
    out = []
    failed = []

    # Code coverage of the RTL: points of the default build, hits from every run
    sources = read_filelist(ROOT / args.files) if args.files else None
    default_code, _ = merge(builds["default"], sources)
    all_code, user = merge([path for files in builds.values() for path in files], sources)
    waivers = read_waivers(ROOT / args.waivers)
    units = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    holes = defaultdict(lambda: {kind: [] for kind in KINDS})
    waived_points = 0
    for key in default_code:
        kind, source = key[0], key[1]
        if waived(key, waivers):
            waived_points += 1
            continue
        tally = units[unit_of(source)][kind]
        tally[1] += 1
        if all_code[key] > 0:
            tally[0] += 1
        else:
            holes[source][kind].extend(span(key) if kind == "line" else [(key[2], key[4])])

    out.append(f"runs: " + ", ".join(f"{name} {len(files)}" for name, files in builds.items()))
    out.append(f"{'unit':24} {'lines':>16} {'branches':>16}")
    totals = {kind: [0, 0] for kind in KINDS}
    for unit in sorted(units):
        cells = []
        for kind in KINDS:
            hit, total = units[unit][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
        out.append(f"{unit:24} " + " ".join(cells))
    cells = [f"{totals[k][0]:5}/{totals[k][1]:<5} {percent(*totals[k]):5.1f}%" for k in KINDS]
    out.append(f"{'total':24} " + " ".join(cells))
    out.append(f"waived points: {waived_points}")
    for kind in KINDS:
        if percent(*totals[kind]) < LIMIT:
            failed.append(f"{kind} coverage {percent(*totals[kind]):.1f}% is below {LIMIT:.0f}%")
    for waiver in waivers:
        if not waiver["used"]:
            failed.append(f"waiver {waiver['where']} matches no point")

    # Points that only the other builds elaborate
    extra = [key for key in all_code if key not in default_code]
    if extra:
        hit = sum(1 for key in extra if all_code[key] > 0)
        out.append(f"points of the other builds only: {hit}/{len(extra)}")

    out.append("")
    out.append("uncovered (source lines of line points; branch points as line and arm)")
    for source in sorted(holes):
        if holes[source]["line"]:
            out.append(f"  {source}: line {ranges(holes[source]['line'])}")
        if holes[source]["branch"]:
            arms = ",".join(f"{line}({arm})" for line, arm in sorted(set(holes[source]["branch"])))
            out.append(f"  {source}: branch {arms}")

    # Cover points of the test plan
    out.append("")
    out.append("cover points")
    for module, name in read_cover_points(ROOT / args.plan):
        if (module, name) not in user:
            state = "MISSING"
            failed.append(f"cover point {module}.{name} is not in the coverage data")
        elif user[(module, name)] == 0:
            state = "MISSED"
            failed.append(f"cover point {module}.{name} missed")
        else:
            state = f"hit {user[(module, name)]}"
        out.append(f"  {module + '.' + name:48} {state}")

    out.append("")
    out.extend(f"FAIL: {reason}" for reason in failed)
    out.append("coverage " + ("FAILED" if failed else "PASSED"))
    text = "\n".join(out) + "\n"
    print(text, end="")
    if args.report:
        (ROOT / args.report).write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
