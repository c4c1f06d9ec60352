// Pin side of the trace port, clocked by trc_clk. A word popped from the
// crossing FIFO goes into a 64-bit shift register and leaves in 64/W
// consecutive transfers, least significant bits first, and the next word is
// popped at the edge that drives its first transfer. Every word whose last
// transfer has been driven is counted on a Gray counter that the clk side
// compares with its own push count.
module nd_trace_port_out (
    trc_clk,
    prt_rst_n,
    cfg_width,
    out_rst_n,
    fifo_valid,
    fifo_ready,
    fifo_data,
    out_words_gray,
    trc_data,
    trc_valid,
    trc_start
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = ND_TRC_FIFO_DEPTH_W + 1;
  localparam integer LEFT_W = 6;
  localparam [ND_TRC_WIDTH_W-1:0] WIDTH_MAX = 3'd4;
  localparam [LEFT_W-1:0] LEFT_ONE = 6'd1;

  input trc_clk;
  input prt_rst_n;
  input [ND_TRC_WIDTH_W-1:0] cfg_width;
  output out_rst_n;
  input fifo_valid;
  output fifo_ready;
  input [ND_REC_WORD_W:0] fifo_data;
  output [COUNT_W-1:0] out_words_gray;
  output [ND_TRC_PINS-1:0] trc_data;
  output trc_valid;
  output trc_start;

  wire out_rst_n_clk;
  // nothing here follows the port reset combinationally
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_rst_n_gate;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ND_TRC_WIDTH_W-1:0] out_width_q;
  // bit 0 goes to the pins at the load and is never shifted
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ND_REC_WORD_W-1:0] out_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEFT_W-1:0] out_left_q;
  reg [ND_TRC_PINS-1:0] out_data_q;
  reg out_valid_q;
  reg out_start_q;
  reg [COUNT_W-1:0] out_words_q;
  reg [COUNT_W-1:0] out_words_gray_q;

  // Port reset into trc_clk
  nd_rst_sync u_rst_sync (
      .clk           (trc_clk),
      .rst_n_in      (prt_rst_n),
      .rst_n_out     (out_rst_n),
      .rst_n_gate_out(out_rst_n_gate),
      .rst_n_clk_out (out_rst_n_clk)
  );

  // Width decode
  reg [  ND_TRC_PINS-1:0] pin_mask;
  reg [ND_REC_WORD_W-1:0] shift_next;
  always @(*) begin
    case (out_width_q)
      3'd0: begin
        pin_mask   = 16'h0001;
        shift_next = {1'b0, out_shift_q[ND_REC_WORD_W-1:1]};
      end
      3'd1: begin
        pin_mask   = 16'h0003;
        shift_next = {2'b0, out_shift_q[ND_REC_WORD_W-1:2]};
      end
      3'd2: begin
        pin_mask   = 16'h000F;
        shift_next = {4'b0, out_shift_q[ND_REC_WORD_W-1:4]};
      end
      3'd3: begin
        pin_mask   = 16'h00FF;
        shift_next = {8'b0, out_shift_q[ND_REC_WORD_W-1:8]};
      end
      default: begin
        pin_mask   = 16'hFFFF;
        shift_next = {16'b0, out_shift_q[ND_REC_WORD_W-1:16]};
      end
    endcase
  end

  // A new word is due when the pins are idle or carry the last transfer
  wire word_more = out_valid_q & (out_left_q != {LEFT_W{1'b0}});
  wire word_load = out_rst_n_clk & ~word_more & fifo_valid;
  wire word_done = out_rst_n_clk & out_valid_q & (out_left_q == LEFT_ONE);
  wire [LEFT_W-1:0] word_transfers = {LEFT_W{1'b1}} >> out_width_q;

  assign fifo_ready = out_rst_n_clk & ~word_more;

  // The width copy only loads while the port side is held in reset, so a
  // word in flight at a CLEAR finishes at the old width. Codes above 4 act
  // as 4.
  always @(posedge trc_clk) begin
    if (!out_rst_n_clk) begin
      out_width_q <= (cfg_width > WIDTH_MAX) ? WIDTH_MAX : cfg_width;
      out_left_q  <= {LEFT_W{1'b0}};
      out_data_q  <= {ND_TRC_PINS{1'b0}};
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
    end else if (word_more) begin
      out_shift_q <= shift_next;
      out_left_q  <= out_left_q - LEFT_ONE;
      out_data_q  <= shift_next[ND_TRC_PINS-1:0] & pin_mask;
      out_start_q <= 1'b0;
    end else if (word_load) begin
      out_shift_q <= fifo_data[ND_REC_WORD_W-1:0];
      out_left_q  <= word_transfers;
      out_data_q  <= fifo_data[ND_TRC_PINS-1:0] & pin_mask;
      out_valid_q <= 1'b1;
      out_start_q <= fifo_data[ND_REC_WORD_W];
    end else begin
      out_data_q  <= {ND_TRC_PINS{1'b0}};
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
    end
  end

  // Words out, counted when their last transfer is driven
  wire [COUNT_W-1:0] words_next = out_words_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};

  always @(posedge trc_clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      out_words_q <= {COUNT_W{1'b0}};
      out_words_gray_q <= {COUNT_W{1'b0}};
    end else if (word_done) begin
      out_words_q <= words_next;
      out_words_gray_q <= words_next ^ (words_next >> 1);
    end
  end

  assign out_words_gray = out_words_gray_q;
  assign trc_data = out_data_q;
  assign trc_valid = out_valid_q;
  assign trc_start = out_start_q;

endmodule
