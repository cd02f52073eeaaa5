#!/usr/bin/env bash
# Top-level build and tests

set -u

build=${1:-build/tb}
mode=${2:-run}
list=dv/tests/cases/top_tests.txt
known=dv/tests/cases/known_failures.txt
jobs=${JOBS:-$(nproc)}
# Keep the wall-clock limit well above the longest test, because the cycle watchdog of the
# testbench is what catches a hang and a loaded machine can double a run
timeout_seconds=${TEST_TIMEOUT:-3600}
verilator=${VERILATOR:-verilator}
# Optimize the model, because the tests then run several times faster for little more build time.
# The initialization code runs once, so it stays at -O0.
opt=${TB_OPT:--O1}
slow_opt=${TB_SLOW_OPT:--O0}

# Start the slowest tests first, so that none of them is left running alone at the end
slowest_first=(stress_mem_chain stress_drain_elem random_robust random_robust_reset random_mem_ext random_mixed random_permute random_mem random_int random_fdiv
  perf_sgemm_wide elem_order_hold vrgather_past_vlmax random_intmul ordered_store perf_sgemm_single)

# List what the per-test data depend on, so that make coverage can tell whether they are current
inputs() {
  echo "verilator $("$verilator" --version) $opt $slow_opt timeout ${timeout_seconds}s"
  find rtl dv/tb dv/ref dv/sva dv/formal dv/scripts dv/tests/cases/spike "$list" dv/sw/spike_trace.py \
    dv/coverage/spw_cover.sv dv/coverage/coverage.vlt dv/coverage/coverage_main.cpp \
    -type f ! -name '*.pyc' | LC_ALL=C sort | xargs sha256sum
}

if [ "$mode" = check ]; then
  [ -f "$build/inputs.txt" ] && [ "$(inputs)" = "$(cat "$build/inputs.txt")" ]
  exit
fi

mkdir -p "$build/logs" "$build/data"
if [ "$mode" = run ]; then
  rm -f "$build/inputs.txt"
  inputs >"$build/inputs.next"
fi

# Build tb_top once, with line and user coverage and the cover points, for make test-top,
# make test-sw and make coverage. Verilator skips the build when nothing changed.
echo "test-top: building tb_top with the full design and coverage, log in $build/build.log"
sources=$(awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f dv/ref/ref.f dv/tb/tb.f | awk '!seen[$0]++')
started=$SECONDS

# Run make apart and keep JOBS out of the Verilator arguments, because Verilator redoes the whole
# build when they change. The optimization level stays in them for that reason.
compile_jobs=(-j "$jobs")

# Share the job slots of a calling make -j instead, to keep the compile within its limit
[[ "${MAKEFLAGS:-}" == *jobserver-auth* ]] && compile_jobs=()

# Compile the initial blocks of tb_top at -O0 and start them first. Each test group is one
# coroutine that holds its test tasks inlined, and gcc did not finish the single coroutine of
# every test in 18 CPU minutes at -O1. Their precompiled header was made at the other level, so
# they go without.
compile_model() {
  local large object
  local -a overrides=()
  mapfile -t large < <(grep -l '_eval_initial__TOP__tb_top__' "$build"/obj/Vtb_top_tb_top__*.cpp |
    grep -v '__Slow\.cpp$' | xargs -r ls -S | xargs -r -n1 basename | sed 's/\.cpp$/.o/')
  for object in "${large[@]}"; do
    overrides+=(--eval="$object: private override OPT_FAST := -O0" \
      --eval="$object: private override VK_PCH_I_FAST :=")
  done
  echo "test-top: compiling ${large[*]:-no large file} at -O0, the rest at $opt and $slow_opt"
  make -C "$build/obj" -f Vtb_top.mk "${compile_jobs[@]}" OPT_FAST="$opt" OPT_SLOW="$slow_opt" \
    "${overrides[@]}" "${large[@]}" Vtb_top
}

# shellcheck disable=SC2086
if ! { "$verilator" --cc --exe --timing --assert --coverage-line --coverage-user --top-module tb_top \
  -Mdir "$build/obj" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$slow_opt" rtl/lint/verilator.vlt \
  dv/coverage/coverage.vlt $sources dv/coverage/spw_cover.sv "$PWD/dv/coverage/coverage_main.cpp" &&
  compile_model
} >"$build/build.log" 2>&1; then
  echo "test-top: the top-level build failed, so no top-level test could run"
  grep -E '^%(Error|Warning)' "$build/build.log" | sed -n 1,20p
  [ "$mode" = build ] && exit 1
  count=$(grep -cvE '^[[:space:]]*(#|$)' "$list")
  echo "0 passed, $count failed"
  exit 1
