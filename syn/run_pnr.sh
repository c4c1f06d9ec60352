#!/usr/bin/env bash
# Layout of units at reduced size: syn/run_pnr.sh BUILD_DIR UNIT...
# Every unit is laid out and checked, and the exit status is non-zero when
# any of them fails.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:?usage: run_pnr.sh BUILD_DIR UNIT...}
shift
: "${FLOW_HOME:?FLOW_HOME must point at the stock flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"
source "$root/syn/units.sh"

layout() {
  local unit=$1
  mkdir -p "$build/$unit"
  local work
  work=$(cd "$build/$unit" && pwd)
  nd_unit_setup "$unit" reduced || return 1
  nd_verilog_files "$root"
  export ND_ROOT=$root
  export TMPDIR=/tmp
  export TERM=${TERM:-xterm}

  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
  (cd "$work" && "${flow[@]}" finish) || return 1
  (cd "$work" && "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_timing.tcl" \
    RUN_LOG_NAME_STEM=7_corners) || return 1
  python3 "$root/syn/pnr_report.py" "$work" "$unit"
}

failed=()
for unit in "$@"; do
  echo "=== layout of $unit"
  layout "$unit" || failed+=("$unit")
done

if [ ${#failed[@]} -gt 0 ]; then
  echo "layout failed: ${failed[*]}"
  exit 1
fi
echo "layout passed: $*"
