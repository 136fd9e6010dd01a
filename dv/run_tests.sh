#!/usr/bin/env bash
# Build the testbench and the test programs, run every test of the list in
# parallel and summarize. Exits non-zero on a failure not in the known issues.
# SEEDS=N runs each selected test on the seeds SEED_BASE to SEED_BASE+N-1
# instead, JOBS sets the number of runs side by side.
set -uo pipefail
cd "$(dirname "$0")/.."

build_root="${BUILD:-build}/tb"
test_list=${TEST_LIST:-dv/tests/testlist.txt}
known_list=dv/tests/known_issues.txt
jobs=${JOBS:-$(nproc)}
only="${TESTS:-}"
seeds="${SEEDS:-}"
seed_base="${SEED_BASE:-1000}"
# COVERAGE=1 instruments the models and keeps one data file per test
coverage="${COVERAGE:-0}"
coverage_flags=""
[ "$coverage" = 1 ] && coverage_flags="--coverage-line --coverage-user dv/coverage/testbench_off.vlt"

mkdir -p "$build_root"
for value in "$jobs" ${seeds:+"$seeds" "$seed_base"}; do
  if ! [[ $value =~ ^[1-9][0-9]{0,8}$ ]]; then
    echo "run_tests: JOBS, SEEDS and SEED_BASE must be positive integers, got '$value'"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
for tool in verilator riscv64-unknown-elf-gcc riscv64-unknown-elf-objcopy qemu-riscv64; do
  if ! command -v "$tool" >/dev/null; then
    echo "run_tests: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# test lines: name build plusargs...
mapfile -t lines < <(grep -v '^\s*#' "$test_list" | grep -v '^\s*$')
if [ -n "$only" ]; then
  mapfile -t lines < <(printf '%s\n' "${lines[@]}" | grep -E "^($only)\b")
  if [ "${#lines[@]}" -eq 0 ] || [ -z "${lines[0]}" ]; then
    echo "run_tests: no test of $test_list matches TESTS='$only'" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
fi
declare -A known=()
if [ -f "$known_list" ]; then
  while read -r name reason; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && known[$name]="$reason"
  done <"$known_list"
fi

rtl_sources() {
  if [ -f rtl/cu_ifu.f ]; then
    echo "-f rtl/cu_ifu.f"
  else
    find rtl -name '*_pkg.sv' | sort | grep '^rtl/pkg/'
    find rtl -name '*_pkg.sv' | sort | grep -v '^rtl/pkg/'
    find rtl -name '*.sv' ! -name '*_pkg.sv' | sort
  fi
}

verilate() {
  local top=$1 dir=$2 log=$3
  shift 3
  # a fresh folder, so a stale dependency check never keeps an old model
  rm -rf "$dir"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD \
    --timescale 1ns/100ps -x-assign unique -x-initial unique \
    -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Irtl/include -Idv/tb -Idv/model --top-module "$top" -Mdir "$dir" -o sim \
    $coverage_flags -j 2 $(rtl_sources) "$@" >"$log" 2>&1
}

# the model compiles mostly in one thread, so the builds run side by side
declare -A build_pid=()
# a sweep runs beside other work, so it builds two models at a time
build_limit() {
  [ -n "$seeds" ] || return 0
  local pid running
  while :; do
    running=0
    for pid in "${build_pid[@]}"; do
      kill -0 "$pid" 2>/dev/null && running=$((running + 1))
    done
    [ "$running" -lt 2 ] && return 0
    sleep 2
  done
}
builds=$(printf '%s\n' "${lines[@]}" | awk '$1 !~ /^unit_/ {print $2}' | sort -u)
for build in $builds; do
  params="rtl/builds/${build}.f"
  [ -f "$params" ] || params=/dev/null/missing
  build_limit
  echo "== build $build"
  verilate cu_tb_top "$build_root/obj_$build" "$build_root/build_$build.log" \
    -f "$params" dv/tb/cu_tb_pkg.sv dv/tb/cu_tb_if.sv dv/tb/cu_tb_props.sv dv/tb/cu_pred_perf.sv dv/tb/cu_tb_top.sv &
  build_pid[$build]=$!
