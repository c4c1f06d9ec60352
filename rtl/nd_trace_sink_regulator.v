// Token bucket for the sink's W beats. The depth is a sixteenth of the share
// (at least one) and the refill is the rest of the share per 1,024 cycles, so
// depth plus refill never exceeds the share. A raised beat still counts
// against the depth until its handshake.
module nd_trace_sink_regulator (
    clk,
    fn_rst_n_clk,
    reg_share,
    reg_take,
    reg_valid_next,
    reg_allow
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input fn_rst_n_clk;
  input [ND_SINK_SHARE_W-1:0] reg_share;
  input reg_take;
  input reg_valid_next;
  output reg_allow;

  localparam integer WIN_W = $clog2(ND_SINK_WINDOW);
  localparam integer TOKEN_W = WIN_W - 4;
  localparam [WIN_W-1:0] SHARE_MIN = 2;
  localparam [TOKEN_W-1:0] DEPTH_MIN = 1;
  localparam [TOKEN_W-1:0] TOKEN_ONE = 1;

  // A share of the whole window or more is not regulated
  wire reg_unlimited = reg_share >= ND_SINK_WINDOW[ND_SINK_SHARE_W-1:0];
  wire [WIN_W-1:0] share_low = reg_share[WIN_W-1:0];
  wire [WIN_W-1:0] share_eff = (share_low < SHARE_MIN) ? SHARE_MIN : share_low;
  wire [TOKEN_W-1:0] depth_raw = share_eff[WIN_W-1:4];
  wire [TOKEN_W-1:0] depth = (depth_raw < DEPTH_MIN) ? DEPTH_MIN : depth_raw;
  wire [WIN_W-1:0] refill = share_eff - {{(WIN_W - TOKEN_W) {1'b0}}, depth};

  reg [WIN_W-1:0] reg_acc_q;
  reg [TOKEN_W-1:0] reg_tokens_q;

  // Fractional refill, exactly `refill` tokens in any 1,024 cycles
  wire [WIN_W:0] acc_sum = {1'b0, reg_acc_q} + {1'b0, refill};
  wire refill_tick = acc_sum[WIN_W];

  // Room left once the beat on the bus is counted
  wire [TOKEN_W-1:0] tokens_left = reg_tokens_q - {{(TOKEN_W - 1) {1'b0}}, reg_take};
  wire [TOKEN_W-1:0] room = depth - {{(TOKEN_W - 1) {1'b0}}, reg_valid_next};
  wire [TOKEN_W-1:0] tokens_fill = (refill_tick && (tokens_left < room)) ? tokens_left + TOKEN_ONE :
       tokens_left;
  wire [TOKEN_W-1:0] tokens_nxt = (tokens_fill > room) ? room : tokens_fill;

  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      reg_acc_q <= {WIN_W{1'b0}};
      reg_tokens_q <= {TOKEN_W{1'b0}};
    end else if (reg_unlimited) begin
      reg_acc_q <= {WIN_W{1'b0}};
      reg_tokens_q <= {TOKEN_W{1'b0}};
    end else begin
      reg_acc_q <= acc_sum[WIN_W-1:0];
      reg_tokens_q <= tokens_nxt;
    end
  end

  assign reg_allow = reg_unlimited | (reg_tokens_q != {TOKEN_W{1'b0}});

endmodule
