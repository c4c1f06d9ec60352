// Protocol assertions of the trace funnel, bound into every instance
module nd_trace_funnel_checker #(
    parameter int NUM_PORTS = 16
) (
    input logic clk,
    input logic dbg_rst_n,
    input logic [NUM_PORTS-1:0] enc_rec_valid,
    input logic [NUM_PORTS*2-1:0] enc_rec_nwords_m1,
    input logic [NUM_PORTS*5-1:0] fn_free,
    input logic fn_valid,
    input logic [63:0] fn_data,
    input logic fn_sop,
    input logic fn_eop,
    input logic fn_secure,
    input logic snk_ready,
    input logic fn_idle,
    input logic cur_more_q,
    input logic nxt_valid_q,
    input logic [NUM_PORTS-1:0] src_backlog,
    input logic [NUM_PORTS-1:0] src_flush
);

  logic chk_in_rec;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) chk_in_rec <= 1'b0;
    else if (fn_valid && snk_ready) chk_in_rec <= !fn_eop;
  end

  // a held word stays put
  a_hold :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && !snk_ready |=> fn_valid && $stable(
      fn_data
  ) && $stable(
      fn_sop
  ) && $stable(
      fn_eop
  ) && $stable(
      fn_secure
  ));

  // framing: a record starts only between records and continues inside one
  a_sop_between :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_valid |-> (fn_sop == !chk_in_rec));

  // no gap inside a record
  a_no_gap :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) chk_in_rec |-> fn_valid);

  // header length matches the framing
  a_len :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && fn_sop |-> (fn_eop == (fn_data[9:8] == 2'd0)));

  // free space never claims more than the FIFO
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    a_free :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_free[p*5+:5] <= 5'd16);
    a_fits :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid[p] |-> ({3'd0, enc_rec_nwords_m1[p*2+:2]} < fn_free[p*5+:5]));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_idle |-> !fn_valid && !cur_more_q && !nxt_valid_q);

  // cover points
  c_all_backlogged :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) &src_backlog);

  c_one_word_back_to_back :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && snk_ready && fn_sop && fn_eop ##1 fn_valid && fn_sop && fn_eop);

  c_secure_flush :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) |src_flush);

endmodule

bind nd_trace_funnel nd_trace_funnel_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_checker (
    .clk              (clk),
    .dbg_rst_n        (dbg_rst_n),
    .enc_rec_valid    (enc_rec_valid),
    .enc_rec_nwords_m1(enc_rec_nwords_m1),
    .fn_free          (fn_free),
    .fn_valid         (fn_valid),
    .fn_data          (fn_data),
    .fn_sop           (fn_sop),
    .fn_eop           (fn_eop),
    .fn_secure        (fn_secure),
    .snk_ready        (snk_ready),
    .fn_idle          (fn_idle),
    .cur_more_q       (cur_more_q),
    .nxt_valid_q      (nxt_valid_q),
    .src_backlog      (src_backlog),
    .src_flush        (src_flush)
);
