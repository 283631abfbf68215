#!/usr/bin/env python3
"""Write a layout wrapper of one unit with its interface ports made flat."""

import argparse
import pathlib
import re
import sys

PORT_LINE = re.compile(r"^\s*(input|output)\s+(.*?)\s*\b(\w+)\s*(\[[^\]]*\])?\s*,?\s*(//.*)?$")
BUS_LINE = re.compile(r"^\s*(ndp_\w+_if)\.(\w+)\s+(\w+)\s*,?\s*(//.*)?$")
IMPORT_LINE = re.compile(r"^\s*import\s+(\w+)::\*\s*;")
SIGNAL_LINE = re.compile(r"^\s*(logic\b[^;]*?|\w+(?:\s*\[[^\]]*\])*)\s+(\w+)\s*(\[[^\]]*\])?\s*;")
BUS_INSTANCE = re.compile(r"^\s*(ndp_\w+_if)\s*(?:#\((.*)\))?\s+(\w+)\s*\(\s*\.clk")
PARAMETER = re.compile(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)")


class BusType:
    def __init__(self, name, text):
        self.name = name
        self.defaults = {}
        self.signals = {}
        self.modports = {}
        header, _, body = text.partition(");")
        for match in re.finditer(r"parameter\s+(?:type|int)\s+(\w+)\s*=\s*([^,\n)]+)", header):
            self.defaults[match.group(1)] = match.group(2).strip()
        body = re.sub(r"//[^\n]*", "", body)
        body = re.sub(r"/\*.*?\*/", "", body, flags=re.S)
        for match in re.finditer(r"modport\s+(\w+)\s*\((.*?)\)\s*;", body, flags=re.S):
            pins = []
            for item in match.group(2).split(","):
                direction, signal = item.split()
                pins.append((direction, signal))
            self.modports[match.group(1)] = pins
        body = re.sub(r"modport\s+\w+\s*\(.*?\)\s*;", "", body, flags=re.S)
        for line in body.splitlines():
            if line.strip().startswith("import"):
                continue
            match = SIGNAL_LINE.match(line)
            if match:
                self.signals[match.group(2)] = (match.group(1).strip(), match.group(3) or "")


def substitute(text, values):
    for name, value in values.items():
        text = re.sub(r"\b%s\b" % re.escape(name), "(%s)" % value if name != "T" else value, text)
    return text


def read_buses(rtl):
    buses = {}
    for path in sorted((rtl / "if").glob("*.sv")):
        text = path.read_text()
        match = re.search(r"^interface\s+(\w+)", text, flags=re.M)
        if match:
            buses[match.group(1)] = BusType(match.group(1), text[match.start():])
    return buses


def read_top(rtl, unit):
    text = (rtl / "top" / "ndp_top.sv").read_text()
    instances = {}
    for line in text.splitlines():
        match = BUS_INSTANCE.match(line)
        if match:
            values = {name: value.strip() for name, value in PARAMETER.findall(match.group(2) or "")}
            instances[match.group(3)] = (match.group(1), values)
    match = re.search(r"^\s*%s\s+(\w+)\s*\((.*?)\);" % unit, text, flags=re.M | re.S)
    if not match:
        sys.exit(f"unit_wrapper: no instance of {unit} in ndp_top")
    connections = dict(re.findall(r"\.(\w+)\s*\(\s*([\w.]+)\s*\)", match.group(2)))
    return match.group(1), connections, instances


def read_unit(path, unit):
    text = path.read_text()
    match = re.search(r"^module\s+%s\b(.*?)\);" % unit, text, flags=re.M | re.S)
    if not match:
        sys.exit(f"unit_wrapper: no module {unit} in {path}")
    imports, ports = [], []
    for line in match.group(1).splitlines():
        stripped = re.sub(r"/\*.*?\*/", "", line).strip()
        if not stripped or stripped.startswith("//") or stripped in ("(", ")"):
            continue
        found = IMPORT_LINE.match(stripped)
        if found:
            imports.append(found.group(1))
            continue
        found = BUS_LINE.match(stripped)
        if found:
            ports.append(("bus", found.group(1), found.group(2), found.group(3)))
            continue
        found = PORT_LINE.match(stripped)
        if found:
            ports.append(("wire", found.group(1), found.group(2), found.group(3), found.group(4) or ""))
            continue
        sys.exit(f"unit_wrapper: unparsed port line of {unit}: {stripped}")
    return imports, ports


def write_wrapper(unit, rtl):
    buses = read_buses(rtl)
    instance, connections, bus_instances = read_top(rtl, unit)
    sources = list(rtl.glob(f"*/{unit}.sv"))
    if len(sources) != 1:
        sys.exit(f"unit_wrapper: {unit}.sv found {len(sources)} times")
    imports, ports = read_unit(sources[0], unit)

    port_lines, body, links = [], [], []
    for port in ports:
        if port[0] == "wire":
            _, direction, kind, name, dims = port
            port_lines.append(f"{direction} {kind} {name}{' ' + dims if dims else ''}")
            links.append(f".{name}({name})")
            continue
        _, bus_name, modport, name = port
        top_name = connections.get(name)
        if top_name not in bus_instances:
            sys.exit(f"unit_wrapper: {unit}.{name} is not tied to an interface in ndp_top")
        bus = buses[bus_name]
        values = dict(bus.defaults)
        values.update(bus_instances[top_name][1])
        given = bus_instances[top_name][1]
        parameters = ", ".join(f".{key}({value})" for key, value in given.items())
        bus_handle = f"{name}_bus"
        body.append(f"  {bus_name}{' #(' + parameters + ')' if parameters else ''} "
                    f"{bus_handle} (.clk(clk), .rst_n(rst_n));")
        for direction, signal in bus.modports[modport]:
            kind, dims = bus.signals[signal]
            kind = substitute(kind, values)
            dims = substitute(dims, values)
            flat = f"{name}_{signal}"
            port_lines.append(f"{direction} {kind} {flat}{' ' + dims if dims else ''}")
            if direction == "input":
                body.append(f"  assign {bus_handle}.{signal} = {flat};")
            else:
                body.append(f"  assign {flat} = {bus_handle}.{signal};")
        links.append(f".{name}({bus_handle})")

    lines = [f"// Layout wrapper of {unit} with its interfaces as plain ports.",
             f"module {unit}_unit"]
    lines += [f"  import {package}::*;" for package in imports]
    lines.append("(")
    lines += [f"    {text}{',' if index < len(port_lines) - 1 else ''}"
              for index, text in enumerate(port_lines)]
    lines.append(");")
    lines += body
    lines.append("")
    lines.append(f"  {unit} {instance} (")
    lines += [f"    {text}{',' if index < len(links) - 1 else ''}" for index, text in enumerate(links)]
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("output")
    parser.add_argument("--rtl", default=str(pathlib.Path(__file__).resolve().parent.parent / "rtl"))
    arguments = parser.parse_args()
    text = write_wrapper(arguments.unit, pathlib.Path(arguments.rtl))
    pathlib.Path(arguments.output).write_text(text)


if __name__ == "__main__":
    main()
