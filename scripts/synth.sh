#!/usr/bin/env bash
# ORFS synthesis of the fetch unit on ASAP7 into build/syn, then a timing report
#
# SYNTH_MODE=flat maps the whole design in one run. SYNTH_MODE=units maps
# every unit on its own, up to SYNTH_JOBS at a time, then the top over the
# units as black boxes, and times the joined netlists.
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
build="${CU_BUILD:-default}"
mkdir -p "$work"

flow() {
  make -f "$FLOW_HOME/Makefile" WORK_HOME="$work" NUM_CORES="$NUM_CORES" "$@"
}

timing() {
  flow "$@" run RUN_SCRIPT="$PWD/syn/timing.tcl" RUN_LOG_NAME_STEM=1_3_timing
}

# Units of cu_ifu in the build, the slowest to map first
units() {
  local list=(cu_uc cu_ftq cu_uopq cu_icache cu_uc_fill cu_decode cu_pred cu_tage
    cu_predecode cu_itlb cu_prefetch cu_recovery cu_ras cu_csr cu_early_arb)
  for unit in "${list[@]}"; do
    case "$unit" in
      cu_uc | cu_uc_fill) grep -q '^-GUOP_CACHE_EN=0' "rtl/builds/$build.f" && continue ;;
      cu_prefetch) grep -q '^-GPREFETCH_EN=0' "rtl/builds/$build.f" && continue ;;
    esac
    echo "$unit"
  done
}

case "${SYNTH_MODE:-flat}" in
  flat)
    flow DESIGN_CONFIG="$PWD/syn/config.mk" "$@" synth
    timing DESIGN_CONFIG="$PWD/syn/config.mk" "$@"
    ;;

  part)
    # one part of the bottom-up run, its output in its own log
    part="$1"
    shift
    config=(DESIGN_CONFIG="$PWD/syn/units.mk" CU_PART="$part" CU_UNITS="$(units | xargs)")
    if [ "$part" = top ]; then
      # black boxes do not link, so the top alone stops at its netlist
      steps=(flow "${config[@]}" "$@" "$work/results/asap7/cu_ifu/top/1_2_yosys.v")
    else
      steps=(flow "${config[@]}" "$@" synth)
    fi
    if "${steps[@]}" >"$work/$part.log" 2>&1 &&
      { [ "$part" = top ] || timing "${config[@]}" "$@" >>"$work/$part.log" 2>&1; }; then
      echo "synth: $part done"
    else
      echo "synth: $part failed, see $work/$part.log" >&2
      exit 1
    fi
    ;;

  units)
    jobs="${SYNTH_JOBS:-4}"
    export SYNTH_MODE=part NUM_CORES="${UNIT_CORES:-1}"
    { echo top; units; } | xargs -P "$jobs" -I '{}' nice -n 5 "$0" '{}' "$@"
    NUM_CORES=2 nice -n 5 "$0" joined "$@"
    ;;

  *)
    echo "synth: unknown SYNTH_MODE ${SYNTH_MODE}" >&2
    exit 1
    ;;
esac
