#!/usr/bin/env python3
"""Layout sign-off check of one unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"check: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def corner_slacks(text):
    """Return the worst slack of every corner and check of the corner report."""
    slacks = {}
    section = None
    for line in text.splitlines():
        match = re.match(r"corner (\S+) (setup|hold|crossing \S+ \S+)$", line)
        if match:
            section = (match.group(1), match.group(2))
            slacks[section] = []
            continue
        match = re.search(r"(-?\d+\.\d+) \((MET|VIOLATED)\)\s*$", line)
        if match:
            if section is None:
                fail(f"slack outside a corner section: {line}")
            slacks[section].append(float(match.group(1)))
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            values = slacks.get((corner, check))
            if not values:
                fail(f"no {check} slack for corner {corner} in the corner report")
            worst[(corner, check)] = min(values)
    return worst, slacks


def crossing_slacks(text, slacks):
    """Return the worst slack between two clocks of every corner, or None."""
    match = re.search(r"^clocks (\d+)$", text, re.M)
    if not match:
        fail("no clock count in the corner report")
    clocks = int(match.group(1))
    worst = {}
    for corner in CORNERS:
        pairs = [key[1] for key in slacks if key[0] == corner and key[1].startswith("crossing")]
        if len(pairs) != clocks * (clocks - 1):
            fail(f"{len(pairs)} clock pairs for corner {corner} in the corner report")
        for pair in pairs:
            if not slacks[(corner, pair)]:
                fail(f"no timed path for {pair} at corner {corner}")
        worst[corner] = min((min(slacks[(corner, pair)]) for pair in pairs), default=None)
    return worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--synth", type=Path, required=True)
    parser.add_argument("--seconds", type=Path, required=True)
    parser.add_argument("--summary", type=Path, required=True)
    args = parser.parse_args()

    # Read the synthesis figures
    synth = read(args.synth).split()
    synth = dict(zip(synth[0::2], synth[1::2]))
    for key in ("top", "cells", "area"):
        if key not in synth:
            fail(f"no {key} in {args.synth}")
    print(f"check: {synth['top']}, {synth['cells']} cells after synthesis")

    # Read the worst slack of each corner
    corners = read(args.reports / "6_corners.rpt")
    worst, slacks = corner_slacks(corners)
    crossing = crossing_slacks(corners, slacks)

    # Read the routing status
    match = re.search(r"^nets routed (\d+) unrouted (\d+)$", corners, re.M)
    if not match:
        fail("no net count in the corner report")
    routed, unrouted = int(match.group(1)), int(match.group(2))

    # Read the router's violation count and its report
    route = json.loads(read(args.logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route:
        fail("no violation count in the detailed route metrics")
    drc = int(route["detailedroute__route__drc_errors"])
    drc_report = read(args.reports / "5_route_drc.rpt")
    drc_listed = len(re.findall(r"^violation type", drc_report, re.M))
    if drc_report.strip() and drc_listed == 0:
        fail("violation report not empty but no violation could be read")

    # Read the final cell count, area and flow errors
    final = json.loads(read(args.logs / "6_report.json"))
    for key in ("finish__design__instance__count__stdcell",
                "finish__design__instance__area__stdcell",
                "finish__design__die__area",
                "finish__flow__errors__count"):
        if key not in final:
            fail(f"no {key} in the final metrics")
    seconds = read(args.seconds).strip()

    figures = {
        "top": synth["top"],
        "synth_cells": synth["cells"],
        "synth_area": synth["area"],
        "cells": final["finish__design__instance__count__stdcell"],
        "area": f"{final['finish__design__instance__area__stdcell']:.1f}",
        "die_area": f"{final['finish__design__die__area']:.1f}",
    }
    for (corner, check), slack in worst.items():
        figures[f"{check}_{corner}"] = f"{slack:.1f}"
    for corner, slack in crossing.items():
        figures[f"crossing_{corner}"] = "none" if slack is None else f"{slack:.1f}"
    figures.update({
        "drc": max(drc, drc_listed),
        "nets_routed": routed,
        "nets_unrouted": unrouted,
        "flow_seconds": seconds,
    })
    args.summary.write_text(" ".join(f"{k} {v}" for k, v in figures.items()) + "\n")
    for key, value in figures.items():
        print(f"check: {key:14} {value}")

    # Judge the layout
    errors = []
    if routed == 0 or unrouted:
        errors.append(f"{unrouted} nets unrouted")
    if drc or drc_listed:
        errors.append(f"{max(drc, drc_listed)} router violations")
    if final["finish__flow__errors__count"]:
        errors.append("the flow logged errors")
    for (corner, check), slack in worst.items():
        if slack < 0:
            errors.append(f"{check} slack {slack:.1f} ps at {corner}")
    for corner, slack in crossing.items():
        if slack is not None and slack < 0:
            errors.append(f"crossing slack {slack:.1f} ps at {corner}")
    if errors:
        fail(", ".join(errors))
    print("check: passed")


if __name__ == "__main__":
    main()
