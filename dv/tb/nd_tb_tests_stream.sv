// Trace port tests of tb_top in stream mode (included in the module body)

  localparam logic [31:0] SNK_STREAM = 32'h20;
  localparam int TRC_CLK_PS = 2 * CLK_HALF_PS;
  localparam int TRC_DRIFT_PS = 10400;
  localparam int TRC_RATIO_PS = 28123;
  localparam int STREAM_TRAFFIC = 6000;
  localparam int STREAM_SETTLE = 300;
  localparam int FAIR_WARMUP_STREAM = 3000;

  // index in the capture of the first word of the current session, and its width
  int unsigned stream_first = 0;
  int unsigned stream_pins = 16;

  // ------------------------------------------------------------------
  // shared steps

  // Every initiator runs at gen_pct, so a traced port sees about gen_pct records per 100 cycles.
  task automatic stream_traffic(input int unsigned gen_pct);
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = gen_pct;
  endtask

  // filter 0 traces every transaction of the given ports, with data words on a random half
  task automatic stream_trace_ports(input logic [15:0] ports, input bit allow_data);
    string names;
    names = "";
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      bit with_data;
      if (!ports[p]) continue;
      with_data = allow_data && $urandom_range(1);
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), with_data ? 32'h11 : 32'h01);
      names = {names, $sformatf(" %0d", p)};
      if (with_data) names = {names, "+data"};
    end
    commit_ports(32'(ports), 4000);
    $display("%s: tracing ports%s", test_name, names);
  endtask

  function automatic logic [15:0] stream_pick_ports(input int count);
    logic [15:0] ports;
    ports = '0;
    while ($countones(ports) < count) ports[$urandom_range(P - 1)] = 1'b1;
    return ports;
  endfunction

  // A CLEAR with the given MODE, declared to the capture as a port reset. ENABLE must be low.
  task automatic stream_clear(input int unsigned pins, input logic [31:0] mode);
    reg_write(ND_REG_SNK_PORT_WIDTH, 32'($clog2(pins)));
    u_capture.set_width(pins);
    u_capture.port_reset_begin();
    reg_write(ND_REG_SNK_CTRL, SNK_CLEAR | mode);
    u_capture.port_reset_end();
    stream_first = u_capture.words();
    stream_pins = pins;
    nd_tb_share_pkg::probe_words.delete();
    nd_tb_share_pkg::probe_sop.delete();
    nd_tb_share_pkg::probe_cycles.delete();
    nd_tb_share_pkg::probe_on = 1'b1;
  endtask

  task automatic stream_start(input int unsigned pins);
    stream_clear(pins, SNK_STREAM);
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
  endtask

  // The words the pins must carry for the words the sink took. A CLEAR holds every port, and a
  // held port's compact records go out as zeros until a full record without REDACTED or a loss
  // record of it goes out. Secure debug stays off in these tests, so a SECURE record would be
  // replaced as well.
  task automatic stream_expected(input logic [63:0] framed[$], output logic [63:0] expected[$],
                                 output int unsigned held, output longint unsigned lost);
    logic [P-1:0] hold;
    int unsigned left;
    bit replace;
    expected.delete();
    hold = '1;
    held = 0;
    lost = 0;
    left = 0;
    replace = 1'b0;
    foreach (framed[i]) begin
      logic [63:0] w;
      w = framed[i];
      if (left == 0) begin
        replace = 1'b0;
        if (w != 64'h0) begin
          int p;
          p = int'(w[7:4]);
          left = 32'(w[9:8]) + 1;
          replace = (w[3:0] == ND_REC_COMPACT && hold[p]) || w[ND_REC_SECURE];
          if (replace) begin
            held++;
            hold[p] = 1'b1;
            if (w[3:0] == ND_REC_FULL) lost += w[63:35];
          end else if ((w[3:0] == ND_REC_FULL && !w[ND_REC_REDACTED]) || w[3:0] == ND_REC_LOSS) begin
            hold[p] = 1'b0;
          end
        end
      end
      expected.push_back(replace ? 64'h0 : w);
      if (left != 0) left--;
    end
  endtask

  // The words on the pins since the CLEAR must be the words the sink took from the funnel, with
  // the pads of the framing and the replaced records, a block start on every 64th, and every one
  // counted by SNK_WORDS.
  task automatic stream_compare(input bit drained);
    logic [31:0] words;
    logic [31:0] wrptr;
    logic [31:0] status;
    logic [31:0] held_read;
    logic [31:0] lost_read;
    logic [63:0] framed[$];
    logic [63:0] expected[$];
    int unsigned cycles[$];
    int unsigned records[P];
    int unsigned captured;
    int unsigned total;
    int unsigned held;
    longint unsigned lost;
    reg_read(ND_REG_SNK_WORDS, words);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_STATUS, status);
    reg_read(ND_REG_SNK_PORT_HELD, held_read);
    reg_read(ND_REG_SNK_PORT_LOST, lost_read);
    frame_probe_stream(framed, cycles, records);
    stream_expected(framed, expected, held, lost);
    captured = u_capture.words() - stream_first;
    if (wrptr != 32'(framed.size() % BUFFER_WORDS))
      fail($sformatf("SNK_WRPTR %0d, the sink took %0d words with their pads", wrptr, framed.size()));
    if (drained && (captured != framed.size() || words != framed.size()))
      fail($sformatf("%0d words on the pins and SNK_WORDS %0d after the drain, the sink took %0d", captured, words,
                     framed.size()));
    for (int unsigned i = 0; i < captured && i < framed.size(); i++) begin
      int unsigned k;
      k = stream_first + i;
      if (u_capture.word_values[k] != expected[i] || u_capture.word_starts[k] != (i % BLOCK_WORDS == 0)) begin
        fail($sformatf("word %0d on the pins %016h start %0d at cycle %0d, expected %016h (the sink took %016h)", i,
                       u_capture.word_values[k], u_capture.word_starts[k], u_capture.word_cycles[k], expected[i],
                       framed[i]));
        break;
      end
    end
    if (drained && (held_read != held || lost_read != 32'(lost)))
      fail($sformatf("SNK_PORT_HELD %0d and SNK_PORT_LOST %0d, expected %0d and %0d", held_read, lost_read, held, lost));
    total = 0;
    foreach (records[p]) total += records[p];
    $display("%s: %0d words at W=%0d on the pins (%0d records, %0d replaced), SNK_WORDS %0d, SNK_STATUS %08h",
             test_name, captured, stream_pins, total, held, words, status);
    if (total == 0) fail("no record went out on the trace port");
  endtask

  // funnel counters for the model, once the port is quiet
  task automatic stream_counts();
    logic [31:0] delivered[P];
    logic [31:0] loss[P];
    int unsigned records;
    int unsigned losses;
    read_funnel_counts(delivered);
    read_losses(loss);
    records = 0;
    losses = 0;
    for (int p = 0; p < P; p++) begin
      records += delivered[p];
      losses += loss[p];
    end
    $display("%s: FN_RECORDS %0d and FN_LOSS %0d in all", test_name, records, losses);
  endtask

  // Traffic off, ENABLE off, every staged word out of the pins, then the checks.
  task automatic stream_finish(input int timeout);
    traffic_drain(3000);
    wait_cycles(STREAM_SETTLE);
    reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
    wait_sink_idle(timeout);
    stream_compare(1'b1);
    stream_counts();
  endtask

  // Random traffic with count traced ports at gen_pct. Records average about 2.8 words, so
  // count * gen_pct = W offers close to twice what the port carries at trc_clk = clk.
  task automatic stream_random_run(input int unsigned pins, input int count, input int unsigned gen_pct);
    stream_traffic(gen_pct);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(count), 1'b1);
    stream_start(pins);
    traffic_enable(1'b1);
  endtask

  // ------------------------------------------------------------------
  // stream_w1 to stream_w16: random traffic at one width

  task automatic test_stream_width(input int unsigned pins);
    int count;
    max_cycles = 100000;
    count = (pins >= 8) ? 4 : (pins >= 2) ? 2 : 1;
    stream_random_run(pins, count, pins / count);
    wait_cycles(STREAM_TRAFFIC);
    stream_finish(40000);
  endtask

  // ------------------------------------------------------------------
  // trace port clock against clk

  task automatic test_stream_clk_drift();
    max_cycles = 100000;
    trc_clock(TRC_DRIFT_PS, 0, 0);
    stream_random_run(16, 4, 4);
    wait_cycles(STREAM_TRAFFIC / 2);

    // slower than clk by a phase step of 300 ps every 37 cycles
    log_cmd("MARK phase_steps");
    trc_clock(TRC_CLK_PS, 37, 300);
    wait_cycles(STREAM_TRAFFIC / 2);
    stream_finish(40000);
  endtask

  // count * gen_pct is scaled to the slower port
  task automatic test_stream_clk_slow(input int unsigned period_ps, input int unsigned pins, input int count,
                                      input int unsigned gen_pct);
    max_cycles = 120000;
    trc_clock(period_ps, 0, 0);
    stream_random_run(pins, count, gen_pct);
    wait_cycles(STREAM_TRAFFIC);
    stream_finish(60000);
  endtask

  task automatic test_stream_clk_quarter();
    test_stream_clk_slow(4 * TRC_CLK_PS, 16, 2, 2);
  endtask

  task automatic test_stream_clk_ratio();
    test_stream_clk_slow(TRC_RATIO_PS, 8, 3, 1);
  endtask

  // Stops in the middle of words. The pins must hold and IDLE stay low until the clock runs again.
  task automatic test_stream_clk_stop();
    int unsigned stops = 5;
    int unsigned held_cycles = 0;
    max_cycles = 120000;
    stream_random_run(4, 3, 1);
    for (int k = 0; k < stops && !fail_seen; k++) begin
      logic [15:0] data;
      logic valid;
      logic start;
      logic [31:0] status;
      int unsigned words;
      int unsigned at;
      int unsigned hold;
      wait_cycles(500 + $urandom_range(800));
      at = 1 + $urandom_range(64 / stream_pins - 2);
      trc_clock_stop_in_word(at, 20000);
      data = trc_data;
      valid = trc_valid;
      start = trc_start;
      words = u_capture.words();
      hold = 200 + $urandom_range(1200);
      log_cmd($sformatf("MARK trc_stop_%0d", k));
      fork
        for (int c = 0; c < int'(hold); c++) begin
          @(posedge clk);
          if (trc_data != data || trc_valid != valid || trc_start != start) begin
            fail($sformatf("pins changed %0d cycles into a stop of trc_clk", c));
            break;
          end
          held_cycles++;
        end
        begin
          reg_read(ND_REG_SNK_STATUS, status);
          if (status[7]) fail($sformatf("SNK_STATUS %08h with a word stopped on the pins", status));
        end
      join
      if (u_capture.words() != words) fail("a word completed while trc_clk was stopped");
      $display("%s: stop %0d after %0d transfers for %0d cycles, pins %04h valid %0d start %0d", test_name, k, at, hold,
               data, valid, start);
      trc_clock_start();
    end
    wait_cycles(2000);
    $display("%s: pins held for %0d cycles in %0d stops", test_name, held_cycles, stops);
    stream_finish(60000);
  endtask

  // ------------------------------------------------------------------
  // stream_throughput: one source at twice the port rate, every width

  // Words in the RAM that the reader has not fetched yet. The reader can take a few words between
  // the two reads, so a count just below zero stands for an empty RAM.
  task automatic stream_staged(output int unsigned staged);
    logic [31:0] words;
    logic [31:0] wrptr;
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    staged = (wrptr - words) % BUFFER_WORDS;
    if (staged > BUFFER_WORDS - 16) staged = 0;
  endtask

  task automatic test_stream_throughput();
    int port;
    int unsigned pins;
    max_cycles = 150000;
    traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;
    port = $urandom_range(NUM_INIT - 1);
    stream_trace_ports(16'(1) << port, 1'b0);
    for (int code = 0; code <= 4 && !fail_seen; code++) begin
      int unsigned first;
      int unsigned last;
      int unsigned staged_from;
      int unsigned staged_to;
      int unsigned span;
      int unsigned window;
      longint unsigned idle;
      longint unsigned edges;
      int guard;
      pins = 1 << code;
      log_cmd($sformatf("MARK width_%0d", pins));
      stream_start(pins);

      // about two words offered for each one the port sends
      init_cfg[port].gen_pct = (pins * 25 + 8) / 16;
      init_cfg[port].enable = 1'b1;
      guard = 0;
      do begin
        wait_cycles(100);
        stream_staged(staged_from);
      end while (staged_from < 32 && ++guard < 100);
      if (staged_from < 32) fail($sformatf("W=%0d: only %0d words staged", pins, staged_from));

      // the window counts whole words from the next one on
      window = 2560 * pins / 64;
      first = u_capture.words();
      while (u_capture.words() < first + window + 1 && !fail_seen) wait_cycles(16);
      last = first + window;
      stream_staged(staged_to);
      init_cfg[port].enable = 1'b0;
      idle = 0;
      for (int unsigned k = first + 1; k <= last; k++) idle += u_capture.word_idle_before[k];
      edges = u_capture.word_edges[last] - u_capture.word_edges[first];
      span = 64 / pins;
      $display("stream_throughput: W=%0d, %0d words in %0d trc_clk cycles (%.2f per word, %0d expected), %0d idle transfers, %0d and %0d words staged at the ends",
               pins, window, edges, real'(edges) / window, span, idle, staged_from, staged_to);
      if (staged_to == 0) fail($sformatf("W=%0d: the RAM ran empty during the measured window", pins));
      if (edges != longint'(window) * span || idle != 0)
        fail($sformatf("W=%0d: %0d words took %0d trc_clk cycles with %0d idle transfers, expected %0d and none",
                       pins, window, edges, idle, window * span));

      // every staged word leaves before the next width
      wait_cycles(1000);
      reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
      wait_sink_idle(12000);
      stream_compare(1'b1);
    end
    traffic_drain(1000);
    stream_counts();
  endtask

  // ------------------------------------------------------------------
  // stream_ram_full: trc_clk stopped until the RAM holds 4,096 words and the funnel backs up

  task automatic test_stream_ram_full();
    logic [31:0] loss_from[P];
    logic [31:0] loss_to[P];
    logic [31:0] status;
    int unsigned staged;
    int unsigned words;
    int guard;
    max_cycles = 120000;
    traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;
    trace_everything(1'b0);
    stream_start(16);
    trc_clock_stop();
    traffic_enable(1'b1);
    words = u_capture.words();

    guard = 0;
    do begin
      wait_cycles(200);
      reg_read(ND_REG_SNK_STATUS, status);
    end while (!status[0] && ++guard < 100);
    log_cmd("MARK ram_full");
    if (!status[0]) fail($sformatf("STATUS.FULL never rose with trc_clk stopped (status %08h)", status));
    if (status[7]) fail($sformatf("STATUS.IDLE high with the RAM full (status %08h)", status));
    stream_staged(staged);
    if (staged != 0) fail($sformatf("%0d words staged with STATUS.FULL, expected 4096 (0 modulo the RAM)", staged));

    // the funnel backs up, so every source loses records
    read_losses(loss_from);
    wait_cycles(2000);
    read_losses(loss_to);
    check_dropping(loss_from, loss_to);
    reg_read(ND_REG_SNK_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS.FULL fell with trc_clk stopped (status %08h)", status));
    if (u_capture.words() != words) fail("words left the pins while trc_clk was stopped");

    // traffic stops first, so that the RAM can run empty
    traffic_drain(3000);
    log_cmd("MARK trc_clk_runs");
    trc_clock_start();
    wait_cycles(2000);
    reg_read(ND_REG_SNK_STATUS, status);
    if (status[0] || status[7]) fail($sformatf("SNK_STATUS %08h while the RAM drains, expected FULL and IDLE low", status));
    stream_finish(25000);
  endtask

  // ------------------------------------------------------------------
  // fairness_stream and fairness_mesh_stream: all 16 sources saturated, W = 16, trc_clk = clk,
  // equal weights

  // The sink is enabled only once every source is backed up, so each record on the pins was
  // granted under saturation. Windows are placed by the last transfer of the header word.
  task automatic test_fairness_stream(input bit mesh = 1'b0);
    logic [31:0] loss_from[P];
    logic [31:0] loss_to[P];
    max_cycles = 160000;
    if (mesh) traffic_mesh();
    else traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;
    trace_everything(1'b0);
    stream_clear(16, SNK_STREAM);
    traffic_enable(1'b1);
    wait_cycles(FAIR_WARMUP_STREAM);
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
    free_watch_start();
    wait_cycles(FAIR_WATCH_LEAD);

    read_losses(loss_from);
    log_cmd("MARK fair_from");
    wait_cycles(3 * FAIR_WINDOW + 256);
    log_cmd("MARK fair_to");
    free_watch_check(mesh);
    read_losses(loss_to);
    check_dropping(loss_from, loss_to);
    stream_finish(25000);
  endtask

  // ------------------------------------------------------------------
  // stream_trigger: trace trigger and post-trigger freeze

  bit trig_watch = 1'b0;
  int trig_port = 0;
  logic [31:0] trig_lo;
  int unsigned trig_match = 0;

  always @(posedge clk) begin
    if (trig_watch && trig_match == 0) begin
      int p;
      p = trig_port;
      if ((a_m_awvalid[p] && a_m_awready[p] && a_m_awprot[p*3+1] && burst_hits(aw_cmd_a(p), trig_lo, trig_lo + 32'h3FF)) ||
          (a_m_arvalid[p] && a_m_arready[p] && a_m_arprot[p*3+1] && burst_hits(ar_cmd_a(p), trig_lo, trig_lo + 32'h3FF)))
        trig_match = now();
    end
  end

  // The pulse comes in cycle 5 of the matching handshake and the count starts in the next cycle.
  // Once it reaches SNK_POST_TRIG the record in progress completes and the sink takes no more.
  task automatic stream_freeze_point(input int unsigned post, output int unsigned expected, output int unsigned taken);
    logic [63:0] framed[$];
    int unsigned cycles[$];
    int unsigned records[P];
    int unsigned counted;
    int unsigned left;
    frame_probe_stream(framed, cycles, records);
    taken = framed.size();
    expected = taken;
    counted = 0;
    left = 0;
    foreach (framed[i]) begin
      if (cycles[i] == 0) continue;
      if (left == 0) left = 32'(framed[i][9:8]) + 1;
      left--;
      if (cycles[i] >= trig_match + 6) counted++;
      if (counted >= post && left == 0) begin
        expected = i + 1;
        break;
      end
    end
  endtask

  task automatic test_stream_trigger();
    logic [31:0] status;
    logic [31:0] post;
    int unsigned expected;
    int unsigned taken;
    int unsigned words;
    int guard;
    max_cycles = 120000;
    stream_random_run(16, 4, 4);
    trig_port = $urandom_range(NUM_INIT - 1);
    trig_lo = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    program_filter(trig_port, 1, FC_EN | FC_ADDR_EN, trig_lo, trig_lo + 32'h3FF, 32'd1, 32'h8);
    commit_ports(32'(1) << trig_port, 4000);
    post = 32'(200 + $urandom_range(600));
    reg_write(ND_REG_SNK_POST_TRIG, post);
    wait_cycles(2000);

    // steer one initiator into the range until its first command there
    log_cmd("MARK trigger");
    trig_watch = 1'b1;
    hot_lo = trig_lo;
    hot_hi = trig_lo + 32'h3FF;
    hot_mask = 8'(1 << trig_port);
    hot_pct = 10;
    hot_on = 1'b1;
    for (int w = 0; w < 20000 && trig_match == 0; w++) wait_cycles(1);
    hot_on = 1'b0;
    if (trig_match == 0) begin
      fail($sformatf("no command of port %0d reached the trigger range", trig_port));
      return;
    end
    guard = 0;
    do begin
      wait_cycles(100);
      reg_read(ND_REG_SNK_STATUS, status);
    end while (!status[2] && ++guard < 100);
    if (status[2:1] != 2'b11) fail($sformatf("SNK_STATUS %08h after the trigger, expected TRIGGERED and FROZEN", status));

    // the staged words drain while traffic goes on and the sink stays frozen
    wait_sink_idle(40000);
    words = u_capture.words();
    wait_cycles(2000);
    if (u_capture.words() != words) fail("words on the pins after the frozen sink went idle");
    traffic_drain(3000);
    stream_freeze_point(post, expected, taken);
    $display("%s: match on port %0d at cycle %0d, SNK_POST_TRIG %0d, the sink took %0d words with pads, %0d expected",
             test_name, trig_port, trig_match, post, taken, expected);
    if (taken != expected) fail($sformatf("the sink took %0d words with pads, expected the freeze after word %0d", taken,
                                          expected));
    stream_compare(1'b1);
    stream_counts();
  endtask

  // ------------------------------------------------------------------
  // stream_enable_drain: ENABLE cleared with words staged

  task automatic test_stream_enable_drain();
    logic [31:0] status;
    int unsigned staged;
    int unsigned busy_reads;
    int unsigned idle_at;
    int unsigned last_word;
    int unsigned words;
    max_cycles = 120000;
    stream_traffic(3);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(2), 1'b1);
    stream_start(4);
    traffic_enable(1'b1);
    wait_cycles(3000);
    stream_staged(staged);
    log_cmd("MARK disable");
    reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
    if (staged < 64) fail($sformatf("only %0d words staged when ENABLE was cleared", staged));

    // STATUS back to back until IDLE, which must follow the last transfer within a few reads
    busy_reads = 0;
    idle_at = 0;
    for (int k = 0; k < 20000 && idle_at == 0; k++) begin
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) idle_at = now();
      else busy_reads++;
    end
    if (idle_at == 0) fail("STATUS.IDLE never rose after ENABLE was cleared");
    words = u_capture.words();
    if (words == 0) begin
      fail("no word on the pins");
      return;
    end
    last_word = u_capture.word_cycles[words-1];
    $display("%s: %0d words staged at the disable, IDLE read high in cycle %0d after %0d reads, last word in cycle %0d",
             test_name, staged, idle_at, busy_reads, last_word);
    if (busy_reads == 0) fail("STATUS.IDLE high right after the disable with words staged");
    if (idle_at <= last_word || idle_at > last_word + 16)
      fail($sformatf("STATUS.IDLE read high in cycle %0d, the last transfer was sampled in cycle %0d", idle_at,
                     last_word));
    wait_cycles(1000);
    if (u_capture.words() != words) fail($sformatf("%0d words on the pins after STATUS.IDLE", u_capture.words() - words));

    // ENABLE again without a CLEAR: the records the funnel held back and the pending loss
    // counts follow in the same blocks
    log_cmd("MARK enable_again");
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
    wait_cycles(1000);
    stream_finish(40000);
  endtask

  // ------------------------------------------------------------------
  // stream_mode_change: stream, buffer and stream again through CLEAR

  task automatic test_stream_mode_change();
    logic [31:0] wrptr;
    logic [31:0] status;
    logic [63:0] buffer[$];
    logic [63:0] framed[$];
    int unsigned cycles[$];
    int unsigned records[P];
    int unsigned words;
    max_cycles = 120000;
    stream_traffic(2);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(2), 1'b1);

    log_cmd("MARK stream_16");
    stream_start(16);
    traffic_enable(1'b1);
    wait_cycles(3000);
    traffic_drain(3000);
    reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
    wait_sink_idle(20000);
    stream_compare(1'b1);

    // buffer mode: the pins stay idle and the buffer holds what the sink took
    log_cmd("MARK buffer");
    stream_clear(4, 32'h0);
    words = u_capture.words();
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE);
    traffic_enable(1'b1);
    wait_cycles(1500);
    traffic_drain(3000);
    sink_disable(status);
    if (status[4]) fail("the buffer wrapped, the test needs less traffic");
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    log_cmd("MARK buffer_session");
    sink_read_buffer(wrptr, buffer);
    frame_probe_stream(framed, cycles, records);
    if (buffer.size() != framed.size())
      fail($sformatf("%0d words in the buffer, the sink took %0d", buffer.size(), framed.size()));
    foreach (buffer[i]) begin
      if (i < framed.size() && buffer[i] != framed[i]) begin
        fail($sformatf("buffer word %0d %016h, the sink took %016h", i, buffer[i], framed[i]));
        break;
      end
    end
    if (u_capture.words() != words || u_capture.transfers != 0) fail("the trace port sent words in buffer mode");
    $display("%s: %0d words in the buffer, none on the pins", test_name, buffer.size());

    // stream mode again, at the width written before this CLEAR
    log_cmd("MARK stream_4");
    stream_start(4);
    traffic_enable(1'b1);
    wait_cycles(3000);
    stream_finish(40000);
  endtask
