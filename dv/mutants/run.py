#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

KILL = re.compile(r"(^|\s)[1-9][0-9]* failed|Assertion failed|%Fatal|watchdog", re.I | re.M)
COPY = ["Makefile", "rtl", "dv", "syn", "include"]


def apply(root, row):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, work, timeout):
    root = work / row["id"]
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for name in COPY:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, root / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy(source, root / name)
    if not apply(root, row):
        return row, "line gone", ""
    try:
        result = subprocess.run(["make", row["test"], "BUILD=build"], cwd=root, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "no kill (wall-clock time-out)", ""
    log = result.stdout + result.stderr
    (root / "mutant.log").write_text(log)
    if result.returncode == 0:
        return row, "survived", log
    if KILL.search(log):
        return row, "killed", log
    return row, "no kill (build error or crash)", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    lines = Path(args.table).read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]
    rows = [row for row in rows if row["unit"] in args.units]
    waived = {row["id"] for row in rows if row.get("waiver")}
    print(f"mutants: running {len(rows)} mutants of units {' '.join(args.units)}")
    if not rows:
        print("mutants: no mutant selected")
        return 1

    work = Path(args.work)
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, _log in pool.map(lambda r: run_one(r, work, args.timeout), rows):
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} -> {outcome}")
            if outcome != "killed" and row["id"] not in waived:
                failures += 1
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