fi
echo "test-top: tb_top ready after $((SECONDS - started))s"
[ "$mode" = build ] && exit 0

rm -f "$build"/logs/*.log "$build"/data/*.dat "$build/results.txt"
passed=0
failed=0
known_count=0

# Collect test ids, "name:seed", slowest first
mapfile -t tests < <(awk '!/^[[:space:]]*(#|$)/ { print $1 ":" $2 }' "$list")
order=()
for name in "${slowest_first[@]}"; do
  for id in "${tests[@]}"; do [ "${id%%:*}" = "$name" ] && order+=("$id"); done
done
for id in "${tests[@]}"; do
  [[ " ${slowest_first[*]} " == *" ${id%%:*} "* ]] || order+=("$id")
done

# Build and run the BFM self-test
echo "test-top: building the BFM self-test"
selftest_sources=(rtl/pkg/spw_pkg.sv rtl/pkg/spw_fp_pkg.sv rtl/pkg/spw_if_pkg.sv dv/tb/tb.vlt
  dv/tb/spw_tb_pkg.sv dv/tb/spw_axi_mem_bfm.sv dv/tb/spw_tlb_bfm.sv dv/tb/spw_bfm_selftest.sv)
if "$verilator" --binary -j "$jobs" --assert --top-module spw_bfm_selftest -Mdir "$build/selftest" \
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

# Run the Spike programs and take their vector traces
mkdir -p "$build/spike"
spike=${SPIKE:-$(command -v spike)}
for source in dv/tests/cases/spike/*.S; do
  name=$(basename "$source" .S)
  rm -f "$build/spike/$name.trace"
  if [ -z "$spike" ]; then
    echo "test-top: no Spike, so $name cannot be traced"
  elif riscv64-unknown-elf-gcc -march=rv64gcv_zvfh_zvbb_zvbc -mabi=lp64d -nostdlib -nostartfiles \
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

# Write the crypto known answers, which the crypto tests compare with and fail without
mkdir -p "$build/kat"
rm -f "$build"/kat/*.txt
if ! python3 dv/tests/cases/crypto/gen_crypto_kat.py --seed 1 --out "$build/kat" >"$build/kat/gen.log" 2>&1; then
  echo "test-top: the known-answer generator failed (see $build/kat/gen.log), so the crypto tests will fail"
fi

# Run one test into its own log and coverage data file
run_one() {
  local id=$1 build=$2 timeout_seconds=$3
  local name=${id%%:*} seed=${id##*:}
  local start=$SECONDS status
  timeout "$timeout_seconds" "$build/obj/Vtb_top" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "+replay_dir=$build/spike" "+kat_dir=$build/kat" \
    "+verilator+coverage+file+$build/data/${name}_$seed.dat" >"$build/logs/${name}_$seed.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$build/logs/${name}_$seed.log"; then
    echo "PASS $id $((SECONDS - start))s"
  elif [ $status -eq 124 ]; then
    echo "FAIL $id timeout after ${timeout_seconds}s"
  else
    echo "FAIL $id $((SECONDS - start))s"
  fi
}
export -f run_one

echo "test-top: running ${#tests[@]} tests on $jobs jobs"
started=$SECONDS
printf '%s\n' "${order[@]}" |
  xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$timeout_seconds" |
  tee "$build/results.txt"
echo "test-top: tests finished after $((SECONDS - started))s"

# Sort the results against the known failures
echo "test-top: results"
for id in "${tests[@]}"; do
  line=$(grep -E "^(PASS|FAIL) $id( |$)" "$build/results.txt")
  name=${id%%:*}
  reason=$(awk -v id="$id" -v name="$name" '$1 == id || $1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  case "$line" in
    PASS*)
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

# Record the inputs of this complete run for make coverage
mv "$build/inputs.next" "$build/inputs.txt"

# Measurements
echo "test-top: measurements (AXI 30 cycles fixed, TLB 2 cycles, 32 unreported)"
perf=$(grep -h "^PERF " "$build"/logs/*.log)
if [ -n "$perf" ]; then echo "$perf" | sed 's/^PERF /  /'; else echo "  none produced"; fi

echo "$known_count known failures (dv/tests/cases/known_failures.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
