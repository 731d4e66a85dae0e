#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw RTL lines for mutants and add them to the table
# ============================================================================
"""Draws COUNT new mutant lines with shuf and appends them to mutants.tsv.

Lines are drawn once from the shipped RTL of the given units, half from control
logic and half from the rest. Each drawn line gets the first operator of the
fixed list below that applies to it. Rows already in the table are kept, so a
later draw only adds rows.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Operators, tried in this order on the text of the line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||_valid|_ready|state|_busy|_done|\bcount")
SKIP = re.compile(r"^\s*(//|`|import\b|module\b|endmodule|input\b|output\b|parameter\b|"
                  r"localparam\b|logic\b|typedef\b|assert\b|a_\w+\s*:)")


def candidates(files):
    rows = []
    for path in files:
        in_assertions = False
        for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
            if "Assertions" in text and text.strip().startswith("//"):
                in_assertions = True
            if in_assertions or SKIP.match(text) or not text.strip():
                continue
            code = text.split("//")[0]
            for pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if match:
                    new = code[:match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path, number, kind, code.rstrip(), new.rstrip()))
                    break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt"], input=b"\0" * 65536, capture_output=True,
                            check=True).stdout
    seed_file = Path("build/mutants/seed.bin")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--unit", action="append", nargs=3, metavar=("UNIT", "TEST", "GLOB"),
                        required=True)
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[5]) for row in existing}
    # Numbering goes on after the highest id, because removed rows keep theirs
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1

    pool = {"control": [], "data": []}
    for unit, test, pattern in args.unit:
        files = sorted(str(p) for p in Path(".").glob(pattern))
        for path, number, kind, old, new in candidates(files):
            if (path, old.strip()) not in taken:
                key = f"{unit}\t{test}\t{path}\t{number}"
                pool[kind].append((key, old, new))

    picked = []
    for kind, share in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        index = {entry[0]: entry for entry in pool[kind]}
        for key in shuf(sorted(index), share, f"{args.seed}-{kind}"):
            picked.append((kind, index[key]))

    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER)
        for kind, (key, old, new) in picked:
            unit, test, path, number = key.split("\t")
            table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t"
                        f"{new.strip()}\t{test}\n")
            next_id += 1
    print(f"added {len(picked)} rows to {TABLE}")


if __name__ == "__main__":
    sys.exit(main())
