// Framer of the trace sink. It takes one word per cycle from the funnel,
// decides the pad words that keep records inside 64-word blocks and close an
// open burst in memory mode, and queues words and pad runs for the writer.
// It also owns the trigger count and the states that stop taking words.
module nd_trace_sink_framer (
    clk,
    dbg_rst_n_clk,
    fn_valid,
    fn_data,
    fn_sop,
    fn_eop,
    fn_secure,
    snk_ready,
    trace_trigger,
    cfg_enable,
    cfg_mem_mode,
    cfg_stream,
    cfg_buf_stop,
    cfg_post_trig,
    stg_error,
    snk_clear,
    flush_write,
    que_pop,
    que_valid,
    que_data,
    que_pads,
    que_word,
    que_sec,
    frm_flush_req,
    frm_trig,
    frm_frozen,
    frm_full
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = 22;
  localparam integer PAD_W = 4;
  localparam integer CNT_W = 32;
  localparam integer BLOCK_W = $clog2(ND_BLOCK_WORDS);
  localparam integer BEAT_W = $clog2(ND_SINK_BURST_BEATS);
  localparam integer BUF_LAST_FIT_N = ND_BUF_WORDS - ND_REC_MAX_WORDS;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [IDX_W-1:0] BUF_LAST_FIT = BUF_LAST_FIT_N[IDX_W-1:0];
  localparam [BLOCK_W:0] BLOCK_WORDS = ND_BLOCK_WORDS[BLOCK_W:0];

  input clk;
  input dbg_rst_n_clk;
  input fn_valid;
  input [ND_REC_WORD_W-1:0] fn_data;
  input fn_sop;
  input fn_eop;
  input fn_secure;
  output snk_ready;
  input trace_trigger;
  input cfg_enable;
  input cfg_mem_mode;
  input cfg_stream;
  input cfg_buf_stop;
  input [CNT_W-1:0] cfg_post_trig;
  input stg_error;
  input snk_clear;
  input flush_write;
  input que_pop;
  output que_valid;
  output [ND_REC_WORD_W-1:0] que_data;
  output [PAD_W-1:0] que_pads;
  output que_word;
  output que_sec;
  output frm_flush_req;
  output frm_trig;
  output frm_frozen;
  output frm_full;

  reg [IDX_W-1:0] frm_idx_q;
  reg frm_in_rec_q;
  reg frm_discard_q;
  reg st_trig_q;
  reg st_frozen_q;
  reg st_full_q;
  reg [CNT_W-1:0] post_count_q;
  reg flush_req_q;

  // Queue to the writer, two entries
  reg [ND_REC_WORD_W-1:0] que_data_q[0:1];
  reg [PAD_W-1:0] que_pads_q[0:1];
  reg [1:0] que_word_q;
  reg [1:0] que_sec_q;
  reg que_wptr_q;
  reg que_rptr_q;
  reg [1:0] que_count_q;

  // Decisions
  wire frm_edge = ~frm_in_rec_q & ~frm_discard_q;
  wire post_done = st_trig_q & (post_count_q >= cfg_post_trig);
  wire buf_no_fit = cfg_buf_stop & (frm_idx_q > BUF_LAST_FIT);
  wire que_room = que_count_q != 2'd2;
  wire burst_open = frm_idx_q[BEAT_W-1:0] != {BEAT_W{1'b0}};
  wire pad_want = cfg_mem_mode & burst_open & (flush_req_q | ~cfg_enable | post_done);
  wire frm_run = cfg_enable & ~st_frozen_q & ~st_full_q & ~post_done & ~buf_no_fit & ~flush_req_q;
  wire frm_accept = ~frm_discard_q & que_room & ~stg_error & (frm_in_rec_q | frm_run);
  wire frm_take = fn_valid & frm_accept;
  wire frm_drop = fn_valid & frm_discard_q;
  wire frm_pad = que_room & ~stg_error & frm_edge & pad_want;
  wire [PAD_W-1:0] pad_burst = ND_SINK_BURST_BEATS[PAD_W-1:0] - frm_idx_q[PAD_W-1:0];
  wire trig_now = trace_trigger & cfg_enable & ~st_trig_q;

  // Pad to the block end when the record would cross it
  wire [BLOCK_W-1:0] blk_pos = frm_idx_q[BLOCK_W-1:0];
  wire [BLOCK_W:0] rec_words = {{(BLOCK_W - 1) {1'b0}}, fn_data[ND_REC_NWORDS_LSB+:2]} + 1'b1;
  wire rec_cross = ({1'b0, blk_pos} + rec_words) > BLOCK_WORDS;
  wire [PAD_W-1:0] blk_rest = {PAD_W{1'b0}} - blk_pos[PAD_W-1:0];
  wire [PAD_W-1:0] pad_block = (fn_sop & rec_cross) ? blk_rest : {PAD_W{1'b0}};

  wire que_push = frm_take | frm_pad;
  wire [PAD_W-1:0] push_pads = frm_take ? pad_block : pad_burst;
  wire [IDX_W-1:0] frm_step = {{(IDX_W - PAD_W) {1'b0}}, push_pads} +
       {{(IDX_W - 1) {1'b0}}, frm_take};

  // A CLEAR in stream mode can come in mid-record. The rest of that record is
  // still taken from the funnel, because the funnel cannot cut it, and dropped
  // here. The flag survives further clears for the same reason.
  wire discard_next = (frm_discard_q & ~(frm_drop & fn_eop)) |
       (snk_clear & cfg_stream & frm_in_rec_q & ~(frm_take & fn_eop));
  wire que_flush = snk_clear & cfg_stream;

  // Framer state
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      frm_idx_q <= {IDX_W{1'b0}};
      frm_in_rec_q <= 1'b0;
      frm_discard_q <= 1'b0;
      st_trig_q <= 1'b0;
      post_count_q <= {CNT_W{1'b0}};
      st_frozen_q <= 1'b0;
      st_full_q <= 1'b0;
      flush_req_q <= 1'b0;
    end else if (snk_clear) begin
      frm_idx_q <= {IDX_W{1'b0}};
      frm_in_rec_q <= 1'b0;
      frm_discard_q <= discard_next;
      st_trig_q <= 1'b0;
      post_count_q <= {CNT_W{1'b0}};
      st_frozen_q <= 1'b0;
      st_full_q <= 1'b0;
      flush_req_q <= 1'b0;
    end else begin
      frm_discard_q <= discard_next;
      if (que_push) begin
        frm_idx_q <= frm_idx_q + frm_step;
      end
      if (frm_take) begin
        frm_in_rec_q <= ~fn_eop;
      end
      if (trig_now) begin
        st_trig_q <= 1'b1;
        post_count_q <= {CNT_W{1'b0}};
      end else if (frm_take && st_trig_q && (post_count_q != CNT_MAX)) begin
        post_count_q <= post_count_q + 1'b1;
      end
      if (frm_edge && post_done && !stg_error && (!cfg_mem_mode || !burst_open)) begin
        st_frozen_q <= 1'b1;
      end
      if (frm_edge && buf_no_fit && cfg_enable) begin
        st_full_q <= 1'b1;
      end
      if (flush_write) begin
        flush_req_q <= 1'b1;
      end else if (frm_edge && (!cfg_mem_mode || !burst_open || frm_pad || stg_error)) begin
        flush_req_q <= 1'b0;
      end
    end
  end

  // Queue
  always @(posedge clk) begin
    if (que_push) begin
      que_data_q[que_wptr_q] <= fn_data;
      que_pads_q[que_wptr_q] <= push_pads;
      que_word_q[que_wptr_q] <= frm_take;
      que_sec_q[que_wptr_q]  <= fn_secure;
    end
  end

  always @(posedge clk) begin
    if (!dbg_rst_n_clk || que_flush) begin
      que_wptr_q  <= 1'b0;
      que_rptr_q  <= 1'b0;
      que_count_q <= 2'd0;
    end else begin
      if (que_push) begin
        que_wptr_q <= ~que_wptr_q;
      end
      if (que_pop) begin
        que_rptr_q <= ~que_rptr_q;
      end
      que_count_q <= que_count_q + {1'b0, que_push} - {1'b0, que_pop};
    end
  end

  assign snk_ready = frm_accept | frm_discard_q;
  assign que_valid = que_count_q != 2'd0;
  assign que_data = que_data_q[que_rptr_q];
  assign que_pads = que_pads_q[que_rptr_q];
  assign que_word = que_word_q[que_rptr_q];
  assign que_sec = que_sec_q[que_rptr_q];
  assign frm_flush_req = flush_req_q;
  assign frm_trig = st_trig_q;
  assign frm_frozen = st_frozen_q;
  assign frm_full = st_full_q;

endmodule
