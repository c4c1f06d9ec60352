#!/usr/bin/env bash
# Reduced-size synthesis of nd_fabric_debug with the stock flow and syn/config.mk.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/gates/synth}"
work=$(cd "${1:-build/gates/synth}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the stock flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"

# WAHEAD_BEATS stays at 256 until smaller early-write buffers elaborate
params=${GATES_PARAMS:-"NUM_PORTS 2 NUM_OUTSTANDING 4 WAHEAD_BEATS 256"}

export ND_ROOT=$root
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
ND_VERILOG_FILES=$(grep -v '^+' "$root/rtl/nd_fabric_debug.f" | sed "s#^#$root/#" | tr '\n' ' ')
export ND_VERILOG_FILES

cd "$work"
# Only the Yosys netlist is made. The flow's next step reads the SDC into
# OpenROAD, which is not needed for simulation.
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-2}" VERILOG_TOP_PARAMS="$params" \
  "$work/results/ihp-sg13g2/nd_fabric_debug/base/1_2_yosys.v"
