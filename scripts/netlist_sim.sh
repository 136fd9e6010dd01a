#!/usr/bin/env bash
# Simulation of the bottom-up netlist with the ASAP7 cell models and the macro models
#
# netlist_sim.sh x runs the reset check from X in Icarus, netlist_sim.sh test
# runs one top-level test of the build in Verilator (NETLIST_TEST, by default
# alu_straight or <build>_alu_straight). The netlists are read from SYN_DIR
# (build/syn), the testbench parameters and defines from rtl/builds/$CU_BUILD.f.
# NETLIST_MEM_KB caps the virtual memory of each tool, and NETLIST_JOBS unit
# libraries are built at a time (1 by default). NETLIST_RTL_UNITS lists
# units whose RTL the test takes in place of their netlist, which makes the
# test a partial one and is reported as such. netlist_sim.sh cells needs no
# netlist and checks our flop cell models on chains of flops.
set -euo pipefail
cd "$(dirname "$0")/.."

mode="${1:-}"
build="${CU_BUILD:-default}"
syn="${SYN_DIR:-${BUILD:-build}/syn}"
out="${BUILD:-build}/netlist/$build"
results="$syn/results/asap7/cu_ifu"
mem_kb="${NETLIST_MEM_KB:-10000000}"
if [ "$build" = default ]; then
  test_name="${NETLIST_TEST:-alu_straight}"
else
  test_name="${NETLIST_TEST:-${build}_alu_straight}"
fi

fail() {
  echo "netlist: $*" >&2
  echo "NETLIST CHECK FAILED"
  exit 1
}

case "$mode" in
  x | test | cells) ;;
  *) fail "usage: netlist_sim.sh x|test|cells" ;;
esac

