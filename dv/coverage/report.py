#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import os
import sys

TARGET = 90.0

UNIT_ORDER = ["frontend", "dispatch", "search", "nodecache", "memory",
              "update_datapath", "update", "scanset", "common"]


def parse_dat(path, problems):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or "' " not in text:
                problems.append(f"{path}:{number}: line not understood")
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            try:
                fields["count"] = int(count)
            except ValueError:
                problems.append(f"{path}:{number}: count not understood")
                continue
            points.append(fields)
    return points


def unit_of(path, units, prefix="fx_"):
    name = os.path.basename(path)
    if name.startswith(prefix):
        name = name[len(prefix):]
    for unit in sorted(units, key=len, reverse=True):
        if name == unit + ".sv" or name.startswith(unit + "_"):
            return unit
    return "common"


def read_exclusions(path, problems):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.split("\t")
            if len(cells) != 4 or not all(cell.strip() for cell in cells):
                problems.append(f"{path}:{number}: needs file, kind, source text and reason, "
                                "separated by tabs")
                continue
            file, kind, match, reason = (cell.strip() for cell in cells)
            if kind not in ("line", "branch", "both"):
                problems.append(f"{path}:{number}: kind must be line, branch or both")
                continue
            rules.append({"where": f"{path}:{number}", "file": file, "kind": kind,
                          "match": match, "reason": reason, "used": 0})
    return rules


def source_lines(path, cache):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = None
    return cache[path]


def spans(numbers):
    numbers = sorted(set(numbers))
    groups = []
    for number in numbers:
        if groups and number <= groups[-1][1] + 3:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return groups


def span_lines(span, line):
    numbers = set()
    for part in str(span).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            numbers.update(range(int(first), int(last) + 1))
        elif part.strip():
            numbers.add(int(part))
    return numbers or {line}


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--rtl", default="rtl/", help="only points in files under this folder count")
    parser.add_argument("--file-prefix", default="fx_",
                        help="file name prefix in front of the unit name")
    parser.add_argument("--cover-points", action="store_true",
                        help="the top-level testbench ran, so its covergroup must be present")
    parser.add_argument("--uncovered", help="file for the full list of uncovered points")
    args = parser.parse_args()

    problems = []
    units = args.units.split()
    points = parse_dat(args.dat, problems)
    rules = read_exclusions(args.exclusions, problems)
    cache = {}

    # Union over instances and tests, keyed by source position
    merged = collections.OrderedDict()
    covergroups = collections.OrderedDict()
    for point in points:
        kind = point.get("t")
        file = point.get("f", "")
        if kind == "covergroup":
            name = (point.get("page", "").split("/", 1)[-1], point.get("h", "").split(".", 1)[-1])
            covergroups[name] = covergroups.get(name, 0) + point["count"]
            continue
        if kind not in ("line", "branch") or not file.startswith(args.rtl):
            continue
        key = (file, int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
        if key not in merged:
            merged[key] = {"count": 0, "span": point.get("S", point.get("l", ""))}
        merged[key]["count"] += point["count"]

    # Exclusions by file and source text, so they follow the line when code moves
    excluded = {}
    for key in merged:
        file, line, _, kind, _ = key
        text = source_lines(file, cache)
        if text is None:
            problems.append(f"{file}: source not readable for the exclusions")
            continue
        body = text[line - 1] if 0 < line <= len(text) else ""
        for rule in rules:
            if rule["file"] == file and rule["kind"] in (kind, "both") and rule["match"] in body:
                excluded[key] = rule
                rule["used"] += 1
                break
    for rule in rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no coverage point "
                            f"({rule['file']}: {rule['match']})")

    # Lines are the source lines of statement blocks, branches are if and ?:
    # arms (an if without else has an empty else arm) and case items
    table = {unit: {"line": [0, 0], "branch": [0, 0]} for unit in units + ["common"]}
    line_hits = collections.defaultdict(dict)
    uncovered = collections.defaultdict(set)
    for key, value in merged.items():
        if key in excluded:
            continue
        file, line, _, kind, what = key
        unit = unit_of(file, units, args.file_prefix)
        table.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        for number in span_lines(value["span"], line):
            line_hits[file][number] = line_hits[file].get(number, 0) + value["count"]
        if kind == "branch" or what == "case":
            table[unit]["branch"][1] += 1
            if value["count"]:
                table[unit]["branch"][0] += 1
            else:
                uncovered[file].add(line)
    for file, lines in line_hits.items():
        row = table[unit_of(file, units, args.file_prefix)]["line"]
        row[1] += len(lines)
        row[0] += sum(1 for count in lines.values() if count)
        uncovered[file].update(number for number, count in lines.items() if not count)

    print(f"Line and branch coverage of {args.rtl}")
    print(f"{'unit':<16} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    total = {"line": [0, 0], "branch": [0, 0]}
    order = [unit for unit in UNIT_ORDER if unit in table] + \
        [unit for unit in table if unit not in UNIT_ORDER]
    for unit in order:
        row = table[unit]
        if row["line"][1] == 0 and row["branch"][1] == 0:
            problems.append(f"unit {unit}: no coverage points in the merged data")
        for kind in total:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        print(f"{unit:<16} {row['line'][0]:>7}/{row['line'][1]:<7} "
              f"{percent(*row['line']):>6.1f}   {row['branch'][0]:>7}/{row['branch'][1]:<7} "
              f"{percent(*row['branch']):>6.1f}")
    print(f"{'total':<16} {total['line'][0]:>7}/{total['line'][1]:<7} "
          f"{percent(*total['line']):>6.1f}   {total['branch'][0]:>7}/{total['branch'][1]:<7} "
          f"{percent(*total['branch']):>6.1f}")
    print(f"excluded points: {len(excluded)} by {len(rules)} rules")

    # Largest uncovered areas, by file
    print()
    print("Largest uncovered areas")
    ranked = sorted(((file, missed) for file, missed in uncovered.items() if missed),
                    key=lambda item: -len(item[1]))
    for file, missed in ranked[:12]:
        groups = spans(missed)
        groups.sort(key=lambda group: -(group[1] - group[0]))
        shown = ", ".join(f"{a}-{b}" if a != b else f"{a}" for a, b in groups[:6])
        print(f"  {file}: {len(missed)} lines, at {shown}")
    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for file, missed in sorted(uncovered.items()):
                text = source_lines(file, cache) or []
                for line in sorted(missed):
                    body = text[line - 1].strip() if 0 < line <= len(text) else ""
                    handle.write(f"{file}:{line}\t{body}\n")

    # Cover points of the verification plan
    print()
    print("Cover points of the verification plan")
    if covergroups:
        hit = sum(1 for count in covergroups.values() if count)
        print(f"  {hit}/{len(covergroups)} bins hit ({percent(hit, len(covergroups)):.1f}%)")
        missed = [name for name, count in covergroups.items() if not count]
        for group, name in missed:
            print(f"  not hit: {group}.{name}")
        if missed:
            problems.append(f"{len(missed)} cover-point bins not hit")
    elif args.cover_points:
        problems.append("no covergroup bins in the merged data")
    else:
        print("  not measured, the top-level testbench did not run")

    print()
    for kind, label in (("line", "line"), ("branch", "branch")):
        value = percent(*total[kind])
        verdict = "met" if value >= TARGET else "MISSED"
        print(f"total {label} coverage {value:.1f}% against {TARGET:.0f}%: {verdict}")
        if value < TARGET:
            problems.append(f"total {label} coverage {value:.1f}% is under {TARGET:.0f}%")
    for problem in problems:
        print(f"ERROR: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
