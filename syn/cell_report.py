#!/usr/bin/env python3
import json
import sys

CONTAINERS = ("dorl_top", "dorl_core", "dorl_slice")
TOP = sys.argv[2] if len(sys.argv) > 2 else "dorl_top"


def unit_of(name):
    return name.split("$")[0]


def main():
    modules = load(sys.argv[1])
    used = {kind for info in modules.values() for kind in info["num_cells_by_type"]}

    # A module synthesized on its own is a black box in this netlist, so its area is not part of
    # the area that yosys gives its parents here.
    boxed = set()
    for extra in sys.argv[3:]:
        for name, info in load(extra).items():
            if not modules.get(name, {}).get("num_cells_by_type"):
                modules[name] = info
                if name in used:
                    boxed.add(name)

    # yosys reports each module's area with its submodules included, but without black boxes
    def subtree(name):
        info = modules[name]
        cells, macros, area = 0, 0, info.get("area", 0.0)
        for kind, count in info["num_cells_by_type"].items():
            if kind in modules:
                sub = subtree(kind)
                cells += count * sub[0]
                macros += count * sub[1]
                own = 0.0 if kind in boxed else modules[kind].get("area", 0.0)
                area += count * (sub[2] - own)
            elif kind.startswith("fake"):
                macros += count
            else:
                cells += count
        return cells, macros, area

    rows = {}

    def add(key, values):
        row = rows.setdefault(key, [0, 0, 0, 0.0])
        for i, value in enumerate(values):
            row[i] += value

    # units are the children of the top, the core and the slices, listed with their own children
    def walk(name, scale):
        info = modules[name]
        local = [0, 0, subtree(name)[2]]
        for kind, count in info["num_cells_by_type"].items():
            if kind not in modules:
                local[kind.startswith("fake")] += count
                continue
            sub = subtree(kind)
            local[2] -= count * sub[2]
            if unit_of(kind) in CONTAINERS:
                walk(kind, scale * count)
                continue
            count *= scale
            unit = unit_of(kind)
            add((unit, ""), (count,) + tuple(count * value for value in sub))
            parts = modules[kind]
            part_local = [0, 0, subtree(kind)[2]]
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
        add((unit_of(name) + " own logic", ""), (scale,) + tuple(scale * value for value in local))

    top = next(name for name in modules if unit_of(name) == TOP)
    if TOP in CONTAINERS:
        walk(top, 1)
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



# budgets at the pnr size, cells per slice and for the shared units
BUDGETS = [
    ("dorl_trk", 40000),
    ("dorl_tagpipe with dorl_part", 20000),
    ("dorl_data with the ECC units", 25000),
    ("line buffer, victim buffer, response queues, memory port, stash, RAS", 30000),
    ("other slice logic", None),
    ("slice", 115000),
    ("ring ingress", 24000),
    ("hash and crossbars", 8000),
    ("configuration, notice arbiter, reset", 10000),
    ("core and top own logic", None),
    ("shared units", 42000),
]

SLICE_GROUPS = [
    (("dorl_trk",), "dorl_trk"),
    (("dorl_tagpipe", "dorl_part", "dorl_secded"), "dorl_tagpipe with dorl_part"),
    (("dorl_data", "dorl_ecc"), "dorl_data with the ECC units"),
    (("dorl_lbuf", "dorl_evict", "dorl_rspq", "dorl_mem", "dorl_stash", "dorl_ras", "dorl_sop"),
     "line buffer, victim buffer, response queues, memory port, stash, RAS"),
]

SHARED_GROUPS = [
    (("dorl_ingress_ring",), "ring ingress"),
    (("dorl_hash", "dorl_xbar"), "hash and crossbars"),
    (("dorl_cfg", "dorl_notice_arb", "dorl_rst_sync"), "configuration, notice arbiter, reset"),
]


def load(path):
    text = open(path).read()
    report = json.loads(text[text.index("{"):])
    return {name.lstrip("\\"): info for name, info in report["modules"].items()}


def cell_count(modules, name):
    count = 0
    for kind, number in modules[name]["num_cells_by_type"].items():
        if kind in modules:
            count += number * cell_count(modules, kind)
        elif not kind.startswith("fake"):
            count += number
    return count


def group_of(unit, groups, default):
    for prefixes, group in groups:
        if unit.startswith(prefixes):
            return group
    return default


def budget(stat, axi_stat):
    modules = load(stat)
    cells = {}
    slices = 0

    def add(group, count):
        cells[group] = cells.get(group, 0) + count

    def walk(name):
        nonlocal slices
        for kind, number in modules[name]["num_cells_by_type"].items():
            if kind not in modules:
                if not kind.startswith("fake"):
                    add("core and top own logic", number)
                continue
            unit = unit_of(kind)
            if unit in ("dorl_core",):
                walk(kind)
            elif unit == "dorl_slice":
                slices += number
                for part, count in modules[kind]["num_cells_by_type"].items():
                    size = cell_count(modules, part) if part in modules else int(not part.startswith("fake"))
                    group = group_of(unit_of(part), SLICE_GROUPS, "other slice logic")
                    add(group, number * count * size)
            else:
                add(group_of(unit, SHARED_GROUPS, "core and top own logic"),
                    number * cell_count(modules, kind))

    top = next(name for name in modules if unit_of(name) == "dorl_top")
    walk(top)
    slices = max(slices, 1)
    for group in [group for _, group in SLICE_GROUPS] + ["other slice logic"]:
        cells[group] = cells.get(group, 0) // slices
    cells["slice"] = sum(cells[g] for _, g in SLICE_GROUPS) + cells["other slice logic"]
    cells["shared units"] = sum(cells.get(g, 0) for _, g in SHARED_GROUPS) + \
        cells.get("core and top own logic", 0)

    print(f"{'group (per slice where it is in the slice)':<72}{'cells':>10}{'budget':>10}")
    over = 0
    for group, limit in BUDGETS:
        count = cells.get(group, 0)
        mark = ""
        if limit is not None and count > limit:
            mark = "  over"
            over += 1
        limit_text = f"{limit:>10}" if limit is not None else f"{'-':>10}"
        print(f"{group:<72}{count:>10}{limit_text}{mark}")
    if axi_stat:
        axi = load(axi_stat)
        top = next(name for name in axi if unit_of(name) == "dorl_ingress_axi")
        print(f"{'axi ingress':<72}{cell_count(axi, top):>10}{'-':>10}")
    print(f"slices in the netlist: {slices}")


if len(sys.argv) > 1 and sys.argv[1] == "--budget":
    budget(sys.argv[2], sys.argv[3] if len(sys.argv) > 3 else None)
else:
    main()
