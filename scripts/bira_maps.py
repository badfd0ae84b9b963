#!/usr/bin/env python3
"""Random fail maps for the redundancy analysis target."""

import argparse
import random

FREE, LOADED, KEPT, DEFECTIVE = range(4)


def spare_states(rng, spares, row_pool, bit_pool, is_row):
    # Most maps start from fresh spares
    if rng.random() < 0.6:
        return [(FREE, 0)] * spares
    # Spares of one kind hold distinct lines
    pool = list(dict.fromkeys(row_pool if is_row else bit_pool))
    rng.shuffle(pool)
    states = []
    for _ in range(spares):
        state = rng.choices([FREE, LOADED, KEPT, DEFECTIVE], [4, 3, 2, 2])[0]
        if state == FREE or not pool:
            states.append((FREE, 0))
        else:
            states.append((state, pool.pop()))
    return states


def draw_points(rng, args, row_pool, bit_pool):
    cam = 2 * args.rows * args.cols
    points = set()

    # Single cells, clustered on a few rows and bits
    for _ in range(rng.randint(0, cam + 4)):
        points.add((rng.choice(row_pool), rng.choice(bit_pool)))

    # Failing wordlines and stuck I/Os
    for _ in range(rng.choice([0, 0, 1, 1, 2, 3])):
        if rng.random() < 0.5:
            row = rng.choice(row_pool)
            for _ in range(rng.randint(2, 12)):
                points.add((row, rng.choice(bit_pool + [rng.randrange(args.bits)])))
        else:
            bit = rng.choice(bit_pool)
            for _ in range(rng.randint(2, 8)):
                points.add((rng.choice(row_pool + [rng.randrange(args.lines)]), bit))
    return sorted(points)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=5000)
    parser.add_argument("--rows", type=int, default=2, help="spare rows")
    parser.add_argument("--cols", type=int, default=2, help="spare columns")
    parser.add_argument("--lines", type=int, default=1 << 14, help="row lines {bank, row}")
    parser.add_argument("--bits", type=int, default=144, help="data bits")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    print(f"bira_maps: drawing {args.count} maps, seed {args.seed}, "
          f"{args.rows} spare rows and {args.cols} spare columns")
    with open(args.output, "w") as out:
        for index in range(args.count):
            row_pool = [rng.randrange(args.lines) for _ in range(rng.randint(1, 8))]
            bit_pool = [rng.randrange(args.bits) for _ in range(rng.randint(1, 8))]

            # Keep rows and bits at both ends of the address range in play
            if rng.random() < 0.1:
                row_pool.append(rng.choice([0, args.lines - 1]))
                bit_pool.append(rng.choice([0, args.bits - 1]))

            states = (spare_states(rng, args.rows, row_pool, bit_pool, True)
                      + spare_states(rng, args.cols, row_pool, bit_pool, False))
            points = [] if rng.random() < 0.05 else draw_points(
                rng, args, row_pool, bit_pool)

            fields = [index, args.rows, args.cols]
            for state, line in states:
                fields += [state, line]
            fields.append(len(points))
            for row, bit in points:
                fields += [row, bit]
            out.write(" ".join(str(f) for f in fields) + "\n")
    print(f"bira_maps: wrote {args.output}")


if __name__ == "__main__":
    main()
