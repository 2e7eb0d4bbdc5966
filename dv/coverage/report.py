#!/usr/bin/env python3

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
FIGURE_TYPES = ("line", "branch")
KEY_SPLIT = re.compile("\001([^\002]*)\002([^\001]*)")


class Failures:
    def __init__(self):
        self.items = []

    def add(self, text):
        self.items.append(text)
        print(f"FAIL {text}")


def read_list(path, fields):
    """Lines of a plain list file, blank lines and # comments skipped, split into fields."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = re.split(r"\s+", line.strip(), maxsplit=fields - 1) if fields > 1 else [line.strip()]
            rows.append((number, parts))
    return rows


def file_list(root, path, seen=None):
    """Source files of a Verilator file list, followed through -F and -f."""
    seen = set() if seen is None else seen
    files = []
    base = os.path.dirname(path)
    with open(path, encoding="utf-8") as handle:
        tokens = handle.read().split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            nested = os.path.normpath(os.path.join(base if token == "-F" else root, tokens[index + 1]))
            if nested not in seen:
                seen.add(nested)
                files += file_list(root, nested, seen)
            index += 2
            continue
        if not token.startswith(("-", "+")):
            files.append(os.path.normpath(os.path.join(base, token)))
        index += 1
    return files


def repo_path(root, name, cache):
    """Path of a recorded source file relative to the repository, or None outside it."""
    if name in cache:
        return cache[name]
    result = None
    normal = os.path.normpath(name)
    for match in re.finditer(r"(?:^|/)(?=((?:rtl|dv)/.+)$)", normal):
        candidate = match.group(1)
        if os.path.isfile(os.path.join(root, candidate)):
            result = candidate
            break
    cache[name] = result
    return result


def read_points(path):
    """Points of a coverage database as (keys, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("' ")
            keys = dict(KEY_SPLIT.findall(line[3:end]))
            points.append((keys, int(line[end + 2:])))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for keys, count in points:
            text = "".join(f"\001{key}\002{value}" for key, value in keys.items())
            handle.write(f"C '{text}' {count}\n")


def merge(inputs, output):
    """Merge databases with verilator_coverage, a few hundred files at a time."""
    if not inputs:
        return False
    chunk = 200
    parts = []
    for start in range(0, len(inputs), chunk):
        part = f"{output}.part{len(parts)}"
        subprocess.run(["verilator_coverage", "--write", part] + inputs[start:start + chunk], check=True)
        parts.append(part)
    subprocess.run(["verilator_coverage", "--write", output] + parts, check=True)
    for part in parts:
        os.remove(part)
    return True


def percent(hit, total):
    return 100.0 * hit / total if total else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    here = os.path.join(root, "dv", "coverage")
    failures = Failures()

    # data of every suite, named after the program's path below the build folder of dv/run_tests.sh
    print("== coverage databases")
    names = [os.path.basename(path) for path in glob.glob(os.path.join(out, "data", "*.dat"))]
    expected = [(f"unit {suite}", f"unit-{suite}-")
                for suite in sorted(os.path.basename(os.path.dirname(script))
                                    for script in glob.glob(os.path.join(root, "dv", "unit", "*", "run.sh")))]
    expected += [(f"top level {build}", f"unit-top-{build}-") for build in ("ro", "rw")]
    for label, prefix in expected:
        count = sum(1 for name in names if name.startswith(prefix))
        print(f"{label}: {count} databases")
        if count == 0:
            failures.add(f"no coverage database from the {label} testbench")

    # every passing top-level run destroys its model, so it must have left a database
    for build in ("ro", "rw"):
        passed = 0
        for path in glob.glob(os.path.join(out, "build", "unit", "top", build, "logs", "*.log.rc")):
            with open(path, encoding="utf-8") as handle:
                passed += 1 if handle.read().strip() == "0" else 0
        count = sum(1 for name in names if name.startswith(f"unit-top-{build}-"))
        print(f"top level {build}: {passed} passing runs, {count} databases")
        if count < passed:
            failures.add(f"{passed - count} passing top-level runs of the {build} build left no database")
    inputs = sorted(glob.glob(os.path.join(out, "data", "*.dat")))
    instances = sorted(glob.glob(os.path.join(out, "data", "*.inst")))
    merged = os.path.join(out, "merged.dat")
    merged_instances = os.path.join(out, "merged_instances.dat")
    if not merge(inputs, merged) or not merge(instances, merged_instances):
        failures.add("no coverage database to merge")
        return 1

    # product sources
    product = set()
    for name in ("vgd_ro.f", "vgd_rw.f"):
        for path in file_list(os.path.join(root, "rtl"), os.path.join(root, "rtl", name)):
            relative = os.path.relpath(path, root)
            if relative.startswith("rtl/"):
                product.add(relative)

    # exclusions, each tied to the source text of its first line so that it cannot drift
    exclusions = []
    for number, parts in read_list(os.path.join(here, "exclusions"), 1):
        fields = [field.strip() for field in parts[0].split("|")]
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?", fields[0])
        if not match or len(fields) != 3 or not fields[2]:
            failures.add(f"exclusions line {number}: want 'rtl/FILE:LINE[-LINE] | first line | reason'")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        source = os.path.join(root, match.group(1))
        text = ""
        if os.path.isfile(source):
            with open(source, encoding="utf-8", errors="replace") as handle:
                lines = handle.read().split("\n")
            text = lines[first - 1].strip() if first <= len(lines) else ""
        if text != fields[1]:
            failures.add(f"exclusions line {number}: {fields[0]} reads '{text}', not '{fields[1]}'")
            continue
        exclusions.append({"file": match.group(1), "first": first, "last": last, "reason": fields[2],
                           "points": 0, "hits": 0, "number": number})

    # line and branch points of the product sources, instances and builds merged
    cache = {}
    totals = collections.defaultdict(int)
    filtered = []
    unknown = set()
    for keys, count in read_points(merged):
        kind = keys.get("t", "")
        if kind not in FIGURE_TYPES:
            continue
        path = repo_path(root, keys.get("f", ""), cache)
        if path is None:
            unknown.add(keys.get("f", ""))
            continue
        if path not in product:
            continue
        unit = path.split("/")[1]
        normal = {"f": path, "l": keys.get("l", "0"), "n": keys.get("n", "0"), "t": kind,
                  "page": f"v_{kind}/{unit}", "o": keys.get("o", "")}
        if "S" in keys:
            normal["S"] = keys["S"]
        normal["h"] = unit
        filtered.append((normal, count))
    for name in sorted(unknown):
        if "/rtl/" in name or name.startswith("rtl/"):
            failures.add(f"recorded source {name} not found in the repository")

    # sum points that differ only by instance or build
    summed = collections.OrderedDict()
    for keys, count in filtered:
        ident = tuple(keys.items())
        summed[ident] = summed.get(ident, 0) + count
    final = []
    for ident, count in summed.items():
        keys = dict(ident)
        line = int(keys["l"])
        excluded = None
        for exclusion in exclusions:
            if exclusion["file"] == keys["f"] and exclusion["first"] <= line <= exclusion["last"]:
                excluded = exclusion
                break
        if excluded:
            excluded["points"] += 1
            excluded["hits"] += 1 if count else 0
        else:
            final.append((keys, count))
    product_db = os.path.join(out, "rtl.dat")
    write_points(product_db, final)
    for keys, count in final:
        unit = keys["h"]
        totals[(unit, keys["t"], "points")] += 1
        totals[(unit, keys["t"], "hit")] += 1 if count else 0

    print("== exclusions")
    for exclusion in exclusions:
        print(f"{exclusion['file']}:{exclusion['first']}-{exclusion['last']}: {exclusion['points']} points, "
              f"{exclusion['reason']}")
        if exclusion["points"] == 0:
            failures.add(f"exclusions line {exclusion['number']} matches no coverage point")
        if exclusion["hits"]:
            failures.add(f"exclusions line {exclusion['number']}: {exclusion['hits']} excluded points ran")

    # known shortfalls
    known = {}
    for number, parts in read_list(os.path.join(here, "known_shortfalls"), 2):
        if len(parts) < 2:
            failures.add(f"known_shortfalls line {number}: want 'FIGURE reason'")
            continue
        known[parts[0]] = parts[1]
    used = set()

    def judge(figure, value, text):
        if value is None:
            print(f"{text}  no points")
            return
        if value >= TARGET:
            print(f"{text}")
            if figure in known:
                print(f"     listed as a known shortfall but met: {figure}")
            return
        if figure in known:
            used.add(figure)
            print(f"{text}  below {TARGET:.0f}%, known shortfall: {known[figure]}")
            return
        print(f"{text}  below {TARGET:.0f}%")
        failures.add(f"{figure} {value:.1f}% below {TARGET:.0f}%")

    print("== line and branch coverage of the RTL under rtl/ (points hit / points)")
    units = sorted({unit for unit, _, _ in totals})
    for unit in units + ["total"]:
        figures = []
        for kind in FIGURE_TYPES:
            if unit == "total":
                points = sum(totals[(u, kind, "points")] for u in units)
                hit = sum(totals[(u, kind, "hit")] for u in units)
            else:
                points = totals[(unit, kind, "points")]
                hit = totals[(unit, kind, "hit")]
            figures.append((kind, hit, points, percent(hit, points)))
        for kind, hit, points, value in figures:
            shown = f"{value:5.1f}%" if value is not None else "  n/a "
            judge(f"{unit}.{kind}", value, f"{unit:6} {kind:6} {shown} ({hit}/{points})")

    # the same total as verilator_coverage counts it
    summary = subprocess.run(["verilator_coverage", "--report", "summary", product_db],
                             capture_output=True, text=True, check=False)
    for kind in FIGURE_TYPES:
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", summary.stdout, re.M)
        points = sum(totals[(u, kind, "points")] for u in units)
        hit = sum(totals[(u, kind, "hit")] for u in units)
        if not match:
            failures.add(f"verilator_coverage summary has no {kind} line")
        elif (int(match.group(1)), int(match.group(2))) != (hit, points):
            failures.add(f"verilator_coverage counts {kind} {match.group(1)}/{match.group(2)}, "
                         f"this report {hit}/{points}")
    annotate = os.path.join(out, "annotate")
    result = subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                             "--annotate-all", product_db], cwd=root, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        failures.add(f"verilator_coverage --annotate failed: {result.stderr.strip()[:200]}")
    else:
        print(f"annotated sources in {annotate}")

    # cover points of the test plan, by the label of their cover property
    print("== cover points of the test plan (hits)")
    covers = []
    for keys, count in read_points(merged_instances):
        if keys.get("t") != "user":
            continue
        path = repo_path(root, keys.get("f", ""), cache)
        label = keys.get("o", "")
        hier = keys.get("h", "")
        if hier.endswith("." + label):
            hier = hier[:-len(label) - 1]
        covers.append((path, int(keys.get("l", "0")), label, hier, count))
    claimed = set()
    for number, parts in read_list(os.path.join(here, "cover_points"), 4):
        if len(parts) < 4 or parts[2] not in ("each", "sum"):
            failures.add(f"cover_points line {number}: want 'NAME FILE each|sum LABEL'")
            continue
        name, path, mode, label = parts
        matches = [cover for cover in covers if cover[0] == path and cover[2] == label]
        if not matches:
            print(f"{name}: no cover property {label} of {path} in the database")
            if f"cover:{name}" in known:
                used.add(f"cover:{name}")
                print(f"{name}: known shortfall: {known['cover:' + name]}")
            else:
                failures.add(f"cover point {name} not found in the coverage database")
            continue
        claimed.update(matches)
        if mode == "sum":
            groups = {"": sum(cover[4] for cover in matches)}
        else:
            groups = collections.defaultdict(int)
            for cover in matches:
                groups[cover[3]] += cover[4]
        unlisted = []
        for where, count in sorted(groups.items()):
            print(f"{name}{' ' + where if where else ''}: {count}")
            if count:
                continue
            # a shortfall is listed for the cover point, or for one instance by the end of its path
            listed = [figure for figure in known
                      if figure == f"cover:{name}"
                      or (where and figure.startswith(f"cover:{name}@") and where.endswith("." + figure.split("@", 1)[1]))]
            if listed:
                used.update(listed)
                print(f"     known shortfall: {known[listed[0]]}")
            else:
                unlisted.append(where)
        if unlisted:
            failures.add(f"cover point {name} unhit in {len(unlisted)} of {len(groups)} places")
    others = [cover for cover in covers if cover not in claimed]
    if others:
        print("== other cover properties (not in the test plan)")
        for path, line, label, hier, count in sorted(others, key=lambda cover: (str(cover[0]), cover[1], cover[3])):
            print(f"{path}:{line} {label} {hier}: {count}")

    for figure in sorted(set(known) - used):
        if not any(figure == f"{u}.{k}" for u in units + ["total"] for k in FIGURE_TYPES) \
                and not figure.startswith("cover:"):
            failures.add(f"known_shortfalls names {figure}, which is no figure of this report")

    print()
    if failures.items:
        print(f"coverage: {len(failures.items)} checks failed")
        return 1
    print("coverage: every figure met or listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
