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
  localparam int SRC_W = 1;
  localparam int FIFO_WORDS = ND_FIFO_WORDS;
  localparam int PTR_W = $clog2(FIFO_WORDS);
  localparam int XPTR_W = PTR_W + 1;
  localparam int SLOT_W = 12;
  localparam int TAIL_W = ND_REC_TAIL_W;
  localparam int CARRY_W = ND_FN_CARRY_W;
  localparam logic [TAIL_W-1:0] TAIL_MAX = '1;

  logic [NUM_SOURCES*ND_FIFO_FREE_W-1:0] fn_free;
  logic [ NUM_SOURCES*ND_LOSS_INC_W-1:0] fn_drop;
  logic [ NUM_SOURCES*TAIL_W-1:0] fn_drop_loss;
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
      .fn_drop_loss(fn_drop_loss),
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

`ifdef COVER_COUNTER
  // The counter covers start from any state, because a counter saturates only
  // some 2^28 cycles after reset.
  logic init;
`else
  logic init = 1'b1;
`endif
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      am_reset : assume (!dbg_rst_n);
    end else begin
      am_run : assume (dbg_rst_n);
    end
  end

  // Internal views
  logic [NUM_SOURCES-1:0] grant, backlog, flush, delivered;
  logic [ND_WEIGHT_W-1:0] weight[NUM_SOURCES];
  logic [SLOT_W-1:0] weight_sum;
  logic weight_write;

  assign grant = dut.arb_grant_vec;
  assign backlog = dut.src_backlog;
  assign flush = dut.src_flush;
  assign weight_write = (rb_valid && rb_write) || dut.rb_wr_s1;
  assign weight_sum = SLOT_W'(weight[0]) + SLOT_W'(weight[1]);

  // Full (2) and loss (3) records carry a loss count in TAIL, compact ones a time delta
  function automatic logic [TAIL_W-1:0] count_of(input logic [63:0] word);
    return (word[3:0] == ND_REC_FULL || word[3:0] == ND_REC_LOSS) ?
        word[ND_REC_TAIL_LSB+:TAIL_W] : '0;
  endfunction

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [ND_WEIGHT_W-1:0] raw;
    assign raw = dut.fn_weight_q[0][s*8+:ND_WEIGHT_W];
    assign weight[s] = (raw == '0) ? ND_WEIGHT_W'(1) : raw;
    assign delivered[s] = dut.out_done && dut.out_src_q == s;
  end

  // Output stage and waiting grant
  logic out_valid, out_eop, cur_more, nxt_valid;
  logic [SRC_W-1:0] out_src, cur_src, nxt_src;
  logic [1:0] cur_left;
  logic [XPTR_W-1:0] nxt_start;

  assign out_valid = dut.out_valid_q;
  assign out_eop   = dut.out_eop_q;
  assign out_src   = dut.out_src_q;
  assign cur_more  = dut.cur_more_q;
  assign cur_src   = dut.cur_src_q;
  assign cur_left  = dut.cur_left_q;
  assign nxt_valid = dut.nxt_valid_q;
  assign nxt_src   = dut.nxt_src_q;
  assign nxt_start = dut.nxt_start_q;

  // Round state, the last grant is the slot (pass, pos - 1)
  logic [ND_WEIGHT_W:0] pass;
  logic [SRC_W:0] pos;

  assign pass = dut.arb_pass_q;
  assign pos  = dut.arb_pos_q;

  // Slots of the other sources up to and including slot (pass, last) of a
  // round. Source o owns one slot in each pass from 1 to weight[o].
  function automatic logic [SLOT_W-1:0] other_slots(
      input int me, input logic [SLOT_W-1:0] slot_pass, input int last);
    logic [SLOT_W-1:0] count;
    count = '0;
    for (int o = 0; o < NUM_SOURCES; o++) begin
      if (o != me) begin
        if (SLOT_W'(weight[o]) < slot_pass) begin
          count += SLOT_W'(weight[o]);
        end else begin
          count += slot_pass - 1'b1;
          if (o <= last) count += 1'b1;
        end
      end
    end
    return count;
  endfunction

  // Slots of the other sources since the last slot of source me, which
  // bounds the grants it can have waited for.
  function automatic logic [SLOT_W-1:0] slots_since(input int me);
    logic [SLOT_W-1:0] own, mine, now;
    int last;
    mine = SLOT_W'(weight[me]);
    last = int'(pos) - 1;
    if (mine < SLOT_W'(pass)) begin
      own = mine;
    end else begin
      own = SLOT_W'(pass) - 1'b1;
      if (me <= last) own += 1'b1;
    end
    now = other_slots(me, SLOT_W'(pass), last);
    if (own != '0) begin
      return now - other_slots(me, own, me);
    end
    return weight_sum - mine - other_slots(me, mine, me) + now;
  endfunction

  // Grants to the other source while this one waits. Reset by a register
  // write, because a weight changed in mid-round has no fixed bound.
  logic [SLOT_W-1:0] waited[NUM_SOURCES];

`ifdef CHECK_COUNTER
`define COUNTER_MODEL
`endif
`ifdef COVER_COUNTER
`define COUNTER_MODEL
`endif

`ifdef COUNTER_MODEL
  // FN_CTRL.CLEAR, decoded from the bus and applied a cycle after the request
  localparam logic [32:0] COUNT_MAX = 33'hFFFF_FFFF;
  logic clear_request, clear;
  logic stepped = 1'b0;

  assign clear_request = rb_valid && rb_write && rb_addr[15:9] == ND_REGION_FUNNEL[15:9]
      && rb_addr[8:2] == ND_REG_FN_CTRL[8:2] && rb_wstrb[0] && rb_wdata[0];

  always_ff @(posedge clk) begin
    clear <= !init && clear_request;
    stepped <= !init;
  end

  function automatic logic [31:0] saturated(input logic [32:0] sum);
    return (sum > COUNT_MAX) ? COUNT_MAX[31:0] : sum[31:0];
  endfunction
