#!/usr/bin/env python3
import json
import sys

CONTAINERS = ("dorl_top", "dorl_core", "dorl_slice")
TOP = sys.argv[2] if len(sys.argv) > 2 else "dorl_top"


def unit_of(name):
    return name.split("$")[0]


def main():
    text = open(sys.argv[1]).read()
    report = json.loads(text[text.index("{"):])
    modules = {name.lstrip("\\"): info for name, info in report["modules"].items()}

    # yosys reports each module's area with its submodules included
    def subtree(name):
        info = modules[name]
        cells, macros = 0, 0
        for kind, count in info["num_cells_by_type"].items():
            if kind in modules:
                sub = subtree(kind)
                cells += count * sub[0]
                macros += count * sub[1]
            elif kind.startswith("fake"):
                macros += count
            else:
                cells += count
        return cells, macros, info.get("area", 0.0)

    rows = {}

    def add(key, values):
        row = rows.setdefault(key, [0, 0, 0, 0.0])
        for i, value in enumerate(values):
            row[i] += value

    # units are the children of the top, the core and the slices, listed with their own children
    def walk(name):
        info = modules[name]
        local = [0, 0, info.get("area", 0.0)]
        for kind, count in info["num_cells_by_type"].items():
            if kind not in modules:
                local[kind.startswith("fake")] += count
                continue
            sub = subtree(kind)
            local[2] -= count * sub[2]
            if unit_of(kind) in CONTAINERS:
                walk(kind)
                continue
            unit = unit_of(kind)
            add((unit, ""), (count,) + tuple(count * value for value in sub))
            parts = modules[kind]
            part_local = [0, 0, parts.get("area", 0.0)]
            for part, part_count in parts["num_cells_by_type"].items():
                if part in modules:
                    part_sub = subtree(part)
                    part_local[2] -= part_count * part_sub[2]
                    add((unit, unit_of(part)),
                        (count * part_count,) + tuple(count * part_count * v for v in part_sub))
                else:
                    part_local[part.startswith("fake")] += part_count
            if len(parts["num_cells_by_type"]) > 1:
                add((unit, "own logic"), (count,) + tuple(count * v for v in part_local))
        add((unit_of(name) + " own logic", ""), (1,) + tuple(local))

    top = next(name for name in modules if unit_of(name) == TOP)
    if TOP in CONTAINERS:
        walk(top)
    else:
        add((TOP, ""), (1,) + subtree(top))
    cells, macros, area = subtree(top)

    print(f"{'unit':<34}{'instances':>10}{'cells':>10}{'macros':>8}{'area (um2)':>13}")
    units = sorted((key for key in rows if not key[1]), key=lambda key: -rows[key][1])
    for unit in units:
        for key in [unit] + sorted((key for key in rows if key[0] == unit[0] and key[1]),
                                   key=lambda key: -rows[key][1]):
            instances, unit_cells, unit_macros, unit_area = rows[key]
            label = key[0] if not key[1] else "  " + key[1]
            print(f"{label:<34}{instances:>10}{unit_cells:>10}{unit_macros:>8}{round(unit_area, 1) + 0.0:>13.1f}")
    print(f"{'total':<34}{'':>10}{cells:>10}{macros:>8}{area:>13.1f}")


main()
