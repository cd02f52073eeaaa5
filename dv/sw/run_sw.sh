#!/usr/bin/env bash
# Software reference flow

set -u

build=${1:-build/sw}
programs_dir=dv/tests/cases/programs
known=dv/tests/cases/known_failures.txt
verilator=${VERILATOR:-verilator}
cc=${RISCV_CC:-riscv64-unknown-elf-gcc}
cflags=(-march=rv64gcv_zvfh_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt -mabi=lp64d -mcmodel=medany -nostdlib -nostartfiles -T dv/sw/link.ld)
sim_args=(+verilator+rand+reset+2 +verilator+seed+5)
tb_top=${TB_TOP:-build/tb/obj/Vtb_top}

# Compile the reference testbench without optimization to shorten its build
quick_build=(-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

mkdir -p "$build/logs" "$build/sweep" "$build/ref" "$build/replay" "$build/programs"
passed=0
failed=0
known_count=0

mapfile -t programs < <(cd "$programs_dir" && ls -- *.S | sed 's/\.S$//')

tests=(sw_estimate_sweep)
for program in "${programs[@]}"; do tests+=("sw_ref_$program"); done
for program in "${programs[@]}"; do tests+=("sw_replay_$program"); done

# Record one result, with known failures kept apart
result() {
  local name=$1 status=$2 detail=$3 reason
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ "$status" = pass ]; then
    echo "PASS $name${detail:+ $detail}"
    passed=$((passed + 1))
    [ -n "$reason" ] && echo "  note: $name is listed as a known failure but passed"
  elif [ -n "$reason" ]; then
    echo "KNOWN FAILURE $name: $reason"
    known_count=$((known_count + 1))
  else
    echo "FAIL $name${detail:+ $detail}"
    failed=$((failed + 1))
  fi
}

