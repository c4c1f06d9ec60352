// Trace funnel. Every source has its own FIFO of whole records, and an
// interleaved deficit round-robin picks one record at a time: in pass r of a
// round every backlogged source whose weight is at least r sends one record,
// in source order. The next grant is computed while the current record
// streams, so records leave back to back at one word per cycle.
module nd_trace_funnel #(
    parameter integer NUM_PORTS = 16
) (
    clk,
    dbg_rst_n,
    sec_dbg_en,
    enc_rec_valid,
    enc_rec_data,
    enc_rec_nwords_m1,
    enc_rec_secure,
    enc_loss_inc,
    fn_free,
    fn_drop,
    fn_drop_loss,
    fn_valid,
    fn_data,
    fn_sop,
    fn_eop,
    fn_secure,
    snk_ready,
    fn_idle,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit,
    rb_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n;
  input sec_dbg_en;
  input [NUM_PORTS-1:0] enc_rec_valid;
  input [NUM_PORTS*ND_REC_BUS_W-1:0] enc_rec_data;
  input [NUM_PORTS*2-1:0] enc_rec_nwords_m1;
  input [NUM_PORTS-1:0] enc_rec_secure;
  input [NUM_PORTS*ND_LOSS_INC_W-1:0] enc_loss_inc;
  output [NUM_PORTS*ND_FIFO_FREE_W-1:0] fn_free;
  output [NUM_PORTS*ND_LOSS_INC_W-1:0] fn_drop;
  output [NUM_PORTS*ND_REC_TAIL_W-1:0] fn_drop_loss;
  output fn_valid;
  output [ND_REC_WORD_W-1:0] fn_data;
  output fn_sop;
  output fn_eop;
  output fn_secure;
  input snk_ready;
  output fn_idle;
  input rb_valid;
  input rb_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // word-aligned byte address
  input [ND_RB_ADDR_W-1:0] rb_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // every funnel register is open to non-secure accesses
  (* maybe_unused *) input rb_secure;
  /* verilator lint_on UNUSEDSIGNAL */
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;

  localparam integer SRC_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer POS_W = SRC_W + 1;
  localparam integer PTR_W = $clog2(ND_FIFO_WORDS);
  localparam integer XPTR_W = PTR_W + 1;
  localparam integer RCNT_W = PTR_W + 1;
  localparam integer PASS_W = ND_WEIGHT_W + 1;
  localparam integer DROP_W = PTR_W + 2;
  localparam integer CNT_W = 32;
  localparam integer INC_W = 8;
  localparam integer TAIL_W = ND_REC_TAIL_W;
  localparam integer CARRY_W = ND_FN_CARRY_W;
  localparam integer WREG_NUM = 4;
  localparam [ND_LOSS_INC_W-1:0] DROP_MAX = {ND_LOSS_INC_W{1'b1}};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [TAIL_W-1:0] TAIL_MAX = {TAIL_W{1'b1}};
  localparam [PASS_W-1:0] PASS_FIRST = {{(PASS_W - 1) {1'b0}}, 1'b1};
  localparam [XPTR_W-1:0] FIFO_DEPTH = ND_FIFO_WORDS[XPTR_W-1:0];

  // Register offsets as word indices inside the region
  localparam [6:0] IDX_WEIGHT = ND_REG_FN_WEIGHT[8:2];
  localparam [6:0] IDX_CTRL = ND_REG_FN_CTRL[8:2];
  localparam [6:0] IDX_LOSS = ND_REG_FN_LOSS[8:2];
  localparam [6:0] IDX_RECORDS = ND_REG_FN_RECORDS[8:2];
  localparam [6:0] IDX_SEC_DROP = ND_REG_FN_SEC_DROP[8:2];
  localparam integer FN_CTRL_CLEAR = 0;

  // Secure withdrawal edge
  reg fn_sec_en_q;
  wire fn_sec_fall = fn_sec_en_q & ~sec_dbg_en;

  // Register bus, request stage
  reg rb_req_s1;
  reg rb_write_s1;
  reg [6:0] rb_index_s1;
  reg [ND_RB_DATA_W-1:0] rb_wdata_s1;
  reg [ND_RB_STRB_W-1:0] rb_wstrb_s1;
  reg rb_hit_s2;
  reg [ND_RB_DATA_W-1:0] rb_rdata_s2;

  wire rb_region = rb_addr[ND_RB_ADDR_W-1:9] == ND_REGION_FUNNEL[ND_RB_ADDR_W-1:9];
  wire rb_wr_s1 = rb_req_s1 & rb_write_s1;
  wire fn_clear = rb_wr_s1 & (rb_index_s1 == IDX_CTRL) & rb_wstrb_s1[0] &
       rb_wdata_s1[FN_CTRL_CLEAR];

  // Weights, four per register
  reg [ND_RB_DATA_W-1:0] fn_weight_q[0:WREG_NUM-1];

  // Output stage and the record in flight
  reg out_valid_q;
  reg [ND_REC_WORD_W-1:0] out_data_q;
  reg out_sop_q;
  reg out_eop_q;
  reg out_sec_q;
  reg [SRC_W-1:0] out_src_q;
  reg cur_more_q;
  reg [SRC_W-1:0] cur_src_q;
  reg [1:0] cur_left_q;
  reg cur_sec_q;

  // Pre-computed next grant
  reg nxt_valid_q;
  reg [SRC_W-1:0] nxt_src_q;
  reg [XPTR_W-1:0] nxt_start_q;

  // Round state
  reg [PASS_W-1:0] arb_pass_q;
  reg [POS_W-1:0] arb_pos_q;

  // Per-source views
  wire [NUM_PORTS-1:0] src_backlog;
  wire [NUM_PORTS-1:0] src_flush;
  wire [NUM_PORTS-1:0] src_empty;
  wire [NUM_PORTS-1:0] src_drop_done;
  wire [ND_REC_WORD_W-1:0] src_head_word[0:NUM_PORTS-1];
  wire [1:0] src_head_len[0:NUM_PORTS-1];
  wire [NUM_PORTS-1:0] src_head_sec;
  wire [XPTR_W-1:0] src_gptr[0:NUM_PORTS-1];
  wire [NUM_PORTS*CNT_W-1:0] src_loss_cnt;
  wire [NUM_PORTS*CNT_W-1:0] src_rec_cnt;
  wire [NUM_PORTS*CNT_W-1:0] src_sec_cnt;

  // Load into the output stage
  wire out_can_load = ~out_valid_q | snk_ready;
  wire out_load = out_can_load & (cur_more_q | nxt_valid_q);
  wire out_load_sop = out_load & ~cur_more_q;
  wire [SRC_W-1:0] word_src = cur_more_q ? cur_src_q : nxt_src_q;
  wire [ND_REC_WORD_W-1:0] word_data = src_head_word[word_src];
  wire [1:0] word_len = src_head_len[word_src];
  wire word_sec = src_head_sec[word_src];
  wire out_done = out_valid_q & snk_ready & out_eop_q;

  // A flushed source loses its waiting grant unless it starts this cycle
  wire nxt_cancel = nxt_valid_q & src_flush[nxt_src_q] & ~out_load_sop;

  // Arbitration
  reg [NUM_PORTS-1:0] arb_elig_pass;
  reg [NUM_PORTS-1:0] arb_elig_next;
  reg [NUM_PORTS-1:0] arb_at_pos;
  wire [NUM_PORTS-1:0] arb_ready = src_backlog & ~src_flush;
  wire [NUM_PORTS-1:0] arb_tier_a = arb_ready & arb_elig_pass & arb_at_pos;
  wire [NUM_PORTS-1:0] arb_tier_b = arb_ready & arb_elig_next;
  wire arb_en = ~nxt_valid_q | out_load_sop | nxt_cancel;
  wire arb_grant = arb_en & (|arb_ready);
  wire [SRC_W-1:0] arb_win_a;
  wire [SRC_W-1:0] arb_win_b;
  wire [SRC_W-1:0] arb_win_c;
  reg [SRC_W-1:0] arb_win;
  reg [PASS_W-1:0] arb_pass_nxt;
  wire [NUM_PORTS-1:0] arb_grant_vec = arb_grant ? ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << arb_win) :
       {NUM_PORTS{1'b0}};

  integer src;

  always @(*) begin
    for (src = 0; src < NUM_PORTS; src = src + 1) begin
      arb_elig_pass[src] = {1'b0, weight_eff(src)} >= arb_pass_q;
      arb_elig_next[src] = {1'b0, weight_eff(src)} >= (arb_pass_q + 1'b1);
      arb_at_pos[src] = src[POS_W-1:0] >= arb_pos_q;
    end
  end

  assign arb_win_a = first_set(arb_tier_a);
  assign arb_win_b = first_set(arb_tier_b);
  assign arb_win_c = first_set(arb_ready);

  function automatic [SRC_W-1:0] first_set;
    input [NUM_PORTS-1:0] req;
    integer bit_index;
    begin
      first_set = {SRC_W{1'b0}};
      for (bit_index = NUM_PORTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (req[bit_index]) begin
          first_set = bit_index[SRC_W-1:0];
        end
      end
    end
  endfunction

  // Same pass, next pass, or a new round
  always @(*) begin
    if (|arb_tier_a) begin
      arb_win = arb_win_a;
      arb_pass_nxt = arb_pass_q;
    end else if (|arb_tier_b) begin
      arb_win = arb_win_b;
      arb_pass_nxt = arb_pass_q + 1'b1;
    end else begin
      arb_win = arb_win_c;
      arb_pass_nxt = PASS_FIRST;
    end
  end

  function automatic [ND_WEIGHT_W-1:0] weight_eff;
    input integer index;
    reg [ND_WEIGHT_W-1:0] raw;
    begin
      raw = fn_weight_q[index/4][(index%4)*ND_WEIGHT_W+:ND_WEIGHT_W];
      weight_eff = (raw == {ND_WEIGHT_W{1'b0}}) ? {{(ND_WEIGHT_W - 1) {1'b0}}, 1'b1} : raw;
    end
  endfunction

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      fn_sec_en_q <= 1'b0;
      arb_pass_q  <= PASS_FIRST;
      arb_pos_q   <= {POS_W{1'b0}};
      nxt_valid_q <= 1'b0;
      nxt_src_q   <= {SRC_W{1'b0}};
      nxt_start_q <= {XPTR_W{1'b0}};
    end else begin
      fn_sec_en_q <= sec_dbg_en;
      if (arb_grant) begin
        arb_pass_q  <= arb_pass_nxt;
        arb_pos_q   <= {1'b0, arb_win} + 1'b1;
        nxt_valid_q <= 1'b1;
        nxt_src_q   <= arb_win;
        nxt_start_q <= src_gptr[arb_win];
      end else if (arb_en) begin
        nxt_valid_q <= 1'b0;
      end
    end
  end

  // Output stage
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q  <= {ND_REC_WORD_W{1'b0}};
      out_sop_q   <= 1'b0;
      out_eop_q   <= 1'b0;
      out_sec_q   <= 1'b0;
      out_src_q   <= {SRC_W{1'b0}};
      cur_more_q  <= 1'b0;
      cur_src_q   <= {SRC_W{1'b0}};
      cur_left_q  <= 2'd0;
      cur_sec_q   <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_data_q  <= word_data;
      out_sop_q   <= ~cur_more_q;
      out_src_q   <= word_src;
      if (cur_more_q) begin
        out_eop_q  <= cur_left_q == 2'd1;
        out_sec_q  <= cur_sec_q;
        cur_more_q <= cur_left_q != 2'd1;
        cur_left_q <= cur_left_q - 1'b1;
      end else begin
        out_eop_q  <= word_len == 2'd0;
        out_sec_q  <= word_sec;
        cur_more_q <= word_len != 2'd0;
        cur_left_q <= word_len;
        cur_src_q  <= nxt_src_q;
        cur_sec_q  <= word_sec;
      end
    end else if (snk_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign fn_valid = out_valid_q;
  assign fn_data = out_data_q;
  assign fn_sop = out_sop_q;
  assign fn_eop = out_eop_q;
  assign fn_secure = out_sec_q;
  assign fn_idle = (&src_empty) & (&src_drop_done) & ~out_valid_q & ~cur_more_q & ~nxt_valid_q;

  // Sources
  genvar gs;
  generate
    for (gs = 0; gs < NUM_PORTS; gs = gs + 1) begin : g_src
      reg [ND_REC_WORD_W-1:0] src_mem[0:ND_FIFO_WORDS-1];
      reg [1:0] src_len_mem[0:ND_FIFO_WORDS-1];
      reg [ND_FIFO_WORDS-1:0] src_sec_mem;
      reg [XPTR_W-1:0] wptr_q;
      reg [XPTR_W-1:0] rptr_q;
      reg [XPTR_W-1:0] gptr_q;
      reg [RCNT_W-1:0] ungranted_q;
      reg [RCNT_W-1:0] sec_pend_q;
      reg gate_q;
      reg [DROP_W-1:0] rep_q;
      reg [ND_FIFO_FREE_W-1:0] free_q;
      reg [CNT_W-1:0] loss_cnt_q;
      reg [CNT_W-1:0] rec_cnt_q;
      reg [CNT_W-1:0] sec_cnt_q;
      reg [CARRY_W-1:0] carry_q;
      reg [TAIL_W-1:0] drop_loss_q;

      wire push_valid = enc_rec_valid[gs];
      wire [ND_REC_BUS_W-1:0] push_data = enc_rec_data[gs*ND_REC_BUS_W+:ND_REC_BUS_W];
      wire [ND_REC_WORD_W-1:0] push_word[0:ND_REC_MAX_WORDS-1];
      wire [1:0] push_len_m1 = enc_rec_nwords_m1[gs*2+:2];
      wire push_sec = enc_rec_secure[gs];
      wire [ND_LOSS_INC_W-1:0] loss_inc = enc_loss_inc[gs*ND_LOSS_INC_W+:ND_LOSS_INC_W];
      wire [XPTR_W-1:0] push_len = {{(XPTR_W - 2) {1'b0}}, push_len_m1} + 1'b1;
      wire push_compact = push_data[ND_REC_TYPE_LSB+:ND_REC_TYPE_W] == ND_REC_COMPACT;

      // Flush on withdrawal when a waiting record carries the tag
      wire flush = fn_sec_fall & ((sec_pend_q != {RCNT_W{1'b0}}) | (push_valid & push_sec));
      wire waiting = nxt_valid_q & (nxt_src_q == gs[SRC_W-1:0]) & ~out_load_sop;
      wire cancel = waiting & flush;
      wire drop_sec = push_valid & push_sec & ~sec_dbg_en;
      wire drop_gate = push_valid & gate_q & push_compact;

      // Room and empty come from free_q, which always equals FIFO_DEPTH minus the words
      // held. That keeps a pointer subtraction off the drop, counter and idle paths.
      wire drop_full = push_valid & ({{ND_FIFO_FREE_W{1'b0}}, push_len} > {{XPTR_W{1'b0}}, free_q});
      wire push_ok = push_valid & ~flush & ~drop_sec & ~drop_gate & ~drop_full;
      wire push_drop = push_valid & ~push_ok;

      wire grant = arb_grant_vec[gs];
      wire load = out_load & (word_src == gs[SRC_W-1:0]);
      wire load_sop = out_load_sop & (nxt_src_q == gs[SRC_W-1:0]);
      wire delivered = out_done & (out_src_q == gs[SRC_W-1:0]);

      // A flush drops the push of its cycle too, so push_valid stands for push_drop there
      wire [DROP_W-1:0] flush_count = {{(DROP_W - RCNT_W) {1'b0}}, ungranted_q} +
           {{(DROP_W - 1) {1'b0}}, waiting} + {{(DROP_W - 1) {1'b0}}, push_valid};
      wire [DROP_W-1:0] drop_count = flush ? flush_count : {{(DROP_W - 1) {1'b0}}, push_drop};
      wire [DROP_W-1:0] sec_count = flush ? drop_count : {{(DROP_W - 1) {1'b0}}, drop_sec};
      wire [ND_LOSS_INC_W-1:0] rep_out = (rep_q > {{(DROP_W - ND_LOSS_INC_W) {1'b0}}, DROP_MAX}) ?
           DROP_MAX : rep_q[ND_LOSS_INC_W-1:0];

      wire [XPTR_W-1:0] gptr_len = {{(XPTR_W - 2) {1'b0}}, src_len_mem[gptr_q[PTR_W-1:0]]} + 1'b1;
      wire [XPTR_W-1:0] wptr_flush = cancel ? nxt_start_q : gptr_q;
      wire [XPTR_W-1:0] wptr_nxt = flush ? wptr_flush : (push_ok ? wptr_q + push_len : wptr_q);
      wire [XPTR_W-1:0] rptr_nxt = rptr_q + {{(XPTR_W - 1) {1'b0}}, load};
      wire [XPTR_W-1:0] free_nxt = FIFO_DEPTH - (wptr_nxt - rptr_nxt);

      // Loss counts. Full and loss records carry one in TAIL, compact records a time delta.
      // The count of a push is registered before any sum takes it (push_tail_q, with
      // tail_back_q set when the push was dropped), so every sum below is formed from flops and
      // the late start decision only picks between two of them. carry_q sums the counts of the
      // records accepted before the previous cycle and not yet started, and carry_in adds the
      // record accepted in the previous cycle. A record starts two cycles after its push at the
      // earliest, so the record that a start takes out (always the one at rptr_q) is counted
      // in carry_q. A flush leaves the count of the records it drops in carry_q for one cycle
      // (flushed_q) and gives it back then, together with the count of the push it dropped:
      // a count dropped in cycle c is on fn_drop_loss in cycle c + 2.
      reg [TAIL_W-1:0] push_tail_q;
      reg tail_back_q;
      reg flushed_q;
      reg drop_back_q;
      wire [ND_REC_TYPE_W-1:0] push_type = push_data[ND_REC_TYPE_LSB+:ND_REC_TYPE_W];
      wire [ND_REC_TYPE_W-1:0] head_type = src_head_word[gs][ND_REC_TYPE_LSB+:ND_REC_TYPE_W];
      wire push_counted = push_valid & ((push_type == ND_REC_FULL) | (push_type == ND_REC_LOSS));
      wire head_counted = (head_type == ND_REC_FULL) | (head_type == ND_REC_LOSS);
      wire [TAIL_W-1:0] push_tail = push_counted ? push_word[0][ND_REC_TAIL_LSB+:TAIL_W] :
           {TAIL_W{1'b0}};
      wire [TAIL_W-1:0] head_tail = head_counted ? src_head_word[gs][ND_REC_TAIL_LSB+:TAIL_W] :
           {TAIL_W{1'b0}};
      wire [TAIL_W-1:0] tail_in = tail_back_q ? {TAIL_W{1'b0}} : push_tail_q;
      wire [TAIL_W-1:0] tail_back = tail_back_q ? push_tail_q : {TAIL_W{1'b0}};
      wire [CARRY_W-1:0] carry_in = (flushed_q ? {CARRY_W{1'b0}} : carry_q) +
           {{(CARRY_W - TAIL_W) {1'b0}}, tail_in};
      wire [CARRY_W-1:0] carry_started = carry_in - {{(CARRY_W - TAIL_W) {1'b0}}, head_tail};
      wire [CARRY_W-1:0] carry_nxt = load_sop ? carry_started : carry_in;
      wire [CARRY_W:0] drop_loss_sum = {1'b0, flushed_q ? carry_q : {CARRY_W{1'b0}}} +
           {{(CARRY_W + 1 - TAIL_W) {1'b0}}, tail_back};
      wire [TAIL_W-1:0] drop_loss_nxt = (|drop_loss_sum[CARRY_W:TAIL_W]) ? TAIL_MAX :
           drop_loss_sum[TAIL_W-1:0];

      genvar gw;
      for (gw = 0; gw < ND_REC_MAX_WORDS; gw = gw + 1) begin : g_word
        assign push_word[gw] = push_data[gw*ND_REC_WORD_W+:ND_REC_WORD_W];
      end

      // Storage, up to four words per push
      reg [ND_FIFO_WORDS-1:0] entry_we;
      reg [1:0] entry_word[0:ND_FIFO_WORDS-1];
      integer entry;
      reg [PTR_W-1:0] offset;

      always @(*) begin
        for (entry = 0; entry < ND_FIFO_WORDS; entry = entry + 1) begin
          offset = entry[PTR_W-1:0] - wptr_q[PTR_W-1:0];
          entry_we[entry] = push_ok & ({1'b0, offset} < push_len);
          entry_word[entry] = offset[1:0];
        end
      end

      integer slot;
      always @(posedge clk) begin
        for (slot = 0; slot < ND_FIFO_WORDS; slot = slot + 1) begin
          if (entry_we[slot]) begin
            src_mem[slot] <= push_word[entry_word[slot]];
            src_len_mem[slot] <= push_len_m1;
            src_sec_mem[slot] <= push_sec;
          end
        end
      end

      always @(posedge clk or negedge dbg_rst_n) begin
        if (!dbg_rst_n) begin
          wptr_q <= {XPTR_W{1'b0}};
          rptr_q <= {XPTR_W{1'b0}};
          gptr_q <= {XPTR_W{1'b0}};
          ungranted_q <= {RCNT_W{1'b0}};
          sec_pend_q <= {RCNT_W{1'b0}};
          gate_q <= 1'b0;
          rep_q <= {DROP_W{1'b0}};
          free_q <= FIFO_DEPTH;
          carry_q <= {CARRY_W{1'b0}};
          drop_loss_q <= {TAIL_W{1'b0}};
          push_tail_q <= {TAIL_W{1'b0}};
          tail_back_q <= 1'b0;
          flushed_q <= 1'b0;
          drop_back_q <= 1'b0;
        end else begin
          wptr_q <= wptr_nxt;
          rptr_q <= rptr_nxt;
          free_q <= free_nxt;
          carry_q <= carry_nxt;
          drop_loss_q <= drop_loss_nxt;
          push_tail_q <= push_tail;
          tail_back_q <= push_drop;
          flushed_q <= flush;
          drop_back_q <= flushed_q | tail_back_q;
          rep_q  <= rep_q - {{(DROP_W - ND_LOSS_INC_W) {1'b0}}, rep_out} + drop_count;
          if (flush) begin
            gptr_q <= wptr_nxt;
            ungranted_q <= {RCNT_W{1'b0}};
            sec_pend_q <= {RCNT_W{1'b0}};
          end else begin
            if (grant) begin
              gptr_q <= gptr_q + gptr_len;
            end
            ungranted_q <= ungranted_q + {{(RCNT_W - 1) {1'b0}}, push_ok} -
                {{(RCNT_W - 1) {1'b0}}, grant};
            sec_pend_q <= sec_pend_q + {{(RCNT_W - 1) {1'b0}}, push_ok & push_sec} -
                {{(RCNT_W - 1) {1'b0}}, load_sop & src_sec_mem[rptr_q[PTR_W-1:0]]};
          end
          if (drop_count != {DROP_W{1'b0}}) begin
            gate_q <= 1'b1;
          end else if (push_ok && !push_compact) begin
            gate_q <= 1'b0;
          end
        end
      end

      // Counters, a clear keeps the increments of its own cycle
      always @(posedge clk or negedge dbg_rst_n) begin
        if (!dbg_rst_n) begin
          loss_cnt_q <= {CNT_W{1'b0}};
          rec_cnt_q  <= {CNT_W{1'b0}};
          sec_cnt_q  <= {CNT_W{1'b0}};
        end else begin
          loss_cnt_q <= sat_add(
              fn_clear ? {CNT_W{1'b0}} : loss_cnt_q,
              {{(INC_W - ND_LOSS_INC_W) {1'b0}}, loss_inc} + {{(INC_W - DROP_W) {1'b0}}, drop_count}
          );
          rec_cnt_q <= sat_add(
              fn_clear ? {CNT_W{1'b0}} : rec_cnt_q, {{(INC_W - 1) {1'b0}}, delivered}
          );
          sec_cnt_q <= sat_add(
              fn_clear ? {CNT_W{1'b0}} : sec_cnt_q, {{(INC_W - DROP_W) {1'b0}}, sec_count}
          );
        end
      end

      assign src_backlog[gs] = ungranted_q != {RCNT_W{1'b0}};
      assign src_flush[gs] = flush;
      assign src_empty[gs] = {{XPTR_W{1'b0}}, free_q} == {{ND_FIFO_FREE_W{1'b0}}, FIFO_DEPTH};
      // every drop reported on fn_drop, and its loss count back on fn_drop_loss
      assign src_drop_done[gs] = (rep_q == {DROP_W{1'b0}}) & ~tail_back_q & ~flushed_q &
           ~drop_back_q;
      assign src_head_word[gs] = src_mem[rptr_q[PTR_W-1:0]];
      assign src_head_len[gs] = src_len_mem[rptr_q[PTR_W-1:0]];
      assign src_head_sec[gs] = src_sec_mem[rptr_q[PTR_W-1:0]];
      assign src_gptr[gs] = gptr_q;
      assign src_loss_cnt[gs*CNT_W+:CNT_W] = loss_cnt_q;
      assign src_rec_cnt[gs*CNT_W+:CNT_W] = rec_cnt_q;
      assign src_sec_cnt[gs*CNT_W+:CNT_W] = sec_cnt_q;
      assign fn_free[gs*ND_FIFO_FREE_W+:ND_FIFO_FREE_W] = free_q;
      assign fn_drop[gs*ND_LOSS_INC_W+:ND_LOSS_INC_W] = rep_out;
      assign fn_drop_loss[gs*TAIL_W+:TAIL_W] = drop_loss_q;
    end
  endgenerate

  // Every source's counter block calls this. The functions here are automatic because the
  // locals of a static function are one module-level set, which Yosys sees as multiply driven.
  // The increment settles late (a flush, a push), so only the low bits add it and the upper
  // bits are incremented from the counter alone and picked by the carry.
  function automatic [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] base;
    input [INC_W-1:0] inc;
    reg [INC_W:0] low;
    reg [CNT_W-INC_W-1:0] high;
    begin
      low = {1'b0, base[INC_W-1:0]} + {1'b0, inc};
      high = base[CNT_W-1:INC_W];
      if (!low[INC_W]) begin
        sat_add = {high, low[INC_W-1:0]};
      end else if (&high) begin
        sat_add = CNT_MAX;
      end else begin
        sat_add = {high + 1'b1, low[INC_W-1:0]};
      end
    end
  endfunction

  // Register bus
  integer wreg;
  integer lane;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rb_req_s1   <= 1'b0;
      rb_write_s1 <= 1'b0;
      rb_index_s1 <= 7'd0;
      rb_wdata_s1 <= {ND_RB_DATA_W{1'b0}};
      rb_wstrb_s1 <= {ND_RB_STRB_W{1'b0}};
      for (wreg = 0; wreg < WREG_NUM; wreg = wreg + 1) begin
        fn_weight_q[wreg] <= weight_reset(wreg);
      end
    end else begin
      rb_req_s1   <= rb_valid & rb_region;
      rb_write_s1 <= rb_write;
      rb_index_s1 <= rb_addr[8:2];
      rb_wdata_s1 <= rb_wdata;
      rb_wstrb_s1 <= rb_wstrb;
      for (wreg = 0; wreg < WREG_NUM; wreg = wreg + 1) begin
        for (lane = 0; lane < ND_RB_STRB_W; lane = lane + 1) begin
          if (rb_wr_s1 && (rb_index_s1 == IDX_WEIGHT + wreg[6:0]) && rb_wstrb_s1[lane] &&
              (wreg * 4 + lane < NUM_PORTS)) begin
            fn_weight_q[wreg][lane*8+:8] <= rb_wdata_s1[lane*8+:8];
          end
        end
      end
    end
  end

  // Weight bytes of sources that do not exist stay zero
  function automatic [ND_RB_DATA_W-1:0] weight_reset;
    input integer index;
    integer byte_lane;
    begin
      weight_reset = {ND_RB_DATA_W{1'b0}};
      for (byte_lane = 0; byte_lane < ND_RB_STRB_W; byte_lane = byte_lane + 1) begin
        if (index * 4 + byte_lane < NUM_PORTS) begin
          weight_reset[byte_lane*8] = 1'b1;
        end
      end
    end
  endfunction

  reg [ND_RB_DATA_W-1:0] rb_read_data;
  integer reg_index;

  always @(*) begin
    rb_read_data = {ND_RB_DATA_W{1'b0}};
    for (reg_index = 0; reg_index < WREG_NUM; reg_index = reg_index + 1) begin
      if (rb_index_s1 == IDX_WEIGHT + reg_index[6:0]) begin
        rb_read_data = fn_weight_q[reg_index];
      end
    end
    for (reg_index = 0; reg_index < NUM_PORTS; reg_index = reg_index + 1) begin
      if (rb_index_s1 == IDX_LOSS + reg_index[6:0]) begin
        rb_read_data = src_loss_cnt[reg_index*CNT_W+:CNT_W];
      end
      if (rb_index_s1 == IDX_RECORDS + reg_index[6:0]) begin
        rb_read_data = src_rec_cnt[reg_index*CNT_W+:CNT_W];
      end
      if (rb_index_s1 == IDX_SEC_DROP + reg_index[6:0]) begin
        rb_read_data = src_sec_cnt[reg_index*CNT_W+:CNT_W];
      end
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rb_hit_s2   <= 1'b0;
      rb_rdata_s2 <= {ND_RB_DATA_W{1'b0}};
    end else begin
      rb_hit_s2   <= rb_req_s1;
      rb_rdata_s2 <= (rb_req_s1 && !rb_write_s1) ? rb_read_data : {ND_RB_DATA_W{1'b0}};
    end
  end

  assign rb_hit   = rb_hit_s2;
  assign rb_rdata = rb_rdata_s2;

endmodule
