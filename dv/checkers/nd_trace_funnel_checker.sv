// Protocol assertions and proof invariants of the trace funnel, bound into every instance
module nd_trace_funnel_checker #(
    parameter int NUM_PORTS  = 16,
    parameter int FIFO_WORDS = 16,
    parameter int LOSS_INC_W = 4,
    parameter int WEIGHT_W   = 8,
    parameter int TAIL_W     = 29,
    parameter int CARRY_W    = 33
) (
    input logic clk,
    input logic dbg_rst_n,
    input logic [NUM_PORTS-1:0] enc_rec_valid,
    input logic [NUM_PORTS*2-1:0] enc_rec_nwords_m1,
    input logic [NUM_PORTS*5-1:0] fn_free,
    input logic [NUM_PORTS*LOSS_INC_W-1:0] fn_drop,
    input logic [NUM_PORTS*TAIL_W-1:0] fn_drop_loss,
    input logic [NUM_PORTS*256-1:0] enc_rec_data,
    input logic fn_valid,
    input logic [63:0] fn_data,
    input logic fn_sop,
    input logic fn_eop,
    input logic fn_secure,
    input logic snk_ready,
    input logic fn_idle,
    input logic rb_valid,
    input logic rb_write,
    input logic rb_wr_s1,
    input logic fn_sec_en_q,
    input logic [31:0] fn_weight_q[4],
    input logic [NUM_PORTS-1:0] arb_grant_vec,
    input logic [WEIGHT_W:0] arb_pass_q,
    input logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2):0] arb_pos_q,
    input logic out_valid_q,
    input logic out_eop_q,
    input logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] out_src_q,
    input logic out_done,
    input logic cur_more_q,
    input logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] cur_src_q,
    input logic [1:0] cur_left_q,
    input logic nxt_valid_q,
    input logic [$clog2(NUM_PORTS > 1 ? NUM_PORTS : 2)-1:0] nxt_src_q,
    input logic [$clog2(FIFO_WORDS):0] nxt_start_q,
    input logic [NUM_PORTS-1:0] src_backlog,
    input logic [NUM_PORTS-1:0] src_flush
);

  localparam int SRC_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PTR_W = $clog2(FIFO_WORDS);
  localparam int XPTR_W = PTR_W + 1;
  localparam logic [TAIL_W-1:0] TailMax = '1;

  // Full (2) and loss (3) records carry a loss count in TAIL (63:35), compact ones a time delta
  function automatic longint count_of(logic [63:0] word);
    return (word[3:0] == 4'd2 || word[3:0] == 4'd3) ? longint'(word[63:35]) : 0;
  endfunction

  logic chk_in_rec;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) chk_in_rec <= 1'b0;
    else if (fn_valid && snk_ready) chk_in_rec <= !fn_eop;
  end

  // a held word stays put
  a_hold :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && !snk_ready |=> fn_valid && $stable(
      fn_data
  ) && $stable(
      fn_sop
  ) && $stable(
      fn_eop
  ) && $stable(
      fn_secure
  ));

  // framing: a record starts only between records and continues inside one
  a_sop_between :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_valid |-> (fn_sop == !chk_in_rec));

  // no gap inside a record
  a_no_gap :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) chk_in_rec |-> fn_valid);

  // header length matches the framing
  a_len :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && fn_sop |-> (fn_eop == (fn_data[9:8] == 2'd0)));

  // The encoders push only records that fit fn_free. A bench that pushes others on purpose, to
  // test the drop of a record that does not fit, clears fits_rule.
  bit fits_rule = 1'b1;

  // free space never claims more than the FIFO
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    a_free :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_free[p*5+:5] <= 5'd16);
    a_fits :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid[p] && fits_rule |-> ({3'd0, enc_rec_nwords_m1[p*2+:2]} < fn_free[p*5+:5]));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_idle |-> !fn_valid && !cur_more_q && !nxt_valid_q);

  // cover points
  c_all_backlogged :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) &src_backlog);

  c_one_word_back_to_back :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
    fn_valid && snk_ready && fn_sop && fn_eop ##1 fn_valid && fn_sop && fn_eop);

  c_secure_flush :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) |src_flush);


  // Proof goals and the invariants that make them inductive. They mirror
  // dv/formal/nd_trace_funnel_formal.sv and are checked here at full size.

  // effective weights, zero counts as one
  int weight[NUM_PORTS];
  int weight_sum;
  always_comb begin
    weight_sum = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      weight[o] = int'(fn_weight_q[o/4][(o%4)*8+:WEIGHT_W]);
      if (weight[o] == 0) weight[o] = 1;
      weight_sum += weight[o];
    end
  end

  // Slots of the other sources up to and including slot (slot_pass, last)
  // of a round. Source o owns one slot in each pass from 1 to weight[o].
  function automatic int other_slots(int me, int slot_pass, int last);
    int count = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (o != me) begin
        if (weight[o] < slot_pass) count += weight[o];
        else count += slot_pass - 1 + ((o <= last) ? 1 : 0);
      end
    end
    return count;
  endfunction

  // Slots of the other sources since the last slot of source me up to the
  // last grant, slot (arb_pass_q, arb_pos_q - 1)
  function automatic int slots_since(int me);
    int pass = int'(arb_pass_q);
    int last = int'(arb_pos_q) - 1;
    int own;
    if (weight[me] < pass) own = weight[me];
    else own = pass - 1 + ((me <= last) ? 1 : 0);
    if (own != 0) return other_slots(me, pass, last) - other_slots(me, own, me);
    return weight_sum - weight[me] - other_slots(me, weight[me], me) + other_slots(me, pass, last);
  endfunction

  logic weight_write;
  assign weight_write = (rb_valid && rb_write) || rb_wr_s1;

  // round state
  a_pass :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    arb_pass_q != '0 && !arb_pass_q[WEIGHT_W]);
  a_pos :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) arb_pos_q <= NUM_PORTS);

  // output stage
  a_cur_out :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    cur_more_q |-> out_valid_q && !out_eop_q && out_src_q == cur_src_q);
  a_out_more :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
    out_valid_q && !out_eop_q |-> cur_more_q);
  a_cur_left :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) cur_more_q |-> cur_left_q != 2'd0);

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_inv
    // grants to the other sources while this one waits
    int waited;
    always_ff @(posedge clk or negedge dbg_rst_n) begin
      if (!dbg_rst_n) waited <= 0;
      else if (!src_backlog[s] || arb_grant_vec[s] || src_flush[s] || weight_write) waited <= 0;
      else if (|arb_grant_vec) waited <= waited + 1;
    end

    // records offered minus delivered and reported drops
    int   balance;
    logic delivered;
    assign delivered = out_done && out_src_q == SRC_W'(s);
    always_ff @(posedge clk or negedge dbg_rst_n) begin
      if (!dbg_rst_n) begin
        balance <= 0;
      end else begin
        balance <= balance + int'(enc_rec_valid[s]) - int'(delivered)
            - int'(fn_drop[s*LOSS_INC_W+:LOSS_INC_W]);
      end
    end

    // FIFO state of this source, read through the generate scope
    logic [XPTR_W-1:0] wptr, rptr, gptr, used, unloaded, nxt_end;
    logic [XPTR_W-1:0] ungranted, sec_pend;
    logic [PTR_W+1:0] rep;
    logic [4:0] free;
    logic [1:0] len_mem[FIFO_WORDS];
    logic [63:0] word_mem[FIFO_WORDS];
    logic [FIFO_WORDS-1:0] sec_mem;
    logic nxt_mine, cur_mine;
    logic [CARRY_W-1:0] carry_in;
    logic [CARRY_W:0] drop_loss_sum;
    logic [TAIL_W-1:0] drop_loss;
    logic push_ok;

    assign wptr = nd_trace_funnel.g_src[s].wptr_q;
    assign rptr = nd_trace_funnel.g_src[s].rptr_q;
    assign gptr = nd_trace_funnel.g_src[s].gptr_q;
    assign ungranted = nd_trace_funnel.g_src[s].ungranted_q;
    assign sec_pend = nd_trace_funnel.g_src[s].sec_pend_q;
    assign rep = nd_trace_funnel.g_src[s].rep_q;
    assign free = nd_trace_funnel.g_src[s].free_q;
    assign sec_mem = nd_trace_funnel.g_src[s].src_sec_mem;
    assign carry_in = nd_trace_funnel.g_src[s].carry_in;
    assign drop_loss_sum = nd_trace_funnel.g_src[s].drop_loss_sum;
    assign push_ok = nd_trace_funnel.g_src[s].push_ok;
    assign drop_loss = fn_drop_loss[s*TAIL_W+:TAIL_W];
    for (genvar w = 0; w < FIFO_WORDS; w++) begin : g_word
      assign len_mem[w] = nd_trace_funnel.g_src[s].src_len_mem[w];
      assign word_mem[w] = nd_trace_funnel.g_src[s].src_mem[w];
    end

    assign used = wptr - rptr;
    assign nxt_mine = nxt_valid_q && nxt_src_q == SRC_W'(s);
    assign cur_mine = cur_more_q && cur_src_q == SRC_W'(s);
    assign unloaded = rptr + (cur_mine ? XPTR_W'(cur_left_q) : '0);
    assign nxt_end = nxt_start_q + XPTR_W'(len_mem[nxt_start_q[PTR_W-1:0]]) + 1'b1;

    // walk the waiting records from the grant pointer
    int chain_span, chain_length, chain_records, chain_secure;
    logic [FIFO_WORDS-1:0] head;
    always_comb begin
      logic [XPTR_W-1:0] position;
      chain_span = int'(XPTR_W'(wptr - gptr));
      chain_length = 0;
      chain_records = 0;
      chain_secure = 0;
      head = '0;
      position = gptr;
      for (int step = 0; step < FIFO_WORDS; step++) begin
        if (chain_length < chain_span) begin
          chain_records += 1;
          chain_secure += int'(sec_mem[position[PTR_W-1:0]]);
          head[position[PTR_W-1:0]] = 1'b1;
          chain_length += int'(len_mem[position[PTR_W-1:0]]) + 1;
          position += XPTR_W'(len_mem[position[PTR_W-1:0]]) + 1'b1;
        end
      end
    end

    // records still inside: not granted, granted, in the output stage, or
    // dropped and not yet reported
    int held;
    assign held = int'(ungranted) + int'(nxt_mine) + int'(out_valid_q && out_src_q == SRC_W'(s))
        + int'(rep);

    // proof goals
    a_served :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) waited <= weight_sum - weight[s]);
    a_balance :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) balance == held);
    a_idle_balanced :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) fn_idle |-> balance == 0);

    // fairness invariants
    a_waited_slots :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) waited <= slots_since(s));
    a_waited_pos :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) waited != 0 |-> arb_pos_q != '0);

    // FIFO invariants
    a_used :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) used <= XPTR_W'(FIFO_WORDS));
    a_free_used :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) int'(free) == FIFO_WORDS - int'(used));
    a_unloaded :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      XPTR_W'(unloaded - rptr) <= XPTR_W'(gptr - rptr));
    a_granted :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) XPTR_W'(gptr - rptr) <= used);
    a_nxt_start :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) nxt_mine |-> nxt_start_q == unloaded);
    a_nxt_end :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) nxt_mine |-> gptr == nxt_end);
    a_no_nxt :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) !nxt_mine |-> gptr == unloaded);
    a_chain :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) chain_length == chain_span);
    a_ungranted :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) int'(ungranted) == chain_records);
    a_sec_pend :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      int'(sec_pend) == chain_secure + int'(nxt_mine && sec_mem[nxt_start_q[PTR_W-1:0]]));
    a_rep :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      int'(rep) <= FIFO_WORDS + 3 && (!fn_sec_en_q || rep <= 16));

    // Loss counts. Counts of full and loss records offered = counts of those started towards
    // the sink (taken, or first word in the output stage) + counts given back + counts held
    // (carry_in) + counts on their way back (drop_loss_sum).
    longint count_in, count_sunk, count_back, count_out, push_count, sum_prev, held_prev;
    longint held_prev2;
    logic dropped_prev, dropped_prev2;
    assign push_count = enc_rec_valid[s] ? count_of(enc_rec_data[s*256+:64]) : 0;
    assign count_out = (out_valid_q && fn_sop && out_src_q == SRC_W'(s)) ? count_of(fn_data) : 0;
    always_ff @(posedge clk or negedge dbg_rst_n) begin
      if (!dbg_rst_n) begin
        count_in <= 0;
        count_sunk <= 0;
        count_back <= 0;
        sum_prev <= 0;
        held_prev <= 0;
        held_prev2 <= 0;
        dropped_prev <= 1'b0;
        dropped_prev2 <= 1'b0;
      end else begin
        count_in <= count_in + push_count;
        if (fn_valid && snk_ready) count_sunk <= count_sunk + count_out;
        count_back <= count_back + longint'(drop_loss_sum);
        sum_prev <= longint'(drop_loss_sum);
        held_prev <= longint'(carry_in) + push_count;
        held_prev2 <= held_prev;
        dropped_prev <= src_flush[s] || (push_count != 0 && !push_ok);
        dropped_prev2 <= dropped_prev;
      end
    end

    // carry_in sums the counts of the records not started: the waiting grant and those behind
    // it, over the FIFO slots that hold their first words
    longint held_count;
    always_comb begin
      held_count = 0;
      for (int w = 0; w < FIFO_WORDS; w++) begin
        if (head[w] || (nxt_mine && nxt_start_q[PTR_W-1:0] == PTR_W'(w))) begin
          held_count += count_of(word_mem[w]);
        end
      end
    end
    a_carry :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) longint'(carry_in) == held_count);
    a_count_balance :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      count_in == count_sunk + count_out + count_back + longint'(carry_in)
        + longint'(drop_loss_sum));
    // two cycles after the drop, saturated, and only then
    a_drop_loss_sat :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      longint'(drop_loss) == (sum_prev > longint'(TailMax) ? longint'(TailMax) : sum_prev));
    a_drop_loss_zero :
    assert property (@(posedge clk) disable iff (!dbg_rst_n) drop_loss != '0 |-> dropped_prev2);
    // at most the counts the source held and pushed in the cycle of the drop
    a_drop_loss_held :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      longint'(drop_loss) <= held_prev2);
    // a count comes back only after its drop was reported
    a_drop_loss_report :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      drop_loss != '0 |-> $past(fn_drop[s*LOSS_INC_W+:LOSS_INC_W]) != '0);
    // an idle funnel has no count on its way back
    a_idle_no_back :
    assert property (@(posedge clk) disable iff (!dbg_rst_n)
      fn_idle |-> drop_loss == '0 && drop_loss_sum == '0);
  end

  c_drop_loss :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) |fn_drop_loss);

