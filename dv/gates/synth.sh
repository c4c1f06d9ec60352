#!/usr/bin/env bash
# Synthesis of the top level at the laid-out size, with the stock flow and syn/config.mk
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/gates/synth}"
work=$(cd "${1:-build/gates/synth}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the stock flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"

source "$root/syn/units.sh"
nd_unit_setup top reduced
nd_verilog_files "$root"
export ND_ROOT=$root
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

# Only the Yosys netlist is made. The flow's next step reads the SDC into
# OpenROAD, which is not needed for simulation.
cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-2}" "$work/results/ihp-sg13g2/$ND_UNIT/base/1_2_yosys.v"
