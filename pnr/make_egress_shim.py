#!/usr/bin/env python3
"""Writes a dnd_egress_top that wraps the flat gate netlist for the egress testbench.

The stand-in keeps the RTL header, so the testbench and the port checker bind to it as
they do to the RTL, and it stops the run if the netlist's ports differ from the RTL's.
"""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from make_harness import ROOT, strip_comments  # noqa: E402

PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")


def read_top():
    text = strip_comments((ROOT / "rtl" / "egress" / "dnd_egress_top.sv").read_text())
    header = re.search(r"module\s+dnd_egress_top\s*#\((.*?)\)\s*\((.*?)\);", text, re.S)
    if header is None:
        raise SystemExit("no header of dnd_egress_top in the RTL")
    parameters = re.findall(r"parameter\s+int\s+(\w+)\s*=\s*(\d+)", header[1])
    ports = re.findall(r"\b(input|output)\b[^\n]*?\b(\w+)\s*,?\s*$", header[2], re.M)
    return header, parameters, ports


def tidy(block):
    lines = [line.rstrip() for line in block.strip("\n").splitlines()]
    return "\n".join(line for index, line in enumerate(lines)
                     if line or (index and lines[index - 1]))


def read_netlist(path, module):
    ports = {}
    inside = False
    with path.open() as netlist:
        for line in netlist:
            if line.startswith(f"module {module}("):
                inside = True
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                break
            match = PORT_DECL.match(line)
            if match:
                width = int(match[2]) - int(match[3]) + 1 if match[2] else 1
                ports[match[4]] = (match[1], width)
    if not ports:
        raise SystemExit(f"no module {module} with ports in {path}")
    return ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path,
                        help="netlist with dnd_egress_top renamed dnd_egress_top_netlist")
    parser.add_argument("shim", type=Path)
    args = parser.parse_args()

    header, parameters, ports = read_top()
    netlist_ports = read_netlist(args.netlist, "dnd_egress_top_netlist")

    names = [name for _, name in ports]
    differ = sorted(set(names) ^ set(netlist_ports))
    if differ:
        raise SystemExit("ports of the netlist and the RTL differ: " + ", ".join(differ))
    for direction, name in ports:
        if netlist_ports[name][0] != direction:
            raise SystemExit(f"port {name} is an {netlist_ports[name][0]} in the netlist")

    lines = ["// Gate-level stand-in for dnd_egress_top, written by pnr/make_egress_shim.py.",
             "module dnd_egress_top #(\n" + tidy(header[1]) + "\n) (\n" + tidy(header[2]) + "\n);",
             ""]

    # The netlist is of the shipped build, and each port must be as wide as in the RTL
    checks = " || ".join(f"{name} != {value}" for name, value in parameters)
    lines.append(f"  if ({checks}) begin : g_bad_build")
    lines.append("    $error(\"the egress netlist is of the shipped build only\");")
    lines.append("  end")
    for name in names:
        width = netlist_ports[name][1]
        lines.append(f"  if ($bits({name}) != {width}) begin : g_width_{name}")
        lines.append(f"    $error(\"port {name} differs in width from the netlist ({width})\");")
        lines.append("  end")
    lines.append("")

    lines.append("  dnd_egress_top_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    args.shim.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
