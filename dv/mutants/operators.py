#!/usr/bin/env python3
"""Fault operators for the mutant table, used by draw.sh and run.sh."""

import random
import re
import sys
from pathlib import Path

SKIP_WORDS = re.compile(
    r"\b(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|bit|int|genvar|"
    r"assert|assume|cover|property|endproperty|sequence|function|endfunction|task|endtask|interface|modport)\b"
    r"|\$(error|display|fatal|warning|info)|`"
)
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")
ASSIGN_CONSTANT = re.compile(r"^\s*[\w.\[\]:+-]+\s*<=\s*('[01]|\d*'[sS]?[bdhBDH][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*)\s*;\s*$")
SIZED = re.compile(r"(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F_]+)")
BARE = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")
FILL = re.compile(r"(?<![\w\d])'([01])(?![\w])")
EQUALITY = re.compile(r"(?<![=!<>])(==|!=)(?!=)")
LOGICAL = re.compile(r"&&|\|\|")
LESS = re.compile(r"(?<![<=!>|-])<(?![<=])")
GREATER = re.compile(r"(?<![-=>|<])>(?![>=])")
IF_OPEN = re.compile(r"\bif\s*\(")
ENUM = re.compile(r"typedef\s+enum\b[^{]*\{([^}]*)\}", re.S)
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|\?|==|!=|&&|\|\||(?<![<=!>|-])<(?![<=])|(?<![-=>|<])>(?![>=])")
FLAG_TARGET = re.compile(
    r"^\s*(assign\s+)?[\w.]*?(valid|ready|enable|_en|busy|running|pending|done|start|stall|hold|grant|ack|last|"
    r"fire|accept|push|pop|take|issue|halt|error|fault|full|empty|stop|wait|go|kick|flush|hit|match|miss|found)\w*"
    r"(\[[^]]*\])?\s*<?="
)
CASE_ITEM = re.compile(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:\s*(begin\b|$)")
PARAMETER_OVERRIDE = re.compile(r"^\s*\.[A-Z][A-Z0-9_]*\s*\(")
ONE_BIT = re.compile(r"=\s*1'b[01]\s*;")
PLUS_MINUS = re.compile(r"(?<![+\-'\[:])\s([+-])\s(?![+\-:])")
BITWISE = re.compile(r"(?<![&|^~])([&|])(?![&|=])")


def code_part(line):
    return re.sub(r"/\*.*?\*/", lambda match: " " * len(match.group(0)), line.split("//", 1)[0])


def enum_members(paths):
    groups = []
    for path in paths:
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        for body in ENUM.findall(text):
            names = re.findall(r"\b([A-Z][A-Z0-9_]*)\b\s*(?:=[^,]*)?(?:,|$)", body.strip())
            if len(names) >= 2:
                groups.append(names)
    return groups


def outside_brackets(line, start):
    return line[:start].count("[") == line[:start].count("]")


def op_invert(line, context):
    match = IF_OPEN.search(code_part(line))
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(line)):
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            return line[:start] + "!(" + line[start:index] + ")" + line[index:]
    return None


def op_swap_eq(line, context):
    match = EQUALITY.search(code_part(line))
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return line[: match.start()] + other + line[match.end():]


def op_and_or(line, context):
    match = LOGICAL.search(code_part(line))
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "&&"
    return line[: match.start()] + other + line[match.end():]


def op_constant(line, context):
    code = code_part(line)
    for match in SIZED.finditer(code):
        if not outside_brackets(code, match.start()):
            continue
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) if width else None
        value = value + 1 if limit is None or value + 1 < limit else value - 1
        text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        literal = f"{width or ''}'{signed}{base}{text}"
        return line[: match.start()] + literal + line[match.end():]
    match = FILL.search(code)
    if match:
        other = "1" if match.group(1) == "0" else "0"
        return line[: match.start()] + "'" + other + line[match.end():]
    for match in BARE.finditer(code):
        if outside_brackets(code, match.start()):
            return line[: match.start()] + str(int(match.group(1)) + 1) + line[match.end():]
    return None


def op_plus_minus(line, context):
    code = code_part(line)
    for match in PLUS_MINUS.finditer(code):
        if outside_brackets(code, match.start()):
            other = "-" if match.group(1) == "+" else "+"
            return line[: match.start(1)] + other + line[match.end(1):]
    return None


def op_and_or_bits(line, context):
    code = code_part(line)
    for match in BITWISE.finditer(code):
        if outside_brackets(code, match.start()):
            other = "|" if match.group(1) == "&" else "&"
            return line[: match.start(1)] + other + line[match.end(1):]
    return None


def op_drop_reset(line, context):
    if context.get("in_reset") and ASSIGN_CONSTANT.match(code_part(line)):
        return re.match(r"^\s*", line).group(0) + ";"
    return None


