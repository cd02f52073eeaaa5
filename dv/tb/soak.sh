#!/usr/bin/env bash
# Soak over fresh seeds

set -u

build=${1:-build/soak}
mode=${2:-run}
list=dv/tests/cases/top_tests.txt
moved=dv/tests/cases/soak_tests.txt
base=${SOAK_BASE:-5000}
count=${SOAK_COUNT:-30}
stress_count=${SOAK_STRESS_COUNT:-4}
jobs=${SOAK_JOBS:-3}
timeout_seconds=${SOAK_TIMEOUT:-5400}
opt=${SOAK_OPT:--O1}
slow_opt=${SOAK_SLOW_OPT:--O0}
verilator=${VERILATOR:-verilator}

# Build tb_top without coverage and with optimized C++, because hundreds of runs follow. The
# cover points stay in, because tb_top binds them, but nothing counts them. The initialization code
# and the initial blocks of tb_top, which hold the test groups, are compiled at -O0 as in run_top.sh.
build_top() {
  local sources started object
  local -a large overrides=()
  sources=$(awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f dv/ref/ref.f dv/tb/tb.f | awk '!seen[$0]++')
  mkdir -p "$build"
  echo "soak: building tb_top at $opt without coverage, log in $build/build.log"
  started=$SECONDS
  # shellcheck disable=SC2086
  if ! { "$verilator" --cc --exe --timing --assert --top-module tb_top -Mdir "$build/obj" \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$slow_opt" rtl/lint/verilator.vlt $sources \
    dv/coverage/spw_cover.sv "$PWD/dv/tb/soak_main.cpp" &&
    mapfile -t large < <(grep -l '_eval_initial__TOP__tb_top__' "$build"/obj/Vtb_top_tb_top__*.cpp |
      grep -v '__Slow\.cpp$' | xargs -r ls -S | xargs -r -n1 basename | sed 's/\.cpp$/.o/') &&
    for object in "${large[@]}"; do
      overrides+=(--eval="$object: private override OPT_FAST := -O0" \
        --eval="$object: private override VK_PCH_I_FAST :=")
    done &&
    nice -n 19 make -C "$build/obj" -f Vtb_top.mk -j "$jobs" OPT_FAST="$opt" OPT_SLOW="$slow_opt" \
      "${overrides[@]}" "${large[@]}" Vtb_top
  } >"$build/build.log" 2>&1; then
    echo "soak: the build failed"
    grep -E '^%(Error|Warning)' "$build/build.log" | sed -n 1,20p
    exit 1
  fi
  echo "soak: tb_top ready after $((SECONDS - started))s"
}

if [ "$mode" = build ]; then
  build_top
  exit 0
fi

# Take the random and stress tests by name from the test list. The streams cut from a failing
# random seed keep a fixed program whatever their seed, so they are left out.
fixed=" random_mem32_vmadc random_mixed41_vfrsub random_mixed42_vfwadd "
mapfile -t names < <(awk '!/^[[:space:]]*(#|$)/ && $1 ~ /^(random|stress)_/ && !seen[$1]++ { print $1 }' "$list")
if [ -n "${SOAK_TESTS:-}" ]; then
  mapfile -t names < <(printf '%s\n' $SOAK_TESTS)
fi

# Pick fresh seeds, counting up from the base past every seed the list already holds
fresh_seeds() {
  local name=$1 wanted=$2 seed=$base
  local -a seeds=()
  while [ "${#seeds[@]}" -lt "$wanted" ]; do
    awk -v name="$name" -v seed="$seed" '$1 == name && $2 == seed { found = 1 } END { exit !found }' "$list" "$moved" ||
      seeds+=("$name:$seed")
    seed=$((seed + 1))
  done
  printf '%s\n' "${seeds[@]}"
}

# Queue the runs seed by seed, the longest stress tests first in each round
mapfile -t names < <(printf '%s\n' "${names[@]}" | awk '{ print ($1 ~ /^stress_(mem_chain|drain)/ ? 0 : $1 ~ /^stress/ ? 1 : 2), $1 }' |
  sort -s -n -k1,1 | awk '{ print $2 }')
order=()
for name in "${names[@]}"; do
  [[ "$fixed" == *" $name "* ]] && continue
  wanted=$count
  [[ "$name" == stress_* ]] && wanted=$stress_count
  [ "$wanted" -gt 0 ] && mapfile -t -O "${#order[@]}" order < <(fresh_seeds "$name" "$wanted" | awk '{ print NR, $0 }')
done
mapfile -t order < <(printf '%s\n' "${order[@]}" | sort -s -n -k1,1 | awk 'NF { print $2 }')

# Run the seeds moved out of CI first, for the tests selected
mapfile -t fixed_ids < <(awk -v names=" ${names[*]} " '!/^[[:space:]]*(#|$)/ && index(names, " " $1 " ") { print $1 ":" $2 }' "$moved")
order=("${fixed_ids[@]}" "${order[@]}")
if [ "$mode" = list ]; then
  printf '%s\n' "${order[@]}"
  exit 0
fi

build_top
mkdir -p "$build/logs"
results=$build/results_$base.txt
: >"$results"

# Run one seed at low priority into its own log
run_one() {
  local id=$1 build=$2 timeout_seconds=$3
  local name=${id%%:*} seed=${id##*:} start=$SECONDS status log
  log=$build/logs/${name}_$seed.log
  nice -n 19 timeout "$timeout_seconds" "$build/obj/Vtb_top" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $id $((SECONDS - start))s"
  elif [ $status -eq 124 ]; then
    echo "FAIL $id timeout after ${timeout_seconds}s"
  else
    echo "FAIL $id $((SECONDS - start))s exit $status"
    grep -m 3 -E "MISMATCH|%Error|%Fatal|ASSERT" "$log" | sed 's/^/    /'
  fi
}
export -f run_one

echo "soak: ${#order[@]} runs, ${#fixed_ids[@]} of them the seeds of $moved and the rest from seed $base, $count per random test and $stress_count per stress test, $jobs at a time"
started=$SECONDS
printf '%s\n' "${order[@]}" |
  xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$timeout_seconds" |
  tee "$results"
echo "soak: runs finished after $((SECONDS - started))s"

# List every failure as test:seed, then the counts
failures=$(awk '$1 == "FAIL" { print $2 }' "$results")
missing=$(( ${#order[@]} - $(grep -cE '^(PASS|FAIL) ' "$results") ))
[ -n "$failures" ] && echo "$failures"
for name in "${names[@]}"; do
  total=$(grep -cE "^(PASS|FAIL) $name:" "$results")
  [ "$total" -gt 0 ] && echo "  $name: $total run, $(grep -cE "^FAIL $name:" "$results") failed"
done
[ "$missing" -gt 0 ] && echo "soak: $missing runs gave no result"
failed=$(grep -cE '^FAIL ' "$results")
echo "soak: $(grep -cE '^(PASS|FAIL) ' "$results") runs, $failed failed"
[ "$failed" -eq 0 ] && [ "$missing" -eq 0 ]
