#!/usr/bin/env python3
"""Mutant runner."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "syn", "include"]

# Unoptimized C++ builds several times faster, which outweighs the slower simulation here
MAKE_ARGS = ["BUILD=build", "STOP_ON_FAIL=1", "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

# Each unit test target echoes this line once its testbench has built
RUN_STARTED = re.compile(r"^(test-)?[\w-]+: running\b.*$", re.M)

# Failure reports of the unit testbenches, searched only after the run started
FAILURE_REPORTS = [
    ("failure report", re.compile(r"^[0-9]+ passed, [1-9][0-9]* failed\s*$", re.M)),
    ("watchdog", re.compile(r"^.*\b(timeout|timed out|watchdog)\b.*$", re.I | re.M)),
    ("assertion", re.compile(r"^(\[[0-9]+\] )?%Error: .*Assertion failed.*$", re.M)),
]

# Closing line of an eqy or sby run that proved every partition or property
PROOF_PASSED = re.compile(r"^.*DONE \(PASS, rc=0\)\s*$", re.M)

# Verdicts that pass a row, by the words they begin with
VERDICT_KINDS = [("killed", "killed"), ("proved", "proved"), ("waived", "waived"),
                 ("survived, listed open", "open")]

# A compiler stopped by the out-of-memory killer, and how runs wait for memory before starting
COMPILER_KILLED = re.compile(r"Killed signal terminated program")
MEMORY_FLOOR = 6 << 30
MEMORY_WAIT = 600
MEMORY_RETRIES = 2

# Slowest tests, started first to shorten the tail
SLOWEST_FIRST = ["test-lane", "test-fma", "test-sequencer"]


def read_table(path):
    lines = Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(root, row):
    path = root / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False

    # Pick a repeated line by its rank in the file, which survives inserted lines above it
    occurrence = row.get("occurrence", "").strip()
    if occurrence:
        if int(occurrence) > len(matches):
            return False
        index = matches[int(occurrence) - 1]
    else:
        index = min(matches, key=lambda i: abs(i - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def classify(returncode, log):
    started = RUN_STARTED.search(log)

    # Some testbenches end with $finish and exit 0 even after a failed check, so trust their report
    if returncode == 0:
        kind, pattern = FAILURE_REPORTS[0]
        match = pattern.search(log[started.end():]) if started else None
        if match:
            return f"killed ({kind})", match.group(0).strip()
        return "survived", ""
    if not started:
        return "no kill (build error)", ""
    run_log = log[started.end():]
    for kind, pattern in FAILURE_REPORTS:
        match = pattern.search(run_log)
        if match:
            return f"killed ({kind})", match.group(0).strip()
    return "no kill (crash without a failure report)", ""


def run_command(command, root, timeout, env_extra=None):
    # Drop the settings of a calling make, so its variables never reach the copy
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    env.update(env_extra or {})
    process = subprocess.Popen(command, cwd=root, stdout=subprocess.PIPE, env=env,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
        return process.returncode, log, False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        return None, log, True


def prepare(root, row):
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for name in COPY:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, root / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy(source, root / name)

    # Keep the unmutated file beside the copy for an equivalence check
    if row.get("file"):
        gold = root / "gold" / row["file"]
        gold.parent.mkdir(parents=True)
        shutil.copy(root / row["file"], gold)
        return apply(root, row)
    return True


def prove(root, row, timeout):
    # Run the equivalence proofs of the row side by side in its copy, beside the unmutated file
    # under gold/, because a row with several proofs would otherwise be the last to finish
    def prove_one(name):
        tool = "sby" if name.endswith(".sby") else "eqy"
        workdir = f"{tool}_{Path(name).stem}"
        command = [tool, "-f", "-d", workdir, f"dv/mutants/{name}"]
        if tool == "eqy":
            command[2:2] = ["-j", "1"]
        returncode, log, timed_out = run_command(command, root, timeout)
        (root / f"{workdir}.log").write_text(log)
        return timed_out or returncode != 0 or not PROOF_PASSED.search(log)

    names = row.get("proof", "").split()
    with ThreadPoolExecutor(max_workers=max(len(names), 1)) as pool:
        return [name for name, failed in zip(names, pool.map(prove_one, names)) if failed]


def compiler_cache(work):
    # Share compiled objects between the copies, so a mutant recompiles only what its line changed
    if not shutil.which("ccache"):
        return [], {}
    work = work.resolve()
    return ["OBJCACHE=ccache"], {"CCACHE_DIR": str(work / "ccache"), "CCACHE_BASEDIR": str(work),
                                 "CCACHE_NOHASHDIR": "true"}


def available_memory():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    return 0


def wait_for_memory():
    # Hold a run back while memory is short, because the kernel kills the largest compiler first
    deadline = time.monotonic() + MEMORY_WAIT
    while available_memory() < MEMORY_FLOOR and time.monotonic() < deadline:
        time.sleep(10)


def build_and_run(row, command, root, timeout, env_extra):
    # Run a test again when the out-of-memory killer stopped its compiler, which decides nothing
    for attempt in range(1 + MEMORY_RETRIES):
        wait_for_memory()
        returncode, log, timed_out = run_command(command, root, timeout, env_extra)
        if timed_out or returncode == 0 or not COMPILER_KILLED.search(log):
            break
        if attempt < MEMORY_RETRIES:
            print(f"mutants: {row['id']} lost its compiler to the out-of-memory killer, running "
                  f"it again", flush=True)
    return returncode, log, timed_out


def shrink(root):
    # Keep only the logs of a finished copy: a full run of the table otherwise leaves tens of
    # gigabytes of copies and simulator builds behind
    for path in root.iterdir():
        if path.is_dir():
            shutil.rmtree(path)
        elif path.suffix != ".log":
            path.unlink()


def run_one(row, work, timeout, proof_timeout, keep):
    root = work / row["id"]
    if not prepare(root, row):
        return row, "line gone", "", 0.0
    try:
        return decide(row, root, work, timeout, proof_timeout)
    finally:
        if not keep:
            shrink(root)


def decide(row, root, work, timeout, proof_timeout):
    start = time.monotonic()
    cache_args, cache_env = compiler_cache(work)
    command = ["make", row["test"]] + MAKE_ARGS + cache_args

    # Rerun the proofs of a row beside its test, so that a proof broken by a later edit fails the
    # row. They count only if the test lets the mutant survive, but a row with proofs is one that
    # survived before, and its proofs take longer than its test.
    with ThreadPoolExecutor(max_workers=1) as pool:
        proofs = None
        if row.get("proof", "").strip():
            proofs = pool.submit(prove, root, row, proof_timeout)
        returncode, log, timed_out = build_and_run(row, command, root, timeout, cache_env)
        (root / "mutant.log").write_text(log)
        failed = proofs.result() if proofs else []

    if timed_out:
        return row, "no kill (wall-clock time-out)", "", time.monotonic() - start
    outcome, evidence = classify(returncode, log)
    if outcome == "survived" and proofs:
        if failed:
            outcome, evidence = "survived, proof failed", " ".join(failed)
        else:
            outcome, evidence = "proved", row["proof"].strip()
    return row, outcome, evidence, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--ids", nargs="+", help="run only these rows")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--proof-timeout", type=int, default=3600,
                        help="wall-clock limit of one eqy or sby proof")
    parser.add_argument("--keep", action="store_true",
                        help="keep each copy with its builds, to repeat a run or a proof by hand")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the runs of the unmutated tree")
    args = parser.parse_args()

    table = read_table(args.table)
    waived = [row["id"] for row in table if row.get("waiver", "").strip()]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived ({' '.join(waived)}), at most two may be")
        return 1

    rows = [row for row in table if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no mutant selected")
        return 1

    # Leave the rows of the top-level tests to make mutants-top, which runs outside CI
    outside = [row for row in rows if row["test"] == "test-top"]
    rows = [row for row in rows if row["test"] != "test-top"]

    # Stop before any run when a proof cannot be rerun
    proofs = " ".join(row.get("proof", "") for row in rows).split()
    for tool, suffix in (("eqy", ".eqy"), ("sby", ".sby")):
        if any(name.endswith(suffix) for name in proofs) and not shutil.which(tool):
            print(f"mutants: {tool} is missing, so the proved rows cannot be checked")
            return 1

    # Run every test once on the unmutated tree with the same switches, so a kill means something
    tests = sorted({row["test"] for row in rows})
    baselines = [] if args.no_baseline else [
        {"id": f"baseline-{test}", "unit": "", "file": "", "line": "", "test": test}
        for test in tests]
    print(f"mutants: running {len(rows)} mutants of units {' '.join(args.units)} "
          f"and {len(baselines)} unmutated baselines, {args.jobs} at a time", flush=True)
    if shutil.which("ccache"):
        print(f"mutants: compiling through ccache in {Path(args.work) / 'ccache'}", flush=True)
    else:
        print("mutants: ccache is missing, so every copy compiles in full", flush=True)

    # Start the baselines, which fill the compiler cache for their mutants, and the long proofs first
    def start_rank(row):
        early = row["id"].startswith("baseline-") or row.get("proof", "").strip()
        slow = SLOWEST_FIRST.index(row["test"]) if row["test"] in SLOWEST_FIRST else len(SLOWEST_FIRST)
        return not early, slow

    jobs = sorted(baselines + rows, key=start_rank)
    work = Path(args.work)
    outcomes = {}
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_one, row, work, args.timeout, args.proof_timeout,
                            args.keep) for row in jobs]
        for run in as_completed(runs):
            row, outcome, evidence, elapsed = run.result()
            outcomes[row["id"]] = (outcome, evidence)
            detail = f": {evidence}" if evidence else ""
            where = f"{row['file']}:{row['line']}" if row["file"] else "unmutated"
            print(f"mutants: {row['id']} {row['test']} {where} -> {outcome} after {elapsed:.0f} s"
                  f"{detail}", flush=True)

    # A failing baseline voids every kill of its test
    failures = 0
    counts = {"killed": 0, "proved": 0, "waived": 0, "open": 0, "failed": 0}
    print("mutants: verdicts")
    for row in baselines:
        if outcomes[row["id"]][0] != "survived":
            failures += 1
            print(f"mutants: {row['id']} FAILED, so its test decides no row")
    for row in sorted(rows, key=lambda row: row["id"]):
        outcome, _evidence = outcomes[row["id"]]
        waiver = row.get("waiver", "").strip()
        listed = row.get("open", "").strip()
        baseline = outcomes.get(f"baseline-{row['test']}", ("survived", ""))[0]
        if baseline != "survived":
            verdict = "undecided, because the unmutated test fails"
        elif outcome.startswith("killed"):
            verdict = outcome
        elif outcome == "proved":
            verdict = f"proved equivalent ({row['proof'].strip()})"
        elif waiver and outcome == "survived":
            verdict = f"waived ({waiver})"
        elif listed and outcome == "survived":
            verdict = f"survived, listed open in the known issues ({listed})"
        else:
            verdict = outcome
        kind = next((name for prefix, name in VERDICT_KINDS if verdict.startswith(prefix)), None)
        if kind is None:
            failures += 1
            kind = "failed"
        counts[kind] += 1
        print(f"mutants: {row['id']} {row['unit']} {row['test']} -> {verdict}")
    for row in outside:
        print(f"mutants: {row['id']} {row['unit']} {row['test']} -> outside CI, run by make mutants-top")
    minutes = (time.monotonic() - start) / 60
    print(f"mutants: finished in {minutes:.1f} minutes")
    # Count every row of the table, so rows left to other targets are never silently dropped
    left_out = len(table) - len(rows)
    print("mutants: counts: " + ", ".join(f"{count} {name}" for name, count in counts.items())
          + f", {left_out} outside this run ({len(outside)} of them top-level rows for make mutants-top)")
    print(f"{len(jobs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
