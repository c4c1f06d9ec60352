#!/usr/bin/env bash
# Full-size synthesis with the stock flow, then timing at the slow and fast corners.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/synth}"
work=$(cd "${1:-build/synth}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the stock flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"

export ND_ROOT=$root
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
ND_VERILOG_FILES=$(grep -v '^+' "$root/rtl/nd_fabric_debug.f" | sed "s#^#$root/#" | tr '\n' ' ')
export ND_VERILOG_FILES

cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$(nproc)" synth

netlist=$work/results/ihp-sg13g2/nd_fabric_debug/base/1_2_yosys.v
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_2048x64_c2_bm_bist
cells=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell
for corner in slow fast; do
  case $corner in
    slow) libs="${cells}_slow_1p08V_125C.lib ${sram}_slow_1p08V_125C.lib" ;;
    fast) libs="${cells}_fast_1p32V_m40C.lib ${sram}_fast_1p32V_m55C.lib" ;;
  esac
  {
    for lib in $libs; do echo "read_liberty $lib"; done
    echo "read_verilog $netlist"
    echo "link_design nd_fabric_debug"
    echo "read_sdc $root/syn/constraint.sdc"
    # resets are not buffered before placement, so only data pins are timed
    echo "set_false_path -to [get_pins -hierarchical */RESET_B]"
    echo "report_checks -path_delay max -group_path_count 3 -format full"
    echo "report_checks -path_delay min -group_path_count 3 -format full"
    echo "report_worst_slack -max"
    echo "report_worst_slack -min"
    echo "exit"
  } > "sta_$corner.tcl"
  sta -no_init -exit "sta_$corner.tcl" > "sta_$corner.log" 2>&1 || true
done

python3 "$root/syn/synth_report.py" "$work"
