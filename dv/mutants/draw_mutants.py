#!/usr/bin/env python3
"""Draw one-line RTL mutants

Lists the RTL lines of each unit that a fault operator applies to, splits them into control and data
lines, draws lines with shuf from a fixed random source, picks each line's fault from a fixed list of
operators, and appends the new rows to the mutant table. Rows already in the table are kept; a line that
is already in the table is not drawn again. With --region, one line is drawn from each given line range
instead, to aim rows at logic that the earlier draws left without a mutant.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

# Fixed operator list, tried in this order on each line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL_RE = re.compile(
    r"\b(if|case)\b|valid|ready|state|cnt|count|busy|lock|hit|free|full|empty|due|req|grant|sel|_en\b|done|last")
SKIP_RE = re.compile(
    r"^\s*(input|output|inout|wire|reg|localparam|parameter|integer|genvar|module|for\b|`|//|\))")
NOTE = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy of the RTL to check that "
        "its test fails. None of them is in the product.")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus"


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidates(units):
    rows = []
    for unit in units:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(folder, name)
            with open(path) as handle:
                for line_no, text in enumerate(handle, 1):
                    code = strip_comment(text)
                    if not code.strip() or SKIP_RE.match(code):
                        continue
                    for old, new in OPERATORS:
                        if old in code and not (old == "!" and "!=" in code):
                            kind = "control" if CONTROL_RE.search(code) else "data"
                            mutated = code.replace(old, new, 1)
                            rows.append((unit, path, line_no, kind, code.strip(), mutated.strip()))
                            break
    return rows


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed + "\n") * 200000)
        source_name = source.name
    try:
        lines = "\n".join(str(index) for index in range(len(items))) + "\n"
        proc = subprocess.run(["shuf", "-n", str(count), "--random-source", source_name],
                              input=lines, stdout=subprocess.PIPE, text=True, check=True)
    finally:
        os.unlink(source_name)
    return [items[int(word)] for word in proc.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="comma-separated unit folders under rtl/")
    parser.add_argument("--tests", required=True, help="unit=test pairs, comma-separated")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="ardara-mutants")
    parser.add_argument("--first-id", type=int, default=1, help="lowest id number for the new rows")
    parser.add_argument("--region", action="append", default=[],
                        help="unit:path:first-last; draws one row from those lines (repeatable)")
    args = parser.parse_args()

    units = args.units.split(",")
    tests = dict(pair.split("=", 1) for pair in args.tests.split(","))
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")][1:]
    taken = {(row[2], int(row[3])) for row in existing}

    pool = [row for row in candidates(units) if (row[1], row[2]) not in taken]
    if args.region:
        drawn = []
        for region in args.region:
            unit, path, span = region.split(":")
            first, last = (int(word) for word in span.split("-"))
            lines = [row for row in pool if row[0] == unit and row[1] == path and first <= row[2] <= last]
            if not lines:
                sys.exit(f"no line of {path}:{first}-{last} takes an operator")
            pick = shuf_pick(lines, 1, f"{args.seed}-{path}:{span}")
            print(f"{path}:{span}: {len(lines)} lines; drew line {pick[0][2]}")
            drawn += pick
    else:
        control = [row for row in pool if row[3] == "control"]
        data = [row for row in pool if row[3] == "data"]
        half = args.count // 2
        drawn = (shuf_pick(control, half, args.seed + "-control") +
                 shuf_pick(data, args.count - half, args.seed + "-data"))
        print(f"{len(control)} control and {len(data)} data lines; drew {len(drawn)}")

    next_id = max([int(row[0][1:]) + 1 for row in existing] + [args.first_id])
    with open(args.table, "w") as handle:
        handle.write(NOTE + "\n" + HEADER + "\n")
        for row in existing:
            handle.write("\t".join(row) + "\n")
        for unit, path, line_no, kind, old, new in drawn:
            test = tests.get(unit)
            if not test:
                sys.exit(f"no test named for unit {unit}")
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{line_no}\t{kind}\t{old}\t{new}\t{test}\tdrawn\n")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
