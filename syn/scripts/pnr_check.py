#!/usr/bin/env python3
# ============================================================================
# pnr_check.py  Read the layout reports and judge each design
# ============================================================================
"""Usage: pnr_check.py WORK_HOME BUILD/UNIT[/SIZE]...

Prints one row per design and fails on a missing report or figure, an
unparsed line, an unrouted net, a router DRC violation or negative slack.
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
METRICS = {
    "cells": ("6_report.json", "finish__design__instance__count__stdcell"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "area": ("6_report.json", "finish__design__instance__area"),
    "utilization": ("6_report.json", "finish__design__instance__utilization"),
    "drc": ("5_2_route.json", "detailedroute__route__drc_errors"),
}
SIGNOFF = re.compile(r"^(setup|hold)\s+(WC|BC)\s+(-?[0-9]+\.[0-9])$|^(nets|unrouted)\s+([0-9]+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\.")
STAGES = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route",
          "6_report"]


class Missing(Exception):
    pass


def metric(logs, name):
    file, key = METRICS[name]
    path = logs / file
    if not path.is_file():
        raise Missing(f"no {file}")
    data = json.loads(path.read_text())
    if key not in data:
        raise Missing(f"no {key} in {file}")
    return float(data[key])


def signoff(reports):
    path = reports / "6_signoff.rpt"
    if not path.is_file():
        raise Missing("no 6_signoff.rpt")
    figures = {}
    for line in path.read_text().splitlines():
        match = SIGNOFF.match(line.strip())
        if not match:
            raise Missing(f"unparsed line in 6_signoff.rpt: {line!r}")
        if match.group(1):
            figures[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
        else:
            figures[match.group(4)] = int(match.group(5))
    for key in ("setup WC", "hold WC", "setup BC", "hold BC", "nets", "unrouted"):
        if key not in figures:
            raise Missing(f"no {key} in 6_signoff.rpt")
    return figures


def elapsed(logs):
    """Wall-clock seconds of every stage, from the flow's own time lines."""
    total = 0.0
    for stage in STAGES:
        path = logs / f"{stage}.log"
        if not path.is_file():
            raise Missing(f"no {stage}.log")
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def judge(work, design):
    nickname = "epm_" + design.replace("/", "_")
    logs = work / "logs" / PLATFORM / nickname / "base"
    reports = work / "reports" / PLATFORM / nickname / "base"
    row = {name: metric(logs, name) for name in METRICS}
    row.update(signoff(reports))
    row["minutes"] = elapsed(logs) / 60
    faults = []
    if row["unrouted"]:
        faults.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        faults.append(f"{row['drc']:.0f} DRC violations")
    for key in ("setup WC", "hold WC", "setup BC", "hold BC"):
        if row[key] < 0:
            faults.append(f"{key} slack {row[key]} ps")
    return row, faults


def main():
    work = Path(sys.argv[1])
    designs = sys.argv[2:]
    print(f"{'design':<28} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
          f"{'routed nets':>15} {'DRC':>4} {'min':>5}  result")
    failed = 0
    for design in designs:
        try:
            row, faults = judge(work, design)
        except (Missing, ValueError) as error:
            print(f"{design:<28} FAIL {error}")
            failed += 1
            continue
        routed = f"{row['nets'] - row['unrouted']}/{row['nets']}"
        verdict = "FAIL " + ", ".join(faults) if faults else "PASS"
        failed += bool(faults)
        print(f"{design:<28} {row['cells']:>7.0f} {row['macros']:>6.0f} {row['area']:>9.0f} "
              f"{row['utilization'] * 100:>4.0f}% {row['setup WC']:>9.1f} {row['hold WC']:>8.1f} "
              f"{row['setup BC']:>9.1f} {row['hold BC']:>8.1f} {routed:>15} {row['drc']:>4.0f} "
              f"{row['minutes']:>5.0f}  {verdict}")
    return 1 if failed or not designs else 0


if __name__ == "__main__":
    sys.exit(main())
