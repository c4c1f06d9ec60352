// Proof properties of nd_trace_funnel as concurrent assertions for simulation

module nd_trace_funnel_formal_props #(
    parameter int NUM_PORTS  = 16,
    parameter int LOSS_INC_W = 4,
    parameter int WEIGHT_W   = 8
) (
    input logic clk,
    input logic dbg_rst_n,
    input logic [NUM_PORTS-1:0] enc_rec_valid,
    input logic [NUM_PORTS*LOSS_INC_W-1:0] fn_drop,
    input logic fn_idle,
    input logic rb_valid,
    input logic rb_write,
    input logic rb_wr_s1,
    input logic [NUM_PORTS-1:0] grant,
    input logic [NUM_PORTS-1:0] backlog,
    input logic [NUM_PORTS-1:0] flush,
    input logic out_done,
    input logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] out_src,
    input logic [31:0] weight_words[(NUM_PORTS+3)/4]
);

  localparam int SRC_W = $clog2(NUM_PORTS > 1 ? NUM_PORTS : 2);

  // effective weights, zero counts as one
  int weight[NUM_PORTS];
  int weight_sum;
  always_comb begin
    weight_sum = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      weight[s] = int'(weight_words[s/4][(s%4)*8+:WEIGHT_W]);
      if (weight[s] == 0) weight[s] = 1;
      weight_sum += weight[s];
    end
  end

  logic weight_write;
  assign weight_write = (rb_valid && rb_write) || rb_wr_s1;

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_source
    // grants to the other sources while this one waits
    int   waited;
    logic others_granted;
    assign others_granted = |(grant & ~(NUM_PORTS'(1) << s));

    // records offered minus delivered and reported drops
    int   balance;
    logic delivered;
    assign delivered = out_done && out_src == SRC_W'(s);

    always_ff @(posedge clk) begin
      if (!dbg_rst_n || !backlog[s] || grant[s] || flush[s] || weight_write) begin
        waited <= 0;
      end else if (others_granted) begin
        waited <= waited + 1;
      end

      if (!dbg_rst_n) begin
        balance <= 0;
      end else begin
        balance <= balance + int'(enc_rec_valid[s]) - int'(delivered)
            - int'(fn_drop[s*LOSS_INC_W+:LOSS_INC_W]);
      end
    end

    ap_served :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) waited <= weight_sum - weight[s]);
    ap_not_negative :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) balance >= 0);
    ap_idle_balanced :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_idle |-> balance == 0);
  end

endmodule

bind nd_trace_funnel nd_trace_funnel_formal_props #(
    .NUM_PORTS (NUM_PORTS),
    .LOSS_INC_W(ND_LOSS_INC_W),
    .WEIGHT_W  (ND_WEIGHT_W)
) u_nd_trace_funnel_formal_props (
    .clk(clk),
    .dbg_rst_n(dbg_rst_n),
    .enc_rec_valid(enc_rec_valid),
    .fn_drop(fn_drop),
    .fn_idle(fn_idle),
    .rb_valid(rb_valid),
    .rb_write(rb_write),
    .rb_wr_s1(rb_wr_s1),
    .grant(arb_grant_vec),
    .backlog(src_backlog),
    .flush(src_flush),
    .out_done(out_done),
    .out_src(out_src_q),
    .weight_words(fn_weight_q)
);
