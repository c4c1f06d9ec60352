// Clock side of the trace port. In stream mode the reader fetches every staged
// word from the sink RAM in order, at most one every second cycle, and pushes
// it with its block-start flag into a four-word FIFO that crosses to trc_clk.
// At push the reader follows the record boundaries and replaces whole records
// with zero words when they carry secure content without secure debug, or
// when they are compact records of a port whose delta base was replaced.
module nd_trace_port (
    clk,
    dbg_rst_n_clk,
    prt_clear,
    cfg_stream,
    cfg_width,
    sec_dbg_en,
    stg_avail,
    stg_idx,
    prt_fetch_req,
    prt_fetch_gnt,
    ram_rdata_even,
    ram_rdata_odd,
    prt_idle,
    prt_held,
    prt_lost,
    trc_clk,
    trc_clk_out,
    trc_data,
    trc_valid,
    trc_start
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = 32;
  localparam integer PORTS = 16;
  localparam integer PORT_W = 4;
  // At most the FIFO words and the one on the pins are pushed but not yet
  // out, so one bit more than the FIFO index tells idle from busy.
  localparam integer COUNT_W = ND_TRC_FIFO_DEPTH_W + 1;
  localparam integer FIFO_W = ND_REC_WORD_W + 1;
  localparam integer BLOCK_W = $clog2(ND_BLOCK_WORDS);
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_ONE = 32'd1;

  input clk;
  input dbg_rst_n_clk;
  input prt_clear;
  input cfg_stream;
  input [ND_TRC_WIDTH_W-1:0] cfg_width;
  input sec_dbg_en;
  input stg_avail;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bank and the position in the block matter here
  input [ND_BUF_ADDR_W-1:0] stg_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  output prt_fetch_req;
  input prt_fetch_gnt;
  input [ND_REC_WORD_W-1:0] ram_rdata_even;
  input [ND_REC_WORD_W-1:0] ram_rdata_odd;
  output prt_idle;
  output [CNT_W-1:0] prt_held;
  output [CNT_W-1:0] prt_lost;
  input trc_clk;
  output trc_clk_out;
  output [ND_TRC_PINS-1:0] trc_data;
  output trc_valid;
  output trc_start;

  // Port reset
  reg prt_rst_n;

  // Reader
  reg rdr_open_q;
  reg rdr_fetch_q;
  reg rdr_bank_q;
  reg rdr_block_q;
  reg rdr_full_q;
  reg rdr_start_q;
  reg [ND_REC_WORD_W-1:0] rdr_data_q;

  // Records and counts
  reg [1:0] rec_left_q;
  reg rec_drop_q;
  reg [PORTS-1:0] rec_held_q;
  reg [CNT_W-1:0] prt_held_q;
  reg [CNT_W-1:0] prt_lost_q;
  reg [COUNT_W-1:0] push_words_q;

  wire fifo_wr_ready;
  wire fifo_rd_valid;
  wire fifo_rd_ready;
  wire [FIFO_W-1:0] fifo_rd_data;
  wire out_rst_n;
  wire [COUNT_W-1:0] out_words_gray;
  wire [COUNT_W-1:0] out_words_sync;

  // Low for the cycle after an accepted CLEAR and through a debug reset
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      prt_rst_n <= 1'b0;
    end else begin
      prt_rst_n <= ~prt_clear;
    end
  end

  // Reader
  wire rdr_push = rdr_full_q & fifo_wr_ready;
  wire fetch_go = prt_fetch_req & prt_fetch_gnt;

  // Fetch only if the read data register is free by the edge the data
  // arrives, so a word in the register is never overwritten.
  wire rdr_free = ~rdr_full_q | fifo_wr_ready;

  assign prt_fetch_req = rdr_open_q & cfg_stream & stg_avail & ~rdr_fetch_q & rdr_free;

  // The open flop keeps the request low while the port reset is low, so the
  // reset net is never used as data.
  always @(posedge clk or negedge prt_rst_n) begin
    if (!prt_rst_n) begin
      rdr_open_q  <= 1'b0;
      rdr_fetch_q <= 1'b0;
      rdr_bank_q  <= 1'b0;
      rdr_block_q <= 1'b0;
      rdr_full_q  <= 1'b0;
      rdr_start_q <= 1'b0;
    end else begin
      rdr_open_q  <= 1'b1;
      rdr_fetch_q <= fetch_go;
      if (fetch_go) begin
        rdr_bank_q  <= stg_idx[0];
        rdr_block_q <= stg_idx[BLOCK_W-1:0] == {BLOCK_W{1'b0}};
      end
      if (rdr_fetch_q) begin
        rdr_full_q  <= 1'b1;
        rdr_start_q <= rdr_block_q;
      end else if (rdr_push) begin
        rdr_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rdr_fetch_q) begin
      rdr_data_q <= rdr_bank_q ? ram_rdata_odd : ram_rdata_even;
    end
  end

  // Header fields
  wire rec_edge = rec_left_q == 2'd0;
  wire [ND_REC_TYPE_W-1:0] hdr_type = rdr_data_q[ND_REC_TYPE_LSB+:ND_REC_TYPE_W];
  wire [PORT_W-1:0] hdr_port = rdr_data_q[ND_REC_PORT_LSB+:PORT_W];
  wire [1:0] hdr_nwords = rdr_data_q[ND_REC_NWORDS_LSB+:2];
  wire hdr_secure = rdr_data_q[ND_REC_SECURE];
  wire [ND_REC_TAIL_W-1:0] hdr_tail = rdr_data_q[ND_REC_TAIL_LSB+:ND_REC_TAIL_W];
  wire hdr_compact = hdr_type == ND_REC_COMPACT;
  wire hdr_redacted = rdr_data_q[ND_REC_REDACTED];
  wire hdr_full = hdr_type == ND_REC_FULL;

  // A redacted full record carries no address, so it cannot release a port
  // whose address base went out replaced.
  wire hdr_base = (hdr_full & ~hdr_redacted) | (hdr_type == ND_REC_LOSS);

  // A pad word is a one-word record with nothing to replace, so no zero test
  // is needed at the boundary.
  wire hdr_replace = (hdr_secure & ~sec_dbg_en) | (hdr_compact & rec_held_q[hdr_port]);
  wire word_drop = rec_edge ? hdr_replace : rec_drop_q;
  wire [FIFO_W-1:0] fifo_wr_data = {rdr_start_q, rdr_data_q & {ND_REC_WORD_W{~word_drop}}};

  // Saturating counts, summed ahead of the decision
  wire [CNT_W:0] held_sum = {1'b0, prt_held_q} + {1'b0, CNT_ONE};
  wire [CNT_W:0] lost_sum = {1'b0, prt_lost_q} + {{(CNT_W - ND_REC_TAIL_W + 1) {1'b0}}, hdr_tail};
  wire count_held = rdr_push & rec_edge & hdr_replace;
  wire count_lost = count_held & hdr_full;
  wire base_sent = rdr_push & rec_edge & ~hdr_replace & hdr_base;

  always @(posedge clk or negedge prt_rst_n) begin
    if (!prt_rst_n) begin
      rec_left_q   <= 2'd0;
      rec_drop_q   <= 1'b0;
      prt_held_q   <= {CNT_W{1'b0}};
      prt_lost_q   <= {CNT_W{1'b0}};
      push_words_q <= {COUNT_W{1'b0}};
    end else begin
      if (rdr_push) begin
        rec_left_q   <= rec_edge ? hdr_nwords : rec_left_q - 2'd1;
        push_words_q <= push_words_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
      if (rdr_push && rec_edge) begin
        rec_drop_q <= hdr_replace;
      end
      if (count_held) begin
        prt_held_q <= held_sum[CNT_W] ? CNT_MAX : held_sum[CNT_W-1:0];
      end
      if (count_lost) begin
        prt_lost_q <= lost_sum[CNT_W] ? CNT_MAX : lost_sum[CNT_W-1:0];
      end
    end
  end

  // Every port is held after a CLEAR, because records still in the funnel
  // can be compact against records that the CLEAR discarded. The bits take
  // only the debug reset, so the port reset after a CLEAR leaves them set.
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      rec_held_q <= {PORTS{1'b0}};
    end else if (prt_clear) begin
      rec_held_q <= {PORTS{1'b1}};
    end else if (count_held) begin
      rec_held_q[hdr_port] <= 1'b1;
    end else if (base_sent) begin
      rec_held_q[hdr_port] <= 1'b0;
    end
  end

  assign prt_held = prt_held_q;
  assign prt_lost = prt_lost_q;

  // Crossing to trc_clk
  nd_async_fifo #(
      .WIDTH  (FIFO_W),
      .DEPTH_W(ND_TRC_FIFO_DEPTH_W)
  ) u_fifo (
      .wr_clk  (clk),
      .wr_rst_n(prt_rst_n),
      .wr_valid(rdr_full_q),
      .wr_ready(fifo_wr_ready),
      .wr_data (fifo_wr_data),
      .rd_clk  (trc_clk),
      .rd_rst_n(out_rst_n),
      .rd_valid(fifo_rd_valid),
      .rd_ready(fifo_rd_ready),
      .rd_data (fifo_rd_data)
  );

  nd_trace_port_out u_out (
      .trc_clk       (trc_clk),
      .prt_rst_n     (prt_rst_n),
      .cfg_width     (cfg_width),
      .out_rst_n     (out_rst_n),
      .fifo_valid    (fifo_rd_valid),
      .fifo_ready    (fifo_rd_ready),
      .fifo_data     (fifo_rd_data),
      .out_words_gray(out_words_gray),
      .trc_data      (trc_data),
      .trc_valid     (trc_valid),
      .trc_start     (trc_start)
  );

  nd_clk_buf u_clk_buf (
      .clk_in (trc_clk),
      .clk_out(trc_clk_out)
  );

  // Idle once the pins have sent every word pushed
  nd_sync #(
      .WIDTH (COUNT_W),
      .STAGES(2)
  ) u_words_sync (
      .clk  (clk),
      .rst_n(prt_rst_n),
      .d    (out_words_gray),
      .q    (out_words_sync)
  );

  wire [COUNT_W-1:0] push_words_gray = push_words_q ^ (push_words_q >> 1);

  assign prt_idle = ~rdr_fetch_q & ~rdr_full_q & (push_words_gray == out_words_sync);

endmodule
