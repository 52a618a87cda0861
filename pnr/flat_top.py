#!/usr/bin/env python3
"""Write a layout top with flat ports around one unit, into the build folder."""

import argparse
import re
import sys
from pathlib import Path

SIGNAL = re.compile(r"^\s*(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;")
MODPORT = re.compile(r"modport\s+(\w+)\s*\((.*?)\)\s*;", re.S)
IF_PORT = re.compile(r"^\s*(fj_\w+_if)\.(\w+)\s+(\w+)\s*(?:\[\s*([^\]]+?)\s*\])?\s*,?\s*$")
IF_DECL = re.compile(r"^\s*(fj_\w+_if)\s*(?:#\(\s*\.T\((\w+)\)\s*\))?\s*(\w+)\s*(?:\[[^\]]+\])?\s*\(\)\s*;")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\(\s*(\w+)")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_interface(path):
    text = strip_comments(path.read_text())
    body = text.split("modport", 1)[0]
    signals = {}
    for line in body.splitlines():
        match = SIGNAL.match(line)
        if match and match.group(1) not in ("import", "parameter"):
            signals[match.group(3)] = (match.group(1), match.group(2).strip())
    modports = {}
    for name, items in MODPORT.findall(text):
        modports[name] = [tuple(item.split()) for item in items.replace("\n", " ").split(",")]
    return signals, modports


def module_header(text, name):
    """Imports and port lines of one module."""
    start = re.search(r"^module\s+%s\b" % name, text, re.M)
    if not start:
        sys.exit(f"flat_top: module {name} not found")
    rest = text[start.end():]
    imports = [line.strip() for line in re.findall(r"import\s+\w+::\*", rest.split("(", 1)[0])]
    ports_text = rest
    parameter = re.match(r"(?:\s*import\s+\w+::\*\s*[;,])*\s*#\(", rest)
    if parameter:
        depth = 0
        for index in range(parameter.end() - 1, len(rest)):
            depth += {"(": 1, ")": -1}.get(rest[index], 0)
            if depth == 0:
                ports_text = rest[index + 1:]
                break
    ports_text = ports_text[ports_text.index("(") + 1:ports_text.index(");")]
    return imports, ports_text.splitlines()


def instance_connections(text, module):
    """Port to interface name of the one instance of module in the text."""
    match = re.search(r"^\s*%s\s+(?:#\(.*?\)\s*)?u_\w+\s*\((.*?)\);" % module, text, re.M | re.S)
    if not match:
        sys.exit(f"flat_top: no instance of {module}")
    found = (CONNECTION.match(line) for line in match.group(1).splitlines())
    return dict(item.groups() for item in found if item)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="module to wrap")
    parser.add_argument("--file", required=True, help="source of the unit")
    parser.add_argument("--top", required=True, help="source of the top level")
    parser.add_argument("--parent", help="module of the top level whose ports give the unit's types")
    parser.add_argument("--interfaces", required=True, help="folder of the interface sources")
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of the unit's instance, for a reduced size")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    top_text = strip_comments(Path(args.top).read_text())
    declared = {}
    for line in top_text.splitlines():
        match = IF_DECL.match(line)
        if match:
            declared[match.group(3)] = match.group(2)
    connections = instance_connections(top_text, args.parent or args.unit)

    imports, port_lines = module_header(strip_comments(Path(args.file).read_text()), args.unit)
    wrapper = f"{args.unit}_flat"
    ports = []
    bodies = []
    connects = []
    interfaces = {}
    for line in port_lines:
        line = line.strip()
        if not line:
            continue
        match = IF_PORT.match(line)
        if not match:
            port = line.rstrip(",")
            ports.append(port)
            name = port.split()[-1]
            connects.append(name)
            continue
        kind, modport, name, count = match.groups()
        if kind not in interfaces:
            interfaces[kind] = read_interface(Path(args.interfaces) / f"{kind}.sv")
        signals, modports = interfaces[kind]
        parameter_type = declared.get(connections.get(name, ""), None)
        if "T" in [base for base, _ in signals.values()] and parameter_type is None:
            sys.exit(f"flat_top: type of {args.unit}.{name} not found")
        instance = f"{kind} #(.T({parameter_type}))" if parameter_type else kind
        index = "[i]" if count else ""
        bodies.append(f"  {instance} {name}{f'[{count}]' if count else ''} ();")
        if count:
            bodies.append(f"  for (genvar i = 0; i < {count}; i++) begin : g_{name}")
        indent = "    " if count else "  "
        for direction, signal in modports[modport]:
            base, dims = signals[signal]
            base = parameter_type if base == "T" else base
            flat_dims = (f"[{count}-1:0]" if count else "") + dims.replace(" ", "")
            ports.append(f"{'input ' if direction == 'input' else 'output'} {base} {flat_dims} {name}_{signal}".replace("  ", " "))
            if direction == "input":
                bodies.append(f"{indent}assign {name}{index}.{signal} = {name}_{signal}{index};")
            else:
                bodies.append(f"{indent}assign {name}_{signal}{index} = {name}{index}.{signal};")
        if count:
            bodies.append("  end")
        connects.append(name)

    lines = [f"// Layout top of {args.unit} with flat ports, written by pnr/flat_top.py", f"module {wrapper}"]
    lines += [f"  {item};" for item in imports]
    lines.append("(")
    lines.append(",\n".join(f"    {port}" for port in ports))
    lines.append(");")
    lines += bodies
    overrides = [item.split("=", 1) for item in args.parameter]
    if any(len(item) != 2 for item in overrides):
        sys.exit("flat_top: a parameter is given as NAME=VALUE")
    if overrides:
        lines.append(f"  {args.unit} #(")
        lines.append(",\n".join(f"      .{name}({value})" for name, value in overrides))
        lines.append("  ) u_unit (")
    else:
        lines.append(f"  {args.unit} u_unit (")
    lines.append(",\n".join(f"      .{name}({name})" for name in connects))
    lines.append("  );")
    lines.append("endmodule")
    Path(args.output).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
