#!/usr/bin/env python3
"""Draws one-line RTL faults with shuf and appends them to mutants.tsv.

Lines are drawn once: a line already in the table is never drawn again, and rows are
only added. Half of each draw comes from control lines (conditions, comparisons, flags,
handshakes) and half from datapath lines (arithmetic and bitwise operators).
"""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" > ", " <= "),
    (" >= ", " < "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("(!", "("),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|busy|pending|enable|grant|req|commit|full|empty|mode)\b|_valid|_ready|_state")

UNITS = {
    "rtl/time/": "time_counter",
    "rtl/ingress/": "ingress",
    "rtl/servo/dnd_servo": "servo",
    "rtl/servo/dnd_phase_detector": "servo",
    "rtl/servo/dnd_outlier_gate": "outlier_gate",
    "rtl/servo/dnd_loop_filter": "loop_filter",
    "rtl/servo/dnd_holdover": "holdover",
    "rtl/servo/dnd_divider": "holdover",
    "rtl/servo/dnd_source_select": "source_select",
    "rtl/regen/": "regenerator",
    "rtl/regs/": "regs",
    "rtl/egress/dnd_egress_time": "egress_time",
    "rtl/egress/dnd_egress_remainder": "egress_remainder",
    "rtl/egress/dnd_egress_commit": "egress_commit",
    "rtl/egress/dnd_egress_port": "egress_port",
    "rtl/egress/dnd_egress_list_ram": "egress_list_ram",
    "rtl/egress/dnd_egress_selector": "egress_selector",
    "rtl/egress/dnd_egress_regs": "egress_regs",
}

# Suite and list that must catch a unit's faults: the short mutant list of the unit's own
# testbench where it has one, else that of its block's top-level suite
SUITES = {
    "egress_time": "dv/egress/egress_top:mutant_tests.txt",
    "egress_remainder": "dv/egress/egress_top:mutant_tests.txt",
    "egress_commit": "dv/egress/egress_top:mutant_tests.txt",
    "egress_port": "dv/egress/egress_port:mutant_tests.txt",
    "egress_list_ram": "dv/egress/egress_top:mutant_tests.txt",
    "egress_selector": "dv/egress/egress_selector:mutant_tests.txt",
    "egress_regs": "dv/egress/egress_regs:mutant_tests.txt",
}


def unit_of(path):
    for prefix, unit in UNITS.items():
        if path.startswith(prefix):
            return unit
    return None


def candidates(files):
    rows = []
    for path in files:
        unit = unit_of(path)
        if unit is None:
            continue
        in_comment = False
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if "/*" in code:
                in_comment = "*/" not in code
                continue
            if in_comment:
                in_comment = "*/" not in code
                continue
            if (not stripped or stripped.startswith(("localparam", "parameter", "import", "module",
                                                     "input", "output", "typedef", "`"))
                    or "$" in stripped or "assert" in stripped):
                continue
            for old, new in OPERATORS:
                if old in code:
                    arithmetic = old in (" + ", " - ", " & ", " | ", "~")
                    kind = "data" if arithmetic and not CONTROL_WORDS.search(code) else "control"
                    rows.append((unit, path, number, kind, old, new))
                    break
    return rows


def shuffled(items, seed):
    text = "\n".join("\t".join(map(str, item)) for item in items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={seed_file}"], input=text.encode(),
                         capture_output=True, check=True).stdout.decode()
    return [line.split("\t") for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="dornoch")
    parser.add_argument("--filelist", default="rtl/dnd.f", help="file list of the block to draw from")
    args = parser.parse_args()

    files = [line.strip() for line in (ROOT / args.filelist).read_text().splitlines()
             if line.strip()]
    existing = [row.split("\t") for row in TABLE.read_text().splitlines()[1:] if row.strip()] \
        if TABLE.exists() else []
    # A line counts as taken by its number and by its text, because lines move as the RTL
    # changes. Ids are never reused: a row that left the table keeps its id.
    taken = {(row[2], row[3]) for row in existing}
    taken_text = {(row[2], row[5]) for row in existing}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1

    def free(row):
        text = (ROOT / row[1]).read_text().splitlines()[row[2] - 1].strip()
        return (row[1], str(row[2])) not in taken and (row[1], text) not in taken_text

    pool = [row for row in candidates(files) if free(row)]
    drawn = []
    for kind in ("control", "data"):
        picked = [row for row in shuffled([r for r in pool if r[3] == kind], args.seed)]
        drawn += picked[: args.count // 2]

    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER)
        for unit, path, number, kind, old, new in drawn:
            line = (ROOT / path).read_text().splitlines()[int(number) - 1]
            mutated = line.replace(old, new, 1)
            table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{line.strip()}\t"
                        f"{mutated.strip()}\t{SUITES.get(unit, f'dv/unit/{unit}')}\n")
            next_id += 1
    print(f"{len(drawn)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
