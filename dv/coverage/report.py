#!/usr/bin/env python3
# Coverage report from a merged Verilator coverage file

import argparse
import collections
import fnmatch
import os
import re
import sys
import textwrap

# First matching pattern names the unit of an RTL file
UNITS = [
    ("top", "rtl/top/*"),
    ("common", "rtl/common/*"),
    ("pkg", "rtl/pkg/*"),
    ("dispatch", "rtl/dispatch/*"),
    ("sequencer", "rtl/sequencer/*"),
    ("int_unit", "rtl/lane/spw_int_*"),
    ("lane", "rtl/lane/*"),
    ("fp_add", "rtl/fpu/spw_fp_add_*"),
    ("fma", "rtl/fpu/spw_fma_*"),
    ("fdiv", "rtl/fpu/spw_fdiv_*"),
    ("fcvt", "rtl/fpu/spw_fcvt_*"),
    ("reduce", "rtl/permute/spw_reduce_*"),
    ("permute", "rtl/permute/*"),
    ("trap_ctrl", "rtl/lsu/spw_trap_ctrl*"),
    ("lsu", "rtl/lsu/*"),
    ("other", "rtl/*"),
]

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
TARGET = 90.0


class ReportError(Exception):
    pass


# Read the records of a .dat file as (fields, count) pairs
def parse_data(path):
    records = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: unparsed field: {item[:40]}")
                fields[name] = value
            records.append((fields, int(match.group(2))))
    if not records:
        raise ReportError(f"{path}: no coverage records")
    return records