# Tools and models
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must point at the OpenROAD flow scripts"
stdcell="$FLOW_HOME/platforms/asap7/verilog/stdcell"
seq_cells="$stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v"
platform_cells=("$stdcell"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$seq_cells")
for file in "${platform_cells[@]}"; do
  [ -f "$file" ] || fail "cell model $file not found"
done
macros=(syn/models/cu_fakeram_model.sv syn/models/fakeram*.sv)
cell_models=(syn/models/DFFHQx4_ASAP7_75t_R.sv syn/models/DFFASRHQNx1_ASAP7_75t_R.sv)
for file in "${macros[@]}" "${cell_models[@]}"; do
  [ -f "$file" ] || fail "model $file not found"
done
command -v /usr/bin/time >/dev/null || fail "/usr/bin/time not found"

# Our flop models in place of the platform's
# Verilator 5.052 turns the platform's sequential primitives into processes
# that write the flop at once, so a flop behind another of the same clock can
# take the new value. The cells we model are cut out of copies of the cell
# files, and a copy is only rewritten when it changes, to keep the libraries.
cell_dir="${BUILD:-build}/netlist/stdcell"
mkdir -p "$cell_dir"
modelled=()
for file in "${cell_models[@]}"; do
  modelled+=("$(basename "$file" .sv)")
done
cells=()
for file in "${platform_cells[@]}"; do
  copy="$cell_dir/$(basename "$file")"
  awk -v cut="${modelled[*]}" '
    BEGIN { split(cut, names, " "); for (i in names) skip[names[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); if (name in skip) cutting = 1 }
    !cutting { print }
    /^endmodule/ { cutting = 0 }
  ' "$file" >"$copy.new" || fail "could not filter $file"
  if cmp -s "$copy.new" "$copy"; then
    rm "$copy.new"
  else
    mv "$copy.new" "$copy"
  fi
  cells+=("$copy")
done
for cell in "${modelled[@]}"; do
  [ "$(cat "${platform_cells[@]}" | grep -cE "^module $cell[ (]")" = 1 ] ||
    fail "the platform cell files do not define $cell exactly once"
  ! grep -qE "^module $cell[ (]" "${cells[@]}" || fail "$cell is still in the copied cell files"
done
cells+=("${cell_models[@]}")

# With one build job Verilator compiles all its C++ as one file, which took
# cu_uc_fill's compiler past the machine's memory, so the files go in 32 groups.
verilator_flags=(-Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wno-SPECIFYIGN
  -x-assign unique -x-initial unique -CFLAGS -O0
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -j 1 --output-groups 32)

# time and peak memory of one step, under the memory cap
measured() {
  local name=$1
  shift
  local status=0
  (
    ulimit -v "$mem_kb"
    /usr/bin/time -f "%e %M" -o "$out/$name.time" nice -n 10 "$@"
  ) >"$out/$name.log" 2>&1 || status=$?
  if [ -s "$out/$name.time" ]; then
    read -r seconds peak_kb < <(tail -n 1 "$out/$name.time")
    echo "netlist: $name took $seconds s, peak memory $((peak_kb / 1024)) MiB (exit $status)"
  fi
  return "$status"
}

# Chains of flop cells
# The platform's primitives are built too, to show the race in Verilator.
# Icarus runs them without the race, so there they are the reference for our
# set and reset, and that run must pass as well.
if [ "$mode" = cells ]; then
  for tool in verilator iverilog vvp; do
    command -v "$tool" >/dev/null || fail "$tool not found"
  done
  out="${BUILD:-build}/netlist/cells"
  rm -rf "$out"
  mkdir -p "$out"
  ours=("$cell_dir/$(basename "$seq_cells")" "${cell_models[@]}")
  result=()
  for run in verilator_ours verilator_platform icarus_ours icarus_platform; do
    if [[ $run == *_ours ]]; then files=("${ours[@]}"); else files=("$seq_cells"); fi
    if [[ $run == verilator_* ]]; then
      measured "${run}_build" verilator --binary --timing "${verilator_flags[@]}" \
        --timescale 1ns/10ps --top-module cu_netlist_cells -Mdir "$out/$run" -o sim \
        dv/netlist/cu_netlist_cells.sv "${files[@]}" ||
        fail "Verilator build $run failed, see $out/${run}_build.log"
      measured "$run" "$out/$run/sim" +verilator+seed+7 +verilator+rand+reset+2 || true
    else
      measured "${run}_build" iverilog -g2012 -s cu_netlist_cells -o "$out/$run.vvp" \
        dv/netlist/cu_netlist_cells.sv "${files[@]}" ||
        fail "Icarus compile $run failed, see $out/${run}_build.log"
      measured "$run" vvp -n "$out/$run.vvp" || true
    fi
    if grep -q '^NETLIST CELL CHECK PASSED' "$out/$run.log"; then
      result+=("$run passed")
    elif grep -q '^NETLIST CELL CHECK FAILED' "$out/$run.log"; then
      result+=("$run failed")
      grep '^ERROR' "$out/$run.log" | head -n 20 | sed "s/^/netlist:   $run: /"
    else
      fail "$run ended without a result, see $out/$run.log"
    fi
  done
  printf 'netlist: %s\n' "${result[@]}"
  for run in verilator_ours icarus_ours icarus_platform; do
    [[ " ${result[*]} " == *" $run passed "* ]] || fail "$run failed, see $out/$run.log"
  done
  echo "NETLIST CELL CHECK PASSED"
  exit 0
fi

[ -f "rtl/builds/$build.f" ] || fail "no build rtl/builds/$build.f"

# Netlists: the top and every unit it instantiates
top="$results/top/1_2_yosys.v"
[ -s "$top" ] || fail "top netlist $top not found, run make synth-units first"
mapfile -t units < <(sed -n 's/^ *\(cu_[a-z0-9_]*\) [^ ]*  *(.*/\1/p' "$top" | sort -u)
[ "${#units[@]}" -gt 0 ] || fail "no unit instance found in $top"
netlists=("$top")
rtl_units=" ${NETLIST_RTL_UNITS:-} "
for unit in "${units[@]}"; do
  file="$results/$unit/1_2_yosys.v"
  if [ "$mode" = test ] && [[ $rtl_units == *" $unit "* ]] && [ ! -s "$file" ]; then
    echo "netlist: no netlist of $unit, its RTL is taken"
    continue
  fi
  [ -s "$file" ] || fail "netlist of $unit not found at $file"
  grep -q "^module $unit(" "$file" || fail "$file does not define module $unit"
  netlists+=("$file")
done
# a netlist of a unit that the top does not instantiate is left out
twice=$(grep -ho '^module [A-Za-z0-9_]*' "${netlists[@]}" | sort | uniq -d | cut -c 8- | xargs)
[ -z "$twice" ] || fail "defined in more than one netlist: $twice"

mkdir -p "$out"
echo "netlist: build $build, ${#units[@]} units, netlists in $results"
ls -l --time-style=+%F\ %T "${netlists[@]}" |
  awk '{print "netlist:   " $6 " " $7 " " $5 " bytes " $8}'

# Sequential cells of the netlists
# Every sequential cell of the platform is in its SEQ file. A netlist must
# hold none but those we model, because the others would race as above.
grep -o '^module [A-Za-z0-9_]*' "$seq_cells" | cut -c 8- >"$out/sequential_cells.txt"
[ -s "$out/sequential_cells.txt" ] || fail "no cell found in $seq_cells"
grep -ohwF -f "$out/sequential_cells.txt" "${netlists[@]}" >"$out/sequential_found.txt" ||
  [ $? -eq 1 ] || fail "could not search the netlists for sequential cells"
sort "$out/sequential_found.txt" | uniq -c | awk '{print "netlist:   " $1 " " $2}'
unmodelled=$(sort -u "$out/sequential_found.txt" |
  { grep -vxF -f <(printf '%s\n' "${modelled[@]}") || true; } | xargs)
[ -z "$unmodelled" ] || fail "sequential cells without a model in syn/models: $unmodelled"
[ -s "$out/sequential_found.txt" ] || fail "no flop cell found in the netlists"

if [ "$mode" = x ]; then
  command -v iverilog >/dev/null || fail "iverilog not found"
  command -v vvp >/dev/null || fail "vvp not found"
  mapfile -t defines < <(sed -n 's/^+define+\(.*\)$/-D\1/p' "rtl/builds/$build.f")
  # Icarus skips concurrent assertions, and ignores the timing checks of the cells
  measured x_compile iverilog -g2012 -gsupported-assertions -Irtl/include "${defines[@]}" \
    -s cu_netlist_xcheck -o "$out/xcheck.vvp" rtl/pkg/cu_pkg.sv dv/netlist/cu_netlist_xcheck.sv \
    "${macros[@]}" "${netlists[@]}" "${cells[@]}" || {
    grep -q bad_alloc "$out/x_compile.log" &&
      fail "Icarus ran out of its memory cap of $mem_kb KB (NETLIST_MEM_KB)"
    fail "Icarus compile failed, see $out/x_compile.log"
  }
  # a port width that differs from the build's types points at another build's netlist
  if grep -q 'xcheck.sv.*[Pp]ort.*\(expects\|bits\)' "$out/x_compile.log"; then
    fail "a port of the netlist differs from build $build, see $out/x_compile.log"
  fi
  measured x_run vvp -n "$out/xcheck.vvp" "+cycles=${NETLIST_CYCLES:-200}" ||
    fail "X check failed, see $out/x_run.log"
  grep -E '^(ERROR|cycles|[a-z_]+ failed in)' "$out/x_run.log" | head -n 40
  grep -q '^NETLIST X CHECK PASSED' "$out/x_run.log" || fail "no pass line in $out/x_run.log"
  echo "NETLIST X CHECK PASSED"
  exit 0
fi

# One top-level test, built as dv/run_tests.sh builds it but with the netlist as the DUT
for tool in verilator riscv64-unknown-elf-gcc riscv64-unknown-elf-objcopy qemu-riscv64; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
line=$(grep -E "^$test_name[[:space:]]" dv/tests/testlist.txt) ||
  fail "no test $test_name in dv/tests/testlist.txt"
read -r name test_build args <<<"$line"
[[ $name != unit_* ]] || fail "$test_name is a unit test"
[ "$test_build" = "$build" ] || fail "$test_name runs on build $test_build, not on $build"
prog=$(grep -o '+prog=[A-Za-z0-9_]*' <<<"$args" | sed 's/+prog=//')
[ -n "$prog" ] || fail "$test_name names no program"
dv/scripts/build_prog.sh "dv/tests/cases/$prog.S" "$out/progs" >"$out/prog.log" 2>&1 ||
  fail "program $prog failed, see $out/prog.log"

# Every unit is a library of its own, built from its netlist alone, because
# Verilator's time to inline a unit's cells grows with the square of their
# number and one build of the whole netlist needs more than 8 GB. A library
# newer than its netlist and every model is kept.
newer_than() {
  local target=$1 file
  shift
  [ -f "$target" ] || return 1
  for file in "$@"; do
    [ "$target" -nt "$file" ] || return 1
  done
}
libs=()
rtl=()
if [ -n "${NETLIST_RTL_UNITS:-}" ]; then
  echo "netlist: RTL in place of the netlist of ${NETLIST_RTL_UNITS}"
  # the RTL of every module that is not a unit netlist of the test
  for file in $(grep -v '^//' rtl/cu_ifu.f); do
    module=$(basename "$file" .sv)
    [ "$module" = cu_ifu ] || [ "$module" = cu_pkg ] && continue
    if [[ " ${units[*]} " == *" $module "* ]] && [[ $rtl_units != *" $module "* ]]; then
      continue
    fi
    rtl+=("$file")
  done
fi
# NETLIST_JOBS libraries are built side by side, the largest netlist first
lib_jobs="${NETLIST_JOBS:-1}"
[[ $lib_jobs =~ ^[1-9][0-9]?$ ]] || fail "NETLIST_JOBS must be a number from 1 to 99"
stale=()
for unit in "${units[@]}"; do
  [[ $rtl_units == *" $unit "* ]] && continue
  dir="$out/lib/$unit"
  file="$results/$unit/1_2_yosys.v"
  libs+=("$dir/$unit.sv" "$PWD/$dir/lib$unit.a")
  newer_than "$dir/lib$unit.a" "$file" "${cells[@]}" "${macros[@]}" || stale+=("$unit")
done
if [ "${#stale[@]}" -gt 0 ]; then
  mapfile -t stale < <(for unit in "${stale[@]}"; do
    echo "$(stat -L -c %s "$results/$unit/1_2_yosys.v") $unit"
  done | sort -rn | cut -d ' ' -f 2)
fi
for unit in "${stale[@]}"; do
  dir="$out/lib/$unit"
  rm -rf "$dir" "$out/lib_$unit.status"
  mkdir -p "$dir"
  while [ "$(jobs -rp | wc -l)" -ge "$lib_jobs" ]; do
    sleep 2
  done
  (
    status=0
    measured "lib_$unit" verilator --cc --build --assert --lib-create "$unit" \
      "${verilator_flags[@]}" -Irtl/include --top-module "$unit" -Mdir "$dir" "${macros[@]}" \
      "$results/$unit/1_2_yosys.v" "${cells[@]}" || status=$?
    echo "$status" >"$out/lib_$unit.status"
  ) &
done
wait
for unit in "${stale[@]}"; do
  [ "$(cat "$out/lib_$unit.status" 2>/dev/null)" = 0 ] ||
    fail "Verilator build of $unit failed, see $out/lib_$unit.log"
done

# The netlist has its build's parameters built in, so the testbench's
# parameter overrides on it are let through as warnings and checked below.
rm -rf "$out/obj"
measured test_build verilator --binary --timing --assert "${verilator_flags[@]}" \
  -Wwarn-PINNOTFOUND -Wwarn-WIDTH --timescale 1ns/100ps -Irtl/include -Idv/tb -Idv/model \
  --top-module cu_tb_top -Mdir "$out/obj" -o sim -f "rtl/builds/$build.f" rtl/pkg/cu_pkg.sv \
  "${rtl[@]}" dv/tb/cu_tb_pkg.sv dv/tb/cu_tb_if.sv dv/tb/cu_tb_props.sv dv/tb/cu_tb_top.sv "$top" \
  "${libs[@]}" "${cells[@]}" || fail "Verilator build failed, see $out/test_build.log"
if grep '^%Warning-PINNOTFOUND' "$out/test_build.log" |
  grep -qv "Parameter not found: '\(UOP_CACHE_EN\|PREFETCH_EN\|INDIRECT_EN\)'"; then
  fail "a port or parameter of the testbench is not on the netlist, see $out/test_build.log"
fi
if grep -q '^%Warning-WIDTH[A-Z]*: dv/tb/cu_tb_top.sv' "$out/test_build.log"; then
  fail "a port of the netlist differs from build $build, see $out/test_build.log"
fi

grep -q '+seed=' <<<"$args" || args="$args +seed=1"
# shellcheck disable=SC2086
measured test_run timeout "${NETLIST_TIMEOUT:-3600}" "$out/obj/sim" $args \
  "+image=$out/progs/$prog.hex" "+log=$out/progs/$prog.trace" +verilator+seed+7 \
  +verilator+rand+reset+2 || fail "test $test_name failed on the netlist, see $out/test_run.log"
grep -q '^TEST PASSED' "$out/test_run.log" || fail "no TEST PASSED in $out/test_run.log"
if [ -n "${NETLIST_RTL_UNITS:-}" ]; then
  echo "NETLIST TEST $test_name PASSED WITH THE RTL OF ${NETLIST_RTL_UNITS}"
else
  echo "NETLIST TEST $test_name PASSED"
fi
