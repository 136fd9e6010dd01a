#!/usr/bin/env bash
# ORFS synthesis of the fetch unit on ASAP7 into build/syn, then a timing report
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
command -v yosys >/dev/null || { echo "synth: yosys not found" >&2; exit 1; }
command -v openroad >/dev/null || { echo "synth: openroad not found" >&2; exit 1; }

# abc hangs with an unset or dumb TERM and a long TMPDIR
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
export NUM_CORES="${NUM_CORES:-$(nproc)}"

work="$PWD/${BUILD:-build}/syn"
mkdir -p "$work"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$work" NUM_CORES="$NUM_CORES" "$@")

"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/timing.tcl" RUN_LOG_NAME_STEM=1_3_timing
