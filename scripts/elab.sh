#!/usr/bin/env bash
# Yosys elaboration check: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."

builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(default no_uop_cache no_prefetch no_indirect reduced)
command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }

out="${BUILD:-build}/elab"
mkdir -p "$out"
export TMPDIR=/tmp

failed=0
for build in "${builds[@]}"; do
  params=$(grep -v '^//' "rtl/builds/${build}.f" | tr '\n' ' ')
  log="$out/${build}.log"
  echo "== elab $build"
  # check -assert turns loop, driver and undriven warnings into errors; the
  # select after proc fails on any inferred latch. The fill unit's placement
  # checks unroll past slang's default limit of 4,000 loop iterations.
  if yosys -q -l "$log" -p "
      read_slang -DCU_SYNTHESIS -Irtl/include -f rtl/cu_ifu.f $params --top cu_ifu --unroll-limit=65536;
      hierarchy -check -top cu_ifu;
      proc;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
      flatten;
      opt_clean;
      check -assert -noinit;
      stat" >/dev/null; then
    echo "elab: $build clean"
  else
    echo "elab: $build failed, see $log"
    grep -iE "error|warning" "$log" | head -40 || true
    failed=1
  fi
done
exit "$failed"
