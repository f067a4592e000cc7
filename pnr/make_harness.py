#!/usr/bin/env python3
"""Writes the layout harness of a unit: the unit with every interface port brought out flat."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIGNAL = re.compile(r"^\s*(?P<type>\w+(?:::\w+)?(?:\s+signed)?(?:\s*\[[^\]]+\])*)\s+"
                    r"(?P<name>\w+)\s*(?P<unpacked>(?:\[[^\]]+\]\s*)*)\s*;")
MODPORT = re.compile(r"modport\s+(?P<name>\w+)\s*\((?P<body>[^)]*)\)\s*;", re.S)
PARAMETER = re.compile(r"parameter\s+\w+\s+(\w+)\s*=")
IF_PORT = re.compile(r"^\s*(?P<interface>dnd_\w+_if)\.(?P<modport>\w+)\s+(?P<name>\w+)"
                     r"\s*(?P<array>\[[^\]]+\])?\s*,?\s*$")
PLAIN_PORT = re.compile(r"^\s*(input|output)\b")

# Widths of the egress list RAM clients by port name, as dnd_egress_top sizes them
EGRESS_MEM_WIDTHS = {
    "engine": ("1 + $clog2(LIST_DEPTH / 2)", "LIST_WORD_W"),
    "pass": ("1 + $clog2(LIST_DEPTH / 2)", "LIST_WORD_W"),
    "list_rd": ("1 + $clog2(LIST_DEPTH / 2)", "LIST_WORD_W"),
    "host": ("1 + $clog2(LIST_DEPTH)", "ENTRY_BITS"),
    "table_wr": ("1 + $clog2(LIST_DEPTH)", "NUM_VCS * RUN_W"),
    "table_rd": ("1 + $clog2(LIST_DEPTH)", "NUM_VCS * RUN_W"),
}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_interfaces():
    interfaces = {}
    paths = [path for folder in (ROOT / "rtl" / "if", ROOT / "rtl" / "egress" / "if")
             for path in sorted(folder.glob("*.sv"))]
    for path in paths:
        text = strip_comments(path.read_text())
        name = re.search(r"interface\s+(\w+)", text).group(1)
        head = text.split(";", 1)[0]
        body = text.split(";", 1)[1] if "#(" not in head else text
        signals = {}
        for line in body.splitlines():
            match = SIGNAL.match(line)
            if match and match["type"].split()[0] not in ("import", "parameter", "modport"):
                unpacked = " ".join(re.findall(r"\[[^\]]+\]", match["unpacked"]))
                signals[match["name"]] = (match["type"], unpacked)
        modports = {}
        for match in MODPORT.finditer(text):
            direction = None
            ports = {}
            for word in re.split(r"[\s,]+", match["body"].strip()):
                if word in ("input", "output"):
                    direction = word
                elif word:
                    ports[word] = direction
            modports[match["name"]] = ports
        egress = name.startswith("dnd_egress_")
        interfaces[name] = {"signals": signals, "modports": modports,
                            "parameters": PARAMETER.findall(head) if "#(" in head else [],
                            "sized": not egress and "NUM_PORTS" in head}
    return interfaces


def read_unit(unit):
    paths = list((ROOT / "rtl").glob(f"**/{unit}.sv"))
    if len(paths) != 1:
        raise SystemExit(f"{unit}: expected one source, found {len(paths)}")
    text = strip_comments(paths[0].read_text())
    header = re.search(rf"module\s+{unit}\b(?P<head>.*?)\((?P<ports>[^;]*?)\)\s*;", text, re.S)
    head = header["head"]
    if "#(" in head or head.strip().endswith("#"):
        # Parameters come before the port list; take the list after them
        header = re.search(rf"module\s+{unit}\b(?P<head>.*?#\s*\(.*?\)\s*)\((?P<ports>.*?)\)\s*;",
                           text, re.S)
        head = header["head"]
    imports = re.findall(r"import\s+(\w+)::\*", head)
    parameters = [" ".join(match.group(0).split()) for match in
                  re.finditer(r"parameter\s+\w+(?:\s*\[[^\]]*\])?\s+\w+\s*=\s*[^,\n]+", head)]
    plain, interface_ports = [], []
    for line in header["ports"].splitlines():
        if not line.strip():
            continue
        match = IF_PORT.match(line)
        if match:
            interface_ports.append(match.groupdict())
        elif PLAIN_PORT.match(line):
            plain.append(" ".join(line.strip().rstrip(",").split()))
        else:
            raise SystemExit(f"{unit}: unparsed port line: {line.strip()}")
    return imports, parameters, plain, interface_ports


def interface_parameters(interface, port, unit_parameters):
    if interface["sized"]:
        return [("NUM_PORTS", "NUM_PORTS")]
    values = []
    for name in interface["parameters"]:
        if name in ("ADDR_W", "DATA_W"):
            if port not in EGRESS_MEM_WIDTHS:
                raise SystemExit(f"{port}: no list RAM widths for this port name")
            values.append((name, EGRESS_MEM_WIDTHS[port][name == "DATA_W"]))
        elif name in unit_parameters:
            values.append((name, name))
    return values


def harness(unit, interfaces):
    imports, parameters, plain, interface_ports = read_unit(unit)
    if not unit.startswith("dnd_egress_"):
        imports = ["dnd_pkg"] + [name for name in imports if name != "dnd_pkg"]
    unit_parameters = [parameter.split("=")[0].split()[-1] for parameter in parameters]
    ports = list(plain)
    body = []
    connections = [re.findall(r"(\w+)\s*(?:\[[^\]]*\])?$", port)[0] for port in plain]
    connections = [(name, name) for name in connections]
    for port in interface_ports:
        interface = interfaces[port["interface"]]
        name, array = port["name"], port["array"] or ""
        values = interface_parameters(interface, name, unit_parameters)
        size = ""
        if values:
            size = " #(\n" + ",\n".join(f"      .{key}({value})" for key, value in values) + "\n  )"
        body.append(f"  {port['interface']}{size} {name} {array}();")
        for signal, direction in interface["modports"][port["modport"]].items():
            if direction is None:
                raise SystemExit(f"{unit}: no direction for {signal}")
            kind, unpacked = interface["signals"][signal]
            for key, value in values:
                if key != value:
                    kind = re.sub(rf"\b{key}\b", f"({value})", kind)
            flat = f"{name}_{signal}"
            dims = " ".join(part for part in (array, unpacked) if part)
            ports.append(f"{direction} {kind} {flat}{' ' + dims if dims else ''}")
            if array:
                index = "index"
                target, source = f"{name}[{index}].{signal}", f"{flat}[{index}]"
                line = (f"assign {target} = {source};" if direction == "input"
                        else f"assign {source} = {target};")
                bound = array.strip()[1:-1].strip()
                body.append(f"  for (genvar {index} = 0; {index} < {bound}; {index}++) begin : "
                            f"g_{name}_{signal}\n    {line}\n  end")
            elif direction == "input":
                body.append(f"  assign {name}.{signal} = {flat};")
            else:
                body.append(f"  assign {flat} = {name}.{signal};")
        connections.append((name, name if array else f"{name}.{port['modport']}"))
        body.append("")
    lines = [f"// Layout harness of {unit} with its interface ports brought out flat.",
             "// Written by pnr/make_harness.py; edit that script rather than this file.",
             f"module {unit}_pnr"]
    lines += [f"  import {name}::*;" for name in imports]
    if parameters:
        lines.append("#(")
        lines += [f"    {parameter}{',' if number < len(parameters) - 1 else ''}"
                  for number, parameter in enumerate(parameters)]
        lines.append(") (")
    else:
        lines.append("(")
    lines += [f"    {port}{',' if number < len(ports) - 1 else ''}"
              for number, port in enumerate(ports)]
    lines.append(");")
    lines.append("")
    lines += body
    names = [parameter.split("=")[0].split()[-1] for parameter in parameters]
    if names:
        lines.append(f"  {unit} #(")
        lines += [f"      .{name}({name}){',' if number < len(names) - 1 else ''}"
                  for number, name in enumerate(names)]
        lines.append("  ) u_unit (")
    else:
        lines.append(f"  {unit} u_unit (")
    lines += [f"      .{port}({signal}){',' if number < len(connections) - 1 else ''}"
              for number, (port, signal) in enumerate(connections)]
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="unit module names, such as dnd_loop_filter")
    parser.add_argument("--out", type=Path, default=ROOT / "pnr" / "harness")
    args = parser.parse_args()
    interfaces = read_interfaces()
    args.out.mkdir(parents=True, exist_ok=True)
    for unit in args.units:
        (args.out / f"{unit}_pnr.sv").write_text(harness(unit, interfaces))
    return 0


if __name__ == "__main__":
    sys.exit(main())
