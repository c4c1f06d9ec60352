# Top module and parameters of each unit, at full and at reduced size
# Usage: nd_unit_setup UNIT full|reduced, sets ND_TOP and ND_PARAMS

nd_unit_setup() {
  local unit=$1 size=$2
  case $unit in
    top) ND_TOP=nd_fabric_debug ;;
    port_slice) ND_TOP=nd_port_slice ;;
    funnel) ND_TOP=nd_trace_funnel ;;
    sink) ND_TOP=nd_trace_sink ;;
    regs) ND_TOP=nd_unit_regs ;;
    stop) ND_TOP=nd_unit_stop ;;
    shell) ND_TOP=nd_shell ;;
    monitor) ND_TOP=nd_port_monitor ;;
    event) ND_TOP=nd_event_unit ;;
    encoder) ND_TOP=nd_trace_encoder ;;
    port_regs) ND_TOP=nd_port_regs ;;
    *)
      echo "unknown unit $unit (top, port_slice, funnel, sink, regs, stop, shell, monitor, event, encoder, port_regs)" >&2
      return 1
      ;;
  esac

  ND_PARAMS=""
  if [ "$size" = reduced ]; then
    case $unit in
      top) ND_PARAMS="NUM_PORTS 2 NUM_OUTSTANDING 4 WAHEAD_BEATS 16" ;;
      port_slice | monitor) ND_PARAMS="NUM_OUTSTANDING 4 WAHEAD_BEATS 16" ;;
      funnel | regs | stop) ND_PARAMS="NUM_PORTS 2" ;;
    esac
  fi
  export ND_TOP ND_PARAMS
  export ND_UNIT=$unit
}

# Every RTL file and the unit wrappers, as absolute paths
nd_verilog_files() {
  local root=$1
  ND_VERILOG_FILES="$(grep -v '^+' "$root/rtl/nd_fabric_debug.f" | sed "s#^#$root/#" | tr '\n' ' ')"
  local wrapper
  for wrapper in "$root"/syn/nd_unit_*.v; do
    [ -e "$wrapper" ] && ND_VERILOG_FILES+=" $wrapper"
  done
  export ND_VERILOG_FILES
}
