#!/usr/bin/env python3
"""Coverage merge and report"""

import argparse
import collections
import os
import subprocess
import sys

TARGET = 90.0

# Units whose file names do not start with the unit's name
UNIT_ALIASES = {"dgen": "collar", "agen": "march", "rbus": "group", "ram": "lib", "sync": "lib"}


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    words = stem.split("_")
    name = words[1] if len(words) > 1 else stem
    return UNIT_ALIASES.get(name, name)


def read_exclusions(path):
    exclusions = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"coverage: {path}:{number}: expected file, line and reason separated by tabs")
            exclusions[(fields[0], int(fields[1]))] = fields[2]
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--uncovered", help="list of the points never reached")
    parser.add_argument("--optional", nargs="*", default=[], help="runs of known issues, used if present")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # Report on the runs that left a file, but fail if any is missing
    missing = [path for path in args.data if not os.path.isfile(path)]
    present = [path for path in args.data + args.optional if os.path.isfile(path)]
    for path in missing:
        print(f"coverage: missing {path}")
    if not present:
        print("coverage: FAILED, no coverage file")
        return 1

    # Merge every run
    print(f"coverage: merging {len(present)} coverage files")
    subprocess.run(["verilator_coverage", "-write", args.out] + present, check=True)

    # Sum the counts of each point over the instances, RTL lines and branches
    # and the cover properties of the checkers
    counts = collections.Counter()
    covers = collections.Counter()
    with open(args.out) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            point = parse_point(key)
            path = point.get("f", "")
            if point.get("t") == "user" and path.startswith("dv/sva/"):
                covers[(path, int(point["l"]), point.get("o", ""))] += int(count)
                continue
            if not path.startswith("rtl/"):
                continue
            kind = "branch" if point["t"] == "branch" else "line"
            counts[(point["f"], int(point["l"]), int(point.get("n", 0)), kind, point.get("o", ""))] += int(count)
    if not counts:
        print("coverage: FAILED, no RTL coverage point in the merged data")
        return 1

    # Drop excluded lines, refusing an exclusion that matches nothing
    exclusions = read_exclusions(args.exclusions)
    used = set()
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for (path, line, column, kind, comment), count in sorted(counts.items()):
        if (path, line) in exclusions:
            used.add((path, line))
            continue
        slot = 0 if kind == "line" else 2
        for name in (unit_of(path), "total"):
            totals[name][slot] += 1
            totals[name][slot + 1] += count > 0
        if count == 0:
            uncovered.append(f"{path}:{line}:{column} {kind} {comment}")
    # Check every cover property, the excluded ones aside
    covers_hit = 0
    covers_counted = 0
    covers_missed = []
    for (path, line, name), count in sorted(covers.items()):
        if (path, line) in exclusions:
            used.add((path, line))
            continue
        covers_counted += 1
        covers_hit += count > 0
        if count == 0:
            covers_missed.append(f"{path}:{line} cover {name}")
    stale = sorted(set(exclusions) - used)
    for path, line in stale:
        print(f"coverage: exclusion {path}:{line} matches no coverage point")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(covers_missed + uncovered) + "\n")

    # Report per unit against the target
    failed = bool(stale) or bool(missing)
    print(f"{'Unit':<10} {'Lines':>17} {'Line %':>7} {'Branches':>17} {'Branch %':>9}")
    for name in sorted(totals, key=lambda unit: (unit == "total", unit)):
        lines, lines_hit, branches, branches_hit = totals[name]
        line_pct = 100.0 * lines_hit / lines if lines else 100.0
        branch_pct = 100.0 * branches_hit / branches if branches else 100.0
        low = line_pct < TARGET or branch_pct < TARGET
        failed |= low
        print(f"{name:<10} {lines_hit:>7} of {lines:<6} {line_pct:>6.1f}% "
              f"{branches_hit:>7} of {branches:<6} {branch_pct:>8.1f}%{'  below target' if low else ''}")
    print(f"Cover properties: {covers_hit} of {covers_counted} reached")
    for text in covers_missed:
        print(f"coverage: never reached {text}")
    if not covers:
        print("coverage: no cover property in the merged data")
    failed |= bool(covers_missed) or not covers
    print(f"coverage: {len(exclusions)} exclusions, {len(uncovered)} points never reached")
    if missing:
        print(f"coverage: {len(missing)} of {len(args.data)} coverage files missing, figures are partial")
    print(f"coverage: {'FAILED' if failed else 'PASS'}, target {TARGET:.0f}% of lines and branches in every unit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
