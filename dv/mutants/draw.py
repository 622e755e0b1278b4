#!/usr/bin/env python3
"""Draw mutant lines once and append their rows to mutants.tsv.

Usage: draw.py UNIT TEST COUNT FILE...

Candidate lines are shuffled with shuf (seeded by the unit name so a redraw is
reproducible); half of the rows are taken from control lines and half from
datapath lines, and each line gets the first operator of OPERATORS that applies.
Existing rows are never rewritten.
"""
import hashlib
import os
import re
import subprocess
import sys

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

NOTE = ("# Deliberate test bugs. Each row is a one-line fault that run_mutants.sh applies to a copy\n"
        "# of the tree, never to the product, and the test named in the row must catch it.\n")

CONTROL = re.compile(r"\b(if|case|valid|ready|state|count|credit|busy|full|empty|grant|hit|park)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|for \(|import|module|endmodule|input|output|parameter|localparam|typedef|\)|\(|assert|end|begin|default)")


def candidates(path):
    rows = []
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            line = text.rstrip("\n")
            if line.strip().startswith("`ifdef DORL_ASSERT_ON"):
                in_assertions = True
            if in_assertions:
                if line.strip().startswith("`endif"):
                    in_assertions = False
                continue
            if not line.strip() or SKIP.match(line) or "DORL_ASSERT" in line or "DORL_COVER" in line or "rst_ni" in line or "_check" in line:
                continue
            code = line.split("//")[0]
            for pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if match:
                    new = code[: match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL.search(code) else "datapath"
                    rows.append((path, number, kind, line.strip(), new.strip()))
                    break
    return rows


def shuffled(rows, seed):
    source = f"/tmp/dorl_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(hashlib.sha256(seed.encode()).digest() * 4096)
    text = "\n".join(str(i) for i in range(len(rows)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                         text=True, check=True).stdout.split()
    os.remove(source)
    return [rows[int(i)] for i in out]


def main():
    unit, test, count = sys.argv[1], sys.argv[2], int(sys.argv[3])
    files = sys.argv[4:]
    table = os.path.join(os.path.dirname(__file__), "mutants.tsv")
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")]
    header = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
    if not existing:
        existing = [header]
    next_id = max([int(row[0]) for row in existing[1:]], default=0) + 1
    rows = []
    for path in files:
        rows += candidates(path)
    rows = shuffled(rows, unit)
    control = [r for r in rows if r[2] == "control"]
    datapath = [r for r in rows if r[2] == "datapath"]
    picked = control[: (count + 1) // 2] + datapath[: count // 2]
    # a file with lines of one kind only gives all its rows from that kind
    spare = [r for r in control + datapath if r not in picked]
    picked += spare[: count - len(picked)]
    for path, number, kind, old, new in picked:
        existing.append([str(next_id), unit, path, str(number), kind, old, new, test])
        next_id += 1
    with open(table, "w") as handle:
        handle.write(NOTE)
        for row in existing:
            handle.write("\t".join(row) + "\n")
    print(f"{len(picked)} rows added for {unit}")


if __name__ == "__main__":
    main()
