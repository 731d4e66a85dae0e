#!/usr/bin/env python3
# ============================================================================
# report.py  Line, branch and cover-point figures from merged coverage
# ============================================================================
"""Reads a verilator_coverage data file and checks the RTL figures.

A line or branch point of rtl/ counts once per source position, covered when
any instance hit it. Excluded positions are listed with a reason in the
exclusion table. Every cover point named in the cover-point table must have
been hit. The cover points are the names of the test plan's tables (c_...),
and a point counts as hit when any instance of it was hit. The target fails
under 90% of lines or of branches, on a cover point not hit or not in the
data, or on an exclusion that matches nothing.
"""

import re
import sys
from collections import defaultdict

TARGET = 90.0
FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")


def read_points(path):
    points = defaultdict(int)
    user = defaultdict(int)
    for line in open(path, encoding="utf-8", errors="replace"):
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(FIELD.findall("\x01" + key.lstrip("\x01")))
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            user[fields.get("o") or fields.get("h", "")] += int(count)
            continue
        source = fields.get("f", "")
        if not source.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        position = (source, int(fields.get("l", 0)), fields.get("n", ""), kind,
                    fields.get("o", ""))
        points[position] += int(count)
    return points, user


def table(path):
    rows = []
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            rows.append(line.rstrip("\n").split("\t"))
    return rows[1:]


def main():
    data, exclusion_file, cover_file = sys.argv[1:4]
    points, user = read_points(data)
    if not points:
        print("coverage: no RTL coverage points in the data")
        return 1
    failed = False

    excluded = set()
    for source, line, kind, reason in table(exclusion_file):
        hits = {p for p in points if p[0] == source and p[1] == int(line) and p[3] == kind}
        if not hits:
            print(f"coverage: exclusion {source}:{line} {kind} matches no point ({reason})")
            failed = True
        excluded |= hits

    by_file = defaultdict(lambda: [0, 0, 0, 0])
    for position, count in points.items():
        if position in excluded:
            continue
        slot = 0 if position[3] == "line" else 2
        by_file[position[0]][slot] += 1
        by_file[position[0]][slot + 1] += count > 0

    lines = sum(v[0] for v in by_file.values())
    lines_hit = sum(v[1] for v in by_file.values())
    branches = sum(v[2] for v in by_file.values())
    branches_hit = sum(v[3] for v in by_file.values())
    line_pct = 100.0 * lines_hit / max(lines, 1)
    branch_pct = 100.0 * branches_hit / max(branches, 1)

    print("coverage: largest uncovered files (lines, branches missed)")
    worst = sorted(by_file.items(), key=lambda kv: -(kv[1][0] - kv[1][1] + kv[1][2] - kv[1][3]))
    for source, (nl, hl, nb, hb) in worst[:10]:
        print(f"  {source:44s} {nl - hl:5d} of {nl:5d}  {nb - hb:5d} of {nb:5d}")

    plan = []
    for line in open(cover_file):
        match = re.match(r"(c_\w+)\s", line)
        if match and match.group(1) not in plan:
            plan.append(match.group(1))
    if not plan:
        print(f"coverage: no cover points in {cover_file}")
        failed = True
    missing = []
    for name in plan:
        if name not in user:
            missing.append(f"{name} (not in the data)")
        elif user[name] == 0:
            missing.append(name)
    for name in missing:
        print(f"coverage: cover point not hit: {name}")

    print(f"coverage: lines {lines_hit}/{lines} {line_pct:.1f}%, "
          f"branches {branches_hit}/{branches} {branch_pct:.1f}%, "
          f"{len(excluded)} points excluded, "
          f"cover points {len(plan) - len(missing)}/{len(plan)} hit")
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"coverage: under the {TARGET:.0f}% target")
        failed = True
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())
