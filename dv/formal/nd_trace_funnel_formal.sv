// Proof harness of nd_trace_funnel with two sources

module nd_trace_funnel_formal (
    input logic clk,
    input logic dbg_rst_n,
    input logic sec_dbg_en,
    input logic [1:0] enc_rec_valid,
    input logic [2*256-1:0] enc_rec_data,
    input logic [3:0] enc_rec_nwords_m1,
    input logic [1:0] enc_rec_secure,
    input logic [7:0] enc_loss_inc,
    input logic snk_ready,
    input logic rb_valid,
    input logic rb_write,
    input logic [15:0] rb_addr,
    input logic [31:0] rb_wdata,
    input logic [3:0] rb_wstrb,
    input logic rb_secure
);

  `include "nd_defs.vh"

  localparam int NUM_SOURCES = 2;

  logic [NUM_SOURCES*ND_FIFO_FREE_W-1:0] fn_free;
  logic [ NUM_SOURCES*ND_LOSS_INC_W-1:0] fn_drop;
  logic fn_valid, fn_sop, fn_eop, fn_secure, fn_idle, rb_hit;
  logic [63:0] fn_data;
  logic [31:0] rb_rdata;

  nd_trace_funnel #(
      .NUM_PORTS(NUM_SOURCES)
  ) dut (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .sec_dbg_en(sec_dbg_en),
      .enc_rec_valid(enc_rec_valid),
      .enc_rec_data(enc_rec_data),
      .enc_rec_nwords_m1(enc_rec_nwords_m1),
      .enc_rec_secure(enc_rec_secure),
      .enc_loss_inc(enc_loss_inc),
      .fn_free(fn_free),
      .fn_drop(fn_drop),
      .fn_valid(fn_valid),
      .fn_data(fn_data),
      .fn_sop(fn_sop),
      .fn_eop(fn_eop),
      .fn_secure(fn_secure),
      .snk_ready(snk_ready),
      .fn_idle(fn_idle),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_secure(rb_secure),
      .rb_hit(rb_hit),
      .rb_rdata(rb_rdata)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      am_reset : assume (!dbg_rst_n);
    end else begin
      am_run : assume (dbg_rst_n);
`ifdef SMALL_WEIGHTS
      // weights 1 to 4, the range of the fairness target
      am_weights :
      assume (!(rb_valid && rb_write) || (rb_wdata[7:0] <= 8'd4 && rb_wdata[15:8] <= 8'd4));
`endif
    end
  end

  // internal views: grants, backlog, flush, delivery and weights
  logic [NUM_SOURCES-1:0] grant, backlog, flush, delivered;
  logic [ND_WEIGHT_W-1:0] weight[NUM_SOURCES];
  logic weight_write;

  assign grant = dut.arb_grant_vec;
  assign backlog = dut.src_backlog;
  assign flush = dut.src_flush;
  assign weight_write = (rb_valid && rb_write) || dut.rb_wr_s1;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [ND_WEIGHT_W-1:0] raw;
    assign raw = dut.fn_weight_q[0][s*8+:ND_WEIGHT_W];
    assign weight[s] = (raw == '0) ? ND_WEIGHT_W'(1) : raw;
    assign delivered[s] = dut.out_done && dut.out_src_q == s;
  end

  // Grants to the other source while this one waits. Reset by a register
  // write, because a weight changed in mid-round has no fixed bound.
  logic [ND_WEIGHT_W:0] waited[NUM_SOURCES];

  // Records offered minus records delivered and drops reported
  logic signed [7:0] balance[NUM_SOURCES];
  logic seen[NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_count
    localparam int OTHER = 1 - s;
    always_ff @(posedge clk) begin
      if (init || !backlog[s] || grant[s] || flush[s] || weight_write) begin
        waited[s] <= '0;
      end else if (grant[OTHER]) begin
        waited[s] <= waited[s] + 1'b1;
      end

      if (init) begin
        balance[s] <= '0;
        seen[s] <= 1'b0;
      end else begin
        if (delivered[s]) seen[s] <= 1'b1;
        balance[s] <= balance[s] + 8'(enc_rec_valid[s]) - 8'(delivered[s])
            - 8'(fn_drop[s*ND_LOSS_INC_W+:ND_LOSS_INC_W]);
      end
    end

`ifdef CHECK_FAIR
    always_comb begin
      if (!init) begin
        as_served : assert (waited[s] <= {1'b0, weight[OTHER]});
      end
    end
`endif

`ifdef CHECK_COUNT
    // Records still inside: not yet granted, granted and waiting, in the
    // output stage, or dropped and not yet reported.
    logic [7:0] held;
    assign held = 8'(dut.g_src[s].ungranted_q)
        + 8'(dut.nxt_valid_q && dut.nxt_src_q == s)
        + 8'((dut.out_valid_q && dut.out_src_q == s) || (dut.cur_more_q && dut.cur_src_q == s))
        + 8'(dut.g_src[s].rep_q);

    always_comb begin
      if (!init) begin
        as_not_negative : assert (balance[s] >= 0);
        as_held : assert (balance[s] == $signed(held));
        as_idle_balanced : assert (!fn_idle || balance[s] == 0);
      end
    end
`endif

`ifdef COVER
    always_comb begin
      if (!init) begin
        cv_waited : cover (waited[s] == 2 && grant[s]);
        cv_flush : cover (flush[s] && balance[s] > 1);
        cv_full_drop : cover (fn_drop[s*ND_LOSS_INC_W+:ND_LOSS_INC_W] != 0 && !flush[s]);
        cv_idle_after_traffic : cover (fn_idle && seen[s]);
      end
    end
`endif
  end

endmodule
