// Delivery rules of nd_stop_network
module nd_stop_network_checker #(
    parameter integer NUM_PORTS = 16
) (
    input                 clk,
    input                 dbg_rst_n,
    input                 dbg_rst_n_clk,
    input                 dbg_en,
    input [NUM_PORTS-1:0] ev_trig_stop,
    input                 trig_src_en,
    input [NUM_PORTS-1:0] rc_stop,
    input [NUM_PORTS-1:0] rc_continue,
    input [NUM_PORTS-1:0] rc_step,
    input [NUM_PORTS-1:0] rc_port_en,
    input                 trace_trigger,
    input                 halt_req_any,
    input                 irq,
    input [NUM_PORTS-1:0] trig_stop,
    input                 halt_rise,
    input                 pin_rise,
    input                 merge_stop,
    input                 cmd_continue
);

  // Nothing leaves with debug disabled
  a_quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) !$past(
      dbg_en
  ) |-> (rc_stop | rc_continue | rc_step) == '0);

  // Stop beats continue and step
  a_stop_alone :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
                   |rc_stop |-> (rc_continue | rc_step) == '0);

  a_continue_not_step :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) |rc_continue |-> rc_step == '0);

  // One cut across every enabled shell
  a_stop_all_enabled :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) |rc_stop |-> rc_stop == $past(
      rc_port_en
  ));

  a_continue_all_enabled :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) |rc_continue |-> rc_continue == $past(
      rc_port_en
  ));

  a_step_enabled_only :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) (rc_step & ~$past(rc_port_en)) == '0);

  // Trigger flop to shell flop in exactly two cycles
  a_trigger_latency :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
                   (|ev_trig_stop) && trig_src_en && dbg_en ##1 dbg_en |=> rc_stop == $past(
      rc_port_en
  ));

  // Cleared at edges 2 to L+2 of a debug reset, so quiet in cycles 2 to L+2
  logic armed = 1'b0;
  always @(posedge clk) if (dbg_rst_n) armed <= 1'b1;

  a_quiet_in_debug_reset :
  assert property (@(posedge clk) armed && $past(!dbg_rst_n_clk) |->
                   (rc_stop | rc_continue | rc_step) == '0 && !trace_trigger && !halt_req_any &&
                   !irq && rc_port_en == '1);

  // cover points
  c_two_port_triggers :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) $countones(trig_stop) > 1);

  c_halt_input_stop :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) dbg_en && halt_rise);

  c_pin_stop :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) dbg_en && pin_rise);

  c_stop_beats_continue :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) merge_stop && cmd_continue);

endmodule

bind nd_stop_network nd_stop_network_checker #(
    .NUM_PORTS     (NUM_PORTS)
) u_stop_network_checker (
    .clk           (clk),
    .dbg_rst_n     (dbg_rst_n),
    .dbg_rst_n_clk (dbg_rst_n_clk),
    .dbg_en        (dbg_en),
    .ev_trig_stop  (ev_trig_stop),
    .trig_src_en   (rc_src_en_q[0]),
    .rc_stop       (rc_stop),
    .rc_continue   (rc_continue),
    .rc_step       (rc_step),
    .rc_port_en    (rc_port_en),
    .trace_trigger (trace_trigger),
    .halt_req_any  (|halt_req),
    .irq           (irq),
    .trig_stop     (rc_trig_stop),
    .halt_rise     (|rc_halt_rise),
    .pin_rise      (rc_pin_rise),
    .merge_stop    (rc_merge_stop),
    .cmd_continue  (rc_cmd_continue_q)
);