def op_less(line, context):
    code = code_part(line)
    match = LESS.search(code)
    if match:
        return line[: match.start()] + "<=" + line[match.end():]
    match = GREATER.search(code)
    if match:
        return line[: match.start()] + ">=" + line[match.end():]
    return None


def op_swap_state(line, context):
    code = code_part(line)
    for names in context.get("enums", []):
        for index, name in enumerate(names):
            match = re.search(rf"\b{name}\b", code)
            if match:
                other = names[(index + 1) % len(names)]
                return line[: match.start()] + other + line[match.end():]
    return None


OPERATORS = {
    "invert-condition": op_invert,
    "swap-equality": op_swap_eq,
    "constant-by-one": op_constant,
    "swap-and-or": op_and_or,
    "drop-reset": op_drop_reset,
    "less-to-less-equal": op_less,
    "swap-state": op_swap_state,
    "swap-plus-minus": op_plus_minus,
    "swap-bitwise-and-or": op_and_or_bits,
}


def scan(root, files):
    package = sorted(Path(root).glob("rtl/pkg/*.sv"))
    shared = enum_members(package)
    for name in files:
        path = Path(root) / name
        enums = shared + enum_members([path])
        unit = Path(name).parts[1]
        in_reset = False
        in_typedef = False
        depth = 0
        reset_depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.rstrip("\n")
            code = code_part(line).strip()
            if re.search(r"\btypedef\b", code) and "}" not in code:
                in_typedef = True
            if in_typedef:
                in_typedef = "}" not in code
                continue

            # a reset branch runs from its begin to the matching end
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            if RESET_IF.search(code):
                depth += opened - closed
                if opened:
                    in_reset = True
                    reset_depth = depth
                continue
            depth += opened - closed
            if in_reset and (depth < reset_depth or closed and re.search(r"\belse\b", code)):
                in_reset = False
            if not code or "\t" in line or SKIP_WORDS.search(code) or re.fullmatch(r"(end|begin|else|endcase|end else begin)\b.*", code) and len(code) < 16:
                continue
            if PARAMETER_OVERRIDE.match(code):
                continue
            context = {"in_reset": in_reset, "enums": enums}
            usable = [name for name, operator in OPERATORS.items() if operator(line, context) not in (None, line)]
            if not usable:
                continue
            enum_hit = op_swap_state(line, context) is not None
            flag = FLAG_TARGET.search(code) or ONE_BIT.search(code) or CASE_ITEM.match(code)
            logic = "control" if in_reset or enum_hit or flag or CONTROL.search(code) else "data"
            yield unit, name, number, logic, usable, line, context


def candidates(root):
    files = [line.strip() for line in sys.stdin if line.strip()]
    for unit, name, number, logic, usable, line, context in scan(root, files):
        print(f"{unit}\t{name}\t{number}\t{logic}\t{','.join(usable)}")


def mutate(root, next_id, seed, tests_file):
    tests = {}
    for row in Path(tests_file).read_text().splitlines():
        if row.strip() and not row.startswith("#"):
            unit, test = row.split("\t")[:2]
            tests[unit] = test
    rows = [row.rstrip("\n").split("\t") for row in sys.stdin if row.strip()]
    files = sorted({row[1] for row in rows})
    lookup = {}
    for unit, name, number, logic, usable, line, context in scan(root, files):
        lookup[(name, number)] = (usable, line, context)
    identifier = int(next_id)
    for unit, name, number, logic, _ in rows:
        if unit not in tests:
            print(f"no test for unit {unit}", file=sys.stderr)
            return 1
        usable, line, context = lookup[(name, int(number))]
        chooser = random.Random(f"{seed}:{name}:{number}")
        operator = chooser.choice(usable)
        new = OPERATORS[operator](line, context)
        print(f"m{identifier}\t{unit}\t{name}\t{number}\t{line}\t{new}\t{operator}\t{logic}\t{tests[unit]}")
        identifier += 1
    return 0


def apply(path, number, old, new):
    lines = Path(path).read_text().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        moved = [position for position, line in enumerate(lines) if line == old]
        if len(moved) != 1:
            print(f"{path}:{number} no longer reads as the table's old text", file=sys.stderr)
            return 3
        print(f"{path}:{number} moved to line {moved[0] + 1}", file=sys.stderr)
        index = moved[0]
    lines[index] = new
    Path(path).write_text("\n".join(lines))
    return 0


def main(argv):
    if len(argv) >= 3 and argv[1] == "candidates":
        candidates(argv[2])
    elif len(argv) == 6 and argv[1] == "mutate":
        return mutate(argv[2], argv[3], argv[4], argv[5])
    elif len(argv) == 6 and argv[1] == "apply":
        return apply(argv[2], argv[3], argv[4], argv[5])
    else:
        print("usage: operators.py candidates ROOT | mutate ROOT ID SEED TESTS | apply FILE LINE OLD NEW",
              file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
