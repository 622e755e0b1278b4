#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0

# files of one unit
UNITS = [
    ("ingress", r"dorl_ingress_"),
    ("hash", r"dorl_(hash|xbar_)"),
    ("egress", r"dorl_egress_"),
    ("tagpipe", r"dorl_tagpipe"),
    ("part", r"dorl_part"),
    ("trk", r"dorl_trk"),
    ("data", r"dorl_data"),
    ("ecc", r"dorl_(ecc|secded)_"),
    ("ras", r"dorl_(ras|sop)"),
    ("evict", r"dorl_evict"),
    ("mem", r"dorl_mem"),
    ("lbuf", r"dorl_lbuf"),
    ("rspq", r"dorl_rspq"),
    ("stash", r"dorl_(stash|notice_arb)"),
    ("cfg", r"dorl_cfg"),
    ("lib", r"rtl/lib/"),
    ("slice", r"dorl_slice"),
    ("core", r"dorl_core"),
    ("top", r"rtl/top/"),
    ("pkg", r"rtl/pkg/"),
]


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return "other"


def read_records(path):
    """Yield (keys, count) for each point of a Verilator coverage data file."""
    with open(path, errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            keys = {}
            for field in body[3:].split("\x01"):
                if "\x02" in field:
                    key, value = field.split("\x02", 1)
                    keys[key] = value
            yield keys, int(count)


def read_info(path, root):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    with open(path) as info:
        for line in info:
            line = line.strip()
            if line.startswith("SF:"):
                source = os.path.relpath(os.path.abspath(line[3:]), root)
            elif line.startswith("DA:") and source:
                number, count = line[3:].split(",")[:2]
                lines[source][int(number)] = lines[source].get(int(number), 0) + int(count)
            elif line.startswith("BRDA:") and source:
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


def read_list(path, fields):
    entries = []
    if not os.path.exists(path):
        return entries
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split("\t") if fields == 4 else line.split(None, 1)
            entries.append(parts)
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("sets", nargs="+", help="NAME=DIR, where DIR holds the .dat files of one run")
    args = parser.parse_args()
    root = os.getcwd()
    os.makedirs(args.out, exist_ok=True)

    # data files
    sets = {}
    for entry in args.sets:
        name, directory = entry.split("=", 1)
        files = sorted(glob.glob(os.path.join(directory, "*.dat")))
        if not files:
            print(f"coverage: no data in {directory} ({name})")
            return 1
        sets[name] = files
    every = [path for files in sets.values() for path in files]

    # merge with verilator_coverage
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + every,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"coverage: {' '.join(command[:3])} failed\n{result.stdout}{result.stderr}")
            return 1

    # exclusions, each a file pattern, a line pattern and a reason
    # each exclusion is a file pattern, a first-line pattern, a last-line pattern (- for the
    # first line alone) and the reason
    rules = []
    for parts in read_list(args.exclude, 4):
        if len(parts) != 4:
            print(f"coverage: exclusion line not understood: {parts}")
            return 1
        last = None if parts[2] == "-" else re.compile(parts[2])
        rules.append((re.compile(parts[0]), re.compile(parts[1]), last, parts[3]))

    lines, branches = read_info(info, root)
    sources = sorted(path for path in set(lines) | set(branches) if path.startswith("rtl/"))
    if not sources:
        print("coverage: no RTL line in the merged data")
        return 1

    excluded = defaultdict(int)
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for path in sources:
        with open(path) as text:
            body = text.read().split("\n")
        skip = set()
        for file_rule, first_rule, last_rule, reason in rules:
            if not file_rule.search(path):
                continue
            inside = False
            for number, content in enumerate(body, 1):
                if inside or first_rule.search(content):
                    inside = last_rule is not None and not (inside and last_rule.search(content))
                    if number in lines[path] and number not in skip:
                        excluded[reason] += 1
                    skip.add(number)
        counts = per_unit[unit_of(path)]
        for number, count in lines[path].items():
            if number in skip:
                continue
            counts[0] += count > 0
            counts[1] += 1
            if count == 0:
                missed.append(f"{path}:{number}: line")
        for (number, block, branch), count in branches[path].items():
            if number in skip:
                continue
            counts[2] += count > 0
            counts[3] += 1
            if count == 0:
                missed.append(f"{path}:{number}: branch {block}.{branch}")

    with open(os.path.join(args.out, "missed.txt"), "w") as out:
        out.write("\n".join(missed) + "\n")

    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    total = [0, 0, 0, 0]
    for name in sorted(per_unit):
        counts = per_unit[name]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{name:10} {counts[0]:6}/{counts[1]:<6} {percent(counts[0], counts[1]):5.1f}% "
              f"{counts[2]:6}/{counts[3]:<6} {percent(counts[2], counts[3]):5.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':10} {total[0]:6}/{total[1]:<6} {line_total:5.1f}% {total[2]:6}/{total[3]:<6} {branch_total:5.1f}%")
    for reason, count in sorted(excluded.items()):
        print(f"excluded: {count} lines, {reason}")
    below = [name for name in sorted(per_unit)
             if percent(*per_unit[name][:2]) < TARGET or percent(*per_unit[name][2:]) < TARGET]
    if line_total < TARGET or branch_total < TARGET:
        print(f"coverage BELOW TARGET: lines {line_total:.1f}%, branches {branch_total:.1f}% "
              f"(target {TARGET:.0f}% each), units below: {', '.join(below)}")
    else:
        print(f"coverage target met: lines {line_total:.1f}%, branches {branch_total:.1f}%")
    print(f"uncovered lines and branches in {os.path.join(args.out, 'missed.txt')}")

    # cover points, hit by which case
    points = {}
    for name, files in sets.items():
        for path in files:
            case = os.path.basename(path)[:-4]
            status = os.path.join(os.path.dirname(path), case + ".log.status")
            seconds = 0
            if os.path.exists(status):
                with open(status) as text:
                    seconds = int(text.read().split()[1])
            for keys, count in read_records(path):
                if keys.get("t") != "user" and not keys.get("page", "").startswith("v_user"):
                    continue
                # a parameterized checker is named module__Dn, and every instance counts
                module = keys.get("page", "").split("/", 1)[-1].split("__")[0]
                label = keys.get("o", "")
                key = (name, f"{module}.{label}")
                point = points.setdefault(key, {"count": 0, "cases": []})
                point["count"] += count
                if count:
                    point["cases"].append((seconds, case))

    if not points:
        print("coverage: no cover point in the data")
        return 1
    known = {parts[0]: parts[1] if len(parts) > 1 else "" for parts in read_list(args.known, 2)}
    failed = 0
    with open(os.path.join(args.out, "points.txt"), "w") as out:
        for (name, point), data in sorted(points.items()):
            cases = sorted(data["cases"])
            first = cases[0][1] if cases else "-"
            out.write(f"{name}\t{point}\t{data['count']}\t{len(cases)}\t{first}\n")
            tag = f"{name}:{point}"
            if data["count"]:
                note = "  listed in known_issues.txt, remove it" if tag in known else ""
                print(f"HIT    {tag} {data['count']} times in {len(cases)} cases, first {first}{note}")
            elif tag in known:
                print(f"KNOWN  {tag} never hit: {known[tag]}")
            else:
                print(f"MISS   {tag} never hit")
                failed += 1
    print(f"{len(points) - failed} cover points hit or known, {failed} missed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
