#!/usr/bin/env bash
# Each assertion macro must stop a run on a planted violation
set -uo pipefail
cd "$(dirname "$0")/../.."

out="${BUILD:-build}/macros"
rm -rf "$out"
mkdir -p "$out"
if ! verilator --binary --timing --assert -Irtl/include --top-module cu_tb_macros \
    -Mdir "$out" -o sim dv/macros/cu_tb_macros.sv >"$out/build.log" 2>&1; then
  echo "macros: build failed, see $out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
check() {
  local plant=$1 expect=$2 log="$out/$1.log"
  "$out/sim" +plant="$plant" >"$log" 2>&1
  local rc=$?
  if [ "$expect" = pass ] && [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "macro check $plant: holds"
    passed=$((passed + 1))
  elif [ "$expect" = fire ] && [ $rc -ne 0 ] && grep -q 'FAILED\]' "$log"; then
    echo "macro check $plant: fires"
    passed=$((passed + 1))
  else
    echo "macro check $plant: wrong outcome (exit $rc), see $log"
    failed=$((failed + 1))
  fi
}

check none pass
check assert fire
check stable_hs fire
check onehot0 fire
check assume fire
# CU_ASSERT_KNOWN cannot fire here: Verilator simulates two states and Icarus
# has no concurrent assertions, so its planted check is reported as not run.
echo "macro check known: not run (no four-state simulator with concurrent assertions)"
echo "macros: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
