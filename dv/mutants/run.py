#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy and run its test
# ============================================================================
"""Runs every row of mutants.tsv whose unit is named on the command line.

A mutant that is not killed fails the run unless it is proved equivalent
(equivalent.tsv names the module to compare, and the proof must pass), waived
(waived.tsv, at most two, each with a reason) or listed as an open known issue
(known.tsv).

Each mutant is applied to a copy of the tree under build/mutants/ID and its
test is run there, and the copy is removed when the row has its result. A row's line is found by its old text, nearest to the line
number in the table, so that edits above it do not lose it. The row is GONE
only when no line of the file holds its old text any more. A test failure
counts as a kill only when the test itself failed (a check, an assertion or
the testbench's cycle watchdog). A build error or the wall-clock limit is no
kill. The run fails with fewer than LIVE_ROWS live rows, and the draw target
then adds rows to the table.

Every test first runs once on the unmutated tree, unless make test has just run
it, and its mutants run only if it passes there. A mutant is built with the
flags of make test and through the same object cache, so that it compiles only
the C++ files that its line changes and takes every other object from the test
build. A row listed in equivalent.tsv is proved instead of run: its module is
elaborated from both trees, and the mutant is equivalent if the two netlists
are the same or Yosys proves them equivalent.
"""

import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
WAIVED = Path(__file__).with_name("waived.tsv")
KNOWN = Path(__file__).with_name("known.tsv")
EQUIVALENT = Path(__file__).with_name("equivalent.tsv")
COPY = ["rtl", "dv", "sw", "formal", "Makefile"]
ROOT = Path("build/mutants")
BASE = ROOT / "base"
LIVE_ROWS = 30
PROOF_LIMIT = 1800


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


ROW = threading.local()


def call(args, timeout=None, **options):
    """Runs a command without output and adds the CPU time of it and of its
    children to the current row. Returns its exit status, or None when it
    ran past the time-out and was killed."""
    process = subprocess.Popen(args, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                               **options)
    timer = threading.Timer(timeout, process.kill) if timeout else None
    if timer:
        timer.start()
    _pid, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    ROW.cpu = getattr(ROW, "cpu", 0.0) + usage.ru_utime + usage.ru_stime
    if timeout and process.returncode == -9:
        return None
    return process.returncode


