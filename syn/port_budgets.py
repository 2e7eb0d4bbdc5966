#!/usr/bin/env python3
"""Write the per-port budgets of the unit layouts into syn/vgd.sdc.

Every connection between two units gets one boundary time, counted from the
clock at the unit's reference register: the driving unit must have its output
settled by then, and the receiving unit counts its input from then. A path
through a unit without a register (a ready that follows a valid, a lookup that
answers in the same cycle) moves the boundary of the connection before it
earlier and the one after it later, by the path's delay in the unit's
synthesized netlist, and raises the earliest change that the unit may assume
at its input, so that its output still holds through the skew budget. Ports
of the block take the block's own port delays.

usage: port_budgets.py RTL_FOLDER THROUGH_FOLDER SDC
THROUGH_FOLDER holds one file per build and unit (BUILD.UNIT.txt), as
syn/through_paths.tcl writes it.
"""
import math
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from unit_wrapper import interface_members, module_header, strip_comments  # noqa: E402

UNITS = ("vgd_pwr", "vgd_regs", "vgd_ring", "vgd_split", "vgd_sgl", "vgd_atc", "vgd_ats", "vgd_sub",
         "vgd_inb", "vgd_cpl", "vgd_rcv", "vgd_mem_port", "vgd_up_port", "vgd_wrp")

# must match syn/vgd.sdc
PERIOD = 3000
SKEW = 60
SETUP_UNCERTAINTY = 50
HOLD_UNCERTAINTY = 10
BOUNDARY = 1530
EARLIEST = 600
LATEST = PERIOD + SKEW - EARLIEST
HOLD_STEP = SKEW - HOLD_UNCERTAINTY

# The block's ports are timed from its clock port with 900 ps each way. The reference clock
# arrives 203 to 452 ps after it (the unit trees' range), so a block input is settled 700 ps
# after the earliest reference clock, and a block output meets its 900 ps at a boundary of
# 1,750 ps after the latest. A block output may change 50 ps before the clock.
BLOCK_INPUT = 700
BLOCK_OUTPUT = 1750
BLOCK_OUTPUT_HOLD = -50 - HOLD_STEP

# a through path grows in layout (wires, repair buffers), and the port's driving cell and load
# add to it; the synthesized delay is scaled and the port's share added
LAYOUT_GROWTH = 1.3
PORT_DELAY = 90

BEGIN = "# per-port budgets, written by syn/port_budgets.py"
END = "# end of per-port budgets"


def unit_ports(sources, top_text, unit):
    """Wrapper port name -> (connection, direction) for one unit, as syn/unit_wrapper.py names them."""
    unit_text = next(text for text in sources.values() if re.search(r"\bmodule\s+" + unit + r"\b", text))
    _, _, ports = module_header(unit_text, unit)
    instance = re.search(r"\b" + unit + r"\b\s*(?:#\s*\(.*?\)\s*)?\w+\s*\((.*?)\)\s*;", top_text, flags=re.S)
    connections = dict(re.findall(r"\.\s*(\w+)\s*\(\s*([^()]*?)\s*\)", instance.group(1)))
    result = {}
    for port in ports:
        interface_port = re.match(r"^(vgd_\w+_if)\.(\w+)\s+(\w+)$", port)
        if not interface_port:
            words = port.replace("[", " [").split()
            name = words[-1]
            direction = words[0]
            if name in ("clk", "rst_n"):
                continue
            result[name] = (connections.get(name, ""), direction)
            continue
        interface, modport, name = interface_port.groups()
        interface_text = next(text for text in sources.values()
                              if re.search(r"\binterface\s+" + interface + r"\b", text))
        _, _, modports = interface_members(interface_text, interface)
        for member, direction in modports[modport].items():
            result[f"{name}_{member}"] = (f"{connections.get(name, '')}.{member}", direction)
    return result


