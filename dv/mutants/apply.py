#!/usr/bin/env python3
"""Replace line NUMBER of PATH, whose stripped text must be OLD, by NEW (indent kept).

When the numbered line no longer holds OLD because the file was edited, the line holding OLD
nearest to it is taken instead. The row is gone when no line holds OLD.
"""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
index = number - 1
if index >= len(lines) or lines[index].strip() != old:
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        sys.exit(1)
    index = min(matches, key=lambda i: (abs(i - index), i))
    print(f"{path}: line {number} moved to {index + 1}")
text = lines[index]
indent = text[: len(text) - len(text.lstrip())]
lines[index] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
