# nd_fabric_debug timing constraints, also read for each unit alone

set clk_period 10.4
set tck_period 41.6

create_clock -name clk -period $clk_period [get_ports clk]

# TCK is asynchronous to clk. It has no clock group with clk, because in
# OpenSTA a clock group also drops the max delays of the TAP crossings below,
# so the two clocks are related by exceptions only.
set tck_port [get_ports -quiet tck]
if {[llength $tck_port] > 0} {
  create_clock -name tck -period $tck_period $tck_port
}

# The trace port clock runs at up to the clk frequency and is asynchronous to
# clk and tck. It has no clock group with clk either, for the same reason.
set trc_clk_port [get_ports -quiet trc_clk]
if {[llength $trc_clk_port] > 0} {
  create_clock -name trc_clk -period $clk_period $trc_clk_port
  if {[llength $tck_port] > 0} {
    set_clock_groups -asynchronous -group [get_clocks trc_clk] -group [get_clocks tck]
  }
}

# port groups
proc nd_except {ports excluded} {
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

set clock_ports [get_ports -quiet {clk tck trc_clk}]

# Raw reset, halt and debug request pins exist only in the designs that hold
# their synchronizers. In every other unit dbg_rst_n is the synchronizer's pin
# net, released at a clk edge, so there it is an ordinary clk input and the
# recovery and removal checks of the flops it resets stay timed.
set raw_pin_designs {nd_fabric_debug nd_unit_regs nd_unit_stop}
set async_inputs {}
if {[current_design] in $raw_pin_designs} {
  set async_inputs [concat [get_ports dbg_rst_n] [get_ports -quiet {fn_rst_n trst_n halt_in* dbg_req}]]
}
set jtag_inputs [get_ports -quiet {tms tdi}]
set jtag_outputs [get_ports -quiet {tdo tdo_en}]
set trc_outputs [get_ports -quiet {trc_data* trc_valid trc_start}]
set trc_clk_out_port [get_ports -quiet trc_clk_out]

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
  nd_port_monitor {cfg_filter ni_capture ni_index ni_list_id} \
  nd_event_unit {cfg_filter cfg_stat_filt_en cfg_stat_filt_sel cfg_hist_base cfg_hist_shift
    mon_match_count mon_beat mon_cplw_valid mon_cplw mon_cplr_valid mon_cplr} \
  nd_trace_encoder {cfg_filter cfg_trace_data mon_cplw_valid mon_cplw mon_cplr_valid mon_cplr
    mon_untracked_lost mon_fnrst_lost_valid mon_fnrst_lost_count} \
  nd_port_regs {mon_untracked_count ni_change ni_captured ni_w_nonsecure} \
  nd_unit_stop {ev_seq_event}]
set slice_flop_inputs {}
if {[dict exists $slice_flop_names [current_design]]} {
  set slice_flop_inputs [get_ports [dict get $slice_flop_names [current_design]]]
}

set clk_inputs [nd_except [all_inputs] \
  [concat $clock_ports $async_inputs $jtag_inputs $slice_flop_inputs]]
set clk_outputs [nd_except [all_outputs] \
  [concat $jtag_outputs $trc_outputs $trc_clk_out_port]]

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

# Trace port pins
# The capture device samples them at the falling edge of trc_clk_out, half a
# period after the rising edge of trc_clk that launches them. The device and
# the board get 3.5 ns of that half period on each side of the edge, as on
# the other ports, which leaves 1.7 ns plus the delay of the clock buffer
# from trc_clk to the data pins.
if {[llength $trc_clk_out_port] > 0} {
  create_generated_clock -name trc_clk_out -source $trc_clk_port -divide_by 1 $trc_clk_out_port
  set_output_delay -clock trc_clk_out -clock_fall -max 3.5 $trc_outputs
  set_output_delay -clock trc_clk_out -clock_fall -min -3.5 $trc_outputs
}

# Cells by the path of their names. The path is matched
# with every hierarchy separator read as a dot, because synthesis keeps some
# modules and flattens others. get_cells -hierarchical alone matches one
# level only. A pattern that finds nothing stops the flow, so a renamed flop
# cannot leave a crossing unconstrained.
proc nd_cells_at {leaf path} {
  set found {}
  foreach cell [get_cells -quiet -hierarchical $leaf] {
    if {[string match $path [string map {/ .} [get_full_name $cell]]]} {
      lappend found $cell
    }
  }
  if {[llength $found] == 0} {
    error "no cell matches $path"
  }
  return $found
}

