#!/usr/bin/env python3
import argparse
import os
import re
import sys

HEADER = {"max_delay/setup group clk", "Required Actual", "Endpoint Delay Delay Slack"}
ENDPOINT = re.compile(r"^(\S+) \(([^()]+)\) +(-?[\d.]+) +(-?[\d.]+) +(-?[\d.]+) \((MET|VIOLATED)\)$")
WNS = re.compile(r"^wns(?: max)? (-?[\d.]+)$")
COLUMNS = ["run", "endpoints", "failing", "worst slack (ps)", "worst endpoint", "result"]


class Unparsed(Exception):
    pass


def endpoints(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Unparsed(f"{path}: {error}")
    slacks = []
    for number, line in enumerate(lines, 1):
        text = " ".join(line.split())
        if not text or text in HEADER or set(text) == {"-"}:
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise Unparsed(f"{path}:{number}: unparsed line '{line}'")
        slack = float(match[5])
        if (slack < 0) != (match[6] == "VIOLATED"):
            raise Unparsed(f"{path}:{number}: slack {slack} marked {match[6]}")
        slacks.append((slack, match[1]))
    if not slacks:
        raise Unparsed(f"{path}: no endpoint")
    return slacks


# report_wns clamps at zero, so it only confirms that the timing run reached its end and agrees
# on whether anything fails
def wns(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise Unparsed(f"{path}: {error}")
    values = [float(match[1]) for match in map(WNS.match, lines) if match]
    if len(values) != 1:
        raise Unparsed(f"{path}: {len(values)} wns lines")
    return values[0]


def run_row(out, margin):
    slacks = endpoints(os.path.join(out, "endpoints.txt"))
    reported = wns(os.path.join(out, "timing.txt"))
    worst, name = min(slacks)
    failing = sum(slack < 0 for slack, _ in slacks)
    if (reported < 0) != (failing > 0):
        raise Unparsed(f"{out}: wns {reported} against {failing} failing endpoints")
    passed = failing == 0 and worst >= margin
    return [os.path.basename(out.rstrip("/")), str(len(slacks)), str(failing), f"{worst:.1f}", name,
            "pass" if passed else "fail"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--margin", type=float, required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    rows, status = [], 0
    for out in args.runs:
        try:
            rows.append(run_row(out, args.margin))
        except Unparsed as error:
            print(error, file=sys.stderr)
            rows.append([os.path.basename(out.rstrip("/")), "-", "-", "-", "-", "no result"])
        status |= rows[-1][-1] != "pass"

    print(f"setup slack at the WC corner against a margin of {args.margin:.0f} ps")
    widths = [max(len(row[i]) for row in rows + [COLUMNS]) for i in range(len(COLUMNS))]
    for row in [COLUMNS] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
