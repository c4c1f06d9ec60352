// Unit testbench of nd_trace_encoder with a funnel FIFO model and an independent record decoder
`timescale 1ns / 1ps

module tb_encoder;
  `include "nd_defs.vh"

  localparam int PortIndex = 5;
  localparam int F = ND_NUM_FILTERS;
  localparam longint unsigned Max32 = 64'hFFFF_FFFF;
  localparam longint unsigned Mask48 = 64'hFFFF_FFFF_FFFF;
  localparam int FifoWords = ND_FIFO_WORDS;
  localparam int Watchdog = 400000;
  localparam longint TailMax = (64'd1 << ND_REC_TAIL_W) - 1;

  // DUT signals
  logic clk = 1'b0;
  logic dbg_rst_n = 1'b0;
  logic fn_rst_n = 1'b0;
  wire fn_rst_n_clk;
  logic dbg_en = 1'b0;
  logic sec_dbg_en = 1'b0;
  logic [F*ND_FLT_W-1:0] cfg_filter = '0;
  logic cfg_trace_data = 1'b0;
  logic mon_cplw_valid = 1'b0;
  logic [ND_CPL_W-1:0] mon_cplw = '0;
  logic mon_cplr_valid = 1'b0;
  logic [ND_CPL_W-1:0] mon_cplr = '0;
  logic [1:0] mon_untracked_lost = '0;
  logic mon_fnrst_lost_valid = 1'b0;
  logic [6:0] mon_fnrst_lost_count = '0;
  logic [ND_TIME_W-1:0] ts_time = '0;
  logic snk_sync_req = 1'b0;
  logic [ND_FIFO_FREE_W-1:0] fn_free;
  logic [ND_LOSS_INC_W-1:0] fn_drop;
  logic [ND_REC_TAIL_W-1:0] fn_drop_loss;
  wire enc_rec_valid;
  wire [ND_REC_BUS_W-1:0] enc_rec_data;
  wire [1:0] enc_rec_nwords_m1;
  wire enc_rec_secure;
  wire [ND_LOSS_INC_W-1:0] enc_loss_inc;
  wire enc_idle;

  // the functional reset reaches the encoder as in the block, through a synchronizer
  /* verilator lint_off PINCONNECTEMPTY */
  nd_rst_sync u_fn_rst_sync (
      .clk           (clk),
      .rst_n_in      (fn_rst_n),
      .rst_n_out     (),
      .rst_n_gate_out(),
      .rst_n_clk_out (fn_rst_n_clk)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nd_trace_encoder dut (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .fn_rst_n_clk(fn_rst_n_clk),
      .port_index(4'(PortIndex)),
      .dbg_en(dbg_en),
      .sec_dbg_en(sec_dbg_en),
      .cfg_filter(cfg_filter),
      .cfg_trace_data(cfg_trace_data),
      .mon_cplw_valid(mon_cplw_valid),
      .mon_cplw(mon_cplw),
      .mon_cplr_valid(mon_cplr_valid),
      .mon_cplr(mon_cplr),
      .mon_untracked_lost(mon_untracked_lost),
      .mon_fnrst_lost_valid(mon_fnrst_lost_valid),
      .mon_fnrst_lost_count(mon_fnrst_lost_count),
      .ts_time(ts_time),
      .snk_sync_req(snk_sync_req),
      .fn_free(fn_free),
      .fn_drop(fn_drop),
      .fn_drop_loss(fn_drop_loss),
      .enc_rec_valid(enc_rec_valid),
      .enc_rec_data(enc_rec_data),
      .enc_rec_nwords_m1(enc_rec_nwords_m1),
      .enc_rec_secure(enc_rec_secure),
      .enc_loss_inc(enc_loss_inc),
      .enc_idle(enc_idle)
  );

  always #5 clk = ~clk;

  // test knobs
  string test_name;
  int unsigned seed;
  int p_cpl;  // percent per direction and cycle
  int p_traced;  // percent of tracked completions that hit a traced filter
  int p_secure;
  int p_pop;  // percent of cycles in which the funnel takes a word
  int p_flush;  // per mille, random funnel flush
  int p_untracked;  // per mille
  int p_fnrst_lost;  // per mille
  int p_sync;  // per mille
  int p_sec_flip;  // per mille
  int p_dbg_off;  // per mille
  int p_fn_reset;  // per mille
  int p_jump;  // per mille, time jump past the compact range
  int p_data_flip;  // per mille
  int done_jitter;  // DONE up to this many cycles before the current time
  int run_cycles;
  int pop_words;  // funnel words out per cycle at most
  bit drop_late;  // fn_drop one cycle after the flush
  bit lossless;
  bit edge_resets;  // functional resets placed just before or after a clock edge, within a burst
  bit strict;  // the funnel always has room, so every completion the queue model builds is a record
  int pop_period;  // the funnel takes words only in every pop_period-th cycle
  int fifo_keep;  // and only while its FIFO holds more words than this
  bit episodes;  // overflowing bursts, each followed by a planned quiet stretch
  int p_inject;  // per mille, a count given back on fn_drop_loss beyond the funnel model's own
  bit inject_big;  // injected counts near 2^29, so that the pending count saturates

  // traced completions in order, write first within a cycle
  typedef struct {
    bit write;
    bit secure;
    bit sec_entry;
    bit data_valid;
    logic [5:0] id;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [1:0] resp;
    logic [31:0] addr;
    logic [63:0] data;
    longint unsigned done;
    longint unsigned lat;
    longint seq;
  } cpl_t;
  cpl_t expect_q[$];

  // Queue model. The oldest entry leaves in every cycle outside the flush, whether its record fits
  // or not, so the queue depends on the completions and the reset alone. Completions it loses, at
  // entry or in a flush, must never come out as records.
  localparam int QueueDepth = 4;
  longint mq[$];
  bit model_lost[longint];
  longint next_seq = 0;
  longint lost_entry = 0;
  longint lost_flush = 0;

  // Functional reset as the encoder must see it. Cycle n is low when the reset input is low at any
  // time in it, and the encoder flushes in the third cycle after each low cycle, that is in cycles
  // 2 to L+2 counted from edge 0.
  bit fn_low_seen = 1'b1;
  bit [3:0] low_hist = 4'hF;
  int fn_resets = 0;
  int flush_cycles = 0;
  bit prev_flush = 1'b1;

  // encoder-side model, advanced one cycle behind the DUT outputs
  longint unsigned m_time_base;
  logic [31:0] m_addr_base;
  bit m_base_secure;
  bit m_addr_known;
  bit m_first;
  bit m_need_full;
  bit m_sync;
  int m_run;
  int m_since_full;  // records since the last full one, for the period test

  // inputs of the previous cycle, which is the build cycle of a record seen now
  bit prev_dbg_en;
  bit prev_sec;
  bit prev2_sec;
  bit prev_trace_data;
  bit prev_sync;
  longint unsigned prev_time;
  int prev_fn_drop;
  longint prev_drop_loss;
  // The encoder registers fn_drop_loss, so a count presented in cycle p is a loss of cycle p + 1.
  longint drop_loss_q = 0;
  int prev_input_lost;

  // accounting
  longint traced_total = 0;
  longint records_txn = 0;
  longint records_loss = 0;
  longint records_full = 0;
  longint skips = 0;
  longint input_lost_total = 0;  // untracked and functional-reset losses given to the DUT
  longint fn_drop_total = 0;
  longint known_losses = 0;  // every loss the encoder must have counted by now
  longint reported = 0;  // sum of TAIL over full and loss records
  // Counts given back on fn_drop_loss: the funnel model's, for the full and loss records its
  // flushes dropped, and injected ones. The encoder counts both as losses, so known_losses and
  // eager_lost include them.
  longint returned_model = 0;
  longint injected_total = 0;
  longint sink_tail = 0;  // TAIL of the full and loss records that left the funnel model
  longint cleared_tail = 0;  // TAIL of those a debug reset removed from the funnel model
  longint sat_away = 0;  // counts lost to the saturation of the pending count
  longint funnel_sat = 0;  // counts lost to the saturation of fn_drop_loss
  int inject_left = 0;
  // Cycles in which the saturated pending count and the losses added to it reached 2^30 and no
  // record took the count, so the encoder's sum needed bit 30. Taken from the model because the
  // encoder no longer has one sum signal to watch.
  longint wide_sums = 0;
  bit wide_prev = 0;
  longint pending_start;
  longint lost_start;
  longint loss_inc_total = 0;
  longint delivered = 0;
  longint window_txn = 0;
  int cyc = 0;
  bit started = 0;
  bit draining = 0;
  int quiet = 0;
  int dbg_off_left = 0;
  int fn_reset_left = 0;
  longint unsigned now_time;

  // funnel FIFO model
  typedef struct {
    logic [63:0] words[4];
    int nwords;
    int popped;
    bit has_cpl;
    cpl_t cpl;
  } frec_t;
  frec_t fifo[$];
  int fifo_count = 0;
  bit flush_now = 0;
  int fifo_whole;  // records not yet started by the sink side

  // downstream decoder
  longint unsigned d_time_base;
  logic [31:0] d_addr_base;

  // Funnel outputs change only through nonblocking copies, so the DUT samples them race-free.
  // Drops are reported in the cycle of the flush, or in the next one like a registered count.
  // Their TAIL counts come back on fn_drop_loss two cycles after the flush.
  int late_drop = 0;
  logic [ND_FIFO_FREE_W-1:0] free_r = ND_FIFO_FREE_W'(FifoWords);
  bit flush_r = 0;
  int whole_r = 0;
  int late_drop_r = 0;
  longint back_now = 0;  // TAIL of the full and loss records the flush of this cycle drops
  longint back_prev = 0;  // the same for the flush of the cycle before, saturated
  logic [ND_REC_TAIL_W-1:0] drop_loss_r = '0;
  assign fn_drop_loss = drop_loss_r;
  assign fn_free = free_r;
  assign fn_drop = drop_late ? ND_LOSS_INC_W'(late_drop_r) :
      flush_r ? ND_LOSS_INC_W'(whole_r + int'(enc_rec_valid)) : '0;

  task automatic fail(input string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cyc, msg);
    $fatal(1);
  endtask

  function automatic int whole_records();
    int n = 0;
    foreach (fifo[i]) if (fifo[i].popped == 0) n++;
    return n;
  endfunction

  // random completion bundle
  function automatic logic [ND_CPL_W-1:0] make_cpl(bit write);
    logic [ND_CPL_W-1:0] c = '0;
    longint unsigned lat;
    longint unsigned done;
    c[ND_CPL_WRITE] = write;
    c[ND_CPL_ID_LSB+:6] = $urandom;
    c[ND_CPL_RESP_LSB+:2] = $urandom;
    if ($urandom_range(99) < 8 && !episodes) return c;
    c[ND_CPL_TRACKED] = 1'b1;
    c[ND_CPL_SECURE] = ($urandom_range(99) < p_secure);
    c[ND_CPL_DATA_VALID] = ($urandom_range(99) < 85);
    if ($urandom_range(99) < p_traced) c[ND_CPL_MATCH_LSB+:4] = 4'b0001 << $urandom_range(1);
    else c[ND_CPL_MATCH_LSB+:4] = ($urandom_range(1) ? 4'b0100 : 4'b0000) | 4'($urandom_range(1) << 3);
    c[ND_CPL_LEN_LSB+:8] = $urandom;
    c[ND_CPL_SIZE_LSB+:3] = $urandom;
    c[ND_CPL_BURST_LSB+:2] = $urandom;
    c[ND_CPL_PROT_LSB+:3] = {1'b0, ~c[ND_CPL_SECURE], 1'b0};
    c[ND_CPL_ADDR_LSB+:32] = $urandom;
    c[ND_CPL_DATA_LSB+:64] = {$urandom, $urandom};
    if ($urandom_range(99) < 3) lat = {$urandom_range(3), $urandom};
    else lat = $urandom_range(2000);
    done = now_time - $urandom_range(done_jitter);
    c[ND_CPL_DONE_LSB+:48] = done[47:0];
    c[ND_CPL_ISSUE_LSB+:48] = 48'(done - lat);
    return c;
  endfunction

  function automatic bit is_traced(logic valid, logic [ND_CPL_W-1:0] c);
    logic [3:0] mask;
    for (int f = 0; f < F; f++) mask[f] = cfg_filter[f*ND_FLT_W+ND_FLT_TRACE_EN];
    return valid && c[ND_CPL_TRACKED] && dbg_en && ((c[ND_CPL_MATCH_LSB+:4] & mask) != 0);
  endfunction

  function automatic cpl_t to_cpl(logic [ND_CPL_W-1:0] c);
    cpl_t e;
    longint unsigned l;
    e.seq = next_seq++;
    e.write = c[ND_CPL_WRITE];
    e.secure = c[ND_CPL_SECURE];
    e.sec_entry = sec_dbg_en;
    e.data_valid = c[ND_CPL_DATA_VALID];
    e.id = c[ND_CPL_ID_LSB+:6];
    e.len = c[ND_CPL_LEN_LSB+:8];
    e.size = c[ND_CPL_SIZE_LSB+:3];
    e.burst = c[ND_CPL_BURST_LSB+:2];
    e.resp = c[ND_CPL_RESP_LSB+:2];
    e.addr = c[ND_CPL_ADDR_LSB+:32];
    e.data = c[ND_CPL_DATA_LSB+:64];
    e.done = longint'(c[ND_CPL_DONE_LSB+:48]);
    l = (e.done - longint'(c[ND_CPL_ISSUE_LSB+:48])) & Mask48;
    e.lat = (l > Max32) ? Max32 : l;
    return e;
  endfunction

  // key fields of a transaction record against a traced completion
  function automatic bit same_txn(logic [63:0] h, longint unsigned done, longint unsigned lat,
                                  cpl_t e);
    return h[ND_REC_WRITE] == e.write && h[ND_REC_ID_LSB+:6] == e.id &&
        h[ND_REC_LEN_LSB+:8] == e.len && h[ND_REC_SIZE_LSB+:3] == e.size &&
        h[ND_REC_BURST_LSB+:2] == e.burst && h[ND_REC_RESP_LSB+:2] == e.resp &&
        done == e.done && lat == e.lat;
  endfunction

  // Check a record pushed in this cycle, built in the previous one.
  task automatic check_record();
    logic [63:0] w[4];
    logic [63:0] h;
    int nwords;
    int rtype;
    for (int i = 0; i < 4; i++) w[i] = enc_rec_data[i*64+:64];
    h = w[0];
    nwords = int'(enc_rec_nwords_m1) + 1;
    rtype = int'(h[3:0]);
    if (h[ND_REC_NWORDS_LSB+:2] != enc_rec_nwords_m1) fail("NWORDS field differs from the port");
    if (h[ND_REC_PORT_LSB+:4] != 4'(PortIndex)) fail($sformatf("PORT field %0d", h[7:4]));
    if (h[ND_REC_SECURE] != enc_rec_secure) fail("SECURE field differs from the tag");
    for (int i = nwords; i < 4; i++) if (w[i] != 0) fail("word past the record is not zero");
    if (nwords > FifoWords - fifo_count)
      fail($sformatf("record of %0d words pushed with %0d free", nwords, FifoWords - fifo_count));

    if (rtype == ND_REC_LOSS) begin
      longint unsigned tail = longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W]);
      if (nwords != 2 || h[34:10] != 0) fail($sformatf("bad loss record header %h", h));
      if (tail == 0) fail("loss record with a zero count");
      if (w[1] != {16'd0, prev_time[47:0]})
        fail($sformatf("loss record time %h expected %h", w[1], prev_time));
      reported += tail;
      records_loss++;
      m_time_base = prev_time;
    end else if (rtype == ND_REC_COMPACT || rtype == ND_REC_FULL) begin
      bit full = (rtype == ND_REC_FULL);
      longint unsigned done;
      longint unsigned lat;
      int pos = -1;
      cpl_t e;
      bit redacted;
      bit has_data;
      bit exp_full;
      bit fits;
      int exp_words;
      logic [31:0] exp_addr_field;
      if (full) begin
        done = w[1][47:0];
        lat = w[2][63:32];
      end else begin
        done = (m_time_base + longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W])) & Mask48;
        lat = w[1][63:32];
      end
      foreach (expect_q[i]) begin
        if (same_txn(h, done, lat, expect_q[i])) begin
          pos = i;
          break;
        end
      end
      if (pos < 0) fail($sformatf("record %h %h matches no traced completion", w[0], w[1]));
      if (model_lost.exists(expect_q[pos].seq))
        fail($sformatf("record of completion %0d, which the queue model counts as lost",
                       expect_q[pos].seq));
      if (strict) begin
        for (int i = 0; i < pos; i++) begin
          if (!model_lost.exists(expect_q[i].seq))
            fail($sformatf("completion %0d lost although it was built with room in the funnel",
                           expect_q[i].seq));
        end
      end
      if (pos > 0) begin
        // earlier completions were lost
        skips += pos;
        known_losses += pos;
        m_need_full = 1;
        m_addr_known = 0;
      end
      for (int i = 0; i < pos; i++) void'(expect_q.pop_front());
      e = expect_q.pop_front();

      // record type
      redacted = e.secure && (!e.sec_entry || !prev_sec);
      has_data = prev_trace_data && e.data_valid;
      fits = ((e.done - m_time_base) & Mask48) < (64'd1 << ND_REC_TAIL_W);
      exp_full = m_first || m_run == 255 || m_need_full || prev_fn_drop != 0 || m_sync ||
          prev_sync || (prev2_sec && !prev_sec) || !fits ||
          (!redacted && !(m_addr_known && !(m_base_secure && !e.secure)));
      if (full != exp_full)
        fail($sformatf(
            "record type %0d expected %s (first=%0d run=%0d need=%0d drop=%0d sync=%0d/%0d fits=%0d known=%0d)",
            rtype,
            exp_full ? "full" : "compact",
            m_first,
            m_run,
            m_need_full,
            prev_fn_drop,
            m_sync,
            prev_sync,
            fits,
            m_addr_known
        ));
      exp_words = (full ? 3 : 2) + int'(has_data);
      if (nwords != exp_words) fail($sformatf("record of %0d words, expected %0d", nwords, exp_words));
      if (h[ND_REC_DATA] != has_data || h[ND_REC_REDACTED] != redacted ||
          h[ND_REC_SECURE] != (e.secure && !redacted))
        fail($sformatf("flags data/redacted/secure %b%b%b expected %b%b%b", h[ND_REC_DATA],
                       h[ND_REC_REDACTED], h[ND_REC_SECURE], has_data, redacted,
                       e.secure && !redacted));
      if (full) begin
        exp_addr_field = redacted ? 32'd0 : e.addr;
        if (w[2][31:0] != exp_addr_field || w[1][63:48] != 0)
          fail($sformatf("full record address %h expected %h", w[2][31:0], exp_addr_field));
      end else begin
        exp_addr_field = redacted ? 32'd0 : e.addr - m_addr_base;
        if (w[1][31:0] != exp_addr_field)
          fail($sformatf("compact address delta %h expected %h", w[1][31:0], exp_addr_field));
      end
      if (has_data && w[nwords-1] != (redacted ? 64'd0 : e.data))
        fail($sformatf("data word %h expected %h", w[nwords-1], redacted ? 64'd0 : e.data));

      // loss count: all losses so far must be reported once this record is in, up to the
      // saturation of the count
      if (full) begin
        longint tail = longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W]);
        longint due = known_losses - reported - discarded - sat_away;
        if (due > TailMax && tail == TailMax) sat_away += due - TailMax;
        reported += tail;
      end
      if (reported + discarded + sat_away != known_losses)
        fail($sformatf("losses reported %0d, cleared %0d and saturated away %0d, known %0d", reported,
                       discarded, sat_away, known_losses));

      if (test_name == "period" && full != (m_since_full == 0 || m_since_full == 256))
        fail($sformatf("full record after %0d compact ones", m_since_full - 1));

      // bases move with the record
      m_time_base = e.done;
      if (!redacted) begin
        m_addr_base = e.addr;
        m_base_secure = e.secure;
      end
      if (full) begin
        m_run = 0;
        m_need_full = 0;
        m_first = 0;
        m_sync = 0;
        m_addr_known = !redacted;
        records_full++;
        m_since_full = 1;
      end else begin
        m_run++;
        m_since_full++;
      end
      records_txn++;
      window_txn++;
      begin
        frec_t r;
        r.nwords = nwords;
        r.popped = 0;
        r.has_cpl = 1;
        r.cpl = e;
        for (int i = 0; i < 4; i++) r.words[i] = w[i];
        fifo.push_back(r);
      end
      fifo_count += nwords;
      return;
    end else begin
      fail($sformatf("record type %0d", rtype));
    end
    begin
      frec_t r;
      r.nwords = nwords;
      r.popped = 0;
      r.has_cpl = 0;
      for (int i = 0; i < 4; i++) r.words[i] = w[i];
      fifo.push_back(r);
    end
    fifo_count += nwords;
  endtask

  // Full and loss records carry a loss count in TAIL, compact records a time delta
  function automatic longint count_of(logic [63:0] h);
    return (h[3:0] == ND_REC_FULL || h[3:0] == ND_REC_LOSS) ? longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W]) : 0;
  endfunction

  // Decode one record as a reader of the trace would, from its words alone.
  task automatic decode(frec_t r);
    logic [63:0] h = r.words[0];
    int rtype = int'(h[3:0]);
    longint unsigned t;
    logic [31:0] a;
    if (rtype == ND_REC_LOSS || rtype == ND_REC_FULL) sink_tail += longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W]);
    if (rtype == ND_REC_LOSS) begin
      d_time_base = r.words[1][47:0];
      return;
    end
    if (rtype == ND_REC_FULL) begin
      t = r.words[1][47:0];
      a = r.words[2][31:0];
    end else begin
      t = (d_time_base + longint'(h[ND_REC_TAIL_LSB+:ND_REC_TAIL_W])) & Mask48;
      a = d_addr_base + r.words[1][31:0];
    end
    if (t != r.cpl.done) fail($sformatf("decoded time %h expected %h", t, r.cpl.done));
    d_time_base = t;
    if (!h[ND_REC_REDACTED]) begin
      if (a != r.cpl.addr) fail($sformatf("decoded address %h expected %h", a, r.cpl.addr));
      d_addr_base = a;
    end
    delivered++;
  endtask

  // funnel FIFO: push, flush, one word out
  task automatic funnel_edge(bit pop);
    if (flush_now) begin
      int keep = 0;
      if (fifo.size() != 0 && fifo[0].popped != 0) keep = 1;
      while (fifo.size() > keep) begin
        fifo_count -= fifo[fifo.size()-1].nwords;
        back_now += count_of(fifo[fifo.size()-1].words[0]);
        void'(fifo.pop_back());
      end
    end else if (pop && fifo.size() != 0) begin
      fifo[0].popped++;
      fifo_count--;
      if (fifo[0].popped == fifo[0].nwords) begin
        frec_t r = fifo.pop_front();
        decode(r);
      end
    end
  endtask

  // Functional resets near a clock edge. Each one falls just before or just after edge T, inside
  // a burst that fills the queue, and the monitor's lost count arrives in one of the cycles around
  // it. Offsets run from 1 ps to half a period.
  localparam real Period = 10.0;
  real offsets[5] = '{0.001, 0.01, 0.1, 1.0, 4.999};
  int next_plan = 40;
  int burst_from = -1;
  int burst_to = -1;
  int lost_cycle = -1;
  int edge_falls_before = 0;
  int edge_falls_after = 0;
  int flush_full = 0;

  task automatic lower_fn_reset();
    if (fn_rst_n) fn_resets++;
    fn_rst_n = 1'b0;
    fn_low_seen = 1'b1;
  endtask

  task automatic plan_edge_reset();
    int target = cyc + 14;
    bit fall_before = $urandom_range(1);
    real fall_offset = offsets[$urandom_range(4)];
    real rise_offset = offsets[$urandom_range(4)];
    int length = $urandom_range(6, 1);
    int edge0 = fall_before ? target : target + 1;
    bit rise_before = $urandom_range(1);
    real fall_at = (target - cyc) * Period + (fall_before ? -fall_offset : fall_offset);
    real rise_at = rise_before ? (edge0 + length - cyc) * Period - rise_offset :
        (edge0 + length - 1 - cyc) * Period + rise_offset;
    burst_from = target - 12;
    burst_to = target + 5;
    lost_cycle = target + $urandom_range(5) - 1;
    if (fall_before) edge_falls_before++;
    else edge_falls_after++;
    next_plan = edge0 + length + $urandom_range(60, 20);
    fork
      begin
        #(fall_at);
        lower_fn_reset();
        #(rise_at - fall_at);
        fn_rst_n = 1'b1;
      end
    join_none
  endtask

  // Idle rule of the standalone loss record. The count pending in cycle t holds every loss of the
  // cycles before t, with a record dropped for space counted in the cycle after its build, less
  // the TAIL of every record built before t.
  localparam int QuietHold = 16;
  longint eager_lost = 0;
  longint discarded = 0;  // counts cleared by a debug reset
  int quiet_run = 0;  // cycles since a traced completion was presented or queued
  int last_busy = -1000;  // c of the bound
  int empty_from = -1;  // e of the bound, -1 while the FIFO holds words or a record is on the port
  int pending_from = -1;
  bit built_prev = 0;
  bit built_now = 0;
  bit busy_now = 0;
  bit loss_due = 0;  // idle with a count pending in the ending cycle, so a loss record follows
  longint loss_due_tail = 0;
  longint loss_due_raw = 0;
  int loss_due_quiet_end = 0;
  int loss_due_empty_from = 0;
  bit loss_due_bounded = 0;
  int bound_quiet_last = 0;
  int bound_drain_last = 0;
  int bound_equal = 0;
  int held_cycles = 0;  // idle but for the FIFO, with a count pending
  int port_blocked = 0;  // idle but for the record on the port, with a count pending

  // episodes
  localparam int PhaseBurst = 0;
  localparam int PhaseHold = 1;
  localparam int PhaseSecondBurst = 2;
  localparam int PhaseDrain = 3;
  int episode_count = 0;
  int episode_phase = -1;
  int phase_end = 0;
  int episode_records = 0;
  int episode_expected = 0;
  bit inject_loss = 0;  // an untracked loss in the build cycle of the first loss record
  bit episode_fn_reset = 0;
  longint kept_count = 0;
  longint flush_mark = 0;
  longint input_mark = 0;
  bit quiet_noise = 0;  // untraced completions during quiet stretches
  int dbg_reset_left = 0;
  bit fifo_filled = 0;
  int injected = 0;
  int partial_holds = 0;  // holds that keep only part of the FIFO
  int fn_kept = 0;  // functional resets with a count pending and flush losses
  int dbg_cleared = 0;  // debug resets with a count pending
  int saturated_gaps = 0;

  function automatic int later(int a, int b);
    return a > b ? a : b;
  endfunction

  // loss record built in the cycle before, then the idle state of this one
  task automatic check_idle_rule();
    bit is_loss = enc_rec_valid && enc_rec_data[3:0] == ND_REC_LOSS;
    longint tail = longint'(enc_rec_data[ND_REC_TAIL_LSB+:ND_REC_TAIL_W]);
    bit fifo_empty;
    bit idle;
    longint pending;

    if (is_loss && !loss_due)
      fail($sformatf("loss record built in cycle %0d, when the source was not idle", cyc - 1));
    if (loss_due && !is_loss)
      fail($sformatf("no loss record built in cycle %0d, idle with %0d losses pending", cyc - 1,
                     loss_due_tail));
    if (is_loss && tail != loss_due_tail)
      fail($sformatf("loss record carries %0d, %0d were pending", tail, loss_due_tail));
    if (is_loss && loss_due_bounded) begin
      if (cyc - 1 != later(loss_due_quiet_end, loss_due_empty_from))
        fail($sformatf("loss record built in cycle %0d, expected max(c + 17, e) = max(%0d, %0d)",
                       cyc - 1, loss_due_quiet_end, loss_due_empty_from));
      if (loss_due_quiet_end > loss_due_empty_from) bound_quiet_last++;
      else if (loss_due_quiet_end < loss_due_empty_from) bound_drain_last++;
      else bound_equal++;
    end
    if (is_loss) episode_loss_record(tail);
    if (is_loss && loss_due_raw > TailMax) sat_away += loss_due_raw - TailMax;
    if (built_prev && !(enc_rec_valid && !is_loss)) eager_lost++;

    fifo_empty = fn_free == ND_FIFO_FREE_W'(FifoWords) && !enc_rec_valid;
    if (!fifo_empty) empty_from = -1;
    else if (empty_from < 0) empty_from = cyc;
    pending = eager_lost - reported - discarded - sat_away;
    if (pending == 0) pending_from = -1;
    else if (pending_from < 0) pending_from = cyc;
    idle = dbg_rst_n && pending > 0 && quiet_run >= QuietHold && mq.size() == 0;
    loss_due = idle && fifo_empty;
    loss_due_tail = pending > TailMax ? TailMax : pending;
    loss_due_raw = pending;
    loss_due_quiet_end = last_busy + QuietHold + 1;
    loss_due_empty_from = empty_from;
    loss_due_bounded = pending_from >= 0 && pending_from <= later(loss_due_quiet_end, empty_from);
    if (idle && !fifo_empty) begin
      held_cycles++;
      if (fn_free == ND_FIFO_FREE_W'(FifoWords)) port_blocked++;
    end
    if (test_name == "saturate_loss" && !draining) begin
      if (fifo_count >= 8) fifo_filled = 1;
      if (fifo_filled && fifo_empty) fail("the FIFO ran empty, so the source was not saturated");
    end
  endtask

  task automatic episode_loss_record(longint tail);
    if (!episodes) return;
    if (test_name == "saturate_loss" && !draining) fail("loss record from a saturated source");
    episode_records++;
    if (episode_fn_reset && episode_records == 1) begin
      longint added = lost_flush - flush_mark + input_lost_total - input_mark;
      if (tail < kept_count + added)
        fail($sformatf("loss record carries %0d after a functional reset, kept %0d and added %0d",
                       tail, kept_count, added));
      if (kept_count > 0 && lost_flush > flush_mark) fn_kept++;
    end
  endtask

  // A debug reset clears the count, the queue and the funnel.
  task automatic debug_reset_model();
    discarded = eager_lost - reported - sat_away;
    foreach (fifo[i]) cleared_tail += count_of(fifo[i].words[0]);
    mq.delete();
    fifo.delete();
    fifo_count = 0;
    fifo_whole = 0;
    m_time_base = 0;
    m_addr_base = 0;
    m_base_secure = 0;
    m_addr_known = 0;
    m_first = 1;
    m_need_full = 0;
    m_sync = 0;
    m_run = 0;
    m_since_full = 0;
    d_time_base = 0;
    d_addr_base = 0;
  endtask

  function automatic logic [ND_CPL_W-1:0] make_untraced(bit write);
    logic [ND_CPL_W-1:0] c = make_cpl(write);
    c[ND_CPL_MATCH_LSB+:2] = 2'b00;
    return c;
  endfunction

  task automatic drain_at_random();
    fifo_keep = 0;
    p_pop = 100;
    if ($urandom_range(1)) begin
      pop_words = 4;
      pop_period = 1;
    end else begin
      pop_words = 1;
      pop_period = $urandom_range(8, 1);
    end
    episode_phase = PhaseDrain;
    phase_end = cyc + 16 * pop_period + 100;
  endtask

  task automatic start_burst();
    if (episode_phase >= 0 && episode_records != episode_expected)
      fail($sformatf("episode %0d ended with %0d loss records, expected %0d", episode_count,
                     episode_records, episode_expected));
    episode_count++;
    episode_phase = PhaseBurst;
    phase_end = cyc + $urandom_range(40, 12);
    episode_records = 0;
    episode_expected = 1;
    inject_loss = 0;
    episode_fn_reset = 0;
    p_cpl = 100;
    quiet_noise = 0;
    pop_period = 1;
    pop_words = 1;
    p_pop = 50;
    fifo_keep = 0;
    if (test_name inside {"idle_drain_last", "idle_fnreset", "idle_dbgreset"}) fifo_keep = FifoWords;
  endtask

  // Called once a cycle with the next inputs, after the random ones are drawn.
  task automatic episode_step();
    if (dbg_reset_left > 0) begin
      dbg_reset_left--;
      if (dbg_reset_left == 0) dbg_rst_n <= 1'b1;
    end
    if (draining) return;

    // saturated source: bursts, and gaps that end before the FIFO runs dry
    if (test_name == "saturate_loss") begin
      if (episode_phase != PhaseBurst && (cyc >= phase_end || fifo_count <= 4)) begin
        if (episode_phase == PhaseHold && quiet_run > QuietHold) saturated_gaps++;
        episode_phase = PhaseBurst;
        phase_end = cyc + $urandom_range(40, 10);
        p_cpl = 100;
      end else if (episode_phase == PhaseBurst && cyc >= phase_end) begin
        episode_phase = PhaseHold;
        phase_end = cyc + $urandom_range(80, 17);
        p_cpl = 0;
      end
      return;
    end

    case (episode_phase)
      PhaseBurst:
      if (cyc >= phase_end) begin
        p_cpl = 0;
        case (test_name)
          "idle_quiet_last": begin
            quiet_noise = 1;
            fifo_keep = 0;
            pop_words = 4;
            p_pop = 100;
            episode_phase = PhaseDrain;
            phase_end = cyc + 120;
          end
          "idle_drain_last": begin
            quiet_noise = 1;
            episode_phase = PhaseHold;
            phase_end = cyc + $urandom_range(200);
          end
          "idle_held": begin
            case ($urandom_range(2))
              0: fifo_keep = FifoWords;
              1: fifo_keep = 1;
              default: fifo_keep = $urandom_range(4, 2);
            endcase
            if (fifo_keep < FifoWords) partial_holds++;
            episode_phase = PhaseHold;
            phase_end = cyc + $urandom_range(1500, 100);
          end
          default: begin
            episode_phase = PhaseHold;
            phase_end = cyc + $urandom_range(200, 64);
          end
        endcase
      end
      PhaseHold:
      if (cyc >= phase_end) begin
        case (test_name)
          "idle_drain_last": begin
            fifo_keep = 0;
            pop_words = 1;
            p_pop = 100;
            pop_period = $urandom_range(8, 1);
            episode_phase = PhaseDrain;
            phase_end = cyc + 16 * pop_period + 60;
          end
          "idle_held": begin
            inject_loss = $urandom_range(1);
            episode_expected = 1 + int'(inject_loss);
            drain_at_random();
          end
          "idle_fnreset":
          if (!episode_fn_reset) begin
            episode_phase = PhaseSecondBurst;
            phase_end = cyc + $urandom_range(12, 6);
            p_cpl = 100;
          end else begin
            drain_at_random();
          end
          "idle_dbgreset": begin
            if (episode_count % 2 == 1 && fifo_count > 0 && !loss_due) begin
              if (eager_lost - reported - discarded - sat_away > 0) dbg_cleared++;
              dbg_rst_n <= 1'b0;
              dbg_reset_left = $urandom_range(4, 2);
              episode_expected = 0;
            end
            drain_at_random();
            phase_end = cyc + 400;
          end
          default: drain_at_random();
        endcase
      end
      PhaseSecondBurst:
      if (cyc >= phase_end) begin
        // The reset falls in the next cycle, which is its cycle 0, with the monitor's count.
        p_cpl = 0;
        episode_fn_reset = 1;
        kept_count = eager_lost - reported - discarded - sat_away;
        flush_mark = lost_flush;
        input_mark = input_lost_total;
        fn_reset_left = $urandom_range(6, 1);
        quiet = fn_reset_left + 2;
        mon_fnrst_lost_valid <= 1'b1;
        mon_fnrst_lost_count <= 7'($urandom_range(100, 1));
        episode_phase = PhaseHold;
        phase_end = cyc + $urandom_range(80, 30);
      end
      PhaseDrain: if (cyc >= phase_end) start_burst();
      default: start_burst();
    endcase

    // an untracked loss in the cycle the first loss record is built
    if (inject_loss && episode_records == 0 && episode_phase == PhaseDrain && !loss_due &&
        dbg_rst_n && quiet_run >= QuietHold && mq.size() == 0 && fifo_count == 0 &&
        eager_lost - reported - discarded - sat_away > 0) begin
      mon_untracked_lost <= 2'd1;
      inject_loss = 0;
      injected++;
    end
  endtask

  // main cycle process
  bit seeded = 0;
  always @(posedge clk) begin
    // this process draws most of the stimulus, so it takes the test seed as well
    if (!seeded) begin
      process::self().srandom(seed);
      seeded = 1;
    end
    low_hist = {low_hist[2:0], fn_low_seen};
    fn_low_seen = !fn_rst_n;
    if (started) begin
      int input_lost;
      int drop_now;
      bit pushed_full;
      bit next_sec;
      bit in_burst;
      if (cyc >= Watchdog) fail("watchdog");

      // outputs of the ending cycle
      if (enc_idle && enc_rec_valid) fail("idle with a record on the port");
      loss_inc_total += enc_loss_inc;
      drop_now = int'(fn_drop);
      pushed_full = 0;
      if (enc_rec_valid) begin
        check_record();
        pushed_full = (enc_rec_data[3:0] == ND_REC_FULL);
      end
      check_idle_rule();
      if (wide_prev && !pushed_full && !(enc_rec_valid && enc_rec_data[3:0] == ND_REC_LOSS)) wide_sums++;
      pending_start = eager_lost - reported - discarded - sat_away;
      lost_start = eager_lost;

      // events of the build cycle, after its record
      if (!prev_dbg_en) begin
        m_addr_base = 0;
        m_base_secure = 0;
        m_addr_known = 0;
        m_first = 1;
        m_since_full = 0;
      end else if (prev_input_lost + prev_fn_drop + prev_drop_loss != 0) begin
        m_addr_known = 0;
      end
      if (prev_input_lost + prev_fn_drop + prev_drop_loss != 0) m_need_full = 1;
      if (prev_sync || (prev2_sec && !prev_sec)) m_sync = !pushed_full || m_sync;
      known_losses += prev_input_lost + prev_fn_drop + prev_drop_loss;
      fn_drop_total += prev_fn_drop;
      if (!dbg_rst_n) debug_reset_model();

      // traced completions of the ending cycle, through the queue model
      begin
        bit flush;
        cpl_t e;
        longint lost_before;
        lost_before = lost_entry + lost_flush;
        flush = low_hist[3];
        busy_now = mq.size() != 0 || is_traced(mon_cplw_valid, mon_cplw) ||
            is_traced(mon_cplr_valid, mon_cplr);
        built_now = 0;
        if (flush) begin
          flush_cycles++;
          if (!prev_flush && mq.size() == QueueDepth) flush_full++;
          foreach (mq[i]) model_lost[mq[i]] = 1;
          lost_flush += mq.size();
          mq.delete();
        end else if (mq.size() != 0) begin
          void'(mq.pop_front());
          built_now = 1;
        end
        if (is_traced(mon_cplw_valid, mon_cplw)) begin
          e = to_cpl(mon_cplw);
          expect_q.push_back(e);
          traced_total++;
          if (flush) begin
            model_lost[e.seq] = 1;
            lost_flush++;
          end else if (mq.size() < QueueDepth) begin
            mq.push_back(e.seq);
          end else begin
            model_lost[e.seq] = 1;
            lost_entry++;
          end
        end
        if (is_traced(mon_cplr_valid, mon_cplr)) begin
          e = to_cpl(mon_cplr);
          expect_q.push_back(e);
          traced_total++;
          if (flush) begin
            model_lost[e.seq] = 1;
            lost_flush++;
          end else if (mq.size() < QueueDepth) begin
            mq.push_back(e.seq);
          end else begin
            model_lost[e.seq] = 1;
            lost_entry++;
          end
        end
        prev_flush = flush;
        eager_lost += lost_entry + lost_flush - lost_before;
      end

      // quiet time as the encoder counts it
      if (!dbg_rst_n) begin
        quiet_run = 0;
      end else if (busy_now) begin
        quiet_run = 0;
        last_busy = cyc;
      end else if (quiet_run < Watchdog) begin
        quiet_run++;
      end
      built_prev = built_now && dbg_rst_n;

      // remember this cycle's inputs for the record built in it
      input_lost = int'(mon_untracked_lost) + (mon_fnrst_lost_valid ? int'(mon_fnrst_lost_count) : 0);
      input_lost_total += input_lost;
      eager_lost += input_lost + drop_now + drop_loss_q;
      wide_prev = dbg_rst_n && (pending_start > TailMax ? TailMax : pending_start) + eager_lost - lost_start >=
          2 * (TailMax + 1);
      prev_input_lost = input_lost;
      prev_fn_drop = drop_now;
      prev_drop_loss = drop_loss_q;
      drop_loss_q = longint'(fn_drop_loss);
      prev_dbg_en = dbg_en;
      prev2_sec = prev_sec;
      prev_sec = sec_dbg_en;
      prev_trace_data = cfg_trace_data;
      prev_sync = snk_sync_req;
      prev_time = ts_time;

      // funnel for the ending cycle, then its state for the next one
      late_drop = flush_now ? fifo_whole + int'(enc_rec_valid) : 0;
      back_now = 0;
      for (int i = 0; i < pop_words; i++)
        funnel_edge(!flush_now && (draining || ($urandom_range(99) < p_pop && fifo_count > fifo_keep &&
                                                 cyc % pop_period == 0)));
      if ((test_name == "saturate" || test_name == "saturate_loss") && cyc % 2000 == 1999) begin
        if (window_txn == 0) fail("no transaction record entered in 2000 cycles");
        window_txn = 0;
      end

      // next inputs
      now_time = now_time + 1;
      if (!draining && $urandom_range(999) < p_jump) now_time = now_time + (64'd1 << 29) + $urandom_range(1000);
      ts_time <= now_time[47:0];
      if (quiet > 0) quiet--;
      if (dbg_off_left > 0) dbg_off_left--;
      else if (!draining && $urandom_range(999) < p_dbg_off) dbg_off_left = $urandom_range(30, 3);
      dbg_en <= (dbg_off_left == 0);
      if (fn_reset_left > 0) begin
        fn_reset_left--;
        if (fn_reset_left == 0) fn_rst_n <= 1'b1;
      end else if (!draining && $urandom_range(999) < p_fn_reset) begin
        fn_reset_left = $urandom_range(6, 1);
        quiet = fn_reset_left + 2;
      end
      next_sec = sec_dbg_en;
      if (!draining && $urandom_range(999) < p_sec_flip) next_sec = ~next_sec;
      sec_dbg_en <= next_sec;
      if (!draining && $urandom_range(999) < p_data_flip) cfg_trace_data <= ~cfg_trace_data;
      snk_sync_req <= !draining && ($urandom_range(999) < p_sync);
      mon_untracked_lost <= (!draining && $urandom_range(999) < p_untracked) ? 2'($urandom_range(2, 1)) : 2'd0;
      if (edge_resets && !draining && cyc == next_plan) plan_edge_reset();
      in_burst = edge_resets && cyc >= burst_from && cyc <= burst_to;
      if (!draining && ($urandom_range(999) < p_fnrst_lost || cyc == lost_cycle)) begin
        mon_fnrst_lost_valid <= 1'b1;
        mon_fnrst_lost_count <= $urandom;
      end else begin
        mon_fnrst_lost_valid <= 1'b0;
        mon_fnrst_lost_count <= $urandom;
      end
      if (episodes) episode_step();
      if (!draining && quiet == 0 && fn_reset_left == 0 && $urandom_range(99) < (in_burst ? 100 : p_cpl)) begin
        mon_cplw_valid <= 1'b1;
        mon_cplw <= make_cpl(1'b1);
      end else begin
        mon_cplw_valid <= 1'b0;
        mon_cplw <= $urandom_range(1) ? make_cpl(1'b1) : '0;
      end
      if (!draining && quiet == 0 && fn_reset_left == 0 && $urandom_range(99) < (in_burst ? 100 : p_cpl)) begin
        mon_cplr_valid <= 1'b1;
        mon_cplr <= make_cpl(1'b0);
      end else begin
        mon_cplr_valid <= 1'b0;
        mon_cplr <= '0;
      end
      if (quiet_noise && !draining && $urandom_range(99) < 10) begin
        mon_cplr_valid <= 1'b1;
        mon_cplr <= make_untraced(1'b0);
      end
      fifo_whole = whole_records();
      // the funnel flushes in the first cycle without secure debug
      flush_now = !draining && (($urandom_range(999) < p_flush) || (sec_dbg_en && !next_sec));
      free_r <= ND_FIFO_FREE_W'(FifoWords - fifo_count);
      flush_r <= flush_now;
      whole_r <= fifo_whole;
      late_drop_r <= late_drop;
      // Counts of the records a flush dropped come back two cycles after it. Further counts are
      // injected only in cycles without one, each burst of them 1 to 3 cycles long.
      returned_model += back_now > TailMax ? TailMax : back_now;
      funnel_sat += back_now > TailMax ? back_now - TailMax : 0;
      if (p_inject > 0 && inject_left == 0 && !draining && $urandom_range(999) < p_inject)
        inject_left = $urandom_range(3, 1);
      if (inject_left > 0 && back_prev == 0 && dbg_rst_n) begin
        longint inject;
        if (!inject_big) inject = $urandom_range(1000, 1);
        else if ($urandom_range(1)) inject = TailMax;
        else inject = TailMax - $urandom_range(1 << 27);
        inject_left--;
        injected_total += inject;
        drop_loss_r <= ND_REC_TAIL_W'(inject);
      end else begin
        drop_loss_r <= ND_REC_TAIL_W'(back_prev);
      end
      back_prev = back_now > TailMax ? TailMax : back_now;
    end else begin
      quiet_run = dbg_rst_n ? quiet_run + 1 : 0;
    end
    cyc++;
  end

  // functional reset falls in the middle of a cycle
  always @(negedge clk) begin
    if (started && fn_reset_left > 0 && fn_rst_n) lower_fn_reset();
  end

  // a slow, undisturbed stream that the encoder must carry without a loss
  task automatic lossless_setup();
    p_cpl = 12;
    p_flush = 0;
    p_untracked = 0;
    p_fnrst_lost = 0;
    p_sync = 0;
    p_dbg_off = 0;
    p_sec_flip = 0;
    p_jump = 0;
    pop_words = 4;
    lossless = 1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    p_cpl = 25;
    p_traced = 70;
    p_secure = 20;
    p_pop = 100;
    p_flush = 2;
    p_untracked = 5;
    p_fnrst_lost = 1;
    p_sync = 2;
    p_sec_flip = 2;
    p_dbg_off = 1;
    p_fn_reset = 0;
    p_jump = 1;
    p_data_flip = 3;
    done_jitter = 2;
    run_cycles = 100000;
    pop_words = 1;
    drop_late = 0;
    lossless = 0;
    edge_resets = 0;
    strict = 0;
    pop_period = 1;
    fifo_keep = 0;
    episodes = 0;
    p_inject = 0;
    inject_big = 0;
    case (test_name)
      "random": ;
      "basic": lossless_setup();
      "period": begin
        lossless_setup();
        p_secure = 0;
        p_data_flip = 0;
        done_jitter = 0;
        run_cycles = 100000;
      end
      "saturate": begin
        p_cpl = 60;
        p_pop = 25;
        p_flush = 0;
        run_cycles = 100000;
      end
      "loss": begin
        p_cpl = 40;
        p_pop = 60;
        p_flush = 10;
        p_untracked = 30;
        p_fnrst_lost = 5;
      end
      "secure": begin
        p_secure = 60;
        p_sec_flip = 20;
        p_pop = 70;
      end
      "securelate": begin
        p_secure = 60;
        p_sec_flip = 20;
        p_pop = 70;
        p_flush = 0;
        drop_late = 1;
      end
      "sync": begin
        p_sync = 50;
        p_pop = 80;
      end
      "timejump": begin
        p_jump = 20;
        done_jitter = 4;
      end
      "fnreset": begin
        p_fn_reset = 5;
        p_cpl = 50;
        p_pop = 70;
      end
      "enable": begin
        p_dbg_off = 15;
        p_cpl = 40;
      end
      "fnreset_edge": begin
        edge_resets = 1;
        strict = 1;
        p_traced = 90;
        p_pop = 100;
        pop_words = 4;
        p_flush = 0;
        p_sec_flip = 0;
        p_dbg_off = 0;
        p_untracked = 10;
      end
      "idle_quiet_last", "idle_drain_last", "idle_held", "idle_fnreset", "idle_dbgreset": begin
        episodes = 1;
        p_traced = 100;
        p_flush = 0;
        p_untracked = 0;
        p_fnrst_lost = 0;
        p_sync = 0;
        p_sec_flip = 0;
        p_dbg_off = 0;
        p_jump = 0;
      end
      "drop_loss": begin
        // many records carry counts and are flushed from the funnel FIFO, which gives them back
        p_cpl = 40;
        p_pop = 60;
        p_flush = 20;
        p_untracked = 30;
        p_fnrst_lost = 5;
        p_sec_flip = 10;
        p_inject = 5;
      end
      "drop_loss_sat": begin
        // counts near 2^29 given back, in bursts, so that the pending count saturates and its sum
        // needs 31 bits
        p_cpl = 40;
        p_pop = 30;
        p_flush = 20;
        p_untracked = 200;
        p_sec_flip = 5;
        p_inject = 10;
        inject_big = 1;
      end
      "saturate_loss": begin
        episodes = 1;
        p_traced = 100;
        p_flush = 0;
        p_sec_flip = 0;
        p_dbg_off = 0;
        p_pop = 100;
        pop_period = 4;
      end
      default: begin
        $display("RESULT FAIL %s seed=%0d cycle=0 unknown test", test_name, seed);
        $fatal(1);
      end
    endcase
    for (int f = 0; f < F; f++) cfg_filter[f*ND_FLT_W+ND_FLT_TRACE_EN] = (f < 2);
    cfg_trace_data = $urandom_range(1);
    sec_dbg_en = $urandom_range(1);
    now_time = {16'h0042, $urandom};
    ts_time = now_time[47:0];
    m_time_base = 0;
    m_addr_base = 0;
    m_base_secure = 0;
    m_addr_known = 0;
    m_first = 1;
    m_need_full = 0;
    m_sync = 0;
    m_run = 0;
    m_since_full = 0;
    prev_dbg_en = 0;
    prev_sec = sec_dbg_en;
    prev2_sec = sec_dbg_en;
    prev_trace_data = cfg_trace_data;
    prev_sync = 0;
    prev_time = 0;
    prev_fn_drop = 0;
    prev_drop_loss = 0;
    drop_loss_q = 0;
    prev_input_lost = 0;
    d_time_base = 0;
    d_addr_base = 0;
    fifo_whole = 0;
    repeat (3) @(posedge clk);
    dbg_rst_n <= 1'b1;
    fn_rst_n <= 1'b1;
    // the encoder takes completions from cycle L+3 of the functional reset
    repeat (4) @(posedge clk);
    started = 1;
    wait (cyc >= run_cycles);
    @(posedge clk);
    draining = 1;
    wait (cyc >= run_cycles + 200);
    @(posedge clk);

    // every traced completion is a record or a counted loss
    if (strict) begin
      foreach (expect_q[i]) begin
        if (!model_lost.exists(expect_q[i].seq))
          fail($sformatf("completion %0d never came out as a record", expect_q[i].seq));
      end
    end
    skips += expect_q.size();
    known_losses += expect_q.size();
    if (!enc_idle) fail("encoder not idle after draining");
    if (fifo.size() != 0) fail("funnel model not empty after draining");
    if (records_txn + skips != traced_total)
      fail($sformatf("records %0d + skipped %0d != traced %0d", records_txn, skips, traced_total));
    if (loss_inc_total != skips + input_lost_total)
      fail($sformatf("enc_loss_inc total %0d != lost %0d + input losses %0d", loss_inc_total, skips,
                     input_lost_total));
    if (reported + discarded + sat_away != known_losses)
      fail($sformatf("TAIL total %0d + cleared %0d + saturated away %0d != losses %0d", reported, discarded,
                     sat_away, known_losses));
    // Every count that entered the funnel reached the sink, was given back, or was removed by a
    // debug reset; so the TAIL counts at the sink add up to the losses, less those cleared or
    // saturated away.
    if (sink_tail + returned_model + funnel_sat + cleared_tail != reported)
      fail($sformatf("TAIL at the sink %0d + given back %0d (+ %0d saturated) + cleared in the funnel %0d != TAIL pushed %0d",
                     sink_tail, returned_model, funnel_sat, cleared_tail, reported));
    if (sink_tail + cleared_tail + discarded + sat_away + funnel_sat != known_losses - returned_model)
      fail($sformatf("TAIL at the sink %0d + cleared %0d + %0d + saturated away %0d + %0d != losses %0d",
                     sink_tail, cleared_tail, discarded, sat_away, funnel_sat, known_losses - returned_model));
    if (eager_lost != known_losses)
      fail($sformatf("losses counted as they happened %0d, from the records %0d", eager_lost,
                     known_losses));
    if (lossless && (skips != 0 || records_loss != 0)) fail($sformatf("%0d losses in a lossless run", skips));
    if (test_name == "drop_loss" && (returned_model < 100 || sat_away != 0))
      fail($sformatf("%0d counts given back, %0d saturated away", returned_model, sat_away));
    if (test_name == "drop_loss_sat" && (wide_sums < 10 || sat_away == 0 || returned_model == 0))
      fail($sformatf("%0d sums past 2^30, %0d saturated away, %0d given back", wide_sums, sat_away,
                     returned_model));
    if (records_txn < 100) fail($sformatf("only %0d transaction records", records_txn));
    if (test_name == "period" && records_txn < 600) fail("too few records for the period check");
    if ((test_name == "saturate" || test_name == "loss") && (skips == 0 || records_loss == 0 && test_name == "loss"))
      fail("no losses in a lossy test");
    if (strict && skips != lost_entry + lost_flush)
      fail($sformatf("%0d completions lost, the queue model expects %0d at entry and %0d in flushes",
                     skips, lost_entry, lost_flush));
    if (edge_resets && (edge_falls_before < 100 || edge_falls_after < 100 || flush_full < 100))
      fail($sformatf("too few edge resets: %0d before, %0d after an edge, %0d with a full queue",
                     edge_falls_before, edge_falls_after, flush_full));

    // each idle test must have reached its case often enough
    case (test_name)
      "idle_quiet_last": if (bound_quiet_last < 50) fail("too few loss records after the quiet time");
      "idle_drain_last": if (bound_drain_last < 50) fail("too few loss records after a FIFO drain");
      "idle_held":
      if (held_cycles < 10000 || partial_holds < 10 || injected < 10 || port_blocked < 10)
        fail($sformatf("too few held counts: %0d cycles, %0d partial holds, %0d injected, %0d blocked %s",
                       held_cycles, partial_holds, injected, port_blocked, "by the port"));
      "idle_fnreset":
      if (fn_kept < 20) fail($sformatf("only %0d functional resets kept a count", fn_kept));
      "idle_dbgreset":
      if (dbg_cleared < 20) fail($sformatf("only %0d debug resets cleared a count", dbg_cleared));
      "saturate_loss":
      if (saturated_gaps < 100 || held_cycles < 1000 || records_loss > 1)
        fail($sformatf("saturation: %0d quiet gaps, %0d held cycles, %0d loss records", saturated_gaps,
                       held_cycles, records_loss));
      default: ;
    endcase
    $display("traced=%0d records=%0d full=%0d loss_records=%0d skipped=%0d input_lost=%0d fn_drop=%0d delivered=%0d",
             traced_total, records_txn, records_full, records_loss, skips, input_lost_total,
             fn_drop_total, delivered);
    $display("given_back=%0d injected=%0d sink_tail=%0d cleared_tail=%0d saturated_away=%0d/%0d wide_sums=%0d",
             returned_model, injected_total, sink_tail, cleared_tail, sat_away, funnel_sat, wide_sums);
    $display("fn_resets=%0d flush_cycles=%0d lost_entry=%0d lost_flush=%0d flush_full=%0d",
             fn_resets, flush_cycles, lost_entry, lost_flush, flush_full);
    $display("episodes=%0d bound_quiet_last=%0d bound_drain_last=%0d bound_equal=%0d held=%0d port_blocked=%0d",
             episode_count, bound_quiet_last, bound_drain_last, bound_equal, held_cycles, port_blocked);
    $display("injected=%0d partial_holds=%0d fn_kept=%0d dbg_cleared=%0d saturated_gaps=%0d", injected,
             partial_holds, fn_kept, dbg_cleared, saturated_gaps);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
