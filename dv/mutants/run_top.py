#!/usr/bin/env python3
"""Top-level mutant runner."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import prepare, prove, read_table  # noqa: E402

TEST_LIST = "dv/tests/cases/top_tests.txt"
KNOWN_FAILURES = "dv/tests/cases/known_failures.txt"
SPIKE_PROGRAMS = "dv/tests/cases/spike"

# Tests that exercise the logic of a file, run first on its rows. A name stands for every seed.
FIRST_TESTS = {
    "rtl/sequencer/spw_scoreboard.sv": [
        "perf_chain", "dr03_word_progress", "dr12_lmul8_banks", "random_int", "random_fp",
        "random_mixed"],
    "rtl/sequencer/spw_seq_mem_stream.sv": [
        "index_ring_behind_store", "indexed_self_overlap", "ordered_store", "elem_order_hold",
        "random_mem_ext", "random_mem", "stress_index_overlap"],
    "rtl/lsu/spw_lsu_load.sv": [
        "random_mem", "model_ordered_load", "dr06_slow_translation", "random_mem_ext"],
    "rtl/lsu/spw_lsu_store.sv": [
        "store_page_skip", "store_page_skip_held", "mem_traps", "elem_faults", "random_mem"],
    "rtl/lsu/spw_lsu_xlate.sv": [
        "masked_fault_inactive", "mem_traps", "fault_only_first", "elem_faults", "elem_traps",
        "dr04_mask_accumulate", "random_mem"],
    "rtl/lsu/spw_lsu_store_elem.sv": [
        "ordered_store", "model_ordered_store", "elem_shapes", "random_mem_ext"],
    "rtl/lsu/spw_trap_ctrl.sv": ["drain", "reset_first_cycle", "stress_drain_elem"],
    "rtl/permute/spw_perm_engine.sv": [
        "random_permute", "spike_permute", "vrgather_past_vlmax", "random_permute_mf8"],
    "rtl/permute/spw_reduce_unit.sv": ["vfredosum_nan", "random_permute", "random_fp"],
}

# Tests run first on rows of a folder that FIRST_TESTS does not name
FIRST_BY_FOLDER = {
    "rtl/sequencer": ["random_mixed", "random_mem"],
    "rtl/lsu": ["random_mem", "mem_traps", "random_mem_ext", "drain"],
    "rtl/lane": ["random_int", "random_fp", "random_mixed"],
    "rtl/permute": ["random_permute", "spike_permute"],
    "rtl/dispatch": ["illegal_encodings", "random_mixed"],
}

# Longest tests, kept to the end of every list
LAST_TESTS = ["stress_mem_chain", "stress_drain_elem", "stress_reset_elem", "stress_axi_error_elem",
              "stress_index_overlap"]

# Test log lines, searched from the top. The first failure line decides the kind of kill.
PASSED = re.compile(r"^TEST PASSED\b", re.M)
FAILURES = [
    ("assertion", re.compile(r"^(\[[0-9]+\] )?%Error: .*$")),
    ("watchdog", re.compile(r"^\s*MISMATCH \[[0-9]+\] (hang: .*|.*never acknowledged.*)$")),
    ("mismatch", re.compile(r"^\s*MISMATCH \[[0-9]+\] .*$")),
    ("mismatch", re.compile(r"^TEST FAILED .*$")),
]

MIN_FREE_GIB = 6


def read_list(path):
    tests = []
    for line in Path(path).read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields:
            tests.append((fields[0], fields[1]))
    return tests


def read_known(path):
    known = set()
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            fields = line.split("#")[0].split()
            if fields:
                known.add(fields[0])
    return known


def test_order(row, tests, first_only=False):
    first = FIRST_TESTS.get(row["file"])
    if first is None:
        first = next((names for folder, names in FIRST_BY_FOLDER.items()
                      if row["file"].startswith(folder + "/")), [])

    # Start with the smoke test, then the row's own tests, then the rest with the longest last
    names = ["smoke"] + [name for name in first if name != "smoke"]
    order = [test for name in names for test in tests if test[0] == name]
    if first_only:
        return order
    middle = [test for test in tests if test not in order and test[0] not in LAST_TESTS]
    last = [test for name in LAST_TESTS for test in tests if test[0] == name and test not in order]
    return order + middle + last


def classify(log):
    for line in log.splitlines():
        for kind, pattern in FAILURES:
            if pattern.match(line):
                return kind, line.strip()
    return None, ""


def wait_for_memory(row_id):
    # Hold a build while the machine is short of memory, because it has no swap
    while True:
        fields = dict(line.split(":", 1) for line in Path("/proc/meminfo").read_text().splitlines())
        available = int(fields["MemAvailable"].split()[0]) / (1 << 20)
        if available >= MIN_FREE_GIB:
            return
        print(f"mutants-top: {row_id} waits for memory, {available:.1f} GiB available", flush=True)
        time.sleep(60)


def clean_env(extra=None):
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    env.update(extra or {})
    return env


def cache_env(work):
    # Keep a compiler cache that the caller set up, otherwise share one between the copies
    if os.environ.get("OBJCACHE") or not shutil.which("ccache"):
        return {}
    work = work.resolve()
    return {"OBJCACHE": "ccache", "CCACHE_DIR": str(work / "ccache"),
            "CCACHE_BASEDIR": str(work), "CCACHE_NOHASHDIR": "true"}


def trace_programs(work):
    # Trace the Spike programs once for every copy, as dv/tb/run_top.sh does
    spike = os.environ.get("SPIKE") or shutil.which("spike")
    if not spike:
        print("mutants-top: Spike is missing, so the replay tests cannot run")
        return None
    folder = (work / "spike").resolve()
    folder.mkdir(parents=True, exist_ok=True)
    for source in sorted(Path(SPIKE_PROGRAMS).glob("*.S")):
        elf = folder / f"{source.stem}.elf"
        trace = folder / f"{source.stem}.trace"
        build = subprocess.run(
            ["riscv64-unknown-elf-gcc", "-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib",
             "-nostartfiles", "-T", f"{SPIKE_PROGRAMS}/link.ld", str(source), "-o", str(elf)],
            capture_output=True, text=True)
        traced = build.returncode == 0 and subprocess.run(
            ["python3", "dv/sw/spike_trace.py", "--spike", spike, "--elf", str(elf), "--out",
             str(trace)], capture_output=True, text=True).returncode == 0
        if not traced:
            print(f"mutants-top: the Spike trace of {source.stem} failed, so its replay test cannot run")
            return None
        print(f"mutants-top: traced {source.stem}", flush=True)
    return folder


class Stopper:
    def __init__(self):
        self.lock = threading.Lock()
        self.processes = set()
        self.stopped = False

    def start(self, command, cwd, log, env=None):
        with self.lock:
            if self.stopped or STOPPING.is_set():
                return None
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       env=clean_env(env), start_new_session=True)
            self.processes.add(process)
            return process

    def wait(self, process, timeout):
        try:
            process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
        if process.poll() is None:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        with self.lock:
            self.processes.discard(process)
        return timed_out

    def stop(self):
        with self.lock:
            self.stopped = True
            for process in self.processes:
                if process.poll() is None:
                    os.killpg(process.pid, signal.SIGKILL)


STOPPERS = []
STOPPING = threading.Event()
PRIMED = threading.Event()
REFERENCE = {}
FIRST_BUILD = threading.Lock()


def build(row, root, work, stopper, args, objects):
    wait_for_memory(row["id"])
    print(f"mutants-top: {row['id']} building tb_top in {root}", flush=True)

    # Leave out the precompiled header, whose contents differ from build to build, because
    # ccache would then miss every object of another copy
    env = dict(cache_env(work), JOBS=str(args.build_jobs),
               MAKEFLAGS="VK_PCH_I_FAST= VK_PCH_I_SLOW=")

    # Copy the objects of unchanged sources from an earlier build, because Verilator rewrites
    # every source and a mutant changes only a few
    if objects and Path(objects).is_dir():
        env.update(VERILATOR=str(Path(__file__).resolve().parent / "verilator_reuse.sh"),
                   VERILATOR_REAL=os.environ.get("VERILATOR", "verilator"),
                   MUTANT_OBJECTS=str(Path(objects).resolve()))
    with open(root / "build.log", "w") as log:
        process = stopper.start(["bash", "dv/tb/run_top.sh", "build/tb", "build"], root, log, env)
        if process is None:
            return None
        timed_out = stopper.wait(process, args.build_timeout)
    return not timed_out and process.returncode == 0


def run_row(row, work, tests, known, spike, args):
    # Report a failure of the runner itself as the row's outcome, which is no kill
    try:
        return run_copy(row, work, tests, known, spike, args)
    except Exception as error:  # noqa: BLE001
        return row, "no kill (runner error)", repr(error), 0, 0.0


def run_copy(row, work, tests, known, spike, args):
    root = (work / row["id"]).resolve()
    start = time.monotonic()
    stopper = Stopper()
    STOPPERS.append(stopper)
    if STOPPING.is_set():
        return row, "not run", "", 0, 0.0

    # Keep a copy whose build finished in an earlier run, when asked to
    binary = root / "build/tb/obj/Vtb_top"
    kept = (args.keep_builds and binary.exists() and (root / "build.log").exists()
            and "tb_top ready" in (root / "build.log").read_text())
    if kept:
        print(f"mutants-top: {row['id']} keeps its earlier build", flush=True)
    elif not prepare(root, row):
        return row, "line gone", "", 0, time.monotonic() - start

    # Build tb_top in the copy, the first copy alone, so that it fills the cache for the others
    if kept:
        built = True
    elif PRIMED.is_set():
        built = build(row, root, work, stopper, args, REFERENCE.get("objects"))
    else:
        with FIRST_BUILD:
            if PRIMED.is_set():
                built = build(row, root, work, stopper, args, REFERENCE.get("objects"))
            else:
                # A copy that fails to build leaves the first build to the next row
                built = build(row, root, work, stopper, args, None)
                if built:
                    REFERENCE["objects"] = root / "build/tb/obj"
                    PRIMED.set()
    if built is None:
        return row, "not run", "", 0, time.monotonic() - start
    if not built:
        return row, "no kill (build error)", "see build.log", 0, time.monotonic() - start
    (root / "logs").mkdir(exist_ok=True)
    print(f"mutants-top: {row['id']} built after {time.monotonic() - start:.0f} s", flush=True)

    # Run the tests, the row's likely killers first, and stop at the first kill
    order = test_order(row, tests, args.first_only)
    lock = threading.Lock()
    state = {"kill": None, "ran": 0, "no_kill": []}

    def run_test(test):
        name, seed = test
        with lock:
            if state["kill"]:
                return
        if name in known or f"{name}:{seed}" in known:
            with lock:
                state["no_kill"].append(f"{name}:{seed} skipped, listed as a known failure")
            return
        log_path = root / "logs" / f"{name}_{seed}.log"
        command = [str(binary), f"+test={name}", f"+seed={seed}", "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}", f"+replay_dir={spike}",
                   "+verilator+coverage+file+/dev/null"]
        began = time.monotonic()
        with open(log_path, "w") as log:
            process = stopper.start(command, root, log)
            if process is None:
                return
            timed_out = stopper.wait(process, args.timeout)
        text = log_path.read_text(errors="replace")
        elapsed = time.monotonic() - began
        with lock:
            if state["kill"]:
                return
            state["ran"] += 1
            if timed_out:
                state["no_kill"].append(f"{name}:{seed} wall-clock time-out after {args.timeout} s")
                result = "time-out, no kill"
            elif process.returncode == 0 and PASSED.search(text):
                result = "passed"
            else:
                kind, line = classify(text)
                if kind:
                    state["kill"] = (f"killed by {name}:{seed} ({kind})", line)
                    result = f"killed ({kind})"
                    stopper.stop()
                else:
                    state["no_kill"].append(f"{name}:{seed} stopped without a failure report")
                    result = "crash, no kill"
        print(f"mutants-top: {row['id']} {name}:{seed} {result} after {elapsed:.0f} s", flush=True)

    with ThreadPoolExecutor(max_workers=args.row_jobs) as pool:
        for _ in pool.map(run_test, order):
            pass
    elapsed = time.monotonic() - start
    if state["kill"]:
        outcome, evidence = state["kill"]
        return row, outcome, evidence, state["ran"], elapsed
    if state["no_kill"]:
        return row, "no kill", "; ".join(state["no_kill"]), state["ran"], elapsed

    if args.first_only:
        return row, "undecided, only its first tests ran", f"{len(order)} passed", state["ran"], elapsed

    # Rerun the proofs of a survivor, as make mutants does
    if row.get("proof", "").strip():
        failed = prove(root, row, args.timeout)
        if failed:
            return row, "survived, proof failed", " ".join(failed), state["ran"], elapsed
        return row, "proved", row["proof"].strip(), state["ran"], elapsed
    return row, "survived", f"all {len(order)} tests passed", state["ran"], elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--ids", nargs="+", help="run only these rows")
    parser.add_argument("--work", default="build/mutants-top")
    parser.add_argument("--jobs", type=int, default=2, help="rows at a time")
    parser.add_argument("--row-jobs", type=int, default=1, help="tests of one row at a time")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of one build")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one test")
    parser.add_argument("--build-timeout", type=int, default=7200)
    parser.add_argument("--objects", default="build/tb/obj",
                        help="objects of an earlier tb_top build for the first copy to reuse")
    parser.add_argument("--keep-builds", action="store_true",
                        help="keep the copies whose tb_top build finished in an earlier run")
    parser.add_argument("--first-only", action="store_true",
                        help="run only the smoke test and the row's own tests, as a quick first pass")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if row["test"] == "test-top"]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants-top: no row with test test-top selected")
        return 1
    tests = read_list(TEST_LIST)
    known = read_known(KNOWN_FAILURES)

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    spike = trace_programs(work)
    if spike is None:
        return 1
    print(f"mutants-top: running {len(rows)} rows against {len(tests)} top-level tests, "
          f"{args.jobs} rows at a time and {args.row_jobs} tests per row", flush=True)

    # Stop the builds and tests of every row on a termination, since each runs in its own session
    def terminate(_signal, _frame):
        STOPPING.set()
        for stopper in STOPPERS:
            stopper.stop()
        sys.exit(1)

    signal.signal(signal.SIGTERM, terminate)
    signal.signal(signal.SIGINT, terminate)

    # With the objects of an earlier build at hand, every copy can build at once
    if Path(args.objects).is_dir():
        REFERENCE["objects"] = Path(args.objects)
        PRIMED.set()

    outcomes = {}
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_row, row, work, tests, known, spike, args) for row in rows]
        for run in as_completed(runs):
            row, outcome, evidence, ran, elapsed = run.result()
            outcomes[row["id"]] = (outcome, evidence, ran)
            detail = f": {evidence}" if evidence else ""
            print(f"mutants-top: {row['id']} {row['file']}:{row['line']} -> {outcome} after "
                  f"{ran} tests and {elapsed:.0f} s{detail}", flush=True)

    # Only a kill, a proof, a waiver or a row listed open passes
    failures = 0
    print("mutants-top: verdicts")
    for row in sorted(rows, key=lambda row: row["id"]):
        outcome, evidence, ran = outcomes[row["id"]]
        waiver = row.get("waiver", "").strip()
        listed = row.get("open", "").strip()
        if outcome == "survived" and waiver:
            verdict = f"waived ({waiver})"
        elif outcome == "survived" and listed:
            verdict = f"survived, listed open in the known issues ({listed})"
        else:
            verdict = outcome
        if not verdict.startswith(("killed", "proved", "waived", "survived, listed open")):
            failures += 1
        print(f"mutants-top: {row['id']} {row['unit']} -> {verdict}")
    print(f"mutants-top: finished in {(time.monotonic() - start) / 60:.1f} minutes")
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
