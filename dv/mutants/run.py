#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy and run its test
# ============================================================================
"""Runs every row of mutants.tsv whose unit is named on the command line.

A mutant that is not killed fails the run unless it is proved equivalent
(equivalent.tsv names the module to compare, and eqy must pass), waived
(waived.tsv, at most two, each with a reason) or listed as an open known issue
(known.tsv).

Each mutant is applied to a copy of the tree under build/mutants/ID and its
test is run there. A row's line is found by its old text, nearest to the line
number in the table, so that edits above it do not lose it. The row is GONE
only when no line of the file holds its old text any more. A test failure
counts as a kill only when the test itself failed (a check, an assertion or
the testbench's cycle watchdog). A build error or the wall-clock limit is no
kill. The run fails with fewer than LIVE_ROWS live rows, and the draw target
then adds rows to the table.
"""

import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
WAIVED = Path(__file__).with_name("waived.tsv")
KNOWN = Path(__file__).with_name("known.tsv")
EQUIVALENT = Path(__file__).with_name("equivalent.tsv")
COPY = ["rtl", "dv", "sw", "formal", "Makefile"]
LIVE_ROWS = 30
EQY_LIMIT = 3600


def listed_ids(path):
    if not path.exists():
        return set()
    return {line.split("\t")[0] for line in path.read_text().splitlines()[1:] if line}


def listed_modules(path):
    if not path.exists():
        return {}
    rows = [line.split("\t") for line in path.read_text().splitlines()[1:] if line]
    return {row[0]: row[1] for row in rows}


def locate(lines, number, old):
    matches = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - (int(number) - 1)))


def prove(work, path, module):
    """Compares the mutated module with the original one with eqy."""
    sources = Path("rtl/epm_direct.f").read_text().split()
    gold = " ".join(str(Path(source).resolve()) for source in sources)
    gate = " ".join(str((work / source).resolve()) for source in sources)
    config = work / "equivalence.eqy"
    config.write_text(
        f"[gold]\nread_slang -D SYNTHESIS {gold} --top {module}\nprep -top {module}\n\n"
        f"[gate]\nread_slang -D SYNTHESIS {gate} --top {module}\nprep -top {module}\n\n"
        "[partition *]\nmerge *\n\n[strategy sat]\nuse sat\ndepth 2\n")
    try:
        done = subprocess.run(["eqy", "-f", config.name, "-d", "eqy"], cwd=work,
                              stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                              timeout=EQY_LIMIT, check=False)
    except subprocess.TimeoutExpired:
        return False, "eqy time-out"
    log = (work / "eqy" / "logfile.txt")
    status = log.read_text().strip().splitlines()[-1] if log.exists() else "no eqy log"
    return done.returncode == 0, status.split("] ", 1)[-1]


def run(row, root, modules):
    ident, unit, path, number, _kind, old, new, test = row
    work = root / ident
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in COPY:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy(source, work / item)

    target = work / path
    if not target.exists():
        return "GONE", "file no longer exists"
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, number, old)
    if index is None:
        return "GONE", "no line holds the old text"
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    where = f"line {index + 1}"

    subprocess.run(["make", "--no-print-directory", f"build/results/{test}.result"], cwd=work,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    result = work / "build" / "results" / f"{test}.result"
    if not result.exists():
        return "ERROR", "no result"
    verdict = f"{where}, " + result.read_text().strip()
    if "build failed" in verdict:
        return "NO-BUILD", verdict
    if "wall-clock" in verdict:
        return "TIMEOUT", verdict
    if not verdict.split(", ", 1)[1].startswith("PASS"):
        return "KILLED", verdict
    if ident in modules:
        proved, status = prove(work, path, modules[ident])
        if proved:
            return "EQUIVALENT", f"{where}, {modules[ident]}: {status}"
        return "SURVIVED", f"{verdict}, {modules[ident]}: {status}"
    return "SURVIVED", verdict


def main():
    units = set(sys.argv[1:])
    root = Path("build/mutants")
    table = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    rows = [row for row in table if row[1] in units]
    every_unit = {row[1] for row in table} <= units
    only = [ident for ident in os.environ.get("MUTANT_ONLY", "").split(",") if ident]
    if only:
        rows = [row for row in rows if row[0] in only]
        every_unit = False
    waived = listed_ids(WAIVED)
    known = listed_ids(KNOWN)
    modules = listed_modules(EQUIVALENT)
    jobs = int(os.environ.get("MUTANT_JOBS", "2"))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: run(row, root, modules), rows))
    bad = 0
    listed = 0
    live = 0
    for row, (outcome, detail) in zip(rows, outcomes):
        note = ""
        live += outcome not in ("GONE", "NO-BUILD")
        if outcome not in ("KILLED", "EQUIVALENT"):
            if row[0] in waived:
                note = "waived"
            elif row[0] in known:
                note = "known issue"
                listed += 1
            else:
                bad += 1
        elif row[0] in known:
            note = "listed as a known survivor but now killed or proved"
        print(f"{row[0]}\t{row[1]}\t{row[7]}\t{outcome}\t{detail}\t{note}")
    print(f"mutants: {len(rows)} run, {live} live, {listed} known survivors, "
          f"{bad} not killed and not listed")
    if every_unit and live < LIVE_ROWS:
        print(f"mutants: fewer than {LIVE_ROWS} live rows; run make mutants-draw and commit the table")
        bad += 1
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