`endif

  // Records offered minus records delivered and drops reported
  logic signed [7:0] balance[NUM_SOURCES];
  logic seen[NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_count
    always_ff @(posedge clk) begin
      if (init || !backlog[s] || grant[s] || flush[s] || weight_write) begin
        waited[s] <= '0;
      end else if (|(grant & ~(NUM_SOURCES'(1) << s))) begin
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
    logic [SLOT_W-1:0] since;
    assign since = slots_since(s);

    always_comb begin
      if (!init) begin
        as_served : assert (waited[s] <= weight_sum - SLOT_W'(weight[s]));
        as_waited_slots : assert (waited[s] <= since);
        as_waited_pos : assert (waited[s] == '0 || pos != '0);
      end
    end
`endif

`ifdef COUNTER_MODEL
    // Counter step at full width. The increments are the RTL's own, the sum
    // and its saturation are formed here.
    logic [31:0] loss_count, record_count, secure_count;
    logic [32:0] loss_base, record_base, secure_base;
    logic [32:0] loss_sum, record_sum, secure_sum;
    logic [31:0] loss_expect, record_expect, secure_expect;
    logic [31:0] loss_prev, record_prev, secure_prev;
    logic [8:0] loss_low;
    logic loss_clipped, loss_carried, cleared;

    assign loss_count = dut.g_src[s].loss_cnt_q;
    assign record_count = dut.g_src[s].rec_cnt_q;
    assign secure_count = dut.g_src[s].sec_cnt_q;
    assign loss_base = clear ? '0 : 33'(loss_count);
    assign record_base = clear ? '0 : 33'(record_count);
    assign secure_base = clear ? '0 : 33'(secure_count);
    assign loss_sum = loss_base + 33'(dut.g_src[s].loss_inc) + 33'(dut.g_src[s].drop_count);
    assign record_sum = record_base + 33'(dut.g_src[s].delivered);
    assign secure_sum = secure_base + 33'(dut.g_src[s].sec_count);
    assign loss_low = 9'(loss_base[7:0]) + 9'(dut.g_src[s].loss_inc) + 9'(dut.g_src[s].drop_count);

    always_ff @(posedge clk) begin
      loss_expect <= saturated(loss_sum);
      record_expect <= saturated(record_sum);
      secure_expect <= saturated(secure_sum);
      loss_prev <= loss_base[31:0];
      record_prev <= record_base[31:0];
      secure_prev <= secure_base[31:0];
      loss_clipped <= loss_sum > COUNT_MAX;
      loss_carried <= loss_low[8];
      cleared <= clear;
    end
`endif

