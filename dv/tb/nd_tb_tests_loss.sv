// Standalone loss record tests of tb_top (included in the module body after nd_tb_tests_share.sv)

  localparam int LOSS_WARMUP = 3000;
  localparam int LOSS_BUSY = 3000;
  localparam int LOSS_HOLD = 3000;
  localparam int LOSS_RESET_AFTER = 300;
  localparam int LOSS_STILL = 200;
  localparam int LOSS_TRIG_MATCHES = 1200;
  localparam int LOSS_POST_TRIG = 512;
  localparam int LOSS_RING_SHARE = 512;
  // a completion reaches the encoder three cycles after its handshake, and the encoder then waits 17
  localparam int LOSS_QUIET = 3 + 17;
  // built in cycle b, pushed in b + 1 and on fn_data from b + 4
  localparam int LOSS_TO_SINK = 4;
  localparam logic [7:0] LOSS_WEIGHT_QUIET = 8'd1;
  localparam logic [7:0] LOSS_WEIGHT_BUSY = 8'd4;

  typedef struct {
    int port;
    logic [3:0] kind;
    int unsigned tail;
    logic [47:0] time_field;
    int unsigned taken;
    int unsigned index;
    int unsigned words;
  } loss_rec_t;

  // every session's words as the sink took them, each session from a block start
  logic [63:0] loss_words[$];
  int unsigned loss_cycles[$];

  // last B or last R handshake of each port
  int unsigned loss_last_done[P];
  initial foreach (loss_last_done[p]) loss_last_done[p] = 0;
  always @(posedge clk) begin
    for (int p = 0; p < P; p++)
      if ((a_m_bvalid[p] && a_m_bready[p]) || (a_m_rvalid[p] && a_m_rready[p] && a_m_rlast[p]))
        loss_last_done[p] = now();
  end

  // ------------------------------------------------------------------
  // shared steps

  // All 16 ports traced under saturating traffic. The quiet port has weight 1 and the others 4, so
  // its FIFO drains slowly once it stops and the loss record waits for the drain.
  task automatic loss_bring_up(input int trigger_port, output int port);
    max_cycles = 80000;
    traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;
    port = $urandom_range(NUM_INIT - 1);
    if (trigger_port >= 0) begin
      program_filter(trigger_port, 1, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'(LOSS_TRIG_MATCHES), 32'h8);
      reg_write(ND_REG_SNK_POST_TRIG, 32'(LOSS_POST_TRIG));
    end
    loss_trace_on(port);
  endtask

  task automatic loss_trace_on(input int port);
    trace_everything(1'b0);
    for (int k = 0; k < P / 4; k++) begin
      logic [31:0] weights;
      for (int b = 0; b < 4; b++) weights[b*8+:8] = (4 * k + b == port) ? LOSS_WEIGHT_QUIET : LOSS_WEIGHT_BUSY;
      reg_write(ND_REG_FN_WEIGHT + 16'(4 * k), weights);
    end
  endtask

  task automatic loss_buffer_start();
    reg_write(ND_REG_SNK_CTRL, SNK_CLEAR);
    nd_tb_share_pkg::probe_on = 1'b1;
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE);
  endtask

  // Initiator i talks only to target i, so its port and port 8 + i both go quiet.
  task automatic loss_quiet(input int port, output int unsigned at);
    init_cfg[port].enable = 1'b0;
    at = now();
    log_cmd($sformatf("MARK quiet %0d", port));
  endtask

  // The words the sink took since the last call go to trace.log, framed like the buffer, and the
  // next session starts at a block boundary as it does in the sink after a CLEAR.
  task automatic loss_log_session(output int unsigned taken);
    logic [63:0] words[$];
    int unsigned cycles[$];
    int unsigned records[P];
    frame_probe_stream(words, cycles, records);
    taken = words.size();
    while (words.size() % BLOCK_WORDS != 0) begin
      words.push_back(64'h0);
      cycles.push_back(0);
    end
    foreach (words[i]) begin
      $fdisplay(fd_trace, "SNK %0h %016h %0d", loss_words.size(), words[i], cycles[i]);
      loss_words.push_back(words[i]);
      loss_cycles.push_back(cycles[i]);
    end
    nd_tb_share_pkg::probe_words.delete();
    nd_tb_share_pkg::probe_sop.delete();
    nd_tb_share_pkg::probe_cycles.delete();
  endtask

  // Traffic off, the buffer-mode sink disabled once idle, and its words logged. SNK_WORDS must
  // count exactly the words the probe saw.
  task automatic loss_buffer_finish();
    logic [31:0] status;
    logic [31:0] words;
    int unsigned taken;
    traffic_drain(4000);
    wait_cycles(1000);
    sink_disable(status);
    reg_read(ND_REG_SNK_WORDS, words);
    loss_log_session(taken);
    if (words != taken) fail($sformatf("SNK_WORDS %0d, the sink took %0d words with pads", words, taken));
    nd_tb_share_pkg::probe_on = 1'b0;
  endtask

  // waits until the sink has taken no word for LOSS_STILL cycles
  task automatic loss_wait_still(input int timeout, output int unsigned size);
    int unsigned since;
    int waited;
    size = nd_tb_share_pkg::probe_words.size();
    since = now();
    waited = 0;
    while (now() - since < LOSS_STILL) begin
      wait_cycles(10);
      waited += 10;
      if (nd_tb_share_pkg::probe_words.size() != size) begin
        size = nd_tb_share_pkg::probe_words.size();
        since = now();
      end
      if (waited > timeout) begin
        fail($sformatf("the sink still took words %0d cycles after it should have stopped", timeout));
        return;
      end
    end
  endtask

  task automatic loss_parse(output loss_rec_t recs[$]);
    int unsigned i;
    recs.delete();
    i = 0;
    while (i < loss_words.size()) begin
      logic [63:0] h;
      loss_rec_t x;
      h = loss_words[i];
      if (h == 64'h0) begin
        i++;
        continue;
      end
      x.port = int'(h[7:4]);
      x.kind = h[3:0];
      x.tail = 32'(h[63:35]);
      x.time_field = (i + 1 < loss_words.size()) ? loss_words[i+1][47:0] : '0;
      x.taken = loss_cycles[i];
      x.index = i;
      x.words = 32'(h[9:8]) + 1;
      recs.push_back(x);
      i += x.words;
    end
  endtask

  // After a port's last transaction record, a pending count goes out in exactly one loss record.
  // For the port under test the count must be pending and its record must reach the sink inside
  // [from, latest].
  task automatic loss_check_port(input loss_rec_t recs[$], input int port, input logic [31:0] fn_loss,
                                 input bit under_test, input int unsigned from, input int unsigned latest);
    int last_txn;
    int unsigned carried;
    int unsigned pending;
    int after[$];
    last_txn = -1;
    foreach (recs[i])
      if (recs[i].port == port && recs[i].kind inside {ND_REC_COMPACT, ND_REC_FULL}) last_txn = i;
    carried = 0;
    for (int i = 0; i <= last_txn; i++)
      if (recs[i].port == port && recs[i].kind != ND_REC_COMPACT) carried += recs[i].tail;
    for (int i = last_txn + 1; i < recs.size(); i++) if (recs[i].port == port) after.push_back(i);
    pending = fn_loss - carried;
    if (under_test && pending == 0) begin
      fail($sformatf("port %0d: no count pending when it went quiet (FN_LOSS %0d, all carried by its transaction records)",
                     port, fn_loss));
      return;
    end
    if (pending == 0) begin
      if (after.size() != 0) fail($sformatf("port %0d: %0d records after its last transaction record with no count pending",
                                            port, after.size()));
      return;
    end
    if (after.size() != 1 || recs[after[0]].kind != ND_REC_LOSS) begin
      fail($sformatf("port %0d: one loss record after its last transaction record for %0d pending losses, %0d records",
                     port, pending, after.size()));
      return;
    end
    begin
      loss_rec_t x;
      int unsigned built;
      x = recs[after[0]];
      built = 32'(x.time_field) + dbg_release + 3;
      if (x.tail != pending) fail($sformatf("port %0d: loss record carries %0d, %0d pending", port, x.tail, pending));
      if (built < loss_last_done[port] + LOSS_QUIET)
        fail($sformatf("port %0d: loss record built in cycle %0d, last completion at %0d", port, built,
                       loss_last_done[port]));
      if (x.taken < built + LOSS_TO_SINK)
        fail($sformatf("port %0d: loss record built in cycle %0d taken by the sink in cycle %0d", port, built, x.taken));

      // Its FIFO was empty, so at most the last word of the record before was still to be taken.
      for (int k = 0; last_txn >= 0 && k + 1 < recs[last_txn].words; k++)
        if (loss_cycles[recs[last_txn].index+k] >= built)
          fail($sformatf("port %0d: loss record built in cycle %0d, word %0d of the record before taken in cycle %0d",
                         port, built, k, loss_cycles[recs[last_txn].index+k]));
      if (under_test && (x.taken < from || x.taken > latest))
        fail($sformatf("port %0d: loss record taken by the sink in cycle %0d, expected between %0d and %0d", port,
                       x.taken, from, latest));
      if (under_test)
        $display("%s: port %0d, last completion at %0d, loss record of %0d built in cycle %0d and taken in cycle %0d",
                 test_name, port, loss_last_done[port], x.tail, built, x.taken);
    end
  endtask

  // Per port: FN_RECORDS counts every record taken, FN_LOSS every count carried, and records plus
  // losses equal the matches of the traced filter, which matches every command.
  task automatic loss_accounting(input loss_rec_t recs[$], output logic [31:0] fn_loss[P]);
    logic [31:0] fn_records[P];
    logic [31:0] match_counts[P];
    int unsigned txn[P];
    int unsigned loss_recs[P];
    int unsigned carried[P];
    int unsigned lost;
    int unsigned offered;
    wait_cycles(100);
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), fn_records[p]);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), fn_loss[p]);
      reg_read(ev_reg(p, ND_REG_EV_MATCH), match_counts[p]);
      txn[p] = 0;
      loss_recs[p] = 0;
      carried[p] = 0;
    end
    foreach (recs[i]) begin
      if (recs[i].kind == ND_REC_LOSS) loss_recs[recs[i].port]++;
      else txn[recs[i].port]++;
      if (recs[i].kind != ND_REC_COMPACT) carried[recs[i].port] += recs[i].tail;
    end
    lost = 0;
    offered = 0;
    for (int p = 0; p < P; p++) begin
      lost += fn_loss[p];
      offered += match_counts[p];
      if (fn_records[p] != txn[p] + loss_recs[p])
        fail($sformatf("port %0d: FN_RECORDS %0d, %0d transaction and %0d loss records taken", p, fn_records[p], txn[p],
                       loss_recs[p]));
      if (fn_loss[p] != carried[p])
        fail($sformatf("port %0d: FN_LOSS %0d, records carried %0d", p, fn_loss[p], carried[p]));
      if (txn[p] + fn_loss[p] != match_counts[p])
        fail($sformatf("port %0d: %0d records plus %0d losses, %0d matches", p, txn[p], fn_loss[p], match_counts[p]));
    end
    $display("%s: %0d records offered, %0d lost, %0d words taken by the sink", test_name, offered, lost,
             loss_words.size());
    if (lost == 0) fail("no record was lost");
  endtask

  task automatic loss_checks(input int port, input int unsigned from, input int unsigned latest);
    loss_rec_t recs[$];
    logic [31:0] fn_loss[P];
    loss_parse(recs);
    loss_accounting(recs, fn_loss);
    for (int p = 0; p < P; p++) loss_check_port(recs, p, fn_loss[p], p == port, from, latest);
  endtask

  // ------------------------------------------------------------------
  // loss_idle: one port stops while the others keep the funnel saturated

  task automatic test_loss_idle();
    int port;
    int unsigned quiet_at;
    int unsigned busy_until;
    loss_bring_up(-1, port);
    loss_buffer_start();
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    loss_buffer_finish();
    loss_checks(port, quiet_at, busy_until);
  endtask

  // ------------------------------------------------------------------
  // loss_frozen: the port stops while a trace trigger keeps the sink frozen, and the sink is
  // restarted by disable, CLEAR and enable

  task automatic test_loss_frozen();
    int port;
    int trigger_port;
    int unsigned still;
    int unsigned quiet_at;
    int unsigned released_at;
    int unsigned busy_until;
    int unsigned taken;
    int guard;
    logic [31:0] status;
    logic [31:0] words;
    trigger_port = $urandom_range(NUM_INIT - 1);
    loss_bring_up(trigger_port, port);
    loss_buffer_start();
    traffic_enable(1'b1);
    guard = 0;
    do begin
      wait_cycles(100);
      reg_read(ND_REG_SNK_STATUS, status);
    end while (!status[2] && ++guard < 200);
    if (status[2:1] != 2'b11) begin
      fail($sformatf("SNK_STATUS %08h, expected TRIGGERED and FROZEN", status));
      return;
    end
    loss_wait_still(2000, still);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_HOLD);
    if (nd_tb_share_pkg::probe_words.size() != still)
      fail($sformatf("the frozen sink took %0d words", nd_tb_share_pkg::probe_words.size() - still));

    log_cmd("MARK release");
    sink_disable(status);
    reg_read(ND_REG_SNK_WORDS, words);
    loss_log_session(taken);
    if (words != taken) fail($sformatf("SNK_WORDS %0d at the freeze, the sink took %0d words with pads", words, taken));
    loss_buffer_start();
    released_at = now();
    $display("%s: trigger on port %0d, %0d words taken before the release in cycle %0d", test_name, trigger_port, taken,
             released_at);
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    loss_buffer_finish();
    loss_checks(port, released_at, busy_until);
  endtask

  // ------------------------------------------------------------------
  // loss_mem_stall: memory mode, the port stops while the memory port is stalled

  task automatic test_loss_mem_stall();
    int port;
    int unsigned still;
    int unsigned quiet_at;
    int unsigned released_at;
    int unsigned busy_until;
    int unsigned taken;
    loss_bring_up(-1, port);
    nd_tb_share_pkg::probe_on = 1'b1;
    ring_start(LOSS_RING_SHARE);
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP);

    // the staging RAM fills behind the stalled port and then the sink takes nothing
    log_cmd("MARK stall");
    ddr_stall = 1'b1;
    loss_wait_still(20000, still);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_HOLD);
    if (nd_tb_share_pkg::probe_words.size() != still)
      fail($sformatf("the sink took %0d words with its memory port stalled", nd_tb_share_pkg::probe_words.size() - still));

    log_cmd("MARK release");
    ddr_stall = 1'b0;
    released_at = now();
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    ring_finish(40000);
    loss_log_session(taken);
    nd_tb_share_pkg::probe_on = 1'b0;
    loss_checks(port, released_at, busy_until);
  endtask

  // ------------------------------------------------------------------
  // loss_fnreset: a functional reset while the quiet port's count waits for its FIFO to drain and
  // the other ports are busy

  task automatic test_loss_fnreset();
    int port;
    int unsigned quiet_at;
    int unsigned release_cycle;
    int unsigned busy_until;
    int hold;
    loss_bring_up(-1, port);
    loss_buffer_start();
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_RESET_AFTER);
    hold = 10 + $urandom_range(30);
    log_cmd("MARK fn_reset");
    fn_reset_pulse(hold, release_cycle);
    $display("%s: functional reset of %0d cycles released in cycle %0d", test_name, hold, release_cycle);
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    loss_buffer_finish();
    loss_checks(port, quiet_at, busy_until);
  endtask

  // ------------------------------------------------------------------
  // loss_dbgreset: a debug reset in mid-traffic while the quiet port's count waits. The reset
  // clears the count with FN_LOSS, so the new session carries only its own losses.

  task automatic test_loss_dbgreset();
    int port;
    int unsigned quiet_at;
    int unsigned busy_until;
    int unsigned fall;
    logic [31:0] loss[P];
    loss_bring_up(-1, port);
    loss_buffer_start();
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_RESET_AFTER);
    log_cmd("MARK dbg_reset");
    set_dbg_rst(1'b0);
    fall = now();
    wait_cycles(20 + $urandom_range(20));
    set_dbg_rst(1'b1);
    read_losses(loss);
    for (int p = 0; p < P; p++) if (loss[p] != 0) fail($sformatf("FN_LOSS[%0d] %0d after the debug reset", p, loss[p]));
    $display("%s: debug reset from cycle %0d released in cycle %0d", test_name, fall, dbg_release);

    // the words of the old session went with the reset
    traffic_drain(3000);
    nd_tb_share_pkg::probe_on = 1'b0;
    nd_tb_share_pkg::probe_words.delete();
    nd_tb_share_pkg::probe_sop.delete();
    nd_tb_share_pkg::probe_cycles.delete();

    log_cmd("MARK new_session");
    loss_trace_on(port);
    loss_buffer_start();
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    loss_buffer_finish();
    loss_checks(port, quiet_at, busy_until);
  endtask

  // ------------------------------------------------------------------
  // loss_sec_flush: secure debug withdrawn again and again while the saturated FIFOs hold tagged
  // records next to records that carry loss counts

  localparam int LOSS_SEC_ROUNDS = 6;

  task automatic loss_sec_debug(input bit on);
    bit err;
    if (on) log_cmd("MARK sec_on");
    else log_cmd("MARK sec_off");
    u_apb.write_prot(ND_REG_DBG_CTRL, on ? 32'h3 : 32'h1, 3'b001, err);
    if (err) fail("secure DBG_CTRL write got PSLVERR");
  endtask

  task automatic test_loss_sec_flush();
    int port;
    int unsigned quiet_at;
    int unsigned busy_until;
    int unsigned sec_total;
    logic [31:0] sec_drops[P];
    loss_rec_t recs[$];
    logic [31:0] fn_loss[P];
    loss_bring_up(-1, port);
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].secure_pct = 40;
    set_spiden(1'b1);
    wait_cycles(5);
    loss_sec_debug(1'b1);
    loss_buffer_start();
    traffic_enable(1'b1);
    wait_cycles(LOSS_WARMUP / 2);

    // The fall lands at a random phase each time, so with 16 sources pushing some round is
    // likely to meet a tagged push in its own cycle.
    for (int k = 0; k < LOSS_SEC_ROUNDS; k++) begin
      wait_cycles(200 + $urandom_range(300));
      loss_sec_debug(1'b0);
      wait_cycles(20 + $urandom_range(100));
      loss_sec_debug(1'b1);
    end
    wait_cycles(300);
    loss_quiet(port, quiet_at);
    wait_cycles(LOSS_BUSY);
    busy_until = now();
    log_cmd("MARK drain");
    loss_buffer_finish();

    sec_total = 0;
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_SEC_DROP + 16'(4 * p), sec_drops[p]);
      sec_total += sec_drops[p];
    end
    $display("%s: %0d withdrawals of secure debug, %0d records dropped for them", test_name, LOSS_SEC_ROUNDS,
             sec_total);
    if (sec_total == 0) fail("no record was dropped for a secure withdrawal");
    loss_parse(recs);
    loss_accounting(recs, fn_loss);
    for (int p = 0; p < P; p++) loss_check_port(recs, p, fn_loss[p], p == port, quiet_at, busy_until);
  endtask
