#!/usr/bin/env python3
"""Per-unit layout table from the flow's reports.

usage: report.py LAYOUT_FOLDER BUILD/UNIT...
"""
import re
import sys
from pathlib import Path

SLACK = re.compile(r"(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)\s*$")
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def sections(path):
    found = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is None:
            if line.strip():
                raise ReportError(f"{path}: text before the first section: {line!r}")
        else:
            found[name].append(line)
    return found


def section(found, name, path):
    if name not in found:
        raise ReportError(f"{path}: no section {name!r}")
    return found[name]


def worst_slack(lines, where):
    slacks = []
    for line in lines:
        text = line.strip()
        if not text or text.startswith(("max_delay/setup group", "min_delay/hold group",
                                        "Required", "Endpoint", "-----")):
            continue
        match = SLACK.search(text)
        if not match:
            raise ReportError(f"{where}: cannot parse {line!r}")
        slacks.append(float(match.group(3)))
    if not slacks:
        raise ReportError(f"{where}: no path")
    return min(slacks)


def cell_usage(lines, where):
    counts = {}
    for line in lines:
        if not line.strip() or line.startswith("Cell type report:"):
            continue
        match = re.match(r"^\s+(\S.*?)\s+(\d+)\s+([\d.]+)\s*$", line)
        if not match:
            raise ReportError(f"{where}: cannot parse {line!r}")
        counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise ReportError(f"{where}: no total")
    return counts


def unit_figures(folder, build, unit):
    base = folder / build / unit / "flow" / "reports" / "asap7" / f"{build}_{unit}" / "base"
    # the final report, or where extraction refused the layout, the one after routing
    checks_path = base / "6_checks.rpt"
    parasitics = "extracted"
    if not checks_path.is_file() and (base / "5_checks.rpt").is_file():
        checks_path = base / "5_checks.rpt"
        parasitics = "global route"
    drc_path = base / "5_route_drc.rpt"
    for path in (checks_path, drc_path):
        if not path.is_file():
            raise ReportError(f"{path}: missing")
    found = sections(checks_path)

    area_lines = [line for line in section(found, "design area", checks_path) if line.strip()]
    match = re.match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", area_lines[0]) if area_lines else None
    if len(area_lines) != 1 or not match:
        raise ReportError(f"{checks_path}: cannot parse the design area")
    area = float(match.group(1))

    counts = cell_usage(section(found, "cell usage", checks_path), f"{checks_path} cell usage")
    cells = counts["Total"] - counts.get("Fill cell", 0)
    macros = counts.get("Macro", 0)

    slack = {}
    for corner in CORNERS:
        for check, key in (("setup", "max"), ("hold", "min")):
            name = f"{check} {corner}"
            slack[(corner, key)] = worst_slack(section(found, name, checks_path), f"{checks_path} {name}")

    routing = [line for line in section(found, "routing", checks_path) if line.strip()]
    unrouted_match = re.match(r"^unrouted nets (\d+)$", routing[0]) if len(routing) == 2 else None
    routed_match = re.match(r"^design routed ([01])$", routing[1]) if len(routing) == 2 else None
    if not unrouted_match or not routed_match:
        raise ReportError(f"{checks_path}: cannot parse the routing section")
    unrouted = unrouted_match.group(1)
    if routed_match.group(1) == "0":
        unrouted += " open"

    drc = 0
    for line in drc_path.read_text().splitlines():
        if line.startswith("violation type:"):
            drc += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"{drc_path}: cannot parse {line!r}")

    return cells, area, macros, slack, unrouted, drc, parasitics


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 2
    folder = Path(sys.argv[1])
    failures = []
    header = ("build", "unit", "cells", "area um2", "macros",
              "setup WC", "hold WC", "setup BC", "hold BC", "unrouted", "DRC", "parasitics", "result")
    rows = []
    for entry in sys.argv[2:]:
        build, unit = entry.split("/")
        try:
            cells, area, macros, slack, unrouted, drc, parasitics = unit_figures(folder, build, unit)
        except (ReportError, OSError) as error:
            failures.append(f"{entry}: {error}")
            rows.append((build, unit) + ("-",) * 10 + ("no report",))
            continue
        met = min(slack.values()) >= 0 and unrouted == "0" and drc == 0 and parasitics == "extracted"
        if not met:
            failures.append(f"{entry}: missed")
        rows.append((build, unit, f"{cells:,}", f"{area:,.0f}", str(macros),
                     f"{slack[('WC', 'max')]:.0f}", f"{slack[('WC', 'min')]:.0f}",
                     f"{slack[('BC', 'max')]:.0f}", f"{slack[('BC', 'min')]:.0f}",
                     unrouted, str(drc), parasitics, "met" if met else "missed"))
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) if column > 1 else text.ljust(width)
                        for column, (text, width) in enumerate(zip(row, widths))))
    for failure in failures:
        print(f"failed: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
