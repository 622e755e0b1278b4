#!/usr/bin/env python3
"""Replace line NUMBER of PATH, whose stripped text must be OLD, by NEW (indent kept)."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(1)
indent = text[: len(text) - len(text.lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
