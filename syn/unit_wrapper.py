#!/usr/bin/env python3
"""Write a wrapper that gives one unit plain ports, for synthesis of the unit as its own top.

An interface port of a top module takes the interface's default parameters, so a
stream of the unit would shrink to one bit of data. The wrapper builds each
interface as vgd_top does, with the same parameters, and brings its members out
as ports named interface_member.

usage: unit_wrapper.py RTL_FOLDER UNIT OUTPUT
"""
import re
import sys
from pathlib import Path


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def module_header(text, name):
    match = re.search(r"\bmodule\s+" + name + r"\b(.*?)\)\s*;", text, flags=re.S)
    if not match:
        raise SystemExit(f"no module {name}")
    header = match.group(1)
    imports = re.findall(r"import\s+[\w:*]+\s*;", header)
    parameters = ""
    parameter_match = re.search(r"#\s*\((.*?)\)\s*\(", header, flags=re.S)
    if parameter_match:
        parameters = parameter_match.group(1).strip()
        ports = header[parameter_match.end():]
    else:
        ports = header[header.index("(") + 1:]
    return imports, parameters, [port.strip() for port in ports.split(",") if port.strip()]


def interface_members(text, name):
    match = re.search(r"\binterface\s+" + name + r"\b(.*?)\bendinterface", text, flags=re.S)
    body = match.group(1)
    defaults = {key: value.strip() for key, value in
                re.findall(r"parameter\s+(?:type\s+|int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^,)]+)", body)}
    members = {}
    modports = {}
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        modport = re.match(r"modport (\w+)\s*\((.*)\)$", statement)
        if modport:
            directions = {}
            direction = None
            for word in re.split(r"[,\s]+", modport.group(2)):
                if word in ("input", "output"):
                    direction = word
                elif word:
                    directions[word] = direction
            modports[modport.group(1)] = directions
            continue
        if statement.startswith(("import", "parameter", "interface", "#", ")")) or not statement:
            continue
        member = re.match(r"^(.*?)\s*\b(\w+)\s*((?:\[[^\]]*\]\s*)*)$", statement)
        if member and member.group(1):
            members[member.group(2)] = (member.group(1), member.group(3).strip())
    return defaults, members, modports


def main():
    rtl = Path(sys.argv[1])
    unit = sys.argv[2]
    output = Path(sys.argv[3])
    sources = {path: strip_comments(path.read_text()) for path in rtl.rglob("*.sv")}

    unit_text = next(text for text in sources.values() if re.search(r"\bmodule\s+" + unit + r"\b", text))
    imports, parameters, ports = module_header(unit_text, unit)
    top_text = sources[rtl / "top" / "vgd_top.sv"]

    declarations = []
    body = []
    names = set()
    for port in ports:
        interface_port = re.match(r"^(vgd_\w+_if)\.(\w+)\s+(\w+)$", port)
        if not interface_port:
            declarations.append(port)
            names.add(port.split()[-1])
            continue
        interface, modport, name = interface_port.groups()

        # the interface that vgd_top connects to this port, and its parameters
        instance = re.search(r"\b" + unit + r"\b\s*(?:#\s*\(.*?\)\s*)?\w+\s*\((.*?)\)\s*;", top_text, flags=re.S)
        connection = re.search(r"\.\s*" + name + r"\s*\(\s*(\w+)\s*\)", instance.group(1))
        if not connection:
            raise SystemExit(f"{unit}.{name}: not connected in vgd_top")
        declaration = re.search(interface + r"\s*(#\s*\(((?:[^()]|\([^()]*\))*)\))?\s*" + connection.group(1)
                                + r"\s*\(\s*\)\s*;", top_text)
        if not declaration:
            raise SystemExit(f"{unit}.{name}: no interface {connection.group(1)} in vgd_top")
        assignments = {}
        if declaration.group(2):
            for key, value in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", declaration.group(2)):
                assignments[key] = value.strip()

        interface_text = next(text for text in sources.values()
                              if re.search(r"\binterface\s+" + interface + r"\b", text))
        defaults, members, modports = interface_members(interface_text, interface)
        values = {**defaults, **assignments}
        body.append(f"  {interface} {declaration.group(1) + ' ' if declaration.group(1) else ''}{name} ();")
        for member, direction in modports[modport].items():
            kind, unpacked = members[member]
            for key, value in values.items():
                kind = re.sub(r"\b" + key + r"\b", value, kind)
                unpacked = re.sub(r"\b" + key + r"\b", value, unpacked)
            port_name = f"{name}_{member}"
            if port_name in names:
                raise SystemExit(f"{unit}: two ports named {port_name}")
            names.add(port_name)
            declarations.append(f"{direction} {kind} {port_name} {unpacked}".rstrip())
            if direction == "input":
                body.append(f"  assign {name}.{member} = {port_name};")
            else:
                body.append(f"  assign {port_name} = {name}.{member};")

    lines = [f"// generated by syn/unit_wrapper.py from vgd_top and {unit}", f"module {unit}_unit"]
    lines += [f"  {line}" for line in imports]
    if parameters:
        lines.append(f"#(\n    {parameters}\n) (")
    else:
        lines.append("(")
    lines.append(",\n".join(f"    {declaration}" for declaration in declarations))
    lines.append(");")
    lines += body
    overrides = ""
    if parameters:
        names = re.findall(r"parameter\b[^=]*?\b(\w+)\s*=", parameters)
        overrides = "#(" + ", ".join(f".{name}({name})" for name in names) + ") "
    lines.append(f"  {unit} {overrides}u_unit (.*);")
    lines.append("endmodule")
    output.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
