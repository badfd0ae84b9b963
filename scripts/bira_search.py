#!/usr/bin/env python3
"""Exhaustive redundancy verdicts for fail maps."""

import argparse
import itertools
import sys

try:
    import numpy as np
except ImportError:
    sys.exit("bira_search: NumPy is missing (install python3-numpy)")

FREE, LOADED, KEPT, DEFECTIVE = range(4)
VERDICTS = ["clean", "repairable", "spares exhausted", "unrepairable"]


def choices(count, pick):
    """Every way to place `pick` spares on `count` lines, as a boolean line mask."""
    pick = min(pick, count)
    combos = list(itertools.combinations(range(count), pick))
    mask = np.zeros((len(combos), count), dtype=bool)
    for n, combo in enumerate(combos):
        mask[n, list(combo)] = True
    return mask


def covers(points, spare_rows, spare_cols):
    """True when some placement of the spares covers every point."""
    if not points:
        return True
    rows, point_row = np.unique([p[0] for p in points], return_inverse=True)
    bits, point_bit = np.unique([p[1] for p in points], return_inverse=True)

    # Only lines that hold a point matter, and a spare never hurts
    row_hit = choices(len(rows), spare_rows)[:, point_row]
    bit_hit = choices(len(bits), spare_cols)[:, point_bit]
    covered = row_hit[:, None, :] | bit_hit[None, :, :]
    return bool(covered.all(axis=2).any())


def verdict(spare_rows, spare_cols, states, points):
    if not points:
        return 0
    row_states = states[:spare_rows]
    col_states = states[spare_rows:]
    kept_rows = {line for state, line in row_states if state == KEPT}
    kept_bits = {line for state, line in col_states if state == KEPT}
    free_rows = sum(state == FREE for state, _ in row_states)
    free_cols = sum(state == FREE for state, _ in col_states)

    # Points on kept lines are covered, loaded spares cover nothing
    open_points = [p for p in points if p[0] not in kept_rows and p[1] not in kept_bits]
    if covers(open_points, free_rows, free_cols):
        return 1
    if covers(points, spare_rows, spare_cols):
        return 2
    return 3


def parse(line):
    fields = [int(f) for f in line.split()]
    index, spare_rows, spare_cols = fields[:3]
    spares = spare_rows + spare_cols
    states = [tuple(fields[3 + 2 * s:5 + 2 * s]) for s in range(spares)]
    at = 3 + 2 * spares
    count = fields[at]
    points = [tuple(fields[at + 1 + 2 * p:at + 3 + 2 * p]) for p in range(count)]
    return index, spare_rows, spare_cols, states, points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("maps")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    tally = [0] * len(VERDICTS)
    with open(args.maps) as maps, open(args.output, "w") as out:
        for number, line in enumerate(maps):
            if not line.strip():
                continue
            index, spare_rows, spare_cols, states, points = parse(line)
            result = verdict(spare_rows, spare_cols, states, points)
            tally[result] += 1
            out.write(f"{index} {result}\n")
            if (number + 1) % 1000 == 0:
                print(f"bira_search: {number + 1} maps searched")

    total = sum(tally)
    print(f"bira_search: {total} maps, " + ", ".join(
        f"{VERDICTS[v]} {tally[v]}" for v in range(len(VERDICTS))))
    print(f"bira_search: wrote {args.output}")


if __name__ == "__main__":
    main()
