#!/usr/bin/env bash
# Gate-level checks of the top level at the laid-out size, with a summary and a non-zero exit on any failure
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-build/gates}"
work=$(cd "${1:-build/gates}" && pwd)
cd "$root"

export TMPDIR=/tmp
export TERM=${TERM:-xterm}
results=()
failed=0

note() {
  results+=("$(printf '%-5s %s' "$1" "$2")")
  if [ "$1" != PASS ]; then failed=1; fi
}

need() {
  if ! command -v "$1" > /dev/null; then
    note FAIL "$2: $1 not found"
    return 1
  fi
}

if [ -z "${PDK_ROOT:-}" ] || [ -z "${FLOW_HOME:-}" ]; then
  echo "FAIL  gates: PDK_ROOT and FLOW_HOME must be set"
  exit 1
fi
cell_lib=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram_lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_2048x64_c2_bm_bist_typ_1p20V_25C.lib
cell_verilog=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# laid-out size of the top level
source syn/units.sh
nd_unit_setup top reduced
num_ports=$(echo "$ND_PARAMS" | awk '{for (i = 1; i < NF; i += 2) if ($i == "NUM_PORTS") print $(i + 1)}')
if [ -z "$num_ports" ]; then
  echo "FAIL  gates: no NUM_PORTS in the reduced top size \"$ND_PARAMS\" of syn/units.sh"
  exit 1
fi
echo "top level at $ND_PARAMS"

# RTL with the macro branch of nd_ram_sp
if need verilator "sink tests on the SRAM model"; then
  start=$SECONDS
  if python3 dv/gates/sink_macro.py --build "$work/sink_macro" > "$work/sink_macro.log" 2>&1; then
    note PASS "sink tests on the SRAM model ($(tail -1 "$work/sink_macro.log"), $((SECONDS - start)) s)"
  else
    note FAIL "sink tests on the SRAM model ($(tail -1 "$work/sink_macro.log"), $((SECONDS - start)) s)"
  fi
fi

# netlist: given, or synthesized here with the stock flow
netlist=${GATES_NETLIST:-}
if [ -z "$netlist" ]; then
  start=$SECONDS
  if bash dv/gates/synth.sh "$work/synth" > "$work/synth.log" 2>&1; then
    netlist=$work/synth/results/ihp-sg13g2/$ND_UNIT/base/1_2_yosys.v
    echo "synthesis $((SECONDS - start)) s"
  else
    note FAIL "synthesis at the laid-out size (see $work/synth.log)"
  fi
fi
if [ -n "$netlist" ] && [ ! -s "$netlist" ]; then
  note FAIL "netlist $netlist missing or empty"
  netlist=
fi

if [ -n "$netlist" ]; then
  yosys -q -p "read_liberty -lib $cell_lib; read_liberty -lib $sram_lib; read_verilog $netlist;
    hierarchy -check -top nd_fabric_debug; setattr -mod -unset keep_hierarchy; flatten;
    delete t:\$scopeinfo; tee -o $work/cells.txt stat" > /dev/null 2>&1
  cells=$(awk '/cells$/ {print $1; exit} /Number of cells:/ {print $NF; exit}' "$work/cells.txt" 2>/dev/null)
  echo "netlist $netlist, ${cells:-unknown} cells"
  if [ -z "$cells" ]; then note FAIL "cell count of $netlist"; fi

  # top-level tests in Verilator, cells from the Liberty functions
  if need yosys "top-level tests on the netlist" && need verilator "top-level tests on the netlist"; then
    flat=$work/nd_fabric_debug_flat.v
    start=$SECONDS
    if GATES_CELL_LIB=$cell_lib GATES_SRAM_LIB=$sram_lib GATES_NETLIST=$netlist GATES_FLAT=$flat \
      yosys -c dv/gates/flatten.tcl > "$work/flatten.log" 2>&1; then
      python3 dv/gates/top_gates.py --build "$work/top" --netlist "$flat" > "$work/top.log" 2>&1
      rc=$?
      while read -r state rest; do
        note "$state" "top $rest"
      done < <(grep -E '^(PASS|FAIL) ' "$work/top.log")
      echo "top-level tests on the netlist $((SECONDS - start)) s, flattening and build included"
      if [ $rc -ne 0 ] && ! grep -q '^FAIL ' "$work/top.log"; then
        note FAIL "top-level tests on the netlist ended with exit $rc (see $work/top.log)"
      fi
    else
      note FAIL "flattening for Verilator (see $work/flatten.log)"
    fi
  fi

  # reset from unknown values in Icarus with the PDK's cell models
  if need iverilog "reset from X"; then
    mkdir -p "$work/xreset"
    start=$SECONDS
    if iverilog -g2012 -gno-specify -o "$work/xreset/sim" -s tb_xreset -Ptb_xreset.P="$num_ports" \
      dv/gates/tb_xreset.v dv/gates/RM_IHPSG13_1P_2048x64_c2_bm_bist.v "$netlist" \
      "$cell_verilog/sg13g2_stdcell.v" "$cell_verilog/sg13g2_udp.v" > "$work/xreset/build.log" 2>&1; then
      timeout 600 vvp -n "$work/xreset/sim" > "$work/xreset/sim.log" 2>&1
      grep -E '^(XRESET|  |SRAM ERROR)' "$work/xreset/sim.log"
      echo "reset from X $((SECONDS - start)) s"
      # a netlist of another port count would only be warned about
      if grep -q 'of module nd_fabric_debug expects' "$work/xreset/build.log"; then
        note FAIL "reset from X: port widths differ from NUM_PORTS=$num_ports (see $work/xreset/build.log)"
      elif grep -q '^SRAM ERROR' "$work/xreset/sim.log"; then
        note FAIL "reset from X: SRAM pin faults ($(grep -c '^SRAM ERROR' "$work/xreset/sim.log"))"
      elif grep -q '^XRESET PASS' "$work/xreset/sim.log"; then
        note PASS "reset from X ($(grep '^XRESET PASS' "$work/xreset/sim.log" | cut -d' ' -f3-))"
      else
        note FAIL "reset from X ($(grep '^XRESET FAIL' "$work/xreset/sim.log" | cut -d' ' -f3- || echo 'no result'))"
      fi
    else
      note FAIL "reset from X: Icarus build (see $work/xreset/build.log)"
    fi
  fi
fi

echo
echo "gate-level checks:"
printf '%s\n' "${results[@]}"
exit $failed