done

# a row named unit_<bench>_s<seed> keeps a failing seed of that bench
units=$(printf '%s\n' "${lines[@]}" | awk '$1 ~ /^unit_/ {print $1}' | sed -E 's/^unit_//; s/_s[0-9]+$//' |
  sort -u)
for unit in $units; do
  build_limit
  echo "== build unit $unit"
  if [ -d "dv/unit/$unit" ]; then
    verilate "cu_tb_$unit" "$build_root/obj_unit_$unit" "$build_root/build_unit_$unit.log" \
      dv/unit/"$unit"/*.sv &
    build_pid[unit_$unit]=$!
  else
    echo "run_tests: no folder dv/unit/$unit"
  fi
done

# programs named by +prog=
progs=$(printf '%s\n' "${lines[@]}" | grep -o '+prog=[A-Za-z0-9_]*' | sed 's/+prog=//' | sort -u)
for prog in $progs; do
  if ! dv/scripts/build_prog.sh "dv/tests/cases/$prog.S" "$build_root/progs" \
      >"$build_root/progs_$prog.log" 2>&1; then
    echo "run_tests: program $prog failed, see $build_root/progs_$prog.log"
  fi
done

for build in "${!build_pid[@]}"; do
  if ! wait "${build_pid[$build]}"; then
    echo "run_tests: build $build failed, see $build_root/build_$build.log"
  fi
done

mkdir -p "$build_root/tests" "$build_root/coverage"
for line in "${lines[@]}"; do
  rm -f "$build_root/tests/${line%% *}.log" "$build_root/coverage/${line%% *}.dat"
done
run_one() {
  local line=$1
  local name build args prog binary
  read -r name build args <<<"$line"
  prog=$(grep -o '+prog=[A-Za-z0-9_]*' <<<"$args" | sed 's/+prog=//')
  if [[ $name == unit_* ]]; then
    binary="$build_root/obj_$(sed -E 's/_s[0-9]+$//' <<<"$name")/sim"
  else
    binary="$build_root/obj_$build/sim"
  fi
  local log="$build_root/tests/$name.log" data="$build_root/coverage/$name.dat"
  if [ -n "$seeds" ]; then
    log="$build_root/sweep/$name/$(grep -o '+seed=[0-9]*' <<<"$args" | sed 's/+seed=//').log"
    data="${log%.log}.dat"
  fi
  local extra=""
  [ -n "$prog" ] && extra="+image=$build_root/progs/$prog.hex +log=$build_root/progs/$prog.trace"
  grep -q '+seed=' <<<"$args" || extra="$extra +seed=1"
  if [ ! -x "$binary" ]; then
    echo "no simulation binary" >"$log"
    return
  fi
  # shellcheck disable=SC2086
  grep -q "+verilator+seed+" <<<"$args" || extra="$extra +verilator+seed+7"
  [ "$coverage" = 1 ] && extra="$extra +verilator+coverage+file+$data"
  local start=$SECONDS status
  timeout 600 "$binary" $args $extra +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  [ -n "$seeds" ] && echo "run time $((SECONDS - start)) s" >>"$log"
  echo "exit $status" >>"$log"
}
export -f run_one
export build_root coverage seeds

# sweep: every test once per seed, both seeds replaced, one seed after the other
if [ -n "$seeds" ]; then
  sweep=()
  for ((seed = seed_base; seed < seed_base + seeds; seed++)); do
    for line in "${lines[@]}"; do
      mkdir -p "$build_root/sweep/${line%% *}"
      rm -f "$build_root/sweep/${line%% *}/$seed".{log,dat}
      grep -q '+seed=' <<<"$line" || line="$line +seed=1"
      grep -q '+verilator+seed+' <<<"$line" || line="$line +verilator+seed+7"
      sweep+=("$(sed -E "s/\+seed=[0-9]+/+seed=$seed/; s/\+verilator\+seed\+[0-9]+/+verilator+seed+$seed/" <<<"$line")")
    done
  done
  printf '%s\n' "${sweep[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

  passed=0
  failed=0
  for line in "${lines[@]}"; do
    name=${line%% *}
    test_passed=0
    failing=()
    for ((seed = seed_base; seed < seed_base + seeds; seed++)); do
      log="$build_root/sweep/$name/$seed.log"
      if [ -f "$log" ] && grep -q '^TEST PASSED' "$log" && grep -q '^exit 0$' "$log"; then
        test_passed=$((test_passed + 1))
      else
        failing+=("$seed")
      fi
    done
    printf '%-32s %d passed, %d failed%s\n' "$name" "$test_passed" "${#failing[@]}" \
      "${failing[*]:+ (seeds ${failing[*]})}"
    for seed in "${failing[@]}"; do
      log="$build_root/sweep/$name/$seed.log"
      if [ -f "$log" ]; then
        echo "    $seed: $(grep -m 1 -E 'ERROR|Error|ASSERT|exit [1-9]' "$log" || tail -n 1 "$log")"
      else
        echo "    $seed: no log"
      fi
    done
    passed=$((passed + test_passed))
    failed=$((failed + ${#failing[@]}))
  done
  echo
  echo "seeds $seed_base to $((seed_base + seeds - 1)): $passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

printf '%s\n' "${lines[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

passed=0
failed=0
known_failed=0
for line in "${lines[@]}"; do
  read -r name build _ <<<"$line"
  log="$build_root/tests/$name.log"
  if [ -f "$log" ] && grep -q '^TEST PASSED' "$log" && grep -q '^exit 0$' "$log"; then
    result=PASS
    passed=$((passed + 1))
  elif [ -n "${known[$name]:-}" ]; then
    result="FAIL (known issue: ${known[$name]})"
    known_failed=$((known_failed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
  fi
  printf '%-32s %s\n' "$name" "$result"
  if [[ $result == FAIL* ]] && [ -f "$log" ]; then
    grep -m 3 -E 'ERROR|Error|ASSERT|exit [1-9]' "$log" | sed 's/^/    /'
  fi
done

echo
for line in "${lines[@]}"; do
  grep -h -E '^(decode path|redirect latency|redirect latency, [a-z -]+|uop cache delivery|path switch|prediction accuracy):' "$build_root/tests/${line%% *}.log" 2>/dev/null
done

# prefetch benefit: demand-miss stall cycles of perf_prefetch against perf_prefetch_off
stall_of() {
  grep -q '^TEST PASSED' "$build_root/tests/$1.log" 2>/dev/null || return 0
  sed -n 's/^icache stall: \([0-9]*\) cycles.*/\1/p' "$build_root/tests/$1.log" 2>/dev/null | tail -1
}
if printf '%s\n' "${lines[@]}" | grep -qE '^perf_prefetch(_off)?\b'; then
  with=$(stall_of perf_prefetch)
  without=$(stall_of perf_prefetch_off)
  if [ -z "$with" ] || [ -z "$without" ] || [ "$without" -eq 0 ]; then
    echo "prefetch benefit: figure missing or zero (with '${with}', without '${without}')"
    result=FAIL
  else
    reduction=$(awk -v a="$with" -v b="$without" 'BEGIN { printf "%.1f", 100 * (b - a) / b }')
    echo "prefetch benefit: $with stall cycles with the prefetcher, $without without," \
      "reduction $reduction% (target 40%)"
    if awk -v r="$reduction" 'BEGIN { exit !(r >= 40) }'; then
      result=PASS
    else
      result=FAIL
    fi
  fi
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [ -n "${known[prefetch_benefit]:-}" ]; then
    result="FAIL (known issue: ${known[prefetch_benefit]})"
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-32s %s\n' prefetch_benefit "$result"
fi

echo
[ "$known_failed" -gt 0 ] && echo "$known_failed failed as known issues"
echo "$passed passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