# trc_clk crossings
if {[llength $trc_clk_port] > 0} {
  # Hold is never checked between clk and trc_clk, because their edges have
  # no fixed relation.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks trc_clk]
  set_false_path -hold -from [get_clocks trc_clk] -to [get_clocks clk]

  # The FIFO pointers and the words-out count cross in Gray code, so a
  # synchronizer that samples during a change sees the old or the new value.
  # That holds only while one bit changes per sampling period, so the skew
  # between the bits, and the whole path, must stay under one clk period.
  set_max_delay $clk_period -from [get_clocks clk] \
    -to [nd_cells_at *sync_chain_q* *u_port.u_fifo.u_wr_ptr_sync.sync_chain_q*]
  set_max_delay $clk_period -from [get_clocks trc_clk] \
    -to [nd_cells_at *sync_chain_q* *u_port.u_fifo.u_rd_ptr_sync.sync_chain_q*]
  set_max_delay $clk_period -from [get_clocks trc_clk] \
    -to [nd_cells_at *sync_chain_q* *u_port.u_words_sync.sync_chain_q*]

  # The FIFO storage is written on clk and read on trc_clk only after the
  # write pointer has passed the synchronizer, two trc_clk edges after the
  # write at the earliest. One clk period keeps the word ahead of its
  # pointer at every trc_clk up to the clk frequency.
  set_max_delay $clk_period \
    -from [nd_cells_at *fifo_mem* *u_port.u_fifo.fifo_mem*] -to [get_clocks trc_clk]

  # The width copy loads cfg_width only while the port side is held in
  # reset. cfg_width changes only at a CLEAR or a debug reset, which also
  # start that reset, and the reset reaches the copy through two flops on
  # trc_clk, so the new value has settled two trc_clk periods before the
  # first load. The port reset itself enters trc_clk through its own
  # synchronizer, whose first stage takes it asynchronously.
  set_false_path -from [get_clocks clk] \
    -to [nd_cells_at *out_width_q* *u_port.u_out.out_width_q*]
  set_false_path -from [get_clocks clk] \
    -to [nd_cells_at *rst_* *u_port.u_out.u_rst_sync.rst_*]

  # The clock buffer of trc_clk_out joins two ports, so the flow's buffer
  # removal would take it out and drive the pin from the trc_clk net. Only
  # OpenROAD knows set_dont_touch, and plain OpenSTA skips this.
  if {[llength [info commands set_dont_touch]] > 0} {
    set_dont_touch [nd_cells_at *u_cell* *u_port.u_clk_buf.u_cell]
  }
}

# tck crossings
if {[llength $tck_port] > 0} {
  # Hold is never checked between clk and tck, because their edges have no
  # fixed relation.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

  # The request and acknowledge toggles pass nd_sync, and the payload beside
  # each toggle is held until the other side has seen it. The clk side loads
  # the request payload two clk edges after the toggle reaches its
  # synchronizer, and the tck side shifts out the response at a Capture-DR at
  # least three tck edges after the acknowledge. One clk period on the
  # toggles and on the payload keeps every payload bit ahead of its toggle.
  # Synthesis may name a clk payload flop after the output it drives
  # (tap_req_addr), so those are found by name and told apart by clock.
  set tck_registers [all_registers -clock tck]
  set tap_req_from [nd_cells_at *tck_req_* *u_tap.tck_req_*]
  set tap_req_to [nd_except [concat \
    [nd_cells_at *sync_chain_q* *u_tap.u_req_sync.sync_chain_q*] \
    [nd_cells_at *req_write* *u_tap.*req_write*] \
    [nd_cells_at *req_addr* *u_tap.*req_addr*] \
    [nd_cells_at *req_wdata* *u_tap.*req_wdata*]] $tck_registers]
  set tap_rsp_to [concat \
    [nd_cells_at *sync_chain_q* *u_tap.u_ack_sync.sync_chain_q*] \
    [nd_cells_at *tap_dr_shift_q* *u_tap.tap_dr_shift_q*]]
  set_max_delay $clk_period -from [get_clocks tck] -to $tap_req_to
  set_max_delay $clk_period -from [get_clocks clk] -to $tap_rsp_to

  # No other tck register takes clk data, except the first stages of the
  # debug reset synchronizer on tck, which take the reset asynchronously, and
  # no other tck register sends data to clk. Every other path between the two
  # clocks is cut, so that it is not timed as if the clocks were related.
  set_false_path -from [get_clocks clk] -to [nd_except $tck_registers $tap_rsp_to]
  set_false_path -from [nd_except $tck_registers $tap_req_from] -to [get_clocks clk]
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
set_driving_cell -lib_cell sg13g2_buf_2 [nd_except [all_inputs] $clock_ports]
