# nd_fabric_debug timing constraints, also read for each unit alone

set clk_period 10.4
set tck_period 41.6

create_clock -name clk -period $clk_period [get_ports clk]

# TCK is asynchronous to clk. Every crossing goes through a synchronizer with a
# toggle handshake, so no path between the two clocks is timed.
set tck_port [get_ports -quiet tck]
if {[llength $tck_port] > 0} {
  create_clock -name tck -period $tck_period $tck_port
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]
}

# port groups
proc nd_ports_except {ports excluded} {
  set skip [dict create]
  foreach port $excluded {
    dict set skip [get_full_name $port] 1
  }
  set kept {}
  foreach port $ports {
    if {![dict exists $skip [get_full_name $port]]} {
      lappend kept $port
    }
  }
  return $kept
}

set clock_ports [get_ports -quiet {clk tck}]
set async_inputs [get_ports -quiet {dbg_rst_n fn_rst_n trst_n halt_in* dbg_req}]
set jtag_inputs [get_ports -quiet {tms tdi}]
set jtag_outputs [get_ports -quiet {tdo tdo_en}]

# Inputs that the port slice drives straight from a flop of the port registers
# or the monitor, with no gate between the flop and the port. Such a unit laid
# out alone only has to leave room for the flop's clock-to-output and a wire
# across the slice, so these get 1.5 ns instead of 3.5. The stop unit's
# ev_seq_event is listed too, because each line is an event unit flop wired
# through the slice to the stop network. A port fed through any logic, or from
# outside the slice, must stay off this list. get_ports is not
# quiet here, so a renamed port stops the flow instead of falling back.
set slice_flop_names [dict create \
  nd_shell {cfg_gran} \
  nd_port_monitor {cfg_filter} \
  nd_event_unit {cfg_filter cfg_stat_filt_en cfg_stat_filt_sel cfg_hist_base cfg_hist_shift
    mon_match_count mon_beat mon_cplw_valid mon_cplw mon_cplr_valid mon_cplr} \
  nd_trace_encoder {cfg_filter cfg_trace_data mon_cplw_valid mon_cplw mon_cplr_valid mon_cplr
    mon_untracked_lost mon_fnrst_lost_valid mon_fnrst_lost_count} \
  nd_port_regs {mon_untracked_count} \
  nd_unit_stop {ev_seq_event}]
set slice_flop_inputs {}
if {[dict exists $slice_flop_names [current_design]]} {
  set slice_flop_inputs [get_ports [dict get $slice_flop_names [current_design]]]
}

set clk_inputs [nd_ports_except [all_inputs] \
  [concat $clock_ports $async_inputs $jtag_inputs $slice_flop_inputs]]
set clk_outputs [nd_ports_except [all_outputs] $jtag_outputs]

# AXI, APB and system ports
# Both sides of a shell see the other side's logic through VALID and READY,
# so each side gets its own share of the period.
set_input_delay -clock clk -max 3.5 $clk_inputs
set_input_delay -clock clk -min 0.3 $clk_inputs
set_output_delay -clock clk -max 3.5 $clk_outputs
set_output_delay -clock clk -min 0.3 $clk_outputs

# Port slice flop inputs
if {[llength $slice_flop_inputs] > 0} {
  set_input_delay -clock clk -max 1.5 $slice_flop_inputs
  set_input_delay -clock clk -min 0.3 $slice_flop_inputs
}

# JTAG pins
if {[llength $jtag_inputs] > 0} {
  set_input_delay -clock tck -max 8.0 $jtag_inputs
  set_input_delay -clock tck -min 1.0 $jtag_inputs
  set_output_delay -clock tck -max 8.0 $jtag_outputs
  set_output_delay -clock tck -min 1.0 $jtag_outputs
}

# Resets, halt inputs and the debug request pin are asynchronous and enter
# through synchronizers, so no path from these ports is timed. The
# synchronized resets are timed from their synchronizer flops.
if {[llength $async_inputs] > 0} {
  set_input_delay -clock clk -max 3.5 $async_inputs
  set_input_delay -clock clk -min 0.3 $async_inputs
  set_false_path -from $async_inputs
}

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [nd_ports_except [all_inputs] $clock_ports]
