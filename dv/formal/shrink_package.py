#!/usr/bin/env python3
import re
import sys


def main():
    path = sys.argv[1]
    source = open(path).read()
    for setting in sys.argv[2:]:
        name, value = setting.split("=", 1)
        pattern = re.compile(r"(localparam\b[^=;]*\b" + re.escape(name) + r"\s*=\s*)[^;]+;")
        matches = pattern.findall(source)
        if len(matches) != 1:
            sys.exit(f"shrink_package: {name} found {len(matches)} times in {path}")
        source = pattern.sub(lambda match: match.group(1) + value + ";", source)
        print(f"shrink_package: {name} = {value}")
    open(path, "w").write(source)


main()
