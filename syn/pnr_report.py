#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

ROUTED = re.compile(r"^routed nets: (\d+) of (\d+)$")
CORNER = re.compile(r"^corner (\w+): worst setup slack (-?[\d.]+) ps, setup TNS (-?[\d.]+) ps, "
                    r"worst hold slack (-?[\d.]+) ps$")
STAT_CELLS = re.compile(r"^ +(\d+) +[\d.Ee+-]+ +cells$|Number of cells: +(\d+)$")
COLUMNS = ["block", "synthesized cells", "routed nets", "DRC", "WC setup WNS (ps)",
           "WC setup TNS (ps)", "BC hold WNS (ps)", "cells", "macros", "area (um2)", "utilization",
           "result"]
CELL_COLUMNS = ["block", "synthesized cells", "result"]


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


# the last count of a hierarchical report is the whole design, and a flat one has only that
def synth_cells(work, nickname):
    path = os.path.join(work, "reports", "asap7", nickname, "base", "synth_stat.txt")
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Missing(f"{path}: {error}")
    counts = [int(match[1] or match[2]) for match in map(STAT_CELLS.match, lines) if match]
    if not counts:
        raise Missing(f"{path}: no cell count")
    return counts[-1]


def cell_row(work, block, nickname, limit):
    cells = synth_cells(work, nickname)
    return [block, str(cells), "pass" if cells <= limit else "fail"]


def block_row(work, block, nickname, limit):
    synthesized = synth_cells(work, nickname)
    logs = os.path.join(work, "logs", "asap7", nickname, "base")
    (routed, nets), corners = signoff(os.path.join(logs, "signoff.log"))
    drc = int(metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors"))
    final = os.path.join(logs, "6_report.json")
    cells = int(metric(final, "finish__design__instance__count__stdcell"))
    macros = int(metric(final, "finish__design__instance__count__macros"))
    area = float(metric(final, "finish__design__instance__area"))
    utilization = float(metric(final, "finish__design__instance__utilization"))

    setup, tns, _ = corners["WC"]
    passed = synthesized <= limit and routed == nets and drc == 0 and \
        all(slack >= 0 for corner in corners.values() for slack in (corner[0], corner[2]))
    return [block, str(synthesized), f"{routed} of {nets}", str(drc), f"{setup:.1f}", f"{tns:.1f}",
            f"{corners['BC'][2]:.1f}", str(cells), str(macros), f"{area:.0f}",
            f"{100 * utilization:.1f} %", "pass" if passed else "fail"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cell-limit", type=int, required=True)
    parser.add_argument("--cells-only", action="store_true")
    parser.add_argument("work")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    blocks = {}
    for line in open(os.path.join(os.path.dirname(__file__), "config.mk")):
        match = re.match(r"^block\.(\w+) := (\w+)", line)
        if match:
            blocks[match[1]] = match[2]

    columns = CELL_COLUMNS if args.cells_only else COLUMNS
    row_of = cell_row if args.cells_only else block_row
    rows, status = [], 0
    for block in args.blocks:
        try:
            rows.append(row_of(args.work, block, blocks[block], args.cell_limit))
        except (Missing, KeyError, ValueError) as error:
            print(f"{block}: {error}", file=sys.stderr)
            rows.append([block] + ["-"] * (len(columns) - 2) + ["no result"])
        status |= rows[-1][-1] != "pass"

    widths = [max(len(row[i]) for row in rows + [columns]) for i in range(len(columns))]
    for row in [columns] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