# List the source lines a code coverage point stands for
def source_lines(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    if not lines:
        lines.add(int(fields["l"]))
    return lines


# Find the lines inside `ifndef SYNTHESIS regions
def synthesis_off_lines(path):
    lines = set()
    depth = 0
    stack = []
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            word = text.strip().split()
            directive = word[0] if word else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append(directive == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
                depth += stack[-1]
            elif directive == "`else" and stack:
                depth -= stack[-1]
                stack[-1] = False
            elif directive == "`endif" and stack:
                depth -= stack.pop()
            if depth > 0:
                lines.add(number)
    return lines


# Read the exclusions, one "files | anchor | reason" rule a line
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ReportError(f"{path}:{number}: expected 'files | anchor | reason'")
            files, anchor, reason = parts
            if anchor not in ("ifndef SYNTHESIS", "returns") and \
                    not anchor.startswith(("function ", "text ")):
                raise ReportError(f"{path}:{number}: unknown anchor '{anchor}'")
            if len(reason.split()) < 3:
                raise ReportError(f"{path}:{number}: the reason is missing or too short")
            rules.append((number, files, anchor, reason))
    return rules


# Find the lines of one function, from its header to its endfunction
def function_lines(text, name):
    lines = set()
    inside = False
    for number, line in enumerate(text, 1):
        if not inside and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", line):
                inside = False
    return lines


# Find the lines an anchor names in one source file
def anchor_lines(anchor, name, branch_only):
    with open(name, encoding="utf-8") as source:
        text = source.read().split("\n")
    if anchor == "ifndef SYNTHESIS":
        return synthesis_off_lines(name)
    if anchor == "returns":
        # Only lines that branch points alone stand for, where Verilator counts after the return
        return {n for n in branch_only[name] if re.search(r"\breturn\b", text[n - 1])}
    if anchor.startswith("function "):
        return function_lines(text, anchor[len("function "):].strip())
    literal = anchor[len("text "):]
    return {n for n, line in enumerate(text, 1) if literal in line}


# Map each file to its excluded lines, failing on a rule that matches nothing
def excluded_lines(rules, files, branch_only, path):
    excluded = collections.defaultdict(set)
    for number, pattern, anchor, _ in rules:
        matched = False
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            lines = anchor_lines(anchor, name, branch_only) & files[name]
            if lines:
                matched = True
                excluded[name] |= lines
        if not matched:
            raise ReportError(f"{path}:{number}: exclusion matches no coverage point")
    return excluded


def unit_of(name):
    for unit, pattern in UNITS:
        if fnmatch.fnmatch(name, pattern):
            return unit
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_coverage(records, rules, exclusions_path):
    # Merge instances: a point is hit when any instance of its module hit it
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    point_lines = collections.defaultdict(set)
    block_lines = collections.defaultdict(set)
    for fields, count in records:
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if not os.path.isfile(name):
            raise ReportError(f"coverage point in a missing file: {name}")
        branch = kind == "branch" or fields.get("o") in BRANCH_KINDS
        for line in source_lines(fields):
            line_hits[(name, line)] += count
            point_lines[name].add(line)
            if not branch:
                block_lines[name].add(line)
        if branch:
            key = (name, int(fields["l"]), fields.get("n"), fields.get("o"))
            branch_hits[key] += count
            point_lines[name].add(int(fields["l"]))
    if not line_hits:
        raise ReportError("no RTL coverage points in the data")
    branch_only = {name: lines - block_lines[name] for name, lines in point_lines.items()}

    excluded = excluded_lines(rules, point_lines, branch_only, exclusions_path)
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    for (name, line), count in line_hits.items():
        entry = totals[name]
        if line in excluded[name]:
            entry[4] += 1
            continue
        entry[0] += count > 0
        entry[1] += 1
    for (name, line, _, _), count in branch_hits.items():
        entry = totals[name]
        if line in excluded[name]:
            entry[4] += 1
            continue
        entry[2] += count > 0
        entry[3] += 1
    return totals


def print_code_table(totals, out):
    units = collections.OrderedDict((unit, [0, 0, 0, 0, 0]) for unit, _ in UNITS)
    for name, entry in totals.items():
        unit = unit_of(name)
        units[unit] = [a + b for a, b in zip(units[unit], entry)]
    grand = [0, 0, 0, 0, 0]
    low = []
    out(f"{'unit':<12}{'lines':>18}{'branches':>20}{'excluded':>10}")
    for unit, entry in units.items():
        if entry[1] == 0 and entry[3] == 0:
            continue
        grand = [a + b for a, b in zip(grand, entry)]
        out(f"{unit:<12}{entry[0]:>8}/{entry[1]:<5}{percent(entry[0], entry[1]):5.1f}%"
            f"{entry[2]:>8}/{entry[3]:<5}{percent(entry[2], entry[3]):5.1f}%{entry[4]:>10}")
        for name, hit, total in (("line", entry[0], entry[1]), ("branch", entry[2], entry[3])):
            if percent(hit, total) < TARGET:
                low.append(f"{unit} {name} coverage {percent(hit, total):.1f}%")
    out(f"{'total':<12}{grand[0]:>8}/{grand[1]:<5}{percent(grand[0], grand[1]):5.1f}%"
        f"{grand[2]:>8}/{grand[3]:<5}{percent(grand[2], grand[3]):5.1f}%{grand[4]:>10}")
    return percent(grand[0], grand[1]), percent(grand[2], grand[3]), low


def print_file_table(totals, path):
    with open(path, "w", encoding="utf-8") as table:
        table.write(f"{'file':<44}{'lines':>16}{'branches':>16}\n")
        for name in sorted(totals):
            entry = totals[name]
            table.write(f"{name:<44}{entry[0]:>7}/{entry[1]:<5}{percent(entry[0], entry[1]):5.1f}%"
                        f"{entry[2]:>7}/{entry[3]:<5}{percent(entry[2], entry[3]):5.1f}%\n")


# Print the covergroup bins by test plan item and cover point
def cover_points(records, out):
    groups = collections.OrderedDict()
    for fields, count in records:
        if fields.get("t") != "covergroup":
            continue
        group, point, name = fields["h"].split(".", 2)
        bins = groups.setdefault(group, collections.OrderedDict()).setdefault(point, {})
        bins[name] = bins.get(name, 0) + count
    if not groups:
        raise ReportError("no test plan cover points in the data")
    missed = []
    for group, points in groups.items():
        out(f"{group}")
        for point, bins in points.items():
            empty = [name for name, count in bins.items() if count == 0]
            if empty:
                missed.append(f"{group}.{point}")
                out(f"  {point:<44} missed {len(empty)} of {len(bins)} bins:")
                for line in textwrap.wrap(" ".join(empty), 92):
                    out(f"    {line}")
            else:
                out(f"  {point:<44} hit")
    total = sum(len(points) for points in groups.values())
    names = {f"{group}.{point}" for group, points in groups.items() for point in points}
    return total, missed, names


# Read the known misses, one "covergroup.coverpoint | reason" entry a line
def read_known_misses(path):
    known = {}
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 2 or not all(parts) or parts[0].count(".") != 1:
                raise ReportError(f"{path}:{number}: expected 'covergroup.coverpoint | reason'")
            if len(parts[1].split()) < 3:
                raise ReportError(f"{path}:{number}: the reason is missing or too short")
            if parts[0] in known:
                raise ReportError(f"{path}:{number}: {parts[0]} is listed twice")
            known[parts[0]] = parts[1]
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", required=True)
    parser.add_argument("--files", required=True, help="per-file table to write")
    args = parser.parse_args()

    def out(text):
        print(text, flush=True)

    try:
        records = parse_data(args.data)
        rules = read_exclusions(args.exclusions)
        known = read_known_misses(args.known_misses)
        out("coverage: RTL line and branch coverage, rtl/ only, exclusions applied")
        totals = code_coverage(records, rules, args.exclusions)
        line_figure, branch_figure, low_units = print_code_table(totals, out)
        print_file_table(totals, args.files)
        out("coverage: test plan cover points")
        total, missed, names = cover_points(records, out)
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"coverage: ERROR {error}", file=sys.stderr)
        return 1

    # Check the known misses against the points that exist
    unknown = sorted(set(known) - names)
    if unknown:
        print(f"coverage: ERROR {args.known_misses} names no such cover point: "
              + " ".join(unknown), file=sys.stderr)
        return 1

    # Give the verdicts, failing on a total under target or an unlisted missed point
    failures = []
    for unit in low_units:
        out(f"coverage: unit {unit} under {TARGET:.0f}% (the target applies to the totals)")
    for name, figure in (("line", line_figure), ("branch", branch_figure)):
        verdict = "met" if figure >= TARGET else "MISSED"
        out(f"coverage: {name} coverage {figure:.1f}% against {TARGET:.0f}%: {verdict}")
        if figure < TARGET:
            failures.append(f"{name} coverage {figure:.1f}%")
    for point in missed:
        if point in known:
            out(f"coverage: known miss {point}: {known[point]}")
    for point in sorted(set(known) - set(missed)):
        out(f"coverage: {point} is listed as a known miss but was hit")
    unlisted = [point for point in missed if point not in known]
    if missed:
        out(f"coverage: cover points {total - len(missed)} of {total} hit, MISSED: "
            + " ".join(missed))
    else:
        out(f"coverage: cover points {total} of {total} hit")
    if unlisted:
        failures.append(f"{len(unlisted)} missed cover points not in {args.known_misses}")
    if failures:
        out("coverage: FAILED, " + ", ".join(failures))
        return 2
    out("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
