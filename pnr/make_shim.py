#!/usr/bin/env python3
"""Writes a dnd_top that wraps the gate netlist for the top-level testbench.

The netlist must keep the unit hierarchy with its ports as written. The shim carries
the interface instances that the testbench's trace reads inside dnd_top, driven from
the ports of the kept units, and checks that the control outputs are known after reset.
"""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from make_harness import ROOT, read_interfaces, strip_comments  # noqa: E402

CONTROLS = ["time_valid", "pps", "tick", "irq", "tx_valid", "s_axi_awready", "s_axi_wready",
            "s_axi_bvalid", "s_axi_bresp", "s_axi_arready", "s_axi_rvalid", "s_axi_rresp"]
PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
INSTANCE = re.compile(r"^\s*(\w+)\s+(u_\w+)\s*\(")


def read_top():
    text = strip_comments((ROOT / "rtl" / "dnd_top.sv").read_text())
    header = re.search(r"module\s+dnd_top\s*(#\(.*?\)\s*)\((.*?)\);", text, re.S)
    parameters = re.findall(r"parameter\s+\w+\s+(\w+)\s*=\s*([^,\n)]+)", header[1])
    ports = re.findall(r"\b(\w+)\s*,?\s*$", header[2], re.M)
    interfaces = re.findall(r"^\s*(dnd_\w+_if)\s*(#\s*\(.*?\)\s*)?(\w+)\s*(\[[^\]]+\])?\s*\(\)\s*;",
                            text, re.S | re.M)
    connections = []
    instance = None
    for line in text.splitlines():
        match = re.match(r"^\s*(?:\)|dnd_\w+)\s+(u_\w+)\s*\(", line)
        if match:
            instance = match[1]
        match = re.match(r"^\s*\.(\w+)\s*\((\w+)\.(\w+)\)", line)
        if match and instance:
            connections.append((instance, match[1], match[2]))
    return header, parameters, ports, interfaces, connections


def read_netlist(path):
    modules, ports, instances = {}, None, {}
    top = None
    for line in path.read_text().splitlines():
        match = re.match(r"^module\s+(\S+?)\s*\(", line)
        if match:
            ports = modules.setdefault(match[1], {})
            top = match[1]
            continue
        match = PORT_DECL.match(line)
        if match and ports is not None:
            width = int(match[2]) - int(match[3]) + 1 if match[2] else 1
            ports[match[4].lstrip("\\")] = (match[1], width)
            continue
        match = INSTANCE.match(line)
        if match and top == "dnd_top":
            instances[match[2]] = match[1]
    return modules, instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="netlist with dnd_top renamed dnd_top_netlist")
    parser.add_argument("shim", type=Path)
    args = parser.parse_args()

    header, parameters, ports, interfaces, connections = read_top()
    signals = read_interfaces()
    modules, _ = read_netlist(args.netlist)
    top_module = modules.get("dnd_top_netlist")
    if top_module is None:
        raise SystemExit("no module dnd_top_netlist in the netlist")
    instances = {}
    for line in args.netlist.read_text().split("module dnd_top_netlist", 1)[1].splitlines():
        match = INSTANCE.match(line)
        if match:
            instances[match[2]] = match[1]
        if line.startswith("endmodule"):
            break

    # Drivers of every interface member, output ports first
    sources = {}
    for instance, port, interface in connections:
        if instance not in instances:
            continue
        for name, (direction, width) in modules[instances[instance]].items():
            prefix = f"{port}."
            if not name.startswith(prefix):
                continue
            member = name[len(prefix):]
            key = (interface, member)
            if key not in sources or (direction == "output" and sources[key][2] != "output"):
                sources[key] = (instance, name, direction, width)

    probes = set(re.findall(r"tb_top\.dut\.(\w+)\.(\w+)",
                            "".join(p.read_text() for p in (ROOT / "dv" / "top").glob("*.sv"))))
    missing = sorted(probe for probe in probes if probe not in sources)
    if missing:
        raise SystemExit("netlist lacks " + ", ".join(".".join(probe) for probe in missing))

    kinds = {name: kind for kind, _, name, _ in interfaces}
    lines = ["// Gate-level stand-in for dnd_top, written by pnr/make_shim.py for one netlist.",
             f"module dnd_top {header[1].strip()} ("]
    lines.append(header[2].rstrip() + "\n);")
    lines.append("  import dnd_pkg::*;\n")
    checks = " || ".join(f"{name} != {value.strip()}" for name, value in parameters)
    lines.append(f"  initial if ({checks}) $fatal(1, \"the netlist is of the default build only\");\n")
    lines.append("  dnd_top_netlist u_netlist (")
    lines.append(",\n".join(f"      .{port}({port})" for port in ports))
    lines.append("  );\n")
    for kind, parameter, name, array in interfaces:
        if array:
            continue
        lines.append(f"  {kind} {parameter.strip()} {name} ();")
    lines.append("")
    for (interface, member), (instance, port, _, width) in sorted(sources.items()):
        if interface not in kinds:
            continue
        kind, unpacked = signals[kinds[interface]]["signals"][member]
        reference = f"u_netlist.{instance}.\\{port} "
        cast = (lambda value: f"{kind}'({value})") if re.fullmatch(r"\w+_e", kind) else str
        if unpacked:
            count = "NUM_PORTS" if "NUM_PORTS" in unpacked else unpacked.strip("[]")
            lines.append(f"  for (genvar index = 0; index < {count}; index++) begin : "
                         f"g_{interface}_{member}")
            lines.append(f"    localparam int W = {width} / {count};")
            lines.append(f"    assign {interface}.{member}[index] = "
                         + cast(f"{reference}[({count} - 1 - index) * W +: W]") + ";")
            lines.append("  end")
        else:
            lines.append(f"  assign {interface}.{member} = {cast(reference)};")
    lines.append("")
    controls = ", ".join(CONTROLS)
    lines.append("  dnd_gate_known_chk #(")
    lines.append(f"      .WIDTH($bits({{{controls}}}))")
    lines.append("  ) u_known_chk (")
    lines.append("      .clk     (clk),")
    lines.append("      .rst_n   (rst_n),")
    lines.append(f"      .controls({{{controls}}})")
    lines.append("  );\n")
    lines.append("endmodule")
    args.shim.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