endmodule

bind nd_trace_funnel nd_trace_funnel_checker #(
    .NUM_PORTS (NUM_PORTS),
    .FIFO_WORDS(ND_FIFO_WORDS),
    .LOSS_INC_W(ND_LOSS_INC_W),
    .WEIGHT_W  (ND_WEIGHT_W),
    .TAIL_W    (ND_REC_TAIL_W),
    .CARRY_W   (ND_FN_CARRY_W)
) u_checker (
    .clk              (clk),
    .dbg_rst_n        (dbg_rst_n),
    .enc_rec_valid    (enc_rec_valid),
    .enc_rec_nwords_m1(enc_rec_nwords_m1),
    .fn_free          (fn_free),
    .fn_drop          (fn_drop),
    .fn_drop_loss     (fn_drop_loss),
    .enc_rec_data     (enc_rec_data),
    .fn_valid         (fn_valid),
    .fn_data          (fn_data),
    .fn_sop           (fn_sop),
    .fn_eop           (fn_eop),
    .fn_secure        (fn_secure),
    .snk_ready        (snk_ready),
    .fn_idle          (fn_idle),
    .rb_valid         (rb_valid),
    .rb_write         (rb_write),
    .rb_wr_s1         (rb_wr_s1),
    .fn_sec_en_q      (fn_sec_en_q),
    .fn_weight_q      (fn_weight_q),
    .arb_grant_vec    (arb_grant_vec),
    .arb_pass_q       (arb_pass_q),
    .arb_pos_q        (arb_pos_q),
    .out_valid_q      (out_valid_q),
    .out_eop_q        (out_eop_q),
    .out_src_q        (out_src_q),
    .out_done         (out_done),
    .cur_more_q       (cur_more_q),
    .cur_src_q        (cur_src_q),
    .cur_left_q       (cur_left_q),
    .nxt_valid_q      (nxt_valid_q),
    .nxt_src_q        (nxt_src_q),
    .nxt_start_q      (nxt_start_q),
    .src_backlog      (src_backlog),
    .src_flush        (src_flush)
);
