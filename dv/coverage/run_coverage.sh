#!/usr/bin/env bash
# Top-level coverage run

set -u

build=${1:-build/coverage}
run=${2:-build/tb}
list=dv/tests/cases/top_tests.txt
known=dv/tests/cases/known_failures.txt
exclusions=dv/coverage/exclusions.txt
known_misses=dv/coverage/known_misses.txt
started=$SECONDS

fail() {
  echo "coverage: FAILED, $1"
  exit 1
}

# Check the inputs and tools
for file in "$list" "$known" "$exclusions" "$known_misses" dv/coverage/spw_cover.sv \
  dv/coverage/coverage.vlt dv/coverage/coverage_main.cpp dv/coverage/report.py dv/tb/run_top.sh; do
  [ -f "$file" ] || fail "$file is missing"
done
for tool in "${VERILATOR:-verilator}" verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
mapfile -t tests < <(awk '!/^[[:space:]]*(#|$)/ { print $1 ":" $2 }' "$list")
[ "${#tests[@]}" -gt 0 ] || fail "$list lists no test"

# Reuse the data of make test-top when it ran on the same sources and tests, else run it here.
# Its exit status is left aside because failing tests still count.
if bash dv/tb/run_top.sh "$run" check; then
  echo "coverage: reusing the data of the top-level run in $run"
else
  echo "coverage: no complete top-level run of these sources in $run, so running it"
  bash dv/tb/run_top.sh "$run"
  bash dv/tb/run_top.sh "$run" check || fail "the top-level run did not complete"
fi

# Check every test for a result and a data file
rm -rf "$build"
mkdir -p "$build"
data=()
crashed=0
for id in "${tests[@]}"; do
  name=${id%%:*}
  file="$run/data/${name}_${id##*:}.dat"
  line=$(grep -E "^(PASS|FAIL) $id( |$)" "$run/results.txt")
  problem=""
  if [ -z "$line" ]; then
    problem="gave no result"
  elif [[ "$line" == *timeout* ]]; then
    problem="timed out"
  elif [ ! -s "$file" ]; then
    problem="left no coverage data"
  fi
  if [ -n "$problem" ]; then
    echo "CRASH $id $problem"
    crashed=$((crashed + 1))
    continue
  fi
  data+=("$file")
  [[ "$line" == FAIL* ]] || continue
  if awk -v id="$id" -v name="$name" '$1 == id || $1 == name { found = 1 } END { exit !found }' \
    "$known"; then
    echo "coverage: $id is a known failure, its coverage counts"
  else
    echo "coverage: $id failed and is not a known failure, its coverage counts (see make test-top)"
  fi
done
[ "$crashed" -eq 0 ] || fail "$crashed tests crashed, timed out or left no data"

# Merge the data and annotate the RTL
echo "coverage: merging ${#data[@]} data files"
verilator_coverage --write "$build/merged.dat" "${data[@]}" >"$build/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge the data (see $build/merge.log)"
grep -a "^C '.f.rtl/" "$build/merged.dat" >"$build/rtl.dat"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/rtl.dat" \
  >>"$build/merge.log" 2>&1 || fail "verilator_coverage could not annotate (see $build/merge.log)"

# Report the figures and the cover points
python3 dv/coverage/report.py --data "$build/merged.dat" --exclusions "$exclusions" \
  --known-misses "$known_misses" --files "$build/files.txt" | tee "$build/report.txt"
status=${PIPESTATUS[0]}
echo "coverage: per-file figures in $build/files.txt, annotated sources in $build/annotated"
echo "coverage: test logs and data in $run/logs and $run/data"
echo "coverage: finished in $((SECONDS - started))s"

# Fail on a missed total or an unlisted missed cover point, and on a report that could not be made
case $status in
  0) ;;
  2) fail "a target was missed (see $build/report.txt)" ;;
  *) fail "the report could not be made" ;;
esac
