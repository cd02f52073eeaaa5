#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn once with shuf from the units' RTL, half from control logic
and half from datapath logic, and each line gets the first operator of a fixed
list that applies to it. Later draws only add rows to the table.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

# Units, their RTL file lists, their kind, the test target that runs them and, where a unit
# shares its file list, the prefix of its own file names
UNITS = {
    "dispatch": ("rtl/dispatch/dispatch.f", "control", "test-dispatch"),
    "sequencer": ("rtl/sequencer/sequencer.f", "control", "test-sequencer"),
    "lsu": ("rtl/lsu/lsu.f", "control", "test-lsu"),
    "lane": ("rtl/lane/lane.f", "datapath", "test-lane"),
    "fp_add": ("rtl/fpu/fp_add.f", "datapath", "test-fp_add"),
    "fma": ("rtl/fpu/fma.f", "datapath", "test-fma"),
    "fcvt": ("rtl/fpu/fcvt.f", "datapath", "test-fcvt"),
    "fdiv": ("rtl/fpu/fdiv.f", "datapath", "test-fdiv"),
    "permute": ("rtl/permute/permute.f", "control", "test-permute"),
    "int": ("rtl/lane/lane.f", "datapath", "test-int", "spw_int_"),
    "reduce": ("rtl/permute/permute.f", "datapath", "test-permute", "spw_reduce_"),
    "crypto": ("rtl/crypto/crypto.f", "datapath", "test-crypto"),
    # Its list names the cores' list with -f, which is not followed, so only spw_crypto_unit.sv
    "crypto_unit": ("rtl/crypto/crypto_unit.f", "control", "test-crypto_unit"),
}

# Fault operators in priority order: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
]

CANDIDATE = re.compile(r"^\s*(assign\b|if\s*\(|else if\s*\(|.*<=|.*\s=\s)")
SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|input|output|import|for\b|`)|assert property|\$")
# Left-hand side of an assignment, which is never mutated
TARGET = re.compile(r"^\s*(assign\s+)?[A-Za-z_][\w.\[\]:'+\- ]*?\s*(<=|=)(?!=)\s")


def rtl_files(file_list):
    files = []
    for line in Path(file_list).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("-"):
            files.append(line)
    return files


def line_ranges(specs):
    ranges = {}
    for spec in specs or []:
        name, _, span = spec.rpartition(":")
        first, _, last = span.partition("-")
        ranges.setdefault(name, []).append((int(first), int(last or first)))
    return ranges


def candidates(unit, ranges=None):
    file_list, _kind, _test, *prefix = UNITS[unit]
    rows = []
    for name in rtl_files(file_list):
        if "/pkg/" in name or (prefix and not Path(name).name.startswith(prefix[0])):
            continue
        if ranges is not None and name not in ranges:
            continue
        in_assertions = False
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if text.strip().startswith("`endif"):
                in_assertions = False
            if in_assertions or SKIP.search(text) or not CANDIDATE.search(text):
                continue
            if ranges is not None and not any(first <= number <= last
                                              for first, last in ranges[name]):
                continue
            if mutate(text) is not None:
                rows.append(f"{unit}\t{name}\t{number}")
    return rows


def line_text(name, number):
    return Path(name).read_text().splitlines()[int(number) - 1].strip()


def mutate(text):
    code = text.split("//")[0]
    target = TARGET.match(code)
    start = target.end() if target else 0
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(code, start)
        if match:
            return code[: match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="sparwood")
    parser.add_argument("--kinds", nargs="+", default=["control", "datapath"])
    parser.add_argument("--units", nargs="+", default=list(UNITS),
                        help="draw only from these units, for a unit that joins later")
    parser.add_argument("--lines", nargs="+", metavar="FILE:FIRST-LAST",
                        help="draw only from these line ranges of the units' files")
    parser.add_argument("--test", help="test target of the new rows, instead of the unit's own")
    parser.add_argument("--first-id", type=int,
                        help="number of the first new row, where lower numbers are held for other rows")
    args = parser.parse_args()

    table = Path(args.table)
    header = "id\tunit\tfile\tline\told\tnew\ttest"
    if table.exists():
        print(f"draw: {table} exists, later draws only add rows; remove nothing")
        header, *existing = table.read_text().splitlines()
    else:
        existing = []
    # Never draw a line twice, even after it moved or for another unit that shares its file
    taken = {(row.split("\t")[2], row.split("\t")[4]) for row in existing}

    ranges = line_ranges(args.lines) if args.lines else None
    pools = {"control": [], "datapath": []}
    for unit, (_file_list, kind, *_rest) in UNITS.items():
        if unit not in args.units:
            continue
        pools[kind] += [row for row in candidates(unit, ranges)
                        if (row.split("\t")[1], line_text(*row.split("\t")[1:])) not in taken]

    drawn = []
    per_kind = args.count // len(args.kinds)
    for kind in args.kinds:
        pool = pools[kind]
        if not pool:
            continue
        shuffled = subprocess.run(
            ["bash", "-c", f"shuf -n {per_kind} --random-source=<(yes {args.seed})"],
            input="\n".join(pool) + "\n", capture_output=True, text=True, check=True).stdout
        drawn += [line for line in shuffled.splitlines() if line]
        print(f"draw: {len(pool)} {kind} candidate lines, drew {per_kind}")

    rows = existing[:]
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    next_id = max(next_id, args.first_id or 0)
    for line in drawn:
        unit, name, number = line.split("\t")
        text = Path(name).read_text().splitlines()[int(number) - 1]
        new = mutate(text)
        if new is None:
            continue
        test = args.test or UNITS[unit][2]
        fields = [f"M{next_id:02d}", unit, name, number, text.strip(), new.strip(), test]
        columns = header.split("\t")
        fields += [""] * (len(columns) - len(fields))

        # Record the rank of a line that occurs more than once in its file
        same = [index for index, line in enumerate(Path(name).read_text().splitlines(), 1)
                if line.strip() == text.strip()]
        if len(same) > 1 and "occurrence" in columns:
            fields[columns.index("occurrence")] = str(same.index(int(number)) + 1)
        rows.append("\t".join(fields))
        next_id += 1

    table.write_text(header + "\n" + "\n".join(rows) + "\n")
    print(f"draw: wrote {len(rows)} rows to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
