#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build
set -euo pipefail
cd "$(dirname "$0")/.."

builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(default no_uop_cache no_prefetch no_indirect reduced)

for tool in verilator slang; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found" >&2; exit 1; }
done

failed=0
for build in "${builds[@]}"; do
  params_file="rtl/builds/${build}.f"
  [ -f "$params_file" ] || { echo "lint: no build $build" >&2; exit 1; }
  echo "== lint $build"
  if ! verilator --lint-only -Wall --top-module cu_ifu -Irtl/include \
      lint/verilator_waivers.vlt -f rtl/cu_ifu.f -f "$params_file"; then
    echo "lint: verilator failed on $build"
    failed=1
  fi
  if ! slang --quiet --top cu_ifu -Irtl/include -f rtl/cu_ifu.f -f "$params_file"; then
    echo "lint: slang failed on $build"
    failed=1
  fi
done

[ "$failed" -eq 0 ] && echo "lint: clean on ${builds[*]}"
exit "$failed"
