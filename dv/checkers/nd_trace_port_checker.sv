// Pin protocol, record redaction and counts of the trace port, bound into every instance
module nd_trace_port_checker (
    input logic        clk,
    input logic        dbg_rst_n_clk,
    input logic        prt_rst_n,
    input logic        prt_clear,
    input logic        sec_dbg_en,
    input logic        stg_avail,
    input logic        prt_fetch_req,
    input logic        prt_fetch_gnt,
    input logic        rdr_push,
    input logic [63:0] rdr_data,
    input logic [63:0] fifo_wr_data,
    input logic [15:0] rec_held,
    input logic [31:0] prt_held,
    input logic [31:0] prt_lost,
    input logic        trc_clk,
    input logic        out_rst_n_clk,
    input logic [ 2:0] out_width,
    input logic        fifo_rd_valid,
    input logic        fifo_rd_ready,
    input logic [64:0] fifo_rd_data,
    input logic [15:0] trc_data,
    input logic        trc_valid,
    input logic        trc_start
);

  localparam logic [31:0] CNT_MAX = '1;
  localparam int STOP_CYCLES = 64;

  // Transfer position on the pins, as sampled at each trc_clk edge
  logic [5:0] last_xfer;
  logic [4:0] pin_width;
  logic [15:0] pin_mask;
  logic [5:0] chk_xfer;
  logic chk_first;
  logic chk_start;
  logic [63:0] chk_word;
  logic [63:0] chk_rest;
  wire fifo_pop = fifo_rd_valid && fifo_rd_ready;

  // The pins are unknown until the port side has seen a reset, and the clk
  // side until the port reset has fallen once, so both wait for it.
  logic trc_live = 1'b0;
  logic clk_seen = 1'b0;
  wire clk_live = clk_seen && prt_rst_n;

  always_ff @(posedge trc_clk) if (!out_rst_n_clk) trc_live <= 1'b1;
  always_ff @(posedge clk) if (!prt_rst_n) clk_seen <= 1'b1;

  always_comb begin
    pin_width = 5'd1 << out_width;
    last_xfer = 6'd63 >> out_width;
    pin_mask  = ~(16'hFFFF << pin_width);
    chk_rest  = chk_word >> (7'(chk_xfer) * 7'(pin_width));
  end

  always_ff @(posedge trc_clk) begin
    if (!trc_valid || chk_xfer == last_xfer) chk_xfer <= 6'd0;
    else chk_xfer <= chk_xfer + 6'd1;
    if (!out_rst_n_clk) chk_first <= 1'b1;
    else if (trc_valid) chk_first <= 1'b0;
    if (fifo_pop) begin
      chk_word  <= fifo_rd_data[63:0];
      chk_start <= fifo_rd_data[64];
    end
  end

  // a word leaves in consecutive transfers unless the port side resets
  a_word_whole :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer != last_xfer && out_rst_n_clk |=> trc_valid);

  // the word the FIFO holds at a word boundary goes out at once
  a_no_idle_gap :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    (!trc_valid || chk_xfer == last_xfer) && fifo_rd_valid && out_rst_n_clk |=> trc_valid);

  a_pop_first :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    fifo_pop |=> trc_valid && chk_xfer == 6'd0);

  a_pin_data :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid |-> trc_data == (chk_rest[15:0] & pin_mask));

  a_start_first :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    trc_start |-> trc_valid && chk_xfer == 6'd0);

  a_start_flag :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == 6'd0 |-> trc_start == chk_start);

  a_block_after_reset :
  assert property (@(posedge trc_clk) disable iff (!trc_live) trc_valid && chk_first |-> trc_start);

  a_idle_low :
  assert property (@(posedge trc_clk) disable iff (!trc_live)
    !trc_valid |-> trc_data == 16'd0 && !trc_start);

  a_unused_low :
  assert property (@(posedge trc_clk) disable iff (!trc_live) (trc_data & ~pin_mask) == 16'd0);

  a_width_held :
  assert property (@(posedge trc_clk) disable iff (!trc_live) out_rst_n_clk |=> $stable(out_width));

  a_width_range :
  assert property (@(posedge trc_clk) disable iff (!trc_live) out_width <= 3'd4);

  // Records as the reader pushes them
  logic [1:0] chk_left;
  logic chk_drop;
  logic chk_base;
  logic [3:0] chk_port;
  logic [15:0] chk_held;

  wire [3:0] hdr_type = rdr_data[3:0];
  wire [3:0] hdr_port = rdr_data[7:4];
  wire [1:0] hdr_nwords = rdr_data[9:8];
  wire hdr_secure = rdr_data[10];
  wire [28:0] hdr_tail = rdr_data[63:35];
  wire hdr_compact = hdr_type == 4'd1;
  wire hdr_full = hdr_type == 4'd2;
  wire hdr_base = (hdr_full && !rdr_data[13]) || hdr_type == 4'd3;
  wire chk_edge = chk_left == 2'd0;
  wire out_zero = fifo_wr_data[63:0] == 64'd0;
  wire hdr_push = rdr_push && chk_edge;
  wire hdr_replaced = hdr_push && out_zero && rdr_data != 64'd0;
  wire rec_drop = chk_edge ? hdr_replaced : chk_drop;
  wire rec_base = chk_edge ? hdr_base : chk_base;
  wire [3:0] rec_port = chk_edge ? hdr_port : chk_port;
  wire rec_last = chk_edge ? hdr_nwords == 2'd0 : chk_left == 2'd1;
  wire base_sent = rdr_push && rec_last && !rec_drop && rec_base;

  always_ff @(posedge clk or negedge prt_rst_n) begin
    if (!prt_rst_n) begin
      chk_left <= 2'd0;
      chk_drop <= 1'b0;
      chk_base <= 1'b0;
      chk_port <= 4'd0;
    end else if (rdr_push) begin
      if (chk_edge) begin
        chk_left <= hdr_nwords;
        chk_drop <= hdr_replaced;
        chk_base <= hdr_base;
        chk_port <= hdr_port;
      end else begin
        chk_left <= chk_left - 2'd1;
      end
    end
  end

  // The bit of a port is set by a replaced record and by every CLEAR, and
  // cleared by the last word of a full record without REDACTED or a loss
  // record that went out whole. Only the debug reset clears every bit.
  always_ff @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      chk_held <= 16'd0;
    end else if (prt_clear) begin
      chk_held <= 16'hFFFF;
    end else if (hdr_replaced) begin
      chk_held[hdr_port] <= 1'b1;
    end else if (base_sent) begin
      chk_held[rec_port] <= 1'b0;
    end
  end

  // a header either passes or becomes a zero word
  a_header_whole :
  assert property (@(posedge clk) disable iff (!clk_live)
    hdr_push |-> out_zero || fifo_wr_data[63:0] == rdr_data);

  // a replaced record is zero to its end, any other passes unchanged
  a_replaced_zero :
  assert property (@(posedge clk) disable iff (!clk_live)
    rdr_push && !chk_edge && chk_drop |-> out_zero);

  a_kept_whole :
  assert property (@(posedge clk) disable iff (!clk_live)
    rdr_push && !chk_edge && !chk_drop |-> fifo_wr_data[63:0] == rdr_data);

  a_secure_replaced :
  assert property (@(posedge clk) disable iff (!clk_live)
    hdr_push && hdr_secure && !sec_dbg_en |-> out_zero);

  a_held_replaced :
  assert property (@(posedge clk) disable iff (!clk_live)
    hdr_push && hdr_compact && chk_held[hdr_port] |-> out_zero);

  a_replace_reason :
  assert property (@(posedge clk) disable iff (!clk_live)
    hdr_replaced |-> (hdr_secure && !sec_dbg_en) || (hdr_compact && chk_held[hdr_port]));

  a_base_clears :
  assert property (@(posedge clk) disable iff (!clk_live) base_sent |=> !rec_held[$past(rec_port)]);

  // the rule state of the design agrees between records
  a_held_state :
  assert property (@(posedge clk) disable iff (!clk_live) chk_edge |-> rec_held == chk_held);

  // Counts only grow, by one per replaced record and by the loss count of
  // a replaced full record, and saturate
  logic [31:0] exp_held;
  logic [31:0] exp_lost;
  logic [32:0] lost_sum;
  assign lost_sum = {1'b0, prt_lost} + {4'd0, hdr_tail};

  always_ff @(posedge clk or negedge prt_rst_n) begin
    if (!prt_rst_n) begin
      exp_held <= 32'd0;
      exp_lost <= 32'd0;
    end else begin
      exp_held <= prt_held;
      exp_lost <= prt_lost;
      if (hdr_replaced && prt_held != CNT_MAX) exp_held <= prt_held + 32'd1;
      if (hdr_replaced && hdr_full) exp_lost <= lost_sum[32] ? CNT_MAX : lost_sum[31:0];
    end
  end

  a_held_count :
  assert property (@(posedge clk) disable iff (!clk_live) prt_held == exp_held);

  a_lost_count :
  assert property (@(posedge clk) disable iff (!clk_live) prt_lost == exp_lost);

  // Reader
  a_fetch_spacing :
  assert property (@(posedge clk) prt_fetch_req && prt_fetch_gnt |=> !prt_fetch_req);

  a_fetch_reset :
  assert property (@(posedge clk) !prt_rst_n |-> !prt_fetch_req);

  // A trc_clk level held over many clk cycles is a stopped clock
  logic trc_level_q;
  logic [7:0] trc_still;
  always_ff @(posedge clk) begin
    trc_level_q <= trc_clk;
    if (trc_clk != trc_level_q) trc_still <= 8'd0;
    else if (trc_still != 8'hFF) trc_still <= trc_still + 8'd1;
  end

  // cover points
  c_width_1 :
  cover property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == last_xfer && out_width == 3'd0);

  c_width_2 :
  cover property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == last_xfer && out_width == 3'd1);

  c_width_4 :
  cover property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == last_xfer && out_width == 3'd2);

  c_width_8 :
  cover property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == last_xfer && out_width == 3'd3);

  c_width_16 :
  cover property (@(posedge trc_clk) disable iff (!trc_live)
    trc_valid && chk_xfer == last_xfer && out_width == 3'd4);

  c_secure_replaced :
  cover property (@(posedge clk) disable iff (!clk_live) hdr_push && hdr_secure && !sec_dbg_en);

  c_held_replaced :
  cover property (@(posedge clk) disable iff (!clk_live)
    hdr_push && hdr_compact && chk_held[hdr_port] && !(hdr_secure && !sec_dbg_en));

  c_held_released :
  cover property (@(posedge clk) disable iff (!clk_live) base_sent && chk_held[rec_port]);

  c_clear_staged :
  cover property (@(posedge clk) prt_clear && stg_avail);

  c_stopped_mid_word :
  cover property (@(posedge clk)
    trc_still == 8'(STOP_CYCLES) && trc_valid && chk_xfer != last_xfer);

endmodule

bind nd_trace_port nd_trace_port_checker u_port_checker (
    .clk          (clk),
    .dbg_rst_n_clk(dbg_rst_n_clk),
    .prt_rst_n    (prt_rst_n),
    .prt_clear    (prt_clear),
    .sec_dbg_en   (sec_dbg_en),
    .stg_avail    (stg_avail),
    .prt_fetch_req(prt_fetch_req),
    .prt_fetch_gnt(prt_fetch_gnt),
    .rdr_push     (rdr_push),
    .rdr_data     (rdr_data_q),
    .fifo_wr_data (fifo_wr_data[63:0]),
    .rec_held     (rec_held_q),
    .prt_held     (prt_held_q),
    .prt_lost     (prt_lost_q),
    .trc_clk      (trc_clk),
    .out_rst_n_clk(u_out.out_rst_n_clk),
    .out_width    (u_out.out_width_q),
    .fifo_rd_valid(fifo_rd_valid),
    .fifo_rd_ready(fifo_rd_ready),
    .fifo_rd_data (fifo_rd_data),
    .trc_data     (trc_data),
    .trc_valid    (trc_valid),
    .trc_start    (trc_start)
);
