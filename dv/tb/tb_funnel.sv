// Unit testbench of the trace funnel
module tb_funnel;

  localparam int P = 16;
  localparam int WORD_W = 64;
  localparam int REC_BUS_W = 256;
  localparam int WINDOW = 8192;
  localparam int MAX_CYCLES = 400000;
  localparam int TAIL_W = 29;
  localparam longint TAIL_MAX = (64'd1 << TAIL_W) - 1;
  localparam int FIFO_WORDS = 16;

  typedef struct {
    int unsigned seq;
    int          len;
    bit          sec;
    bit          compact;
    logic [63:0] words[4];
    longint      push_cycle;
    bit          visible;
    bit          dropped;
  } rec_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic dbg_rst_n = 1'b0;
  logic sec_dbg_en = 1'b1;
  logic [P-1:0] enc_rec_valid = '0;
  logic [P*REC_BUS_W-1:0] enc_rec_data = '0;
  logic [P*2-1:0] enc_rec_nwords_m1 = '0;
  logic [P-1:0] enc_rec_secure = '0;
  logic [P*4-1:0] enc_loss_inc = '0;
  wire [P*5-1:0] fn_free;
  wire [P*4-1:0] fn_drop;
  wire [P*TAIL_W-1:0] fn_drop_loss;
  wire fn_valid;
  wire [63:0] fn_data;
  wire fn_sop;
  wire fn_eop;
  wire fn_secure;
  logic snk_ready = 1'b1;
  wire fn_idle;
  logic rb_valid = 1'b0;
  logic rb_write = 1'b0;
  logic [15:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_wstrb = '0;
  logic rb_secure = 1'b0;
  wire rb_hit;
  wire [31:0] rb_rdata;

  nd_trace_funnel #(
      .NUM_PORTS(P)
  ) dut (
      .clk              (clk),
      .dbg_rst_n        (dbg_rst_n),
      .sec_dbg_en       (sec_dbg_en),
      .enc_rec_valid    (enc_rec_valid),
      .enc_rec_data     (enc_rec_data),
      .enc_rec_nwords_m1(enc_rec_nwords_m1),
      .enc_rec_secure   (enc_rec_secure),
      .enc_loss_inc     (enc_loss_inc),
      .fn_free          (fn_free),
      .fn_drop          (fn_drop),
      .fn_drop_loss     (fn_drop_loss),
      .fn_valid         (fn_valid),
      .fn_data          (fn_data),
      .fn_sop           (fn_sop),
      .fn_eop           (fn_eop),
      .fn_secure        (fn_secure),
      .snk_ready        (snk_ready),
      .fn_idle          (fn_idle),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_wstrb         (rb_wstrb),
      .rb_secure        (rb_secure),
      .rb_hit           (rb_hit),
      .rb_rdata         (rb_rdata)
  );

  // Test settings
  string test_name;
  int unsigned seed;
  int src_pct[P];          // push attempt per cycle, percent
  int burst_on_pct;        // bursty sources: chance to switch on
  int burst_off_pct;
  bit src_on[P];
  int ready_pct = 100;
  int secure_pct = 0;
  int compact_pct = 50;
  int loss_pct = 0;
  int min_len = 1;
  int max_len = 4;
  int over_pct = 0;        // pushes that ignore fn_free and may not fit
  int loss_rec_pct = 0;    // loss records (type 3, two words) among the pushes
  int weight[P];
  bit gen_stop = 1'b0;
  bit fair_check = 1'b0;
  bit bound_check = 1'b0;
  longint fair_from = 0;
  longint fair_to = 0;

  // Model state
  rec_t q[P][$];
  int unsigned seq_next[P];
  bit gate[P];
  longint offered[P];
  longint accepted[P];
  longint delivered[P];
  longint model_drop[P];
  longint model_sec_drop[P];
  longint loss_sum[P];
  longint drop_seen[P];
  int flush_pending[P][$];
  bit flush_armed = 1'b0;
  longint cycle = 0;
  longint last_fall = -100;
  bit sec_prev = 1'b1;
  bit prev_valid = 1'b0;
  bit prev_hs = 1'b0;
  bit in_rec = 1'b0;
  int cur_src = 0;
  int cur_word = 0;
  int cum[P][$];
  int fails = 0;

  // Loss counts given back: the TAIL of every full and loss record dropped in a cycle, summed and
  // saturated, is expected on fn_drop_loss two cycles later and zero in every other cycle. occ is
  // the bench's own count of the words each FIFO holds, which decides whether a push fits.
  int occ[P];
  longint back_push[P];    // counts of the pushes dropped in the previous cycle
  longint back_due[P];     // counts of the drops two cycles before, due on fn_drop_loss now
  longint back_total[P];
  longint back_seen[P];
  // how often each kind of drop gave a count back (a test checks it reached every kind)
  longint n_back_flush = 0;
  longint n_back_fall_push = 0;
  longint n_back_sec = 0;
  longint n_back_full = 0;
  longint n_back_sat = 0;
  longint n_back_start = 0;
  longint n_back_cancel = 0;

  // fn_idle model. A drop of cycle c keeps the funnel busy in cycles c + 1 and c + 2, while its
  // report and its give-back are on their way.
  bit push_dropped = 1'b0;
  bit dropped_prev2 = 1'b0;
  longint n_idle_hold1 = 0;
  longint n_idle_hold2 = 0;

  // directed pushes of the drop_idle test: 1 full, 2 secure full, 3 compact, 4 loss record
  int shot[P];

  // Register model. Every increment is booked to the cycle of its event and lands in the counter
  // at the end of that cycle. Flush drops are found one cycle late, so they are added to the
  // previous cycle's book before it is applied. A CLEAR on the bus in cycle w acts in cycle w + 1
  // and keeps the increments of w + 1, and a read in cycle w returns the value of cycle w + 1.
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  longint reg_loss[P];
  longint reg_records[P];
  longint reg_sec[P];
  longint inc_enc[P];
  longint inc_drop[P];
  longint inc_records[P];
  longint inc_sec[P];
  longint last_enc[P];
  longint last_drop[P];
  longint last_records[P];
  longint last_sec[P];
  bit last_flush = 1'b0;
  bit clear_bus = 1'b0;
  bit clear_last = 1'b0;
  bit read_last = 1'b0;
  logic [15:0] read_addr_last;
  longint read_expect;
  logic [15:0] read_expect_addr;
  bit cleared = 1'b0;
  longint n_reads = 0;

  // counter cases the tests must reach
  longint n_clear = 0;
  longint n_clear_loss = 0;
  longint n_clear_records = 0;
  longint n_clear_sec = 0;
  longint n_clear_flush = 0;
  longint n_flushed[P];
  longint n_full_flush = 0;
  longint n_flush16 = 0;
  longint n_both[P];
  longint n_both_flush = 0;
  longint max_loss_inc = 0;
  bit fall_push_full[P];

  function automatic longint count_add(longint value, longint inc);
    return (value + inc > COUNT_MAX) ? COUNT_MAX : value + inc;
  endfunction

  function automatic longint reg_model(logic [15:0] addr);
    int s;
    s = int'(addr[5:2]);
    case (addr[15:6])
      10'h009: return reg_loss[s];
      10'h00A: return reg_records[s];
      10'h00B: return reg_sec[s];
      default: return -1;
    endcase
  endfunction

  function automatic longint count_of(logic [63:0] word);
    return (word[3:0] == 4'd2 || word[3:0] == 4'd3) ? longint'(word[63:35]) : 0;
  endfunction

  // A waiting grant cancelled by a flush, read from the DUT only to count that the test reached it
  logic [P-1:0] dut_cancel;
  for (genvar g = 0; g < P; g++) begin : g_probe
    assign dut_cancel[g] = dut.g_src[g].cancel;
  end
  logic [P-1:0] cancel_prev = '0;
  always @(posedge clk) cancel_prev <= dut_cancel;

  task automatic fail(string msg);
    if (fails == 0) begin
      $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, msg);
    end
    fails++;
    $fatal(1, "stopping on first failure");
  endtask

  function automatic int find_next(int s);
    // drop dropped records at the head, return index of the first live record
    while (q[s].size() > 0 && q[s][0].dropped) begin
      void'(q[s].pop_front());
    end
    return (q[s].size() > 0) ? 0 : -1;
  endfunction

  // Monitor and model, one step per cycle
  always @(posedge clk) begin
    if (dbg_rst_n) begin
      bit fall;
      bit new_word;
      bit hs;
      bit flush_dropped;
      cycle++;
      fall = sec_prev && !sec_dbg_en;
      hs = fn_valid && snk_ready;
      new_word = fn_valid && (!prev_valid || prev_hs);

      // Output: a new word was loaded in the previous cycle
      if (new_word) occ[fn_sop ? int'(fn_data[7:4]) : cur_src]--;

      // Output: visibility of a new record
      if (new_word && fn_sop) begin
        int s;
        int i;
        int unsigned sq;
        s = int'(fn_data[7:4]);
        sq = fn_data[63:35];
        if (in_rec) fail("sop inside a record");
        i = find_next(s);
        if (i < 0) fail($sformatf("source %0d delivered a record that was never accepted", s));
        if (q[s][0].seq != sq) begin
          fail($sformatf("source %0d out of order: expected seq %0d, seen %0d", s, q[s][0].seq, sq));
        end
        if (q[s][0].visible) fail("record started twice");
        q[s][0].visible = 1'b1;
      end

      // Output: words at the handshake
      if (hs) begin
        int s;
        if (fn_sop) begin
          s = int'(fn_data[7:4]);
          in_rec = 1'b1;
          cur_src = s;
          cur_word = 0;
        end else if (!in_rec) begin
          fail("word outside a record");
        end
        s = cur_src;
        if (q[s].size() == 0 || !q[s][0].visible) fail("handshake without a started record");
        if (fn_data !== q[s][0].words[cur_word]) begin
          fail($sformatf("source %0d seq %0d word %0d: expected %h, seen %h", s, q[s][0].seq,
                         cur_word, q[s][0].words[cur_word], fn_data));
        end
        if (fn_secure !== q[s][0].sec) fail("secure flag differs");
        if (fn_eop !== (cur_word == q[s][0].len - 1)) fail("eop misplaced");
        cur_word++;
        if (fn_eop) begin
          void'(q[s].pop_front());
          delivered[s]++;
          inc_records[s]++;
          in_rec = 1'b0;
        end
      end
      for (int s = 0; s < P; s++) begin
        cum[s].push_back(int'(delivered[s]));
      end

      // Flush of the previous cycle, now that the started record is known
      flush_dropped = 1'b0;
      for (int s = 0; s < P; s++) begin
        longint back;
        longint back_flush;
        back_flush = 0;
        if (flush_armed) begin
          int n;
          bit started;
          n = 0;
          // a record of this source started in the flush cycle, so it is kept
          started = new_word && fn_sop && int'(fn_data[7:4]) == s && flush_pending[s].size() > 0;
          foreach (q[s][k]) begin
            if (!q[s][k].visible && !q[s][k].dropped && (q[s][k].push_cycle < cycle)) begin
              foreach (flush_pending[s][m]) begin
                if (flush_pending[s][m] == q[s][k].seq) begin
                  q[s][k].dropped = 1'b1;
                  n++;
                  occ[s] -= q[s][k].len;
                  back_flush += count_of(q[s][k].words[0]);
                end
              end
            end
          end
          model_drop[s] += n;
          model_sec_drop[s] += n;
          last_drop[s] += n;
          last_sec[s] += n;
          n_flushed[s] += n;
          if (n > 0) begin
            last_flush = 1'b1;
            if (last_enc[s] > 0) n_both_flush++;
            if (fall_push_full[s]) n_full_flush++;
            if (last_sec[s] >= 16) n_flush16++;
          end
          if (n > 0) begin
            gate[s] = 1'b1;
            flush_dropped = 1'b1;
          end
          flush_pending[s].delete();
          if (back_flush > 0) n_back_flush++;
          if (back_flush > 0 && started) n_back_start++;
          if (back_flush > 0 && cancel_prev[s]) n_back_cancel++;
        end

        // Counts given back for the drops of two cycles before
        if (longint'(fn_drop_loss[s*TAIL_W+:TAIL_W]) != back_due[s]) begin
          fail($sformatf("source %0d: fn_drop_loss %0d, expected %0d for the drops of cycle %0d", s,
                         fn_drop_loss[s*TAIL_W+:TAIL_W], back_due[s], cycle - 2));
        end
        back_total[s] += back_due[s];
        back_seen[s] += longint'(fn_drop_loss[s*TAIL_W+:TAIL_W]);

        // and those of the previous cycle, due in the next one
        back = back_flush + back_push[s];
        if (back > TAIL_MAX) begin
          back = TAIL_MAX;
          n_back_sat++;
        end
        back_due[s] = back;
        back_push[s] = 0;
        if (int'(fn_free[s*5+:5]) > FIFO_WORDS - occ[s]) begin
          fail($sformatf("source %0d: fn_free %0d with %0d words held", s, fn_free[s*5+:5], occ[s]));
        end
      end
      flush_armed = 1'b0;

      // Idle
      begin
        bit busy;
        bit unreported;
        bit dropped_prev;
        bit idle_expected;
        busy = fn_valid;
        unreported = 1'b0;
        for (int s = 0; s < P; s++) begin
          foreach (q[s][k]) if (!q[s][k].dropped) busy = 1'b1;
          if (model_drop[s] > drop_seen[s]) unreported = 1'b1;
        end
        dropped_prev = push_dropped || flush_dropped;
        idle_expected = !busy && !unreported && !dropped_prev && !dropped_prev2;
        if (fn_idle !== idle_expected) begin
          fail($sformatf("fn_idle %b, expected %b (records held %b, drops unreported %b, drops in cycles %0d and %0d: %b %b)",
                         fn_idle, idle_expected, busy, unreported, cycle - 1, cycle - 2, dropped_prev,
                         dropped_prev2));
        end
        if (!busy && dropped_prev && !dropped_prev2) n_idle_hold1++;
        if (!busy && !unreported && !dropped_prev && dropped_prev2) n_idle_hold2++;
        dropped_prev2 = dropped_prev;
        push_dropped = 1'b0;
      end

      // Counters after the previous cycle's increments
      if (clear_last) begin
        bit any_loss;
        bit any_records;
        bit any_sec;
        any_loss = 1'b0;
        any_records = 1'b0;
        any_sec = 1'b0;
        for (int s = 0; s < P; s++) begin
          if (last_enc[s] + last_drop[s] > 0) any_loss = 1'b1;
          if (last_records[s] > 0) any_records = 1'b1;
          if (last_sec[s] > 0) any_sec = 1'b1;
        end
        n_clear++;
        n_clear_loss += any_loss;
        n_clear_records += any_records;
        n_clear_sec += any_sec;
        n_clear_flush += last_flush;
        cleared = 1'b1;
      end
      for (int s = 0; s < P; s++) begin
        longint loss_inc;
        loss_inc = last_enc[s] + last_drop[s];
        if (loss_inc > max_loss_inc) max_loss_inc = loss_inc;
        if (last_enc[s] > 0 && last_drop[s] > 0) n_both[s]++;
        reg_loss[s] = clear_last ? loss_inc : count_add(reg_loss[s], loss_inc);
        reg_records[s] = clear_last ? last_records[s] : count_add(reg_records[s], last_records[s]);
        reg_sec[s] = clear_last ? last_sec[s] : count_add(reg_sec[s], last_sec[s]);
      end
      if (read_last) begin
        read_expect = reg_model(read_addr_last);
        read_expect_addr = read_addr_last;
      end

      // Bubble check
      if (!fn_valid && (cycle > last_fall + 8)) begin
        for (int s = 0; s < P; s++) begin
          foreach (q[s][k]) begin
            if (!q[s][k].dropped && !q[s][k].visible && (q[s][k].push_cycle <= cycle - 3)) begin
              fail($sformatf("bubble while source %0d seq %0d waits since cycle %0d", s,
                             q[s][k].seq, q[s][k].push_cycle));
            end
          end
        end
      end

      // Pushes of this cycle
      if (fall) begin
        last_fall = cycle;
        for (int s = 0; s < P; s++) begin
          bit any_sec;
          any_sec = enc_rec_valid[s] && enc_rec_secure[s];
          foreach (q[s][k]) begin
            if (!q[s][k].visible && !q[s][k].dropped && q[s][k].sec) any_sec = 1'b1;
          end
          if (any_sec) begin
            foreach (q[s][k]) begin
              if (!q[s][k].visible && !q[s][k].dropped) flush_pending[s].push_back(q[s][k].seq);
            end
            flush_armed = 1'b1;
          end
        end
      end
      for (int s = 0; s < P; s++) begin
        loss_sum[s] += enc_loss_inc[s*4+:4];
        inc_enc[s] += enc_loss_inc[s*4+:4];
        drop_seen[s] += fn_drop[s*4+:4];
        fall_push_full[s] = fall && enc_rec_valid[s] && occ[s] == FIFO_WORDS;
        if (enc_rec_valid[s]) begin
          rec_t r;
          bit flushed;
          bit drop_sec;
          bit drop_gate;
          bit drop_full;
          r.len = int'(enc_rec_nwords_m1[s*2+:2]) + 1;
          for (int w = 0; w < 4; w++) r.words[w] = enc_rec_data[s*REC_BUS_W+w*WORD_W+:WORD_W];
          r.seq = r.words[0][63:35];
          r.sec = enc_rec_secure[s];
          r.compact = r.words[0][3:0] == 4'd1;
          r.push_cycle = cycle;
          r.visible = 1'b0;
          r.dropped = 1'b0;
          offered[s]++;
          flushed = 1'b0;
          foreach (flush_pending[s][m]) flushed = 1'b1;
          flushed = flushed || (fall && r.sec);
          drop_sec = r.sec && !sec_dbg_en;
          drop_gate = gate[s] && r.compact;
          drop_full = r.len > FIFO_WORDS - occ[s];
          if (flushed || drop_sec || drop_gate || drop_full) begin
            model_drop[s]++;
            inc_drop[s]++;
            if (flushed || drop_sec) begin
              model_sec_drop[s]++;
              inc_sec[s]++;
            end
            if (flushed) n_flushed[s]++;
            // a full FIFO counts only when its flush also takes this push
            if (!flushed) fall_push_full[s] = 1'b0;
            gate[s] = 1'b1;
            push_dropped = 1'b1;
            back_push[s] += count_of(r.words[0]);
            if (count_of(r.words[0]) > 0) begin
              if (flushed && fall) n_back_fall_push++;
              else if (drop_sec) n_back_sec++;
              else if (drop_full) n_back_full++;
            end
          end else begin
            accepted[s]++;
            q[s].push_back(r);
            occ[s] += r.len;
            if (!r.compact) gate[s] = 1'b0;
          end
        end
      end
      // Books move on by one cycle
      for (int s = 0; s < P; s++) begin
        last_enc[s] = inc_enc[s];
        last_drop[s] = inc_drop[s];
        last_records[s] = inc_records[s];
        last_sec[s] = inc_sec[s];
        inc_enc[s] = 0;
        inc_drop[s] = 0;
        inc_records[s] = 0;
        inc_sec[s] = 0;
      end
      last_flush = 1'b0;
      clear_last = clear_bus;
      clear_bus = rb_valid && rb_write && rb_addr == 16'h0210 && rb_wstrb[0] && rb_wdata[0];
      read_last = rb_valid && !rb_write;
      read_addr_last = rb_addr;

      sec_prev = sec_dbg_en;
      prev_valid = fn_valid;
      prev_hs = hs;
      if (cycle > MAX_CYCLES) fail("watchdog");
    end
  end

  // Sources and sink, decided for the next cycle
  always @(posedge clk) begin
    if (dbg_rst_n) begin
      for (int s = 0; s < P; s++) begin
        int credit;
        int len;
        logic [63:0] words[4];
        credit = int'(fn_free[s*5+:5]) - (enc_rec_valid[s] ? int'(enc_rec_nwords_m1[s*2+:2]) + 1 : 0);
        if (burst_on_pct > 0) begin
          if (src_on[s] && ($urandom_range(99) < burst_off_pct)) src_on[s] = 1'b0;
          else if (!src_on[s] && ($urandom_range(99) < burst_on_pct)) src_on[s] = 1'b1;
        end else begin
          src_on[s] = 1'b1;
        end
        len = $urandom_range(max_len, min_len);
        enc_loss_inc[s*4+:4] <= (!gen_stop && (loss_pct > 0) && ($urandom_range(99) < loss_pct)) ?
            4'($urandom_range(15, 1)) : 4'd0;
        if (shot[s] != 0 ||
            (!gen_stop && src_on[s] && (len <= credit || (over_pct > 0 && $urandom_range(99) < over_pct)) &&
             ($urandom_range(99) < src_pct[s]))) begin
          bit sec;
          bit compact;
          bit loss_rec;
          sec = $urandom_range(99) < secure_pct;
          compact = $urandom_range(99) < compact_pct;
          loss_rec = !compact && loss_rec_pct > 0 && $urandom_range(99) < loss_rec_pct;
          if (shot[s] != 0) begin
            sec = shot[s] == 2;
            compact = shot[s] == 3;
            loss_rec = shot[s] == 4;
            shot[s] = 0;
          end
          if (loss_rec) begin
            len = 2;
            sec = 1'b0;
          end
          for (int w = 0; w < 4; w++) words[w] = {$urandom, $urandom};
          words[0][3:0] = compact ? 4'd1 : (loss_rec ? 4'd3 : 4'd2);
          words[0][7:4] = 4'(s);
          words[0][9:8] = 2'(len - 1);
          words[0][10] = sec;
          words[0][63:35] = 29'(seq_next[s]);
          seq_next[s]++;
          enc_rec_valid[s] <= 1'b1;
          enc_rec_nwords_m1[s*2+:2] <= 2'(len - 1);
          enc_rec_secure[s] <= sec;
          for (int w = 0; w < 4; w++) begin
            enc_rec_data[s*REC_BUS_W+w*WORD_W+:WORD_W] <= (w < len) ? words[w] : {$urandom, $urandom};
          end
        end else begin
          enc_rec_valid[s] <= 1'b0;
        end
      end
      snk_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // Register bus master, answer two cycles after the request
  task automatic rb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, output logic [31:0] rdata);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= write;
    rb_addr <= addr;
    rb_wdata <= wdata;
    rb_wstrb <= strb;
    @(posedge clk);
    rb_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (rb_hit !== 1'b1) fail($sformatf("no rb_hit for address %h", addr));
    rdata = rb_rdata;
  endtask

  task automatic rb_write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    rb_access(1'b1, addr, data, 4'hF, unused);
  endtask

  task automatic rb_expect(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rb_access(1'b0, addr, '0, 4'h0, data);
    if (data !== expected) fail($sformatf("%s: expected %0d (%h), read %0d (%h)", what, expected,
                                          expected, data, data));
  endtask

  task automatic set_weights();
    for (int k = 0; k < 4; k++) begin
      rb_write_reg(16'h0200 + 16'(4 * k), {8'(weight[4*k+3]), 8'(weight[4*k+2]), 8'(weight[4*k+1]),
                                             8'(weight[4*k])});
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!fn_idle) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) fail("funnel never idle after the sources stopped");
    end
  endtask

  task automatic drain();
    gen_stop = 1'b1;
    ready_pct = 100;
    wait_cycles(4);
    wait_idle();
    wait_cycles(4);
  endtask

  // Accounting against the model
  task automatic check_balance();
    for (int s = 0; s < P; s++) begin
      longint live;
      live = 0;
      foreach (q[s][k]) if (!q[s][k].dropped) live++;
      if (live != 0) fail($sformatf("source %0d: %0d accepted records never delivered", s, live));
      if (delivered[s] + model_drop[s] != offered[s]) begin
        fail($sformatf("source %0d: delivered %0d + dropped %0d != offered %0d", s, delivered[s],
                       model_drop[s], offered[s]));
      end
      if (drop_seen[s] != model_drop[s]) begin
        fail($sformatf("source %0d: fn_drop reported %0d, model %0d", s, drop_seen[s],
                       model_drop[s]));
      end
      if (back_seen[s] != back_total[s] || back_push[s] != 0 || back_due[s] != 0) begin
        fail($sformatf("source %0d: fn_drop_loss gave back %0d, model %0d", s, back_seen[s],
                       back_total[s]));
      end
    end
  endtask

  task automatic check_accounts();
    check_balance();
    for (int s = 0; s < P; s++) begin
      rb_expect(16'h0280 + 16'(4 * s), 32'(delivered[s]), $sformatf("FN_RECORDS[%0d]", s));
      rb_expect(16'h0240 + 16'(4 * s), 32'(model_drop[s] + loss_sum[s]), $sformatf("FN_LOSS[%0d]", s));
      rb_expect(16'h02C0 + 16'(4 * s), 32'(model_sec_drop[s]), $sformatf("FN_SEC_DROP[%0d]", s));
    end
  endtask

  // Counter read against the register model of the cycle the bus returns
  task automatic rb_expect_count(input logic [15:0] addr, input string what);
    logic [31:0] data;
    rb_access(1'b0, addr, '0, 4'h0, data);
    if (read_expect_addr !== addr) fail($sformatf("%s: the model missed the read", what));
    if (data !== 32'(read_expect)) begin
      fail($sformatf("%s: expected %0d (%h), read %0d (%h)", what, read_expect, 32'(read_expect), data,
                     data));
    end
    n_reads++;
  endtask

  task automatic check_counters();
    for (int s = 0; s < P; s++) begin
      rb_expect_count(16'h0240 + 16'(4 * s), $sformatf("FN_LOSS[%0d]", s));
      rb_expect_count(16'h0280 + 16'(4 * s), $sformatf("FN_RECORDS[%0d]", s));
      rb_expect_count(16'h02C0 + 16'(4 * s), $sformatf("FN_SEC_DROP[%0d]", s));
    end
  endtask

  // The register model must agree with the running totals until the first clear
  task automatic check_books();
    if (cleared) return;
    for (int s = 0; s < P; s++) begin
      if (reg_loss[s] != model_drop[s] + loss_sum[s] || reg_records[s] != delivered[s] ||
          reg_sec[s] != model_sec_drop[s]) begin
        fail($sformatf("source %0d: register model %0d %0d %0d against totals %0d %0d %0d", s,
                       reg_loss[s], reg_records[s], reg_sec[s], model_drop[s] + loss_sum[s],
                       delivered[s], model_sec_drop[s]));
      end
    end
  endtask

  // Smallest final count of every source, to show that every low byte wrapped
  task automatic check_wraps(input longint floor);
    longint low_loss;
    longint low_records;
    longint low_sec;
    low_loss = COUNT_MAX;
    low_records = COUNT_MAX;
    low_sec = COUNT_MAX;
    for (int s = 0; s < P; s++) begin
      if (reg_loss[s] < low_loss) low_loss = reg_loss[s];
      if (reg_records[s] < low_records) low_records = reg_records[s];
      if (reg_sec[s] < low_sec) low_sec = reg_sec[s];
    end
    $display("lowest counts over the sources: FN_LOSS %0d, FN_RECORDS %0d, FN_SEC_DROP %0d",
             low_loss, low_records, low_sec);
    if (low_loss < floor || low_records < floor || low_sec < floor) begin
      fail($sformatf("a counter stayed below %0d, the test did not exercise the wraps", floor));
    end
  endtask

  // CLEAR write, with secure debug falling in the bus cycle (fall 0), in the next one (fall 1) or not
  task automatic rb_clear(input int fall, input logic [31:0] wdata, input logic [3:0] strb);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_addr <= 16'h0210;
    rb_wdata <= wdata;
    rb_wstrb <= strb;
    if (fall == 0) sec_dbg_en <= 1'b0;
    @(posedge clk);
    rb_valid <= 1'b0;
    if (fall == 1) sec_dbg_en <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (rb_hit !== 1'b1) fail("no rb_hit for FN_CTRL");
  endtask

  // Share of every source in every window against its weight share
  task automatic check_fairness(real tolerance, bit use_bound);
    int wsum;
    longint checked;
    real worst;
    worst = 0.0;
    wsum = 0;
    for (int s = 0; s < P; s++) wsum += (weight[s] == 0) ? 1 : weight[s];
    checked = 0;
    for (longint t = fair_from; t + WINDOW <= fair_to; t++) begin
      int total;
      total = 0;
      for (int s = 0; s < P; s++) total += cum[s][t+WINDOW-1] - cum[s][t-1];
      for (int s = 0; s < P; s++) begin
        int count;
        int w;
        real expected;
        real err;
        w = (weight[s] == 0) ? 1 : weight[s];
        count = cum[s][t+WINDOW-1] - cum[s][t-1];
        expected = real'(total) * real'(w) / real'(wsum);
        err = (real'(count) > expected) ? real'(count) - expected : expected - real'(count);
        if (expected > 0.0 && err / expected > worst) worst = err / expected;
        if (use_bound) begin
          if (err > real'(w) + 2.0) begin
            fail($sformatf("window at %0d: source %0d weight %0d got %0d, share %0.1f", t, s, w,
                           count, expected));
          end
        end else if (err > tolerance * expected) begin
          fail($sformatf("window at %0d: source %0d weight %0d got %0d, share %0.1f (%0.2f%%)", t, s,
                         w, count, expected, 100.0 * err / expected));
        end
        checked++;
      end
    end
    if (checked == 0) fail("no fairness window checked");
    $display("fairness: %0d source windows checked, worst deviation %0.2f%% of the weight share",
             checked, 100.0 * worst);
  endtask

  initial begin
    logic [31:0] data;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fair_equal";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int s = 0; s < P; s++) begin
      src_pct[s] = 100;
      weight[s] = 1;
      src_on[s] = 1'b1;
    end
    burst_on_pct = 0;
    burst_off_pct = 0;

    repeat (5) @(posedge clk);
    dbg_rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "fair_equal", "fair_weights", "weights_random": begin
        if (test_name == "fair_weights") for (int s = 0; s < P; s++) weight[s] = (s % 4) + 1;
        if (test_name == "weights_random") for (int s = 0; s < P; s++) weight[s] = $urandom_range(255);
        gen_stop = 1'b1;
        set_weights();
        gen_stop = 1'b0;
        wait_cycles(500);
        fair_from = cycle;
        wait_cycles((test_name == "weights_random") ? 60000 : 40000);
        fair_to = cycle;
        drain();
        check_fairness(0.05, test_name == "weights_random");
        check_accounts();
      end
      "bursty_stall": begin
        for (int s = 0; s < P; s++) begin
          weight[s] = $urandom_range(8);
          src_pct[s] = $urandom_range(100, 10);
        end
        burst_on_pct = 5;
        burst_off_pct = 3;
        ready_pct = 60;
        loss_pct = 5;
        compact_pct = 70;
        gen_stop = 1'b1;
        set_weights();
        gen_stop = 1'b0;
        wait_cycles(30000);
        drain();
        check_accounts();
      end
      "one_word": begin
        min_len = 1;
        max_len = 1;
        for (int s = 0; s < P; s++) src_pct[s] = (s < 3) ? 100 : 20;
        wait_cycles(20000);
        drain();
        check_accounts();
      end
      "secure_withdraw": begin
        secure_pct = 30;
        compact_pct = 60;
        for (int s = 0; s < P; s++) src_pct[s] = $urandom_range(100, 20);
        for (int round = 0; round < 6; round++) begin
          wait_cycles($urandom_range(3000, 500));
          // stall the sink so the FIFOs hold records when secure debug goes away
          ready_pct = 0;
          wait_cycles(100);
          sec_dbg_en <= 1'b0;
          wait_cycles($urandom_range(200, 20));
          ready_pct = 70;
          wait_cycles($urandom_range(2000, 200));
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_accounts();
        begin
          longint total;
          total = 0;
          for (int s = 0; s < P; s++) total += model_sec_drop[s];
          if (total == 0) fail("no record was dropped on withdrawal, the test did not exercise it");
          $display("secure drops: %0d", total);
        end
      end
      "drop_loss": begin
        // Full and loss records dropped by every cause give their counts back: waiting records
        // flushed on withdrawal (also a waiting grant, and beside a record that starts in the
        // flush cycle), tagged records pushed in the fall cycle or after it, and records that do
        // not fit. Sources 8 to 15 carry counts near 2^29, so two of them saturate the sum.
        secure_pct = 30;
        compact_pct = 35;
        loss_rec_pct = 20;
        over_pct = 15;
        dut.u_checker.fits_rule = 1'b0;
        for (int s = 0; s < P; s++) begin
          src_pct[s] = $urandom_range(100, 30);
          weight[s] = $urandom_range(4, 1);
          if (s >= 8) seq_next[s] = (1 << TAIL_W) - (1 << 20) - $urandom_range(1000);
        end
        gen_stop = 1'b1;
        set_weights();
        gen_stop = 1'b0;
        for (int round = 0; round < 12; round++) begin
          wait_cycles($urandom_range(1500, 300));
          // every other withdrawal with a stalled sink, so the FIFOs are full and pushes do not fit
          ready_pct = (round % 2 == 0) ? 0 : 100;
          wait_cycles($urandom_range(100, 20));
          sec_dbg_en <= 1'b0;
          wait_cycles($urandom_range(100, 5));
          ready_pct = 70;
          wait_cycles($urandom_range(1000, 200));
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_accounts();
        $display("counts given back: flush %0d (start %0d, cancel %0d), fall push %0d, secure %0d, full %0d, saturated %0d",
                 n_back_flush, n_back_start, n_back_cancel, n_back_fall_push, n_back_sec, n_back_full,
                 n_back_sat);
        if (n_back_flush == 0 || n_back_start == 0 || n_back_cancel == 0 || n_back_fall_push == 0 ||
            n_back_sec == 0 || n_back_full == 0 || n_back_sat == 0) begin
          fail("a kind of drop never gave a count back, the test did not exercise it");
        end
      end
      "drop_idle": begin
        // Drops at an otherwise idle funnel, some a few cycles after a record of another source,
        // so the report and the give-back alone hold fn_idle low
        gen_stop = 1'b1;
        for (int round = 0; round < 600; round++) begin
          int s;
          int kind;
          wait_idle();
          wait_cycles($urandom_range(3));
          s = $urandom_range(P - 1);
          kind = $urandom_range(4);
          if ($urandom_range(1) == 1) begin
            shot[(s + $urandom_range(P - 1, 1)) % P] = $urandom_range(1) == 1 ? 4 : 1;
            wait_cycles($urandom_range(6));
          end
          case (kind)
            0: begin
              // secure push while secure debug is low
              sec_dbg_en <= 1'b0;
              wait_cycles($urandom_range(3, 1));
              shot[s] = 2;
            end
            1: begin
              // Secure push in the fall cycle. The shot is set away from the rising edge, so the
              // source sees it at the same edge at which secure debug falls.
              @(negedge clk);
              shot[s] = 2;
              @(posedge clk);
              sec_dbg_en <= 1'b0;
            end
            2: begin
              // every source at once
              sec_dbg_en <= 1'b0;
              wait_cycles($urandom_range(3, 1));
              for (int p = 0; p < P; p++) shot[p] = 2;
            end
            3: begin
              // a compact record behind a drop, which gives nothing back
              sec_dbg_en <= 1'b0;
              wait_cycles($urandom_range(3, 1));
              shot[s] = 2;
              wait_cycles($urandom_range(4, 1));
              shot[s] = 3;
            end
            default: begin
              // drops in two cycles in a row
              sec_dbg_en <= 1'b0;
              wait_cycles($urandom_range(3, 1));
              shot[s] = 2;
              wait_cycles(1);
              shot[(s + $urandom_range(1)) % P] = 2;
            end
          endcase
          wait_cycles(8);
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_accounts();
        $display("cycles held low only by drops of the cycle before: %0d, of two cycles before: %0d, fall pushes given back: %0d",
                 n_idle_hold1, n_idle_hold2, n_back_fall_push);
        if (n_idle_hold1 < 200 || n_idle_hold2 < 200 || n_back_fall_push < 50) begin
          fail("too few cycles held low by a recent drop alone, the test did not exercise them");
        end
      end
      "count_wrap": begin
        // Phases with secure debug low and pushes that ignore fn_free raise FN_SEC_DROP and the
        // drop part of FN_LOSS. Every counter of every source must pass 2,560, ten turns of its
        // low byte, and is read back live in every phase.
        min_len = 1;
        max_len = 2;
        loss_pct = 20;
        secure_pct = 50;
        dut.u_checker.fits_rule = 1'b0;
        for (int round = 0; round < 14; round++) begin
          over_pct = 0;
          ready_pct = 100;
          wait_cycles($urandom_range(6000, 4000));
          check_counters();
          over_pct = 50;
          sec_dbg_en <= 1'b0;
          wait_cycles($urandom_range(900, 500));
          check_counters();
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_accounts();
        check_books();
        check_counters();
        check_wraps(2560);
        $display("counter reads: %0d", n_reads);
      end
      "sec_flush_count": begin
        // Hundreds of withdrawals, each behind a stalled sink so the FIFOs are full. Pushes that
        // ignore fn_free reach a full FIFO in the fall cycle, and its flush takes them as well.
        min_len = 1;
        max_len = 2;
        secure_pct = 30;
        compact_pct = 40;
        over_pct = 25;
        dut.u_checker.fits_rule = 1'b0;
        for (int s = 0; s < P; s++) weight[s] = $urandom_range(4, 1);
        gen_stop = 1'b1;
        set_weights();
        gen_stop = 1'b0;
        for (int round = 0; round < 300; round++) begin
          // one-word rounds, so a flush can take 16 waiting records and the push
          max_len = (round % 2 == 0) ? 1 : 2;
          ready_pct = 100;
          wait_cycles($urandom_range(60, 10));
          ready_pct = 0;
          wait_cycles($urandom_range(40, 20));
          sec_dbg_en <= 1'b0;
          wait_cycles($urandom_range(4, 1));
          ready_pct = $urandom_range(100, 50);
          sec_dbg_en <= 1'b1;
          if (round % 30 == 29) check_counters();
        end
        drain();
        check_accounts();
        check_books();
        check_counters();
        begin
          longint low;
          low = COUNT_MAX;
          for (int s = 0; s < P; s++) if (n_flushed[s] < low) low = n_flushed[s];
          $display("records flushed: at least %0d per source, %0d flushes of a full FIFO with a push, %0d of 16 records or more",
                   low, n_full_flush, n_flush16);
          if (low < 1000 || n_full_flush < 50 || n_flush16 < 50) begin
            fail("too few flushed records or full flushes, the test did not exercise them");
          end
        end
      end
      "loss_drop_count": begin
        // Encoder losses in half of the cycles, against drops of records that do not fit, compact
        // records behind a drop, secure records and withdrawal flushes
        loss_pct = 50;
        over_pct = 30;
        ready_pct = 40;
        secure_pct = 20;
        dut.u_checker.fits_rule = 1'b0;
        for (int round = 0; round < 10; round++) begin
          wait_cycles($urandom_range(5000, 3000));
          check_counters();
          sec_dbg_en <= 1'b0;
          wait_cycles($urandom_range(50, 10));
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_accounts();
        check_books();
        check_counters();
        begin
          longint low;
          low = COUNT_MAX;
          for (int s = 0; s < P; s++) if (n_both[s] < low) low = n_both[s];
          $display("cycles with encoder losses and drops together: at least %0d per source, %0d with a flush, largest FN_LOSS step %0d",
                   low, n_both_flush, max_loss_inc);
          if (low < 1000 || n_both_flush < 20) fail("too few cycles with losses and drops together");
        end
      end
      "clear_busy": begin
        // CLEAR in cycles with deliveries, encoder losses, drops, secure drops and flushes, some
        // in the fall cycle of secure debug, and writes that must not clear (bit 0 low or its
        // strobe low). Every counter is read back after each write.
        min_len = 1;
        max_len = 2;
        loss_pct = 40;
        over_pct = 20;
        secure_pct = 30;
        dut.u_checker.fits_rule = 1'b0;
        for (int round = 0; round < 200; round++) begin
          int kind;
          kind = $urandom_range(5);
          wait_cycles($urandom_range(400, 100));
          case (kind)
            0: rb_clear(-1, 32'h1, 4'hF);
            1, 2: begin
              // full FIFOs, flushed in the clear's own cycle or in the bus cycle before it
              ready_pct = 0;
              wait_cycles($urandom_range(30, 10));
              rb_clear(kind - 1, 32'h1, 4'hF);
              ready_pct = 100;
            end
            3: begin
              sec_dbg_en <= 1'b0;
              wait_cycles($urandom_range(30, 5));
              rb_clear(-1, 32'h1, 4'hF);
            end
            4: rb_clear(-1, 32'hFFFF_FFFE, 4'hF);
            default: rb_clear(-1, 32'h1, 4'b1110);
          endcase
          check_counters();
          sec_dbg_en <= 1'b1;
        end
        drain();
        check_balance();
        check_counters();
        $display("clears: %0d, with increments of their own cycle in FN_LOSS %0d, FN_RECORDS %0d, FN_SEC_DROP %0d, with a flush %0d",
                 n_clear, n_clear_loss, n_clear_records, n_clear_sec, n_clear_flush);
        if (n_clear_loss < 50 || n_clear_records < 40 || n_clear_sec < 40 || n_clear_flush < 10) begin
          fail("too few clears met an increment, the test did not exercise them");
        end
      end
      "regs": begin
        gen_stop = 1'b1;
        for (int k = 0; k < 4; k++) rb_expect(16'h0200 + 16'(4 * k), 32'h0101_0101, "FN_WEIGHT reset");
        rb_access(1'b1, 16'h0204, 32'hA1B2_C3D4, 4'b0101, data);
        rb_expect(16'h0204, 32'h01B2_01D4, "FN_WEIGHT byte strobes");
        rb_expect(16'h0210, 32'h0, "FN_CTRL");
        gen_stop = 1'b0;
        loss_pct = 20;
        wait_cycles(3000);
        drain();
        check_accounts();
        rb_write_reg(16'h0210, 32'h1);
        for (int s = 0; s < P; s++) begin
          rb_expect(16'h0240 + 16'(4 * s), 32'h0, "FN_LOSS after clear");
          rb_expect(16'h0280 + 16'(4 * s), 32'h0, "FN_RECORDS after clear");
        end
      end
      default: fail({"unknown test ", test_name});
    endcase

    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
