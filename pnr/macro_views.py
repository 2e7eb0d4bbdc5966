#!/usr/bin/env python3
"""Copy a macro's LEF view with its M4 obstruction widened to the whole macro.

The register-file views obstruct M4 only from 0.1 um inside their side edges,
while their signal pins sit in that strip, 0.024 um from the ends of the M4
power straps. The router takes the strip as routing space and leaves spacing
faults there that it cannot clear. The fakeram7 views obstruct M4 over the
whole macro, so their pins are reached from outside the edge, and the copy
does the same.

usage: macro_views.py SOURCE OUTPUT
"""
import re
import sys
from pathlib import Path

LAYER = "M4"


def widen(text, source):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, flags=re.M)
    if not size:
        raise SystemExit(f"{source}: no SIZE")
    width, height = size.groups()

    lines = text.splitlines()
    output = []
    in_obstruction = False
    in_layer = False
    widened = 0
    for line in lines:
        words = line.split()
        if words[:1] == ["OBS"]:
            in_obstruction = True
        elif in_obstruction and words[:1] == ["END"]:
            in_obstruction = False
            in_layer = False
        elif in_obstruction and words[:1] == ["LAYER"]:
            in_layer = words[1] == LAYER
            output.append(line)
            if in_layer:
                indent = line[:len(line) - len(line.lstrip())]
                output.append(f"{indent}RECT 0 0 {width} {height} ;")
                widened += 1
            continue
        if in_layer and words[:1] == ["RECT"]:
            continue
        output.append(line)

    if widened != 1:
        raise SystemExit(f"{source}: expected one {LAYER} obstruction, found {widened}")
    return "\n".join(output) + "\n"


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip())
        return 2
    source = Path(sys.argv[1])
    output = Path(sys.argv[2])
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(widen(source.read_text(), source))
    return 0


if __name__ == "__main__":
    sys.exit(main())
