#!/usr/bin/env bash
# Top-level tests on unit netlists

set -u

build=${1:-build/netlist/top}
mode=${2:-run}
units=${NETLIST_TOP_UNITS:-spw_dispatch spw_trap_ctrl spw_sequencer}
tests=${NETLIST_TOP_TESTS:-}
jobs=${NETLIST_JOBS:-2}
timeout_seconds=${TEST_TIMEOUT:-3600}
verilator=${VERILATOR:-verilator}
flow_results=${NETLIST_FLOW:-build/flow}
cell_models=${NETLIST_CELL_MODELS:-}
extra_args=${NETLIST_TOP_ARGS:-}

if [ -z "$cell_models" ]; then
  echo "netlist-top: no cell models given (NETLIST_CELL_MODELS), so nothing could be built"
  exit 1
fi

# Give each unit its netlist, an RTL shadow and a wrapper
build_top() {
  local unit rtl netlist override probes sources started object
  local -a large overrides=() generated=() replaced=()
  mkdir -p "$build/gen"
  for unit in $units; do
    override=NETLIST_FILE_${unit#spw_}
    netlist=${!override:-$flow_results/$unit/results/asap7/$unit/base/1_2_yosys.v}
    rtl=$(grep -l -E "^module $unit\b" $(awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f))
    if [ ! -f "$netlist" ] || [ -z "$rtl" ]; then
      echo "netlist-top: no netlist $netlist or no RTL of $unit"
      return 1
    fi
    probes=()
    [ -f "dv/netlist/${unit}_probes.svh" ] && probes=(--probes "dv/netlist/${unit}_probes.svh")
    python3 dv/netlist/netlist_shadow.py --unit "$unit" --rtl "$rtl" --netlist "$netlist" \
      --out "$build/gen" "${probes[@]}" || return 1
    replaced+=("$rtl")
    generated+=("$build/gen/${unit}_rtl.sv" "$build/gen/${unit}_wrapper.sv" "$build/gen/${unit}_gates.v")
  done

  # Swap the units' RTL files for the generated ones
  sources=$(awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f dv/ref/ref.f dv/tb/tb.f | awk '!seen[$0]++' |
    grep -v -x -F "$(printf '%s\n' "${replaced[@]}")")

  echo "netlist-top: building tb_top with the netlists of $units, log in $build/build.log"
  started=$SECONDS
  # shellcheck disable=SC2086
  if ! { "$verilator" --cc --exe --timing --assert --top-module tb_top -Mdir "$build/obj" \
    --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN +incdir+dv/netlist \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" rtl/lint/verilator.vlt $sources dv/coverage/spw_cover.sv \
    "${generated[@]}" $cell_models "$PWD/dv/tb/soak_main.cpp" &&
    mapfile -t large < <(grep -l '_eval_initial__TOP__tb_top__' "$build"/obj/Vtb_top_tb_top__*.cpp |
      grep -v '__Slow\.cpp$' | xargs -r ls -S | xargs -r -n1 basename | sed 's/\.cpp$/.o/') &&
    for object in "${large[@]}"; do
      overrides+=(--eval="$object: private override OPT_FAST := -O0" \
        --eval="$object: private override VK_PCH_I_FAST :=")
    done &&
    make -C "$build/obj" -f Vtb_top.mk -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 "${overrides[@]}" "${large[@]}" Vtb_top
  } >"$build/build.log" 2>&1; then
    echo "netlist-top: the build failed"
    grep -E '^%Error' "$build/build.log" | sed -n 1,20p
    return 1
  fi
  echo "netlist-top: tb_top ready after $((SECONDS - started))s"
}

mkdir -p "$build/logs"
if [ "$mode" != run-only ]; then
  build_top || { echo "0 passed, $(echo $tests | wc -w) failed"; exit 1; }
fi
[ "$mode" = build ] && exit 0

if [ -z "$tests" ]; then
  echo "netlist-top: no tests given (NETLIST_TOP_TESTS)"
  exit 1
fi

# Write the crypto known answers, which the crypto tests compare with and fail without
mkdir -p "$build/kat"
if ! python3 dv/tests/cases/crypto/gen_crypto_kat.py --seed 1 --out "$build/kat" >"$build/kat/gen.log" 2>&1; then
  echo "netlist-top: the known-answer generator failed (see $build/kat/gen.log), so the crypto tests will fail"
fi

# Run each test, given as name:seed or as a name that takes its first seed in the test list
passed=0
failed=0
for id in $tests; do
  name=${id%%:*}
  seed=${id#"$name"}
  seed=${seed#:}
  [ -n "$seed" ] || seed=$(awk -v name="$name" '$1 == name { print $2; exit }' dv/tests/cases/top_tests.txt)
  if [ -z "$seed" ]; then
    echo "FAIL $name (not in dv/tests/cases/top_tests.txt)"
    failed=$((failed + 1))
    continue
  fi
  log=$build/logs/${name}_$seed.log
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$timeout_seconds" "$build/obj/Vtb_top" "+test=$name" "+seed=$seed" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+kat_dir=$build/kat" $extra_args >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $name:$seed $((SECONDS - start))s"
    passed=$((passed + 1))
  else
    echo "FAIL $name:$seed $((SECONDS - start))s exit $status (log $log)"
    grep -m 5 -E "MISMATCH|%Error|%Fatal|TEST FAILED" "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
  grep -h "^netlist spw_" "$log" | sed 's/^/    /'
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