def build_env():
    """The environment of make test, with its object cache."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(Path("build/ccache").resolve()))
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros"
    return env


def run_test(tree, build, test):
    """Builds and runs one test in a tree, returns its result line."""
    call(["make", "--no-print-directory", "JOBS=1", f"BUILD={build}", "RUNTIME_FIRST=",
          f"{build}/results/{test}.result"], cwd=tree, env=build_env())
    result = Path(tree) / build / "results" / f"{test}.result"
    return result.read_text().strip() if result.exists() else None


class Unmutated:
    """Result of each test on the unmutated tree, run once when first needed.

    A result that make test left and that is newer than its sources is taken
    as it stands.
    """

    def __init__(self, tests):
        self.locks = {test: threading.Lock() for test in tests}
        self.results = {}

    def result(self, test):
        with self.locks[test]:
            if test not in self.results:
                current = Path("build/results") / f"{test}.result"
                fresh = subprocess.run(["make", "-q", "--no-print-directory", str(current)],
                                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                       check=False).returncode == 0
                if current.exists() and fresh:
                    self.results[test] = f"{current.read_text().strip()} in make test"
                else:
                    self.results[test] = run_test(".", BASE, test) or "no result"
            return self.results[test]


def yosys(script, log):
    """Runs one Yosys script; a time-out counts as a failure."""
    return call(["yosys", "-q", "-l", str(log), "-p", script], timeout=PROOF_LIMIT) == 0


def prove(work, module):
    """Compares the mutated module with the original one.

    Both are elaborated with read_slang, together with the wrappers under
    formal/mutants that expose package functions as modules. The same netlist,
    source attributes aside, needs no further proof. Otherwise Yosys matches
    the two by signal names and proves every matched signal equal, with
    undefined bits read as zero.
    """
    sources = Path("rtl/epm_direct.f").read_text().split()
    sources += [str(path) for path in sorted(Path("formal/mutants").glob("*.sv"))]
    nets = {}
    for side, tree in (("gold", Path(".")), ("gate", work)):
        files = " ".join(str((tree / source).resolve()) for source in sources)
        netlist = work / f"{side}.il"
        if not yosys(f"read_slang -D SYNTHESIS {files} --top {module}; write_rtlil {netlist}",
                     work / f"{side}_read.log"):
            return False, f"{side} does not elaborate"
        nets[side] = [line for line in netlist.read_text().splitlines()
                      if line.strip() and not line.strip().startswith("attribute ")]
    if nets["gold"] == nets["gate"]:
        return True, "same netlist"
    for side in ("gold", "gate"):
        if not yosys(f"read_rtlil {work / side}.il; prep -flatten -top {module}; memory -nomap; "
                     f"memory_map; opt_clean; setundef -zero; rename {module} {side}; "
                     f"write_rtlil {work / side}_prep.il", work / f"{side}_prep.log"):
            return False, f"{side} does not prepare"
    proved = yosys(f"read_rtlil {work / 'gold_prep.il'}; read_rtlil {work / 'gate_prep.il'}; "
                   "equiv_make gold gate equiv; hierarchy -top equiv; opt_clean; equiv_struct; "
                   "equiv_simple; equiv_induct; equiv_status -assert", work / "equiv.log")
    return proved, "equiv_status: every signal proved" if proved else "equiv_status: unproved"


def run(row, modules, unmutated):
    ident, unit, path, number, _kind, old, new, test = row
    work = ROOT / ident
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

    if ident in modules:
        proved, status = prove(work, modules[ident])
        if proved:
            return "EQUIVALENT", f"{where}, {modules[ident]}: {status}"
    if not unmutated.result(test).startswith("PASS"):
        return "ERROR", f"{where}, unmutated {test}: {unmutated.result(test)}"
    result = run_test(work, "build", test)
    if result is None:
        return "ERROR", "no result"
    verdict = f"{where}, {result}"
    if "build failed" in verdict:
        return "NO-BUILD", verdict
    if "wall-clock" in verdict:
        return "TIMEOUT", verdict
    if not result.startswith("PASS"):
        return "KILLED", verdict
    if ident in modules:
        return "SURVIVED", f"{verdict}, {modules[ident]}: {status}"
    return "SURVIVED", verdict


def timed(row, modules, unmutated):
    """Runs one row and adds its wall-clock and CPU time to the detail."""
    start = time.monotonic()
    ROW.cpu = 0.0
    outcome, detail = run(row, modules, unmutated)

    # A mutant's copy and build take about 200 MB, so each is removed once
    # its row has a result
    shutil.rmtree(ROOT / row[0], ignore_errors=True)
    return outcome, f"{detail}, {time.monotonic() - start:.0f} s and {ROW.cpu:.0f} CPU-s in all"


def cpu_seconds(result):
    """CPU seconds of a result line, zero where it gives none."""
    match = re.search(r"(\d+) CPU-s", result)
    return int(match.group(1)) if match else 0


def count_live():
    """Rows whose old text still stands in their file."""
    live = 0
    for line in TABLE.read_text().splitlines()[1:]:
        if not line:
            continue
        _ident, _unit, path, number, _kind, old = line.split("\t")[:6]
        source = Path(path)
        if source.exists() and locate(source.read_text().splitlines(), number, old) is not None:
            live += 1
    return live


def main():
    if sys.argv[1:] == ["--live"]:
        print(count_live())
        return 0
    units = set(sys.argv[1:])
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
    unmutated = Unmutated({row[7] for row in rows})
    first = sorted({row[7] for row in rows if row[0] not in modules})
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(unmutated.result, first))
        # Proofs and the rows of the slowest tests start first, so that the
        # run does not end on one of them alone
        order = sorted(range(len(rows)), key=lambda index: (
            rows[index][0] not in modules, -cpu_seconds(unmutated.results.get(rows[index][7], ""))))
        done = dict(zip(order, pool.map(lambda index: timed(rows[index], modules, unmutated), order)))
        outcomes = [done[index] for index in range(len(rows))]
    for test, result in sorted(unmutated.results.items()):
        print(f"unmutated\t{test}\t{result}")
    bad = 0
    listed = 0
    live = 0
    for row, (outcome, detail) in zip(rows, outcomes):
        note = ""
        live += outcome not in ("GONE", "NO-BUILD")
        if outcome in ("GONE", "NO-BUILD"):
            note = "row leaves the table"
        elif outcome not in ("KILLED", "EQUIVALENT"):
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
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {len(rows)} run, {live} live, {listed} known survivors, "
          f"{bad} not killed and not listed, {(usage.ru_utime + usage.ru_stime) / 60:.1f} CPU-minutes")
    if every_unit and live < LIVE_ROWS:
        print(f"mutants: fewer than {LIVE_ROWS} live rows; run make mutants-draw and commit the table")
        bad += 1
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
