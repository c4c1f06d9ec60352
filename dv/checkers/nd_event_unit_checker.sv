// Assertions on nd_event_unit, bound into every instance
module nd_event_unit_checker (
    input logic clk,
    input logic dbg_rst_n,
    input logic dbg_en,
    input logic rb_valid,
    input logic rb_hit,
    input logic [31:0] rb_rdata,
    input logic mon_cplw_valid,
    input logic mon_cplr_valid,
    input logic ev_idle,
    input logic ev_clear_e0,
    input logic [3:0] trig,
    input logic [3:0] trig_status,
    input logic [127:0] match_counts,
    input logic [3:0] fire,
    input logic w_tracked,
    input logic r_tracked,
    input logic [11:0] match_inc
);

  // register bus: answer exactly two cycles after a request, quiet otherwise
  a_hit_latency :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) rb_hit |-> $past(rb_valid, 2));
  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) !rb_hit |-> rb_rdata == 32'd0);

  // triggers need an increment while enabled, and a clear suppresses them
  a_trig_enabled :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) (|trig) |-> $past(dbg_en));
  a_trig_clear :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $past(ev_clear_e0) |-> trig == 4'd0);

  // idle only without completions on the inputs
  a_idle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      (mon_cplw_valid || mon_cplr_valid) |-> !ev_idle);

  // counters and status only move up between clears
  genvar f;
  for (f = 0; f < 4; f++) begin : g_filter
    a_count_up :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) !$past(
        ev_clear_e0
    ) |-> match_counts[f*32+:32] >= $past(
        match_counts[f*32+:32]
    ));
  end
  a_status_sticky :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) !$past(
      ev_clear_e0
  ) |-> (trig_status & $past(
      trig_status
  )) == $past(
      trig_status
  ));

  // cover points
  c_two_filters_fire :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) $countones(fire) > 1);

  c_read_write_complete :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) w_tracked && r_tracked);

  c_clear_with_increment :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) ev_clear_e0 && dbg_en && (|match_inc));

endmodule

bind nd_event_unit nd_event_unit_checker u_event_unit_checker (
    .clk(clk),
    .dbg_rst_n(dbg_rst_n),
    .dbg_en(dbg_en),
    .rb_valid(rb_valid),
    .rb_hit(rb_hit),
    .rb_rdata(rb_rdata),
    .mon_cplw_valid(mon_cplw_valid),
    .mon_cplr_valid(mon_cplr_valid),
    .ev_idle(ev_idle),
    .ev_clear_e0(ev_clear_e0),
    .trig({ev_trig_trace, ev_trig_irq, ev_trig_halt, ev_trig_stop}),
    .trig_status(ev_trig_status_q),
    .match_counts({ev_match_q[3], ev_match_q[2], ev_match_q[1], ev_match_q[0]}),
    .fire(ev_fire),
    .w_tracked(ev_w_tracked),
    .r_tracked(ev_r_tracked),
    .match_inc(mon_match_count)
);
