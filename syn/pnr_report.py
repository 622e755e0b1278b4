#!/usr/bin/env python3
import json
import os
import re
import sys

ROUTED = re.compile(r"^routed nets: (\d+) of (\d+)$")
CORNER = re.compile(r"^corner (\w+): worst setup slack (-?[\d.]+) ps, setup TNS (-?[\d.]+) ps, "
                    r"worst hold slack (-?[\d.]+) ps$")
COLUMNS = ["block", "routed nets", "DRC", "WC setup WNS (ps)", "WC setup TNS (ps)",
           "BC hold WNS (ps)", "cells", "macros", "area (um2)", "utilization", "result"]


class Missing(Exception):
    pass


def metric(path, key):
    try:
        with open(path) as handle:
            metrics = json.load(handle)
    except (OSError, ValueError) as error:
        raise Missing(f"{path}: {error}")
    if key not in metrics:
        raise Missing(f"{path}: no {key}")
    return metrics[key]


def signoff(path):
    routed, corners = None, {}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Missing(f"{path}: {error}")
    for line in lines:
        match = ROUTED.match(line)
        if match:
            routed = (int(match[1]), int(match[2]))
        match = CORNER.match(line)
        if match:
            corners[match[1]] = tuple(float(value) for value in match.groups()[1:])
        elif line.startswith("corner "):
            raise Missing(f"{path}: unparsed line '{line}'")
    if routed is None:
        raise Missing(f"{path}: no routed net count")
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise Missing(f"{path}: no slack for corner {corner}")
    return routed, corners


def block_row(work, block, nickname):
    logs = os.path.join(work, "logs", "asap7", nickname, "base")
    (routed, nets), corners = signoff(os.path.join(logs, "signoff.log"))
    drc = int(metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors"))
    final = os.path.join(logs, "6_report.json")
    cells = int(metric(final, "finish__design__instance__count__stdcell"))
    macros = int(metric(final, "finish__design__instance__count__macros"))
    area = float(metric(final, "finish__design__instance__area"))
    utilization = float(metric(final, "finish__design__instance__utilization"))

    setup, tns, _ = corners["WC"]
    passed = routed == nets and drc == 0 and \
        all(slack >= 0 for corner in corners.values() for slack in (corner[0], corner[2]))
    return [block, f"{routed} of {nets}", str(drc), f"{setup:.1f}", f"{tns:.1f}",
            f"{corners['BC'][2]:.1f}", str(cells), str(macros), f"{area:.0f}",
            f"{100 * utilization:.1f} %", "pass" if passed else "fail"]


def main():
    work = sys.argv[1]
    blocks = {}
    for line in open(os.path.join(os.path.dirname(__file__), "config.mk")):
        match = re.match(r"^block\.(\w+) := (\w+)", line)
        if match:
            blocks[match[1]] = match[2]

    rows, status = [], 0
    for block in sys.argv[2:]:
        try:
            rows.append(block_row(work, block, blocks[block]))
        except (Missing, KeyError, ValueError) as error:
            print(f"{block}: {error}", file=sys.stderr)
            rows.append([block] + ["-"] * (len(COLUMNS) - 2) + ["no result"])
        status |= rows[-1][-1] != "pass"

    widths = [max(len(row[i]) for row in rows + [COLUMNS]) for i in range(len(COLUMNS))]
    for row in [COLUMNS] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
