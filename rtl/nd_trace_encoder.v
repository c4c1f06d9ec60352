// Trace encoder of one port. Completions of traced transactions wait in a small queue, and each
// cycle the oldest one becomes a compact or a full record that either fits the funnel's free space
// whole or is dropped and counted. Time and address bases move only with records that enter, and
// after any loss every record is full until one enters carrying the loss count. A standalone loss
// record carries a pending count only when nothing of this source is queued, here or in the funnel.
module nd_trace_encoder (
    clk,
    dbg_rst_n,
    fn_rst_n_clk,
    port_index,
    dbg_en,
    sec_dbg_en,
    cfg_filter,
    cfg_trace_data,
    mon_cplw_valid,
    mon_cplw,
    mon_cplr_valid,
    mon_cplr,
    mon_untracked_lost,
    mon_fnrst_lost_valid,
    mon_fnrst_lost_count,
    ts_time,
    snk_sync_req,
    fn_free,
    fn_drop,
    fn_drop_loss,
    enc_rec_valid,
    enc_rec_data,
    enc_rec_nwords_m1,
    enc_rec_secure,
    enc_loss_inc,
    enc_idle
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_FILTERS = ND_NUM_FILTERS;
  localparam integer TIME_W = ND_TIME_W;
  localparam integer TAIL_W = ND_REC_TAIL_W;
  localparam integer LAT_W = 32;
  localparam integer WORD_W = ND_REC_WORD_W;
  localparam integer FREE_W = ND_FIFO_FREE_W;
  localparam integer LOSS_W = ND_LOSS_INC_W;
  localparam [FREE_W-1:0] FIFO_WORDS = ND_FIFO_WORDS[FREE_W-1:0];
  localparam integer REPORT_W = 9;
  localparam integer RUN_W = 8;
  localparam integer QUIET_W = 5;
  localparam [QUIET_W-1:0] QUIET_HOLD = 5'd16;
  localparam [TAIL_W-1:0] TAIL_MAX = {TAIL_W{1'b1}};
  // a pending count, a count given back by the funnel and this cycle's losses, before saturation
  localparam integer SUM_W = TAIL_W + 2;
  localparam integer LOW_W = 10;
  localparam [LOSS_W-1:0] LOSS_INC_MAX = {LOSS_W{1'b1}};
  localparam integer RUN_LAST_VALUE = ND_SYNC_PERIOD - 1;
  localparam [RUN_W-1:0] RUN_LAST = RUN_LAST_VALUE[RUN_W-1:0];

  // queue entry fields
  localparam integer ENT_WRITE = 0;
  localparam integer ENT_SECURE = 1;
  localparam integer ENT_HIDDEN = 2;
  localparam integer ENT_DATA_VALID = 3;
  localparam integer ENT_ID_LSB = 4;
  localparam integer ENT_LEN_LSB = ENT_ID_LSB + ND_ID_W;
  localparam integer ENT_SIZE_LSB = ENT_LEN_LSB + ND_LEN_W;
  localparam integer ENT_BURST_LSB = ENT_SIZE_LSB + ND_SIZE_W;
  localparam integer ENT_RESP_LSB = ENT_BURST_LSB + ND_BURST_W;
  localparam integer ENT_ADDR_LSB = ENT_RESP_LSB + ND_RESP_W;
  localparam integer ENT_DATA_LSB = ENT_ADDR_LSB + ND_ADDR_W;
  localparam integer ENT_DONE_LSB = ENT_DATA_LSB + ND_DATA_W;
  localparam integer ENT_LAT_LSB = ENT_DONE_LSB + TIME_W;
  localparam integer ENTRY_W = ENT_LAT_LSB + LAT_W;

  input clk;
  input dbg_rst_n;
  input fn_rst_n_clk;
  input [ND_PORT_IDX_W-1:0] port_index;
  input dbg_en;
  input sec_dbg_en;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the TRACE_EN bit of each filter is used here, and PROT of a completion is not traced
  input [NUM_FILTERS*ND_FLT_W-1:0] cfg_filter;
  input cfg_trace_data;
  input mon_cplw_valid;
  input [ND_CPL_W-1:0] mon_cplw;
  input mon_cplr_valid;
  input [ND_CPL_W-1:0] mon_cplr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] mon_untracked_lost;
  input mon_fnrst_lost_valid;
  input [6:0] mon_fnrst_lost_count;
  input [TIME_W-1:0] ts_time;
  input snk_sync_req;
  input [FREE_W-1:0] fn_free;
  input [LOSS_W-1:0] fn_drop;
  input [TAIL_W-1:0] fn_drop_loss;
  output enc_rec_valid;
  output [ND_REC_BUS_W-1:0] enc_rec_data;
  output [1:0] enc_rec_nwords_m1;
  output enc_rec_secure;
  output [LOSS_W-1:0] enc_loss_inc;
  output enc_idle;

  integer f;

  // The queue belongs to the functional domain. It is flushed in cycles 2 to L+2 of a functional
  // reset, and its entries and the completions of those cycles count as lost. We take the reset
  // from fn_rst_n_clk into this one flop so that the pointers and loss counts behind it only see
  // clocked changes.
  reg enc_fn_live_q;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) enc_fn_live_q <= 1'b0;
    else enc_fn_live_q <= fn_rst_n_clk;
  end

  wire enc_flush = ~enc_fn_live_q;

  // traced completions
  reg [NUM_FILTERS-1:0] enc_trace_mask;
  always @(*) begin
    for (f = 0; f < NUM_FILTERS; f = f + 1) begin
      enc_trace_mask[f] = cfg_filter[f*ND_FLT_W+ND_FLT_TRACE_EN];
    end
  end

  wire enc_w_traced = mon_cplw_valid & mon_cplw[ND_CPL_TRACKED] & dbg_en &
      (|(mon_cplw[ND_CPL_MATCH_LSB+:NUM_FILTERS] & enc_trace_mask));
  wire enc_r_traced = mon_cplr_valid & mon_cplr[ND_CPL_TRACKED] & dbg_en &
      (|(mon_cplr[ND_CPL_MATCH_LSB+:NUM_FILTERS] & enc_trace_mask));

  wire [TIME_W-1:0] enc_w_lat_wide = mon_cplw[ND_CPL_DONE_LSB+:TIME_W] -
      mon_cplw[ND_CPL_ISSUE_LSB+:TIME_W];
  wire [TIME_W-1:0] enc_r_lat_wide = mon_cplr[ND_CPL_DONE_LSB+:TIME_W] -
      mon_cplr[ND_CPL_ISSUE_LSB+:TIME_W];
  wire [LAT_W-1:0] enc_w_lat = (|enc_w_lat_wide[TIME_W-1:LAT_W]) ? {LAT_W{1'b1}} :
      enc_w_lat_wide[LAT_W-1:0];
  wire [LAT_W-1:0] enc_r_lat = (|enc_r_lat_wide[TIME_W-1:LAT_W]) ? {LAT_W{1'b1}} :
      enc_r_lat_wide[LAT_W-1:0];

  wire [ENTRY_W-1:0] enc_w_entry = {
    enc_w_lat,
    mon_cplw[ND_CPL_DONE_LSB+:TIME_W],
    mon_cplw[ND_CPL_DATA_LSB+:ND_DATA_W],
    mon_cplw[ND_CPL_ADDR_LSB+:ND_ADDR_W],
    mon_cplw[ND_CPL_RESP_LSB+:ND_RESP_W],
    mon_cplw[ND_CPL_BURST_LSB+:ND_BURST_W],
    mon_cplw[ND_CPL_SIZE_LSB+:ND_SIZE_W],
    mon_cplw[ND_CPL_LEN_LSB+:ND_LEN_W],
    mon_cplw[ND_CPL_ID_LSB+:ND_ID_W],
    mon_cplw[ND_CPL_DATA_VALID],
    mon_cplw[ND_CPL_SECURE] & ~sec_dbg_en,
    mon_cplw[ND_CPL_SECURE],
    1'b1
  };
  wire [ENTRY_W-1:0] enc_r_entry = {
    enc_r_lat,
    mon_cplr[ND_CPL_DONE_LSB+:TIME_W],
    mon_cplr[ND_CPL_DATA_LSB+:ND_DATA_W],
    mon_cplr[ND_CPL_ADDR_LSB+:ND_ADDR_W],
    mon_cplr[ND_CPL_RESP_LSB+:ND_RESP_W],
    mon_cplr[ND_CPL_BURST_LSB+:ND_BURST_W],
    mon_cplr[ND_CPL_SIZE_LSB+:ND_SIZE_W],
    mon_cplr[ND_CPL_LEN_LSB+:ND_LEN_W],
    mon_cplr[ND_CPL_ID_LSB+:ND_ID_W],
    mon_cplr[ND_CPL_DATA_VALID],
    mon_cplr[ND_CPL_SECURE] & ~sec_dbg_en,
    mon_cplr[ND_CPL_SECURE],
    1'b0
  };

  // completion queue
  wire enc_head_valid;
  wire [ENTRY_W-1:0] enc_head;
  wire [1:0] enc_head_lost;
  wire [4:0] enc_flush_lost;
  wire enc_queue_empty;
  wire enc_pop;

  nd_trace_encoder_queue #(
      .ENTRY_W(ENTRY_W)
  ) u_queue (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .flush(enc_flush),
      .in_w_valid(enc_w_traced & ~enc_flush),
      .in_w_entry(enc_w_entry),
      .in_r_valid(enc_r_traced & ~enc_flush),
      .in_r_entry(enc_r_entry),
      .pop(enc_pop),
      .head_valid(enc_head_valid),
      .head_entry(enc_head),
      .head_lost(enc_head_lost),
      .flush_lost(enc_flush_lost),
      .queue_empty(enc_queue_empty)
  );

  // record state
  reg [TIME_W-1:0] enc_time_base_q;
  reg [ND_ADDR_W-1:0] enc_addr_base_q;
  reg enc_base_secure_q;
  reg enc_addr_known_q;
  reg enc_first_q;
  reg enc_need_full_q;
  reg enc_sync_q;
  reg enc_sec_q;
  reg [RUN_W-1:0] enc_run_q;
  reg [TAIL_W-1:0] enc_loss_q;
  reg [TAIL_W-1:0] enc_back_q;
  reg [QUIET_W-1:0] enc_quiet_q;
  reg enc_rec_valid_q;
  reg [ND_REC_BUS_W-1:0] enc_rec_data_q;
  reg [1:0] enc_rec_nwords_m1_q;
  reg enc_rec_secure_q;

  // head fields
  wire enc_h_write = enc_head[ENT_WRITE];
  wire enc_h_secure = enc_head[ENT_SECURE];
  wire enc_h_hidden = enc_head[ENT_HIDDEN];
  wire enc_h_data_valid = enc_head[ENT_DATA_VALID];
  wire [ND_ID_W-1:0] enc_h_id = enc_head[ENT_ID_LSB+:ND_ID_W];
  wire [ND_LEN_W-1:0] enc_h_len = enc_head[ENT_LEN_LSB+:ND_LEN_W];
  wire [ND_SIZE_W-1:0] enc_h_size = enc_head[ENT_SIZE_LSB+:ND_SIZE_W];
  wire [ND_BURST_W-1:0] enc_h_burst = enc_head[ENT_BURST_LSB+:ND_BURST_W];
  wire [ND_RESP_W-1:0] enc_h_resp = enc_head[ENT_RESP_LSB+:ND_RESP_W];
  wire [ND_ADDR_W-1:0] enc_h_addr = enc_head[ENT_ADDR_LSB+:ND_ADDR_W];
  wire [ND_DATA_W-1:0] enc_h_data = enc_head[ENT_DATA_LSB+:ND_DATA_W];
  wire [TIME_W-1:0] enc_h_done = enc_head[ENT_DONE_LSB+:TIME_W];
  wire [LAT_W-1:0] enc_h_lat = enc_head[ENT_LAT_LSB+:LAT_W];

  // Redaction is decided both at entry and at build, so a record built after secure debug is
  // withdrawn never carries secure content.
  wire enc_redacted = enc_h_secure & (enc_h_hidden | ~sec_dbg_en);
  wire enc_sec_tag = enc_h_secure & ~enc_redacted;
  wire enc_has_data = cfg_trace_data & enc_h_data_valid;
  wire [TIME_W-1:0] enc_delta = enc_h_done - enc_time_base_q;
  wire enc_delta_fits = ~|enc_delta[TIME_W-1:TAIL_W];
  wire enc_sec_fall = enc_sec_q & ~sec_dbg_en;

  // A compact record that carries an address needs a base the decoder has seen, and must not
  // measure a non-secure address against a secure one.
  wire enc_addr_ok = enc_addr_known_q & ~(enc_base_secure_q & ~enc_h_secure);
  wire enc_full = enc_first_q | (enc_run_q == RUN_LAST) | enc_need_full_q | (|fn_drop) |
      enc_sync_q | snk_sync_req | enc_sec_fall | ~enc_delta_fits | (~enc_redacted & ~enc_addr_ok);
  wire [2:0] enc_words = (enc_full ? 3'd3 : 3'd2) + {2'd0, enc_has_data};

  // free words after the record already on its way
  wire [FREE_W-1:0] enc_inflight = enc_rec_valid_q ? {{(FREE_W - 2) {1'b0}}, enc_rec_nwords_m1_q} +
      1'b1 : {FREE_W{1'b0}};
  wire [FREE_W-1:0] enc_avail = (fn_free > enc_inflight) ? fn_free - enc_inflight : {FREE_W{1'b0}};

  wire enc_build = enc_head_valid & ~enc_flush;
  wire enc_push_txn = enc_build & ({{(FREE_W - 3) {1'b0}}, enc_words} <= enc_avail);
  wire enc_drop = enc_build & ~enc_push_txn;

  // A standalone loss record needs the whole source idle: a quiet stretch of QUIET_HOLD cycles,
  // an empty queue and an empty funnel FIFO with no record on its way. While any record of the
  // source is still queued, a transaction record will follow it and carries the count, so a
  // saturated source never gives a turn to a loss record.
  wire enc_fifo_empty = (fn_free == FIFO_WORDS) & ~enc_rec_valid_q;
  wire enc_push_loss = ~enc_build & enc_queue_empty & (enc_quiet_q == QUIET_HOLD) &
      (enc_loss_q != {TAIL_W{1'b0}}) & enc_fifo_empty;
  wire enc_push_full = enc_push_txn & enc_full;
  assign enc_pop = enc_build;

  // losses of this cycle
  wire [1:0] enc_flush_in = {1'b0, enc_flush & enc_w_traced} + {1'b0, enc_flush & enc_r_traced};
  wire [7:0] enc_seen_lost = {6'd0, enc_build ? enc_head_lost : 2'd0} +
      (enc_flush ? {3'd0, enc_flush_lost} : 8'd0) + {6'd0, enc_flush_in} +
      {6'd0, mon_untracked_lost} + (mon_fnrst_lost_valid ? {1'd0, mon_fnrst_lost_count} : 8'd0);
  wire [7:0] enc_local_lost = enc_seen_lost + {7'd0, enc_drop};
  wire [8:0] enc_tail_seen = {1'b0, enc_seen_lost} + {5'd0, fn_drop};
  wire enc_loss_event = enc_drop | (enc_tail_seen != 9'd0) | (|enc_back_q);

  // loss count carried in TAIL, saturating
  // The count of a record the funnel dropped is registered (enc_back_q) and then added like a
  // loss of that cycle. Both bases of the sum (the count given back alone when the pending count
  // leaves on a record, or added to it) come from flops and their upper bits are incremented
  // ahead. This cycle's losses and the push decisions settle late, so they meet only the low bits,
  // a pick of the base and a pick by the low carry.
  wire enc_take_back = enc_push_txn ? enc_full : enc_push_loss;
  wire [REPORT_W:0] enc_loss_add = {1'b0, enc_tail_seen} + {{REPORT_W{1'b0}}, enc_drop};
  wire [SUM_W-1:0] enc_back_sum = {{(SUM_W - TAIL_W) {1'b0}}, enc_back_q};
  wire [SUM_W-1:0] enc_kept_sum = {{(SUM_W - TAIL_W) {1'b0}}, enc_loss_q} + enc_back_sum;
  wire [SUM_W-LOW_W-1:0] enc_back_up = enc_back_sum[SUM_W-1:LOW_W] + 1'b1;
  wire [SUM_W-LOW_W-1:0] enc_kept_up = enc_kept_sum[SUM_W-1:LOW_W] + 1'b1;
  wire [SUM_W-1:0] enc_base = enc_take_back ? enc_back_sum : enc_kept_sum;
  wire [LOW_W:0] enc_low = {1'b0, enc_base[LOW_W-1:0]} +
      {{(LOW_W - REPORT_W) {1'b0}}, enc_loss_add};
  wire [SUM_W-LOW_W-1:0] enc_high = enc_low[LOW_W] ? (enc_take_back ? enc_back_up : enc_kept_up) :
      enc_base[SUM_W-1:LOW_W];
  wire [TAIL_W-1:0] enc_loss_next = (|enc_high[SUM_W-LOW_W-1:TAIL_W-LOW_W]) ? TAIL_MAX :
      {enc_high[TAIL_W-LOW_W-1:0], enc_low[LOW_W-1:0]};

  // record words
  wire [WORD_W-1:0] enc_txn_header = {
    enc_full ? enc_loss_q : enc_delta[TAIL_W-1:0],
    enc_h_id,
    enc_h_burst,
    enc_h_size,
    enc_h_len,
    enc_h_resp,
    enc_redacted,
    enc_has_data,
    enc_h_write,
    enc_sec_tag,
    enc_words[1:0] - 2'd1,
    port_index,
    enc_full ? ND_REC_FULL : ND_REC_COMPACT
  };
  wire [ND_ADDR_W-1:0] enc_shown_addr = enc_redacted ? {ND_ADDR_W{1'b0}} : enc_h_addr;
  wire [ND_DATA_W-1:0] enc_shown_data = enc_redacted ? {ND_DATA_W{1'b0}} : enc_h_data;
  wire [ND_ADDR_W-1:0] enc_addr_delta = enc_redacted ? {ND_ADDR_W{1'b0}} :
      enc_h_addr - enc_addr_base_q;

  reg [ND_REC_BUS_W-1:0] enc_txn_record;
  always @(*) begin
    enc_txn_record = {ND_REC_BUS_W{1'b0}};
    enc_txn_record[0+:WORD_W] = enc_txn_header;
    if (enc_full) begin
      enc_txn_record[WORD_W+:WORD_W]   = {{(WORD_W - TIME_W) {1'b0}}, enc_h_done};
      enc_txn_record[2*WORD_W+:WORD_W] = {enc_h_lat, enc_shown_addr};
      if (enc_has_data) enc_txn_record[3*WORD_W+:WORD_W] = enc_shown_data;
    end else begin
      enc_txn_record[WORD_W+:WORD_W] = {enc_h_lat, enc_addr_delta};
      if (enc_has_data) enc_txn_record[2*WORD_W+:WORD_W] = enc_shown_data;
    end
  end

  wire [WORD_W-1:0] enc_loss_header = {
    enc_loss_q, {(ND_REC_TAIL_LSB - ND_REC_SECURE) {1'b0}}, 2'd1, port_index, ND_REC_LOSS
  };
  wire [ND_REC_BUS_W-1:0] enc_loss_record = {
    {(2 * WORD_W) {1'b0}}, {(WORD_W - TIME_W) {1'b0}}, ts_time, enc_loss_header
  };

  // record state update
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      enc_time_base_q <= {TIME_W{1'b0}};
      enc_quiet_q <= {QUIET_W{1'b0}};
      enc_addr_base_q <= {ND_ADDR_W{1'b0}};
      enc_base_secure_q <= 1'b0;
      enc_addr_known_q <= 1'b0;
      enc_first_q <= 1'b1;
      enc_need_full_q <= 1'b0;
      enc_sync_q <= 1'b0;
      enc_sec_q <= 1'b0;
      enc_run_q <= {RUN_W{1'b0}};
      enc_loss_q <= {TAIL_W{1'b0}};
      enc_back_q <= {TAIL_W{1'b0}};
      enc_rec_valid_q <= 1'b0;
      enc_rec_data_q <= {ND_REC_BUS_W{1'b0}};
      enc_rec_nwords_m1_q <= 2'd0;
      enc_rec_secure_q <= 1'b0;
    end else begin
      enc_sec_q <= sec_dbg_en;
      if (!enc_queue_empty || enc_w_traced || enc_r_traced) enc_quiet_q <= {QUIET_W{1'b0}};
      else if (enc_quiet_q != QUIET_HOLD) enc_quiet_q <= enc_quiet_q + 1'b1;
      enc_loss_q <= enc_loss_next;
      enc_back_q <= fn_drop_loss;
      enc_need_full_q <= (enc_need_full_q & ~enc_push_full) | enc_loss_event;
      enc_sync_q <= (enc_sync_q | snk_sync_req | enc_sec_fall) & ~enc_push_full;
      enc_first_q <= ~dbg_en | (enc_first_q & ~enc_push_full);

      if (enc_push_txn) begin
        enc_time_base_q <= enc_h_done;
        enc_run_q <= enc_full ? {RUN_W{1'b0}} : enc_run_q + 1'b1;
      end else if (enc_push_loss) begin
        enc_time_base_q <= ts_time;
      end

      if (!dbg_en) begin
        enc_addr_base_q   <= {ND_ADDR_W{1'b0}};
        enc_base_secure_q <= 1'b0;
        enc_addr_known_q  <= 1'b0;
      end else begin
        if (enc_push_txn && !enc_redacted) begin
          enc_addr_base_q   <= enc_h_addr;
          enc_base_secure_q <= enc_h_secure;
        end
        if (enc_push_full) enc_addr_known_q <= ~enc_redacted & ~enc_loss_event;
        else if (enc_loss_event) enc_addr_known_q <= 1'b0;
      end

      enc_rec_valid_q <= enc_push_txn | enc_push_loss;
      if (enc_push_txn || enc_push_loss) begin
        enc_rec_data_q <= enc_push_txn ? enc_txn_record : enc_loss_record;
        enc_rec_nwords_m1_q <= enc_push_txn ? enc_words[1:0] - 2'd1 : 2'd1;
        enc_rec_secure_q <= enc_push_txn & enc_sec_tag;
      end
    end
  end

  // loss report to the funnel, at most LOSS_INC_MAX per cycle
  reg [REPORT_W-1:0] enc_report_q;
  reg [LOSS_W-1:0] enc_loss_inc_q;
  wire [REPORT_W-1:0] enc_report_sum = enc_report_q + {1'b0, enc_local_lost};
  wire enc_report_cap = enc_report_sum > {{(REPORT_W - LOSS_W) {1'b0}}, LOSS_INC_MAX};
  wire [LOSS_W-1:0] enc_report_now = enc_report_cap ? LOSS_INC_MAX : enc_report_sum[LOSS_W-1:0];

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      enc_report_q   <= {REPORT_W{1'b0}};
      enc_loss_inc_q <= {LOSS_W{1'b0}};
    end else begin
      enc_report_q   <= enc_report_sum - {{(REPORT_W - LOSS_W) {1'b0}}, enc_report_now};
      enc_loss_inc_q <= enc_report_now;
    end
  end

  // outputs
  assign enc_rec_valid = enc_rec_valid_q;
  assign enc_rec_data = enc_rec_data_q;
  assign enc_rec_nwords_m1 = enc_rec_nwords_m1_q;
  assign enc_rec_secure = enc_rec_secure_q;
  assign enc_loss_inc = enc_loss_inc_q;
  assign enc_idle = enc_queue_empty & ~enc_rec_valid_q & ~mon_cplw_valid & ~mon_cplr_valid;

endmodule