finish() {
  echo "$known_count known failures ($known)"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

# Find the simulator and the cross compiler, and fail every test without them
spike=""
for candidate in "${SPIKE:-}" "$build/spike/riscv/data/bin/spike" "$(command -v spike)"; do
  if [ -n "$candidate" ] && [ -x "$candidate" ]; then
    spike=$candidate
    break
  fi
done
missing=""
[ -z "$spike" ] && missing="Spike (dv/sw/install_spike.sh installs it)"
command -v "$cc" >/dev/null || missing="$missing $cc"
command -v "$verilator" >/dev/null || missing="$missing $verilator"
if [ -n "$missing" ]; then
  echo "test-sw: missing $missing"
  for name in "${tests[@]}"; do result "$name" fail "(not run)"; done
  finish
fi
echo "test-sw: Spike at $spike"

# Start the two testbench builds, which take longest
echo "test-sw: building the sweep and reference testbenches in the background"
"$verilator" --binary -j "${JOBS:-0}" --assert --top-module tb_estimate_sweep rtl/pkg/spw_pkg.sv \
  rtl/pkg/spw_fp_pkg.sv dv/ref/spw_ref_fp_pkg.sv dv/sw/tb_estimate_sweep.sv \
  -Mdir "$build/sweep/obj" -o tb_estimate_sweep >"$build/logs/build_sweep.log" 2>&1 &
sweep_build=$!
"$verilator" --binary -j "${JOBS:-0}" --assert "${quick_build[@]}" --top-module tb_sw_ref -f dv/ref/ref.f \
  dv/sw/spw_sw_trace_pkg.sv dv/sw/tb_sw_ref.sv \
  -Mdir "$build/ref/obj" -o tb_sw_ref >"$build/logs/build_ref.log" 2>&1 &
ref_build=$!

# Run the estimate sweep on Spike
sweep_ok=1
echo "test-sw: generating estimate sweep inputs"
python3 dv/sw/estimate_sweep.py inputs --out "$build/sweep/inputs.bin" || sweep_ok=0
if [ $sweep_ok = 1 ]; then
  echo "test-sw: building and running the sweep program on Spike"
  "$cc" -O2 "${cflags[@]}" -DSWEEP_INPUTS="\"$build/sweep/inputs.bin\"" dv/sw/start.S \
    dv/sw/estimate_sweep.c dv/sw/sweep_data.S -o "$build/sweep/sweep.elf" &&
    "$spike" --isa=rv64gcv_zvfh_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt_zvl512b +signature="$build/sweep/signature.txt" \
      +signature-granularity=16 "$build/sweep/sweep.elf" &&
    python3 dv/sw/estimate_sweep.py vectors --inputs "$build/sweep/inputs.bin" \
      --signature "$build/sweep/signature.txt" --out "$build/sweep/vectors.txt" || sweep_ok=0
fi

# Build every program and take its trace
declare -A trace_ok
for program in "${programs[@]}"; do
  echo "test-sw: running $program on Spike"
  trace_ok[$program]=0
  if "$cc" "${cflags[@]}" dv/sw/start.S "$programs_dir/$program.S" \
    -o "$build/programs/$program.elf" >"$build/logs/cc_$program.log" 2>&1 &&
    python3 dv/sw/spike_trace.py --spike "$spike" --elf "$build/programs/$program.elf" \
      --out "$build/programs/$program.trace"; then
    trace_ok[$program]=1
  else
    cat "$build/logs/cc_$program.log"
  fi
done

# Compare the sweep with the model's estimate functions
echo "test-sw: waiting for the sweep testbench build"
if ! wait $sweep_build; then
  grep -E '^%(Error|Warning)' "$build/logs/build_sweep.log" | sed -n 1,10p
  result sw_estimate_sweep fail "(testbench build failed)"
elif [ $sweep_ok = 0 ]; then
  result sw_estimate_sweep fail "(Spike run failed)"
else
  "$build/sweep/obj/tb_estimate_sweep" +vectors="$build/sweep/vectors.txt" "${sim_args[@]}" |
    tee "$build/logs/sw_estimate_sweep.log" | grep -E "^(tb_|  MISMATCH)"
  if grep -q "^1 passed, 0 failed" "$build/logs/sw_estimate_sweep.log"; then
    result sw_estimate_sweep pass ""
  else
    result sw_estimate_sweep fail "(see $build/logs/sw_estimate_sweep.log)"
  fi
fi

# Step the reference model through every trace
echo "test-sw: waiting for the reference testbench build"
ref_built=1
if ! wait $ref_build; then
  grep -E '^%(Error|Warning)' "$build/logs/build_ref.log" | sed -n 1,10p
  ref_built=0
fi
for program in "${programs[@]}"; do
  name=sw_ref_$program
  if [ $ref_built = 0 ]; then
    result "$name" fail "(testbench build failed)"
  elif [ "${trace_ok[$program]}" = 0 ]; then
    result "$name" fail "(no Spike trace)"
  else
    "$build/ref/obj/tb_sw_ref" +trace="$build/programs/$program.trace" "${sim_args[@]}" |
      tee "$build/logs/$name.log" | grep -E "^(tb_|  MISMATCH)"
    if grep -q "^1 passed, 0 failed" "$build/logs/$name.log"; then
      result "$name" pass ""
    else
      result "$name" fail "(see $build/logs/$name.log)"
    fi
  fi
done

# Replay every trace into the VPU on the top-level testbench, which also steps the reference model
replay_built=1
if [ ! -x "$tb_top" ]; then
  echo "test-sw: $tb_top is missing (make tb-top builds it)"
  replay_built=0
fi
for program in "${programs[@]}"; do
  name=sw_replay_$program
  if [ $replay_built = 0 ]; then
    result "$name" fail "(not built)"
  elif [ "${trace_ok[$program]}" = 0 ]; then
    result "$name" fail "(no Spike trace)"
  else
    timeout 300 "$tb_top" +test=spike_trace +seed=5 +trace="$build/programs/$program.trace" \
      "${sim_args[@]}" "+verilator+coverage+file+$build/replay/$program.dat" >"$build/logs/$name.log" 2>&1
    grep -E "^(  [0-9]+ |  MISMATCH|%Error)" "$build/logs/$name.log" | sed -n 1,25p
    if grep -q "^TEST PASSED" "$build/logs/$name.log"; then
      result "$name" pass ""
    else
      result "$name" fail "(see $build/logs/$name.log)"
    fi
  fi
done

finish