def main():
    rtl = Path(sys.argv[1])
    through_folder = Path(sys.argv[2])
    sdc = Path(sys.argv[3])
    sources = {path: strip_comments(path.read_text()) for path in rtl.rglob("*.sv")}
    top_text = sources[rtl / "top" / "vgd_top.sv"]
    _, _, top_ports = module_header(top_text, "vgd_top")
    block_ports = {port.split()[-1] for port in top_ports}

    # signals that the top assigns to or from a block port, member by member
    for left, right in re.findall(r"\bassign\s+([\w.]+)\s*=\s*(?:\w+'\()?([\w.]+)\)?\s*;", top_text):
        if left in block_ports:
            block_ports.add(right.split(".")[0])
        elif right in block_ports:
            block_ports.add(left.split(".")[0])

    ports = {unit: unit_ports(sources, top_text, unit) for unit in UNITS}
    drivers = {}
    readers = {}
    for unit, table in ports.items():
        for name, (connection, direction) in table.items():
            (drivers if direction == "output" else readers).setdefault(connection, set()).add(unit)

    def base(connection):
        return connection.split(".")[0].split("[")[0]

    # a connection is free when one unit drives it and units read it; a port of the block takes
    # the block's delays, and the top's own signals keep the default boundary
    def free(connection):
        return (connection in drivers and connection in readers and base(connection) not in block_ports
                and re.fullmatch(r"[\w.]+", connection) is not None)

    boundary = {}
    hold = {}
    for connection in set(drivers) | set(readers):
        if base(connection) in block_ports and connection not in drivers:
            boundary[connection] = BLOCK_INPUT
        elif base(connection) in block_ports and connection not in readers:
            boundary[connection] = BLOCK_OUTPUT
            hold[connection] = BLOCK_OUTPUT_HOLD

    # through paths, largest delay per port pair over the builds
    needs = {}
    for path in sorted(through_folder.glob("*.txt")):
        build, unit = path.stem.split(".", 1)
        for line in path.read_text().splitlines():
            if not line.strip():
                continue
            start, end, delay = line.split()
            start = re.sub(r"\[\d+\]$", "", start)
            end = re.sub(r"\[\d+\]$", "", end)
            key = (unit, start, end)
            needs[key] = max(needs.get(key, 0.0), float(delay))

    constraints = []
    for (unit, start, end), delay in sorted(needs.items()):
        if start not in ports[unit] or end not in ports[unit]:
            raise SystemExit(f"{unit}: through path {start} -> {end} names a port the unit does not have")
        need = math.ceil(delay * LAYOUT_GROWTH) + PORT_DELAY + SKEW + SETUP_UNCERTAINTY
        constraints.append((unit, start, end, ports[unit][start][0], ports[unit][end][0], need, delay))

    # spread each path's excess over its two connections, within the earliest and latest boundary
    for _ in range(200):
        moved = False
        for unit, start, end, before, after, need, _ in constraints:
            early = boundary.get(before, BOUNDARY)
            late = boundary.get(after, BOUNDARY)
            excess = need - (late - early)
            if excess <= 0:
                continue
            if free(before) and free(after):
                early -= excess / 2
                late += excess / 2
            elif free(before):
                early -= excess
            elif free(after):
                late += excess
            else:
                continue
            boundary[before] = min(max(math.floor(early), EARLIEST), LATEST)
            boundary[after] = min(max(math.ceil(late), EARLIEST), LATEST)
            moved = True
        if not moved:
            break

    misses = []
    for unit, start, end, before, after, need, delay in constraints:
        room = boundary.get(after, BOUNDARY) - boundary.get(before, BOUNDARY)
        if room < need:
            misses.append(f"#   {unit} {start} -> {end}: {delay:.0f} ps in synthesis, room {room} of {need} ps")

    # the unit's input may change no earlier than its through output must hold
    for _ in range(200):
        moved = False
        for unit, start, end, before, after, _, _ in constraints:
            if free(before) and hold.get(before, 0) < hold.get(after, 0) + HOLD_STEP:
                hold[before] = hold.get(after, 0) + HOLD_STEP
                moved = True
        if not moved:
            break

    lines = [BEGIN, "# direction, port, boundary and earliest input change in ps after the reference register's",
             "# clock, by unit", "set port_budgets {"]
    for unit in UNITS:
        entries = []
        for name, (connection, direction) in sorted(ports[unit].items()):
            figures = (boundary.get(connection, BOUNDARY), hold.get(connection, 0))
            if figures != (BOUNDARY, 0):
                entries.append(f"{direction} {name} {figures[0]} {figures[1]}")
        if entries:
            lines.append(f"  {unit} {{")
            lines += [f"    {entry}" for entry in entries]
            lines.append("  }")
    lines.append("}")
    if misses:
        lines.append("# through paths without their room, on a port of the block or between two fixed ends")
        lines += misses
    lines.append(END)

    text = sdc.read_text()
    pattern = re.compile(re.escape(BEGIN) + r".*?" + re.escape(END), flags=re.S)
    if not pattern.search(text):
        raise SystemExit(f"{sdc}: no per-port budget section")
    sdc.write_text(pattern.sub(lambda _: "\n  ".join(lines), text))
    for line in misses:
        print(line[4:])

    # the longest through path of each unit, with its boundaries
    longest = {}
    for unit, start, end, before, after, need, delay in constraints:
        if unit not in longest or delay > longest[unit][2]:
            longest[unit] = (start, end, delay, boundary.get(before, BOUNDARY), boundary.get(after, BOUNDARY))
    for unit in UNITS:
        if unit in longest:
            start, end, delay, early, late = longest[unit]
            print(f"{unit} {start} {end} {delay:.0f} {early} {late}")


if __name__ == "__main__":
    main()
