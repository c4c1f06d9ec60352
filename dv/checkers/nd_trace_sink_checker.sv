// Assertions and cover points of the trace sink, bound into every instance
module nd_trace_sink_checker (
    input logic clk,
    input logic dbg_rst_n,
    input logic fn_rst_n_clk,
    input logic fn_valid,
    input logic fn_sop,
    input logic [63:0] fn_data,
    input logic snk_ready,
    input logic snk_awvalid,
    input logic snk_awready,
    input logic [31:0] snk_awaddr,
    input logic [7:0] snk_awlen,
    input logic snk_wvalid,
    input logic snk_wready,
    input logic [63:0] snk_wdata,
    input logic [7:0] snk_wstrb,
    input logic snk_wlast,
    input logic snk_bready,
    input logic [2:0] ax_ahead_q,
    input logic [5:0] reg_tokens_q,
    input logic [5:0] reg_depth,
    input logic reg_unlimited,
    input logic rec_pad,
    input logic wrap,
    input logic beat_withheld,
    input logic refill_tick,
    input logic b_ok,
    input logic b_err,
    input logic clear,
    input logic staging,
    input logic stream,
    input logic [21:0] staged,
    input logic buf_read_s1,
    input logic buf_stale_s1,
    input logic [63:0] buf_raw_s1,
    input logic [31:0] rb_rdata_s2,
    input logic [31:0] buf_hi_q
);

  // raised VALIDs are held with their payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
    snk_awvalid && !snk_awready |=> snk_awvalid && $stable(
      snk_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
    snk_wvalid && !snk_wready |=> snk_wvalid && $stable(
      snk_wdata
  ) && $stable(
      snk_wstrb
  ) && $stable(
      snk_wlast
  ));

  // a burst never crosses 4 KiB
  a_4k :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
    snk_awvalid |-> ({1'b0, snk_awaddr[11:0]} + ({5'd0, snk_awlen} + 9'd1) * 13'd8) <= 13'h1000);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) ax_ahead_q <= 3'd4);

  // nothing on the memory port from cycle 2 of a functional reset until the
  // writer has left it
  a_fn_reset_quiet :
  assert property (@(posedge clk) !$past(
      fn_rst_n_clk
  ) |-> !snk_awvalid && !snk_wvalid && !snk_bready);

  // no new burst from edge 2 of a debug reset
  a_no_aw_dbg :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
    !dbg_rst_n && $past(
      !dbg_rst_n
  ) && $past(
      !dbg_rst_n, 2
  ) && !snk_awvalid |=> !snk_awvalid);

  // the beat on the bus still holds its token against the depth
  a_bucket :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) !reg_unlimited && $stable(
      reg_depth
  ) |-> ({1'b0, reg_tokens_q} + {6'd0, snk_wvalid}) <= {1'b0, reg_depth});

  // WLAST on every 16th beat
  logic [3:0] chk_beat;
  always_ff @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) chk_beat <= 4'd0;
    else if (snk_wvalid && snk_wready) chk_beat <= chk_beat + 4'd1;
  end
  a_wlast :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
    snk_wvalid |-> (snk_wlast == (chk_beat == 4'd15)));

  // memory and stream mode never stage more than the RAM holds
  a_staged_bound :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) staging |-> staged <= 22'd4096);

  // a buffer read of a word not written since the clear answers zero in both halves
  a_stale_zero :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    buf_read_s1 && buf_stale_s1 |=> rb_rdata_s2 == 32'd0 && buf_hi_q == 32'd0);

  // cover points
  c_block_end_pad :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) rec_pad);

  c_wrap :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) wrap);

  c_regulator_holds :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) beat_withheld);

  // the stalled beat keeps its token, so the tick adds nothing
  c_stall_refill_full :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk)
    snk_wvalid && !snk_wready && refill_tick && !reg_unlimited &&
    ({1'b0, reg_tokens_q} + 7'd1) == {1'b0, reg_depth});

  c_b_error :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) b_err);

  c_dbg_reset_wvalid :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) !dbg_rst_n && snk_wvalid);

  // an AW that the writer decided in cycle 0 of a debug reset
  c_dbg_reset_aw_edge1 :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk)
    !dbg_rst_n && $past(
      !dbg_rst_n
  ) && $past(
      !dbg_rst_n, 2
  ) && $past(
      dbg_rst_n, 3
  ) && snk_awvalid && !$past(
      snk_awvalid
  ));

  // a response taken at edge 1 of a functional reset, counted at edge 2
  c_fn_reset_b_counted :
  cover property (@(posedge clk) !fn_rst_n_clk && $past(fn_rst_n_clk) && b_ok);

  // a CLEAR decided on the writer's state at edge 2 of a functional reset
  c_fn_reset_clear :
  cover property (@(posedge clk) !fn_rst_n_clk && $past(fn_rst_n_clk) && clear);

  c_stream_full :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) stream && staged == 22'd4096);

  c_stream_clear_staged :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) stream && clear && staged != 22'd0);

  // the RAM still holds an older word there, and the read answers zero
  c_stale_zero :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
    buf_read_s1 && buf_stale_s1 && buf_raw_s1 != 64'd0);

endmodule

bind nd_trace_sink nd_trace_sink_checker u_checker (
    .clk          (clk),
    .dbg_rst_n    (dbg_rst_n),
    .fn_rst_n_clk (fn_rst_n_clk),
    .fn_valid     (fn_valid),
    .fn_sop       (fn_sop),
    .fn_data      (fn_data),
    .snk_ready    (snk_ready),
    .snk_awvalid  (snk_awvalid),
    .snk_awready  (snk_awready),
    .snk_awaddr   (snk_awaddr),
    .snk_awlen    (snk_awlen),
    .snk_wvalid   (snk_wvalid),
    .snk_wready   (snk_wready),
    .snk_wdata    (snk_wdata),
    .snk_wstrb    (snk_wstrb),
    .snk_wlast    (snk_wlast),
    .snk_bready   (snk_bready),
    .ax_ahead_q   (u_axi.ax_ahead_q),
    .reg_tokens_q (u_axi.u_regulator.reg_tokens_q),
    .reg_depth    (u_axi.u_regulator.depth),
    .reg_unlimited(u_axi.u_regulator.reg_unlimited),
    .rec_pad      (u_framer.frm_take && fn_sop && u_framer.rec_cross),
    .wrap         (wr_wrap),
    .beat_withheld(u_axi.queue_nonempty && (!u_axi.ax_wvalid_q || snk_wready) && !u_axi.reg_allow),
    .refill_tick  (u_axi.u_regulator.refill_tick),
    .b_ok         (ax_b_ok),
    .b_err        (ax_b_err),
    .clear        (snk_clear),
    .staging      (!act_buffer),
    .stream       (act_stream_q),
    .staged       (staged),
    .buf_read_s1  (rb_buf_lo_s1),
    .buf_stale_s1 (!rb_buf_written_s1),
    .buf_raw_s1   (bank_rb_hi_q ? ram_rdata[1] : ram_rdata[0]),
    .rb_rdata_s2  (rb_rdata_s2),
    .buf_hi_q     (buf_hi_q)
);
