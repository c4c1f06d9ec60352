#!/usr/bin/env bash
# Full-size synthesis with the stock flow, then timing at the slow and fast corners
# Usage: run_synth.sh BUILD_DIR [UNIT], where UNIT is top (default), port_slice,
# funnel, sink, regs or stop
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${2:-top}
mkdir -p "${1:-build/synth}/$unit"
work=$(cd "${1:-build/synth}/$unit" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the stock flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"

source "$root/syn/units.sh"
nd_unit_setup "$unit" full
nd_verilog_files "$root"
export ND_ROOT=$root
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-2}")

# Every run starts clean, so the measured wall time and peak memory are those
# of a whole synthesis. ND_TIMING_ONLY=1 times the existing netlist again.
cd "$work"
rm -f sta_*.log
if [ "${ND_TIMING_ONLY:-0}" != 1 ]; then
  rm -f time.txt
  "${flow[@]}" clean_synth > /dev/null
  /usr/bin/time -v -o time.txt "${flow[@]}" synth
fi

# pre-placement timing, after the flow's fan-out repair
platform=$FLOW_HOME/platforms/ihp-sg13g2
cells=$platform/lib/sg13g2_stdcell
sram_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
sram=RM_IHPSG13_1P_2048x64_c2_bm_bist
export ND_LEFS="$platform/lef/sg13g2_tech.lef $platform/lef/sg13g2_stdcell.lef $sram_dir/lef/$sram.lef"
export ND_SLOW_LIBS="${cells}_slow_1p08V_125C.lib $sram_dir/lib/${sram}_slow_1p08V_125C.lib"
export ND_FAST_LIBS="${cells}_fast_1p32V_m40C.lib $sram_dir/lib/${sram}_fast_1p32V_m55C.lib"
export ND_NETLIST=$work/results/ihp-sg13g2/$unit/base/1_2_yosys.v
export ND_SDC=$root/syn/constraint.sdc
export ND_OUT=$work
rm -f sta_repair.log
/usr/bin/time -v -o time_sta.txt openroad -no_init -no_splash -exit "$root/syn/synth_timing.tcl" \
  > sta_repair.log 2>&1

python3 "$root/syn/synth_report.py" "$work" "$unit"