`ifdef CHECK_COUNTER
    always_comb begin
      if (!init) begin
        as_clear : assert (dut.fn_clear == clear);
      end
      if (stepped) begin
        as_loss_step : assert (loss_count == loss_expect);
        as_records_step : assert (record_count == record_expect);
        as_sec_drop_step : assert (secure_count == secure_expect);
      end
    end
`endif

`ifdef COVER_COUNTER
    // The start state is free, so the decoded clear must match the RTL's from the first step
    always_comb begin
      am_clear : assume (dut.fn_clear == clear);
      if (stepped) begin
        cv_loss_saturate : cover (loss_clipped && loss_prev != '1 && loss_count == '1);
        cv_loss_carry : cover (loss_carried && loss_count[31:8] == loss_prev[31:8] + 1'b1);
        cv_records_saturate : cover (record_prev != '1 && record_count == '1);
        cv_records_carry : cover (record_count[31:8] == record_prev[31:8] + 1'b1);
        cv_sec_drop_saturate : cover (secure_prev != '1 && secure_count == '1);
        cv_sec_drop_carry : cover (secure_count[31:8] == secure_prev[31:8] + 1'b1);
        cv_clear_increment : cover (cleared && loss_count != '0 && secure_count != '0);
      end
    end
`endif

`ifdef CHECK_COUNT
    // FIFO pointers and the record chain from the grant pointer
    logic [XPTR_W-1:0] wptr, rptr, gptr, used, unloaded, chain_span;
    logic [XPTR_W:0] chain_length;
    logic [1:0] len_mem[FIFO_WORDS];
    logic [FIFO_WORDS-1:0] sec_mem;
    logic [XPTR_W-1:0] chain_records, chain_secure;
    logic [63:0] word_mem[FIFO_WORDS];
    logic [FIFO_WORDS-1:0] head;
    logic [CARRY_W-1:0] held_count;
    logic nxt_mine, cur_mine;
    logic [XPTR_W-1:0] nxt_end;

    assign wptr = dut.g_src[s].wptr_q;
    assign rptr = dut.g_src[s].rptr_q;
    assign gptr = dut.g_src[s].gptr_q;
    assign sec_mem = dut.g_src[s].src_sec_mem;
    for (genvar w = 0; w < FIFO_WORDS; w++) begin : g_word
      assign len_mem[w] = dut.g_src[s].src_len_mem[w];
      assign word_mem[w] = dut.g_src[s].src_mem[w];
    end

    assign used = wptr - rptr;
    assign nxt_mine = nxt_valid && nxt_src == s;
    assign cur_mine = cur_more && cur_src == s;
    assign unloaded = rptr + (cur_mine ? XPTR_W'(cur_left) : '0);
    assign nxt_end = nxt_start + XPTR_W'(len_mem[nxt_start[PTR_W-1:0]]) + 1'b1;
    assign chain_span = wptr - gptr;

    // Walk the waiting records from the grant pointer. A chain that does not
    // land exactly on the write pointer fails as_chain.
    always_comb begin
      logic [XPTR_W-1:0] position;
      chain_length = '0;
      chain_records = '0;
      chain_secure = '0;
      head = '0;
      position = gptr;
      for (int step = 0; step < FIFO_WORDS; step++) begin
        if (chain_length < {1'b0, chain_span}) begin
          chain_records += 1'b1;
          chain_secure += XPTR_W'(sec_mem[position[PTR_W-1:0]]);
          head[position[PTR_W-1:0]] = 1'b1;
          chain_length += (XPTR_W + 1)'(len_mem[position[PTR_W-1:0]]) + 1'b1;
          position += XPTR_W'(len_mem[position[PTR_W-1:0]]) + 1'b1;
        end
      end
    end

    // Loss counts of the records not started, summed over the FIFO slots that hold the first
    // word of the waiting grant or of a record behind it
    always_comb begin
      held_count = '0;
      for (int w = 0; w < FIFO_WORDS; w++) begin
        if (head[w] || (nxt_mine && nxt_start[PTR_W-1:0] == PTR_W'(w))) begin
          held_count += CARRY_W'(count_of(word_mem[w]));
        end
      end
    end

    // Records still inside: not yet granted, granted and waiting, in the
    // output stage, or dropped and not yet reported.
    logic [7:0] held;
    assign held = 8'(dut.g_src[s].ungranted_q) + 8'(nxt_mine) + 8'(out_valid && out_src == s)
        + 8'(dut.g_src[s].rep_q);

    // Each task proves one source. Leaving out the other source's invariants
    // keeps the step of as_carry within two minutes at 29-bit TAIL.
    always_comb begin
      if (!init && s == `COUNT_SOURCE) begin
        as_not_negative : assert (balance[s] >= 0);
        as_held : assert (balance[s] == $signed(held));
        as_idle_balanced : assert (!fn_idle || balance[s] == 0);

        as_used : assert (used <= XPTR_W'(FIFO_WORDS));
        as_free : assert (dut.g_src[s].free_q == ND_FIFO_FREE_W'(FIFO_WORDS - used));
        as_unloaded : assert (unloaded - rptr <= gptr - rptr);
        as_granted : assert (gptr - rptr <= used);
        as_nxt_start : assert (!nxt_mine || nxt_start == unloaded);
        as_nxt_end : assert (nxt_mine ? gptr == nxt_end : gptr == unloaded);
        as_chain : assert ({1'b0, chain_span} == chain_length);
        as_ungranted : assert (dut.g_src[s].ungranted_q == chain_records);
        as_sec_pend :
        assert (dut.g_src[s].sec_pend_q ==
            chain_secure + XPTR_W'(nxt_mine && sec_mem[nxt_start[PTR_W-1:0]]));
        as_rep :
        assert (dut.g_src[s].rep_q <= FIFO_WORDS + 3
            && (!dut.fn_sec_en_q || dut.g_src[s].rep_q <= 16));
        as_carry : assert (dut.g_src[s].carry_in == held_count);
      end
    end
`endif

`ifdef CHECK_LOSS
    // Loss counts of full and loss records. The count offered, less the count taken by the sink
    // and the count given back (before saturation), is held in the output stage, in carry_in
    // or on its way back in drop_loss_sum, modulo 2^BAL_W. as_carry makes carry_in exact. The
    // difference is kept in one register because three running sums left yices minutes of
    // work even at 4 bits.
    localparam int BAL_W = CARRY_W;
    logic [BAL_W-1:0] count_inside, count_out, push_count;
    logic [CARRY_W:0] sum_prev, drop_loss_sum;
    logic [CARRY_W-1:0] carry_in;
    logic dropped_prev, dropped_prev2;
    logic [TAIL_W-1:0] drop_loss;

    assign drop_loss = fn_drop_loss[s*TAIL_W+:TAIL_W];
    assign drop_loss_sum = dut.g_src[s].drop_loss_sum;
    assign carry_in = dut.g_src[s].carry_in;
    assign push_count = enc_rec_valid[s] ? BAL_W'(count_of(enc_rec_data[s*256+:64])) : '0;
    assign count_out = (out_valid && dut.out_sop_q && out_src == s) ? BAL_W'(count_of(fn_data)) : '0;

    always_ff @(posedge clk) begin
      if (init) begin
        count_inside <= '0;
        sum_prev <= '0;
        dropped_prev <= 1'b0;
        dropped_prev2 <= 1'b0;
      end else begin
        count_inside <= count_inside + push_count - ((fn_valid && snk_ready) ? count_out : '0)
            - BAL_W'(drop_loss_sum);
        sum_prev <= drop_loss_sum;
        dropped_prev <= flush[s] || (push_count != '0 && !dut.g_src[s].push_ok);
        dropped_prev2 <= dropped_prev;
      end
    end

    // The give-back is subtracted on the left. With it added on the right, yices left the step
    // undecided after 15 minutes, and bitwuzla took 281 s.
    // as_drop_back is the step that as_drop_loss_zero needs at depth 1. A count on its way
    // back comes from a drop of the cycle before.
    always_comb begin
      if (!init) begin
        as_count_balance :
        assert (count_inside - BAL_W'(drop_loss_sum) == count_out + BAL_W'(carry_in));
        as_drop_loss_sat :
        assert (drop_loss == ((sum_prev > (CARRY_W + 1)'(TAIL_MAX)) ? TAIL_MAX : sum_prev[TAIL_W-1:0]));
        as_drop_back : assert (drop_loss_sum == '0 || dropped_prev);
        as_drop_loss_zero : assert (drop_loss == '0 || dropped_prev2);
        as_idle_no_back : assert (!fn_idle || (drop_loss == '0 && drop_loss_sum == '0));
      end
    end
`endif

`ifdef COVER
    // Flushes that start or cancel a counted record, and give-backs, one cycle back
    logic start_flushed, cancel_flushed, sum_clipped, given_back;
    logic head_counted;

    assign head_counted = dut.g_src[s].head_tail != '0;

    always_ff @(posedge clk) begin
      start_flushed <= !init && flush[s] && dut.g_src[s].load_sop && head_counted;
      cancel_flushed <= !init && dut.g_src[s].cancel;
      sum_clipped <= !init && dut.g_src[s].drop_loss_sum > (CARRY_W + 1)'(TAIL_MAX);
      given_back <= !init && fn_drop_loss[s*TAIL_W+:TAIL_W] != '0;
    end

    // carry_q is the held count being given back in the cycle after a flush
    always_comb begin
      if (!init) begin
        cv_waited : cover (waited[s] == 2 && grant[s]);
        cv_waited_bound : cover (waited[s] == 3 && waited[s] == weight_sum - SLOT_W'(weight[s]));
        cv_flush : cover (flush[s] && balance[s] > 1);
        cv_full_drop : cover (fn_drop[s*ND_LOSS_INC_W+:ND_LOSS_INC_W] != 0 && !flush[s]);
        cv_idle_after_traffic : cover (fn_idle && seen[s]);
        cv_drop_loss_start : cover (start_flushed && dut.g_src[s].carry_q != '0);
        cv_drop_loss_cancel : cover (cancel_flushed && dut.g_src[s].carry_q != '0);
        cv_drop_loss_push :
        cover (dut.g_src[s].flushed_q && dut.g_src[s].carry_q != '0
            && dut.g_src[s].tail_back_q && dut.g_src[s].push_tail_q != '0);
        cv_drop_loss_sat : cover (sum_clipped && fn_drop_loss[s*TAIL_W+:TAIL_W] == TAIL_MAX);
        cv_idle_after_back : cover (fn_idle && given_back);
        cv_loss_past_byte : cover (dut.g_src[s].loss_cnt_q[31:8] != '0);
      end
    end
`endif
  end

`ifdef CHECK_COUNT
  // A word in the output stage belongs to the record being streamed
  always_comb begin
    if (!init) begin
      as_cur_out : assert (!cur_more || (out_valid && !out_eop && out_src == cur_src));
      as_out_more : assert (!out_valid || out_eop || cur_more);
      as_cur_left : assert (!cur_more || cur_left != 2'd0);
    end
  end
`endif

`ifdef CHECK_FAIR
  always_comb begin
    if (!init) begin
      as_pass : assert (pass != '0 && !pass[ND_WEIGHT_W]);
      as_pos : assert (pos <= NUM_SOURCES);
    end
  end
`endif

endmodule
