#!/usr/bin/env bash
# Build and run the top-level tests

set -u

build=${1:-build/tb}
list=dv/tests/cases/top_tests.txt
known=dv/tests/cases/known_failures.txt
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-600}
verilator=${VERILATOR:-verilator}
flatten=dv/scripts/flatten_f.awk
opt=${TB_OPT:--O0}

mkdir -p "$build/logs"
rm -f "$build"/logs/*.log "$build"/results.txt
passed=0
failed=0
known_count=0

# Collect test ids, "name:seed"
mapfile -t tests < <(awk '!/^[[:space:]]*(#|$)/ { print $1 ":" $2 }' "$list")

# Build the BFM self-test
echo "test-top: building the BFM self-test"
selftest_sources=(rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv dv/tb/tb.vlt
  dv/tb/spw_tb_pkg.sv dv/tb/spw_axi_mem_bfm.sv dv/tb/spw_tlb_bfm.sv dv/tb/spw_bfm_selftest.sv)
if "$verilator" --binary -j "${JOBS:-0}" --assert --top-module spw_bfm_selftest -Mdir "$build/selftest" \
  "${selftest_sources[@]}" >"$build/selftest_build.log" 2>&1 &&
  "$build/selftest/Vspw_bfm_selftest" +verilator+rand+reset+2 +verilator+seed+7 \
    >"$build/logs/bfm_selftest.log" 2>&1 &&
  grep -q "^3 passed, 0 failed" "$build/logs/bfm_selftest.log"; then
  echo "PASS bfm_selftest"
  passed=$((passed + 1))
else
  echo "FAIL bfm_selftest (see $build/logs/bfm_selftest.log and $build/selftest_build.log)"
  failed=$((failed + 1))
fi

# Build the testbench around the whole design
echo "test-top: building tb_top with the full design"
sources=$(awk -f "$flatten" rtl/spw_vpu.f dv/ref/ref.f dv/tb/tb.f | awk '!seen[$0]++')
if ! "$verilator" --binary -j "$jobs" --assert --top-module tb_top -Mdir "$build/obj" \
  -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt" rtl/lint/verilator.vlt $sources >"$build/build.log" 2>&1; then
  echo "test-top: the top-level build failed, so no top-level test could run"
  grep -E '^%(Error|Warning)' "$build/build.log" | sed -n 1,20p
  for id in "${tests[@]}"; do echo "FAIL $id (not built)"; done
  failed=$((failed + ${#tests[@]}))
  echo "$passed passed, $failed failed"
  exit 1
fi

# Run the Spike programs and take their vector traces
mkdir -p "$build/spike"
spike=${SPIKE:-$(command -v spike)}
for source in dv/tests/cases/spike/*.S; do
  name=$(basename "$source" .S)
  rm -f "$build/spike/$name.trace"
  if [ -z "$spike" ]; then
    echo "test-top: no Spike, so $name cannot be traced"
  elif riscv64-unknown-elf-gcc -march=rv64gcv_zvfh -mabi=lp64d -nostdlib -nostartfiles \
    -T dv/tests/cases/spike/link.ld "$source" -o "$build/spike/$name.elf" \
    >"$build/spike/$name.log" 2>&1 &&
    python3 dv/sw/spike_trace.py --spike "$spike" --elf "$build/spike/$name.elf" \
      --out "$build/spike/$name.trace" >>"$build/spike/$name.log" 2>&1; then
    tail -1 "$build/spike/$name.log"
  else
    echo "test-top: Spike run of $name failed (see $build/spike/$name.log)"
    rm -f "$build/spike/$name.trace"
  fi
done

# Run every test, several at a time
run_one() {
  local id=$1 build=$2 timeout_seconds=$3
  local name=${id%%:*} seed=${id##*:}
  local log="$build/logs/${name}_${seed}.log"
  local start=$SECONDS status
  timeout "$timeout_seconds" "$build/obj/Vtb_top" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "+replay_dir=$build/spike" >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $id $((SECONDS - start))s"
  elif [ $status -eq 124 ]; then
    echo "FAIL $id timeout after ${timeout_seconds}s"
  else
    echo "FAIL $id $((SECONDS - start))s"
  fi
}
export -f run_one
echo "test-top: running ${#tests[@]} tests on $jobs jobs"
printf '%s\n' "${tests[@]}" |
  xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$timeout_seconds" |
  tee "$build/results.txt" >/dev/null

# Report in list order, with known failures apart
for id in "${tests[@]}"; do
  line=$(grep -E "^(PASS|FAIL) $id( |$)" "$build/results.txt")
  name=${id%%:*}
  reason=$(awk -v id="$id" -v name="$name" '$1 == id || $1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  case "$line" in
    PASS*)
      echo "$line"
      passed=$((passed + 1))
      [ -n "$reason" ] && echo "  note: $id is listed as a known failure but passed"
      ;;
    *)
      if [ -n "$reason" ]; then
        echo "KNOWN FAILURE $id: $reason"
        known_count=$((known_count + 1))
      else
        echo "${line:-FAIL $id (no result)}"
        grep -m 5 -E "MISMATCH|%Error|%Fatal" "$build/logs/${name}_${id##*:}.log" | sed 's/^/    /'
        failed=$((failed + 1))
      fi
      ;;
  esac
done

# Measurements
echo "test-top: measurements (AXI 30 cycles fixed, TLB 2 cycles, 32 unreported)"
perf=$(grep -h "^PERF " "$build"/logs/*.log)
if [ -n "$perf" ]; then echo "$perf" | sed 's/^PERF /  /'; else echo "  none produced"; fi

echo "$known_count known failures (dv/tests/cases/known_failures.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
