#!/usr/bin/env bash
# Top-level coverage run

set -u

build=${1:-build/coverage}
list=dv/tests/cases/top_tests.txt
known=dv/tests/cases/known_failures.txt
exclusions=dv/coverage/exclusions.txt
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-600}
verilator=${VERILATOR:-verilator}
flatten=dv/scripts/flatten_f.awk
opt=${TB_OPT:--O0}
started=$SECONDS

fail() {
  echo "coverage: FAILED, $1"
  exit 1
}

# Check the inputs and tools
for file in "$list" "$known" "$exclusions" dv/coverage/spw_cover.sv dv/coverage/coverage.vlt \
  dv/coverage/coverage_main.cpp dv/coverage/report.py; do
  [ -f "$file" ] || fail "$file is missing"
done
for tool in "$verilator" verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done

rm -rf "$build/data" "$build/logs" "$build/annotated"
mkdir -p "$build/data" "$build/logs"
mapfile -t tests < <(awk '!/^[[:space:]]*(#|$)/ { print $1 ":" $2 }' "$list")
[ "${#tests[@]}" -gt 0 ] || fail "$list lists no test"

# Build tb_top with line, branch and user coverage
echo "coverage: building tb_top with coverage, log in $build/build.log"
sources=$(awk -f "$flatten" rtl/spw_vpu.f dv/ref/ref.f dv/tb/tb.f | awk '!seen[$0]++')
if ! "$verilator" --cc --exe --build --timing -j "$jobs" --assert --coverage-line --coverage-user \
  --top-module tb_top -Mdir "$build/obj" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt" \
  rtl/lint/verilator.vlt dv/coverage/coverage.vlt $sources dv/coverage/spw_cover.sv \
  "$PWD/dv/coverage/coverage_main.cpp" >"$build/build.log" 2>&1; then
  grep -E '^%(Error|Warning)' "$build/build.log" | sed -n 1,20p
  fail "the build failed"
fi
echo "coverage: built in $((SECONDS - started))s"

# Trace the Spike programs as the top-level run does
mkdir -p "$build/spike"
spike=${SPIKE:-$(command -v spike)}
for source in dv/tests/cases/spike/*.S; do
  name=$(basename "$source" .S)
  rm -f "$build/spike/$name.trace"
  if [ -z "$spike" ]; then
    echo "coverage: no Spike, so spike_$name runs without its trace"
  elif riscv64-unknown-elf-gcc -march=rv64gcv_zvfh -mabi=lp64d -nostdlib -nostartfiles \
    -T dv/tests/cases/spike/link.ld "$source" -o "$build/spike/$name.elf" \
    >"$build/spike/$name.log" 2>&1 &&
    python3 dv/sw/spike_trace.py --spike "$spike" --elf "$build/spike/$name.elf" \
      --out "$build/spike/$name.trace" >>"$build/spike/$name.log" 2>&1; then
    echo "coverage: traced $name on Spike"
  else
    echo "coverage: Spike run of $name failed (see $build/spike/$name.log)"
  fi
done

# Run one test into its own data file
run_one() {
  local id=$1 build=$2 timeout_seconds=$3
  local name=${id%%:*} seed=${id##*:}
  local log="$build/logs/${name}_${seed}.log"
  local data="$build/data/${name}_${seed}.dat"
  local start=$SECONDS status
  timeout "$timeout_seconds" "$build/obj/Vtb_top" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "+replay_dir=$build/spike" \
    "+verilator+coverage+file+$data" >"$log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "CRASH $id timeout after ${timeout_seconds}s"
  elif [ ! -s "$data" ]; then
    echo "CRASH $id exit status $status without coverage data"
  elif [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $id $((SECONDS - start))s"
  else
    echo "FAIL $id $((SECONDS - start))s"
  fi
}
export -f run_one

echo "coverage: running ${#tests[@]} tests on $jobs jobs"
printf '%s\n' "${tests[@]}" |
  xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$timeout_seconds" |
  tee "$build/results.txt"

# Failing tests still count, a crash leaves no data and fails the run
crashed=$(grep -c "^CRASH" "$build/results.txt")
while read -r _ id _; do
  name=${id%%:*}
  if awk -v id="$id" -v name="$name" '$1 == id || $1 == name { found = 1 } END { exit !found }' \
    "$known"; then
    echo "coverage: $id is a known failure, its coverage counts"
  else
    echo "coverage: $id failed and is not a known failure, its coverage counts (see make test-top)"
  fi
done < <(grep "^FAIL" "$build/results.txt")
[ "$crashed" -eq 0 ] || fail "$crashed tests crashed or timed out"
[ "$(grep -cE '^(PASS|FAIL)' "$build/results.txt")" -eq "${#tests[@]}" ] ||
  fail "a test gave no result"

# Merge the data and annotate the RTL
echo "coverage: merging ${#tests[@]} data files"
verilator_coverage --write "$build/merged.dat" "$build"/data/*.dat >"$build/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge the data (see $build/merge.log)"
grep -a "^C '.f.rtl/" "$build/merged.dat" >"$build/rtl.dat"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/rtl.dat" \
  >>"$build/merge.log" 2>&1 || fail "verilator_coverage could not annotate (see $build/merge.log)"

# Report the figures and the cover points
python3 dv/coverage/report.py --data "$build/merged.dat" --exclusions "$exclusions" \
  --files "$build/files.txt" | tee "$build/report.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || fail "the report could not be made"
echo "coverage: per-file figures in $build/files.txt, annotated sources in $build/annotated"
echo "coverage: finished in $((SECONDS - started))s"
