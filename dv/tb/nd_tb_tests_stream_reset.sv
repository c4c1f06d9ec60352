// Trace port review cases: secure records, stale buffer words and resets (included in the module body)

  localparam logic [31:0] REVIEW_RING_BASE = 32'h3800_0000;
  localparam int REVIEW_RING_LOG2 = 20;
  localparam logic [2:0] PROT_SECURE = 3'b001;
  localparam int REVIEW_WINDOW_EDGES = 5;
  localparam int REVIEW_FILL_WORDS = 4300;
  localparam int REVIEW_DRAIN = 1500;

  int review_fd = 0;

  // ------------------------------------------------------------------
  // logs for the model

  // Every word the sink took from the funnel goes to stage.log before a CLEAR empties the probe,
  // so the model sees the staging of every session.
  task automatic review_flush();
    if (review_fd == 0) review_fd = $fopen({log_dir, "/stage.log"}, "w");
    foreach (nd_tb_share_pkg::probe_words[i])
      $fdisplay(review_fd, "%0d %0d %016h", nd_tb_share_pkg::probe_cycles[i], nd_tb_share_pkg::probe_sop[i],
                nd_tb_share_pkg::probe_words[i]);
    nd_tb_share_pkg::probe_words.delete();
    nd_tb_share_pkg::probe_sop.delete();
    nd_tb_share_pkg::probe_cycles.delete();
    nd_tb_share_pkg::probe_on = 1'b1;
  endtask

  task automatic review_close();
    review_flush();
    $fclose(review_fd);
    review_fd = 0;
  endtask

  // The word in flight at a port reset may go on at the first two trc_clk edges after the fall
  // (three when the fall meets a setup time), so the window closes after the fifth edge.
  task automatic review_window(input int unsigned from);
    fork
      begin
        repeat (REVIEW_WINDOW_EDGES) @(posedge trc_clk);
        @(negedge trc_clk);
        log_cmd($sformatf("MARK trc_window %0d %0d", from, now() + 1));
      end
    join_none
  endtask

  // ------------------------------------------------------------------
  // sink and port steps

  // A CLEAR as stream_clear makes it, with the staging logged first. ENABLE is low, so the record
  // in progress has reached the sink four cycles later. Returns the PREADY cycle.
  task automatic review_clear(input int unsigned pins, input logic [31:0] mode, output int unsigned done);
    wait_cycles(4);
    review_flush();
    stream_clear(pins, mode);
    done = now();
    review_window(done - 4);
  endtask

  task automatic review_start(input int unsigned pins, input logic [31:0] mode);
    int unsigned done;
    review_clear(pins, mode, done);
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | mode);
  endtask

  // A register read set up in the first cycle after a CLEAR whose PREADY came in cycle done. The
  // bus is free, so it ends eight cycles later like any other.
  task automatic review_read_after_clear(input int unsigned clear_done, input logic [15:0] addr,
                                         input logic [31:0] want);
    logic [31:0] value;
    int unsigned done;
    timed_read(addr, value, done);
    if (done != clear_done + 8)
      fail($sformatf("read of %04h set up in the first cycle after a CLEAR completed in cycle %0d, expected %0d", addr,
                     done, clear_done + 8));
    if (value != want) fail($sformatf("%04h reads %08h in the first access after a CLEAR, expected %08h", addr, value, want));
  endtask

  // A debug reset with both pin changes inside a cycle. SNK_PORT_WIDTH is read in the first cycle
  // after release and must be back at its reset value.
  task automatic review_dbg_reset(input int hold);
    int unsigned fall;
    int unsigned release_cycle;
    int unsigned done;
    logic [31:0] value;
    u_capture.port_reset_begin();
    dbg_rst_at(1'b0, edge_offset());
    fall = now();
    repeat (2) @(posedge clk);
    review_window(fall);
    wait_cycles(hold);
    dbg_rst_at(1'b1, edge_offset());
    release_cycle = now();
    u_capture.port_reset_end();
    @(posedge clk);
    timed_read(ND_REG_SNK_PORT_WIDTH, value, done);
    if (done != release_cycle + 9)
      fail($sformatf("read set up in the first cycle after the debug reset completed in cycle %0d, expected %0d", done,
                     release_cycle + 9));
    if (value != 32'd4) fail($sformatf("SNK_PORT_WIDTH %0d after the debug reset, expected 4", value));
    $display("%s: debug reset from cycle %0d released in cycle %0d, SNK_PORT_WIDTH read %0d in cycle %0d", test_name,
             fall, release_cycle, value, done);
  endtask

  // A functional reset with both pin changes inside a cycle. SNK_CTRL is read in the first cycle
  // after release and must still select stream mode with ENABLE set.
  task automatic review_fn_reset(input int hold);
    int unsigned release_cycle;
    int unsigned done;
    logic [31:0] value;
    fn_rst_at(1'b0, edge_offset());
    wait_cycles(hold);
    fn_rst_at(1'b1, edge_offset());
    release_cycle = now();
    @(posedge clk);
    timed_read(ND_REG_SNK_CTRL, value, done);
    if (done != release_cycle + 8)
      fail($sformatf("read set up in the first cycle after the functional reset completed in cycle %0d, expected %0d",
                     done, release_cycle + 8));
    if (value != (SNK_ENABLE | SNK_STREAM))
      fail($sformatf("SNK_CTRL %08h after the functional reset, expected %08h", value, SNK_ENABLE | SNK_STREAM));
  endtask

  // Trace on the given ports with the initiators idle, so that the commit point is exact.
  task automatic review_trace(input logic [15:0] ports);
    traffic_drain(REVIEW_DRAIN);
    stream_trace_ports(ports, 1'b1);
    traffic_enable(1'b1);
  endtask

  // Secure debug on: the pin, then SEC_EN by a secure write.
  task automatic review_secure_on();
    bit err;
    set_spiden(1'b1);
    wait_cycles(5);
    u_apb.write_prot(ND_REG_DBG_CTRL, 32'h3, PROT_SECURE, err);
    if (err) fail("secure DBG_CTRL write got PSLVERR");
  endtask

  // Traffic off, ENABLE off and every staged word out of the pins, then the counters the model
  // compares once the sink port has been quiet.
  task automatic review_finish(input logic [31:0] mode, input int timeout);
    logic [31:0] value;
    logic [31:0] loss[P];
    logic [31:0] delivered[P];
    traffic_drain(REVIEW_DRAIN);
    wait_cycles(STREAM_SETTLE);
    reg_write(ND_REG_SNK_CTRL, mode);
    wait_sink_idle(timeout);
    wait_cycles(100);
    read_funnel_counts(delivered);
    read_losses(loss);
    reg_read(ND_REG_SNK_PORT_HELD, value);
    reg_read(ND_REG_SNK_PORT_LOST, value);
    reg_read(ND_REG_SNK_WORDS, value);
    review_close();
  endtask

  // ------------------------------------------------------------------
  // stream_secure: records staged behind a stopped trc_clk while sec_dbg_en falls and returns

  // Initiator ports p and q carry only secure transactions. The records staged before the fall go
  // out replaced, among them full records of q that carry loss counts. p loses nothing, so the
  // redacted compact records it makes after the fall are replaced too, because a redacted full
  // record does not release it, and so are its compact records after the restore until a full
  // record with an address goes out.
  task automatic test_stream_secure();
    int port;
    int lossy;
    int unsigned pins;
    int unsigned at;
    int unsigned staged_at_fall;
    int unsigned staged;
    logic [15:0] ports;
    logic [31:0] held;
    logic [31:0] lost;
    logic [31:0] status;
    logic [63:0] framed[$];
    int unsigned cycles[$];
    int unsigned records[P];
    init_cfg_t saved[NUM_INIT];
    max_cycles = 200000;
    stream_traffic(2);
    port = $urandom_range(NUM_INIT - 1);
    do lossy = $urandom_range(NUM_INIT - 1); while (lossy == port);
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].secure_pct = (i == port || i == lossy) ? 100 : 20;
    init_cfg[port].gen_pct = 4;
    start_up(1'b0);
    run_state = RUN_FREE;
    pins = 16 >> $urandom_range(1);
    ports = (16'(1) << port) | (16'(1) << lossy);
    while ($countones(ports) < 3) ports |= 16'(1) << $urandom_range(P - 1);
    stream_trace_ports(ports, 1'b1);

    // p is served first and q last, so only q loses records when the funnel is the bottleneck
    for (int k = 0; k < P / 4; k++) begin
      logic [31:0] weights;
      for (int b = 0; b < 4; b++) weights[b*8+:8] = (4 * k + b == port) ? 8'd255 : (4 * k + b == lossy) ? 8'd1 : 8'd16;
      reg_write(ND_REG_FN_WEIGHT + 16'(4 * k), weights);
    end
    review_secure_on();
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    wait_cycles(1500);

    // Records pile up in the RAM behind a stopped clock, with a functional reset among them and
    // then a burst of short transactions on every initiator but p.
    log_cmd("MARK stage_secure");
    at = 1 + $urandom_range(64 / pins - 2);
    trc_clock_stop_in_word(at, 20000);
    wait_cycles(200);
    for (int w = 0; w < 2000 && open_at_port[lossy] == 0; w++) wait_cycles(1);
    review_fn_reset(3 + $urandom_range(9));
    wait_cycles(300);
    foreach (saved[i]) saved[i] = init_cfg[i];
    for (int i = 0; i < NUM_INIT; i++) begin
      if (i == port) continue;
      init_cfg[i].gen_pct = 60;
      init_cfg[i].max_len = 1;
    end
    wait_cycles(300);
    foreach (saved[i]) init_cfg[i] = saved[i];
    wait_cycles(300 + $urandom_range(300));
    reg_read(ND_REG_SNK_STATUS, status);
    if (!status[5]) fail($sformatf("SNK_STATUS %08h with secure records staged, expected SECURE", status));

    // p pauses around the fall, so that none of its records waits in the funnel then
    init_cfg[port].enable = 1'b0;
    wait_cycles(300);
    log_cmd("MARK secure_off");
    frame_probe_stream(framed, cycles, records);
    staged_at_fall = framed.size();
    set_spiden(1'b0);
    wait_cycles(50);
    init_cfg[port].enable = 1'b1;
    wait_cycles(400);
    traffic_enable(1'b0);
    wait_cycles(300);

    // the port sends every word staged up to now while secure debug is low
    frame_probe_stream(framed, cycles, records);
    staged = framed.size();
    trc_clock_start();
    for (int w = 0; u_capture.words() - stream_first < staged; w++) begin
      if (w > 10000) begin
        fail($sformatf("the port sent only %0d of %0d staged words", u_capture.words() - stream_first, staged));
        return;
      end
      wait_cycles(8);
    end
    trc_clock_stop();

    // restored while stopped, with new secure records staged behind the old ones
    log_cmd("MARK secure_on");
    set_spiden(1'b1);
    traffic_enable(1'b1);
    wait_cycles(600);
    reg_read(ND_REG_SNK_STATUS, status);
    if (!status[6]) fail($sformatf("SNK_STATUS %08h after secure debug was withdrawn, expected LOCKED", status));
    trc_clock_start();
    wait_cycles(1500);

    review_finish(SNK_STREAM, 60000);
    reg_read(ND_REG_SNK_PORT_HELD, held);
    reg_read(ND_REG_SNK_PORT_LOST, lost);
    $display("%s: secure traffic on ports %0d and %0d (losing), W=%0d, %0d and %0d words staged at the fall and while low, SNK_PORT_HELD %0d, SNK_PORT_LOST %0d",
             test_name, port, lossy, pins, staged_at_fall, staged, held, lost);
    if (held == 0) fail("no record was replaced on the pins");
  endtask

  // ------------------------------------------------------------------
  // stale_buffer, stale_memory, stale_stream: words left in the RAM by a CLEAR or a debug reset

  // The funnel holds no record of the fill once every port shows its monitor, event unit and
  // encoder idle and the funnel counts stand still between two polls with ENABLE set. A record
  // left in the funnel would reach the RAM after the CLEAR, and a secure one would set LOCKED
  // there, so that the stale reads return zero for the lock.
  task automatic stale_drain();
    logic [31:0] value;
    longint unsigned counted;
    longint unsigned counted_before;
    bit quiet;
    traffic_drain(REVIEW_DRAIN);
    counted_before = '1;
    for (int poll = 0; ; poll++) begin
      if (poll == 100) begin
        fail($sformatf("the funnel did not drain after the fill (%0d records delivered and lost)", counted));
        return;
      end
      wait_cycles(200);
      quiet = 1'b1;
      counted = 0;
      for (int p = 0; p < P; p++) begin
        reg_read(port_reg(p, ND_REG_PORT_STATUS), value);
        if (value[15:13] != 3'b111) quiet = 1'b0;
        reg_read(ND_REG_FN_RECORDS + 16'(4 * p), value);
        counted += value;
        reg_read(ND_REG_FN_LOSS + 16'(4 * p), value);
        counted += value;
      end
      if (quiet && counted == counted_before) break;
      counted_before = counted;
    end
  endtask

  // Writes every RAM word with records of secure transactions, drains the funnel into the sink
  // and stops the sink. In stream mode the staged words stay, because the CLEAR that follows
  // discards them anyway.
  task automatic stale_fill(input logic [31:0] mode);
    logic [31:0] value;
    int guard;
    review_secure_on();
    review_start(16, mode);
    traffic_enable(1'b1);
    guard = 0;
    do begin
      wait_cycles(250);
      if (mode == SNK_MEMORY) reg_read(ND_REG_SNK_WORDS, value);
      else reg_read(ND_REG_SNK_STATUS, value);
    end while ((mode == SNK_MEMORY ? value < REVIEW_FILL_WORDS : !value[4]) && ++guard < 400);
    if (guard >= 400) fail($sformatf("the sink never wrote the whole RAM (%08h)", value));
    stale_drain();
    reg_write(ND_REG_SNK_CTRL, mode);
    if (mode != SNK_STREAM) wait_sink_idle(40000);
    reg_read(ND_REG_SNK_STATUS, value);
    if (!value[5]) fail($sformatf("SNK_STATUS %08h after secure records, expected SECURE", value));
  endtask

  // Fresh words up to about a RAM index, then ENABLE off before the traffic drains, so that the
  // RAM does not wrap. Returns the RAM index of the next write. In stream mode the staged words
  // may still be leaving, because a word counts as written once it is in the RAM.
  task automatic stale_fresh(input logic [31:0] enable, input int unsigned index, output int unsigned written);
    logic [31:0] value;
    int unsigned scale;
    int guard;
    scale = (enable & SNK_MEMORY) ? 8 : 1;
    reg_write(ND_REG_SNK_CTRL, enable);
    traffic_enable(1'b1);
    guard = 0;
    do begin
      wait_cycles(50);
      reg_read(ND_REG_SNK_WRPTR, value);
    end while (value < index * scale && ++guard < 400);
    reg_write(ND_REG_SNK_CTRL, enable & ~SNK_ENABLE);
    traffic_drain(REVIEW_DRAIN);
    if (!(enable & SNK_STREAM)) wait_sink_idle(40000);
    reg_read(ND_REG_SNK_WRPTR, value);
    written = value / scale;
    if (written >= BUFFER_WORDS) fail($sformatf("the RAM wrapped (SNK_WRPTR %0d)", value));
  endtask

  // Every word from the write index up, which nothing wrote since the CLEAR or reset, through APB
  // with PPROT[1] set, one fresh word in 64 below it, and the last fresh and first stale word
  // through the TAP.
  task automatic stale_read(input string phase, input int unsigned written);
    int unsigned nonzero;
    logic [31:0] status;
    logic [15:0] tap_addrs[$];
    logic [31:0] tap_values[$];
    bit tap_err;
    log_cmd($sformatf("MARK read_%s %0d", phase, written));
    reg_write(ND_REG_SNK_BUF_ADDR, 32'(written));
    nonzero = 0;
    for (int unsigned k = written; k < BUFFER_WORDS; k++) begin
      logic [31:0] lo_half;
      logic [31:0] hi_half;
      reg_read(ND_REG_SNK_BUF_DATA_LO, lo_half);
      reg_read(ND_REG_SNK_BUF_DATA_HI, hi_half);
      if ({hi_half, lo_half} != 64'h0) nonzero++;
    end

    // LOCKED is sticky, so clear here means clear for every read above
    reg_read(ND_REG_SNK_STATUS, status);
    if (status[6])
      fail($sformatf("SNK_STATUS %08h with LOCKED set while the stale words after the %s were read, so they read zero for the lock",
                     status, phase));

    for (int unsigned k = $urandom_range(63); k < written; k += BLOCK_WORDS) begin
      logic [31:0] unused;
      reg_write(ND_REG_SNK_BUF_ADDR, 32'(k));
      reg_read(ND_REG_SNK_BUF_DATA_LO, unused);
      reg_read(ND_REG_SNK_BUF_DATA_HI, unused);
    end
    tap_write(ND_REG_SNK_BUF_ADDR, 32'(written - 1));
    for (int k = 0; k < 2; k++) begin
      tap_addrs.push_back(ND_REG_SNK_BUF_DATA_LO);
      tap_addrs.push_back(ND_REG_SNK_BUF_DATA_HI);
    end
    tap_read_words(tap_addrs, tap_values, tap_err);
    $display("%s: %s, %0d words written, %0d of the %0d above them nonzero", test_name, phase, written, nonzero,
             BUFFER_WORDS - written);
    if (nonzero != 0) fail($sformatf("%0d buffer words not written since the %s read nonzero", nonzero, phase));
  endtask

  task automatic test_stale_words(input logic [31:0] mode);
    logic [31:0] value;
    logic [31:0] locked_hi;
    logic [31:0] secure_value;
    logic [63:0] tap_ir;
    bit err;
    int unsigned done;
    int unsigned probe_index;
    int unsigned written;
    max_cycles = 200000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 8;
      init_cfg[i].secure_pct = 40;
    end
    start_up(1'b0);
    run_state = RUN_FREE;
    u_jtag.logic_reset();
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, tap_ir);
    u_jtag.idle(TAP_IDLE);
    if (mode == SNK_MEMORY) begin
      reg_write(ND_REG_SNK_RING_BASE, REVIEW_RING_BASE);
      reg_write(ND_REG_SNK_RING_SIZE, 32'(REVIEW_RING_LOG2));
      reg_write(ND_REG_SNK_SHARE, 32'd1024);
    end
    stream_trace_ports(16'hFFFF, 1'b1);

    // the RAM full of secure records, then secure debug withdrawn
    log_cmd("MARK fill");
    stale_fill(mode);
    set_spiden(1'b0);
    wait_cycles(20);
    reg_read(ND_REG_SNK_STATUS, value);
    if (value[6:5] != 2'b11) fail($sformatf("SNK_STATUS %08h with secure debug withdrawn, expected SECURE and LOCKED", value));

    // locked: a non-secure read gets zero and leaves SNK_BUF_ADDR, a secure one is answered
    probe_index = $urandom_range(BUFFER_WORDS - 2);
    reg_write(ND_REG_SNK_BUF_ADDR, 32'(probe_index));
    reg_read(ND_REG_SNK_BUF_DATA_LO, value);
    reg_read(ND_REG_SNK_BUF_DATA_HI, locked_hi);
    if (value != 0 || locked_hi != 0) fail($sformatf("non-secure read of a locked buffer returned %08h%08h", locked_hi, value));
    reg_read(ND_REG_SNK_BUF_ADDR, value);
    if (value != probe_index) fail($sformatf("SNK_BUF_ADDR %0d after locked reads, expected %0d", value, probe_index));
    u_apb.read_prot(ND_REG_SNK_BUF_DATA_LO, PROT_SECURE, secure_value, err);
    u_apb.read_prot(ND_REG_SNK_BUF_DATA_HI, PROT_SECURE, value, err);
    reg_read(ND_REG_SNK_BUF_ADDR, value);
    if (value != probe_index + 1) fail($sformatf("SNK_BUF_ADDR %0d after a secure read, expected %0d", value, probe_index + 1));

    // non-secure CLEAR and fresh words without secure debug, short of the end of the RAM
    log_cmd("MARK clear");
    review_clear(16, mode, done);
    review_read_after_clear(done, ND_REG_SNK_WRPTR, 32'h0);
    reg_read(ND_REG_SNK_STATUS, value);
    if (value[6:5] != 2'b00) fail($sformatf("SNK_STATUS %08h after the CLEAR, expected SECURE and LOCKED clear", value));
    stale_fresh(SNK_ENABLE | mode, 3800 + $urandom_range(100), written);
    stale_read("clear", written);

    // The debug reset leaves the fresh words and the secure ones above them behind. Fresh words
    // in buffer mode follow, without a CLEAR, up to a little below the last write index.
    log_cmd("MARK debug_reset");
    review_dbg_reset(3 + $urandom_range(9));
    reg_read(ND_REG_SNK_STATUS, value);
    if (value != 32'h80) fail($sformatf("SNK_STATUS %08h after the debug reset, expected 00000080", value));
    review_trace(16'hFFFF);
    traffic_enable(1'b0);
    stale_fresh(SNK_ENABLE, written - 150 - $urandom_range(150), written);
    stale_read("debug_reset", written);

    // the records left in the funnel go to the buffer, so that every offered record is accounted
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE);
    wait_cycles(1000);
    review_finish(32'h0, 20000);
  endtask

  // ------------------------------------------------------------------
  // stream_fn_reset: functional resets while the reader fetches

  // At trc_clk = clk and W = 16 a word takes four cycles and the reader fetches one word per
  // word sent, so the fetch keeps a fixed phase to the first transfer of each word. Eight resets
  // placed 0 to 7 cycles after the start of an even word put a fetch of each bank at every edge
  // of the reset, and a few more go at random places.
  task automatic test_stream_fn_reset();
    int unsigned first;
    logic [15:0] ports;
    max_cycles = 100000;
    stream_traffic(3);
    start_up(1'b0);
    run_state = RUN_FREE;
    ports = stream_pick_ports(3);
    stream_trace_ports(ports, 1'b1);
    review_start(16, SNK_STREAM);
    first = u_capture.words();
    traffic_enable(1'b1);
    wait_cycles(1500);

    log_cmd("MARK fn_resets");
    for (int k = 0; k < 12 && !fail_seen; k++) begin
      int unsigned offset;
      offset = (k < 8) ? k : $urandom_range(7);
      wait_cycles(200 + $urandom_range(200));
      do begin
        @(negedge trc_clk);
        #1;
      end while (!(u_capture.transfers == 1 && (u_capture.words() - first) % 2 == 0));
      wait_cycles(offset);
      review_fn_reset(3 + $urandom_range(9));
      $display("%s: functional reset %0d, %0d cycles after the start of word %0d", test_name, k, offset,
               u_capture.words() - first);
    end
    wait_cycles(500);
    review_finish(SNK_STREAM, 60000);
  endtask

  // ------------------------------------------------------------------
  // stream_reset_phase: debug resets and CLEARs at random phases of an unrelated trc_clk

  task automatic test_stream_reset_phase();
    logic [15:0] ports;
    int unsigned pins;
    int unsigned done;
    int rounds;
    bit first_debug;
    max_cycles = 150000;
    trc_clock(TRC_CLK_PS + $urandom_range(3 * TRC_CLK_PS / 2), 0, 0);
    stream_traffic(2);
    start_up(1'b0);
    run_state = RUN_FREE;
    ports = stream_pick_ports(2);
    stream_trace_ports(ports, 1'b1);
    pins = 16 >> $urandom_range(1);
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    rounds = 4;
    first_debug = $urandom_range(1);
    for (int k = 0; k < rounds && !fail_seen; k++) begin
      bit debug;
      wait_cycles(800 + $urandom_range(700));
      debug = first_debug ^ k[0];
      log_cmd($sformatf("MARK round_%0d_%s", k, debug ? "debug_reset" : "clear"));
      pins = 16 >> $urandom_range(2);
      if (debug) begin
        review_dbg_reset(3 + $urandom_range(9));
        review_trace(ports);
        review_start(pins, SNK_STREAM);
      end else begin
        reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
        wait_cycles($urandom_range(40));
        review_clear(pins, SNK_STREAM, done);
        review_read_after_clear(done, ND_REG_SNK_WRPTR, 32'h0);
        reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
      end
      $display("%s: round %0d, %s, now W=%0d", test_name, k, debug ? "debug reset" : "CLEAR", pins);
    end
    wait_cycles(1000);
    review_finish(SNK_STREAM, 80000);
  endtask

  // ------------------------------------------------------------------
  // stream_partial_block: traffic stops with a block half written, ENABLE stays set

  task automatic test_stream_partial_block();
    logic [31:0] status;
    logic [31:0] wrptr;
    int unsigned idle_at;
    int unsigned busy_reads;
    int unsigned pins;
    max_cycles = 120000;
    trc_clock(4 * TRC_CLK_PS, 0, 0);
    stream_traffic(2);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(2), 1'b1);
    pins = 16 >> $urandom_range(1);
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    wait_cycles(1500 + $urandom_range(1500));

    // the clock stops in mid-word and the traffic stops behind it
    trc_clock_stop_in_word(1 + $urandom_range(64 / pins - 2), 20000);
    traffic_drain(2000);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    log_cmd($sformatf("MARK partial_block %0d", wrptr % BLOCK_WORDS));
    reg_read(ND_REG_SNK_STATUS, status);
    if (status[7]) fail($sformatf("SNK_STATUS %08h with trc_clk stopped in mid-word, expected IDLE low", status));
    trc_clock_start();

    // STATUS back to back until IDLE, with the sink still enabled
    busy_reads = 0;
    idle_at = 0;
    for (int k = 0; k < 20000 && idle_at == 0; k++) begin
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) idle_at = now();
      else busy_reads++;
    end
    if (idle_at == 0) fail("STATUS.IDLE never rose once the traffic stopped");
    if (busy_reads == 0) fail("STATUS.IDLE high while staged words waited for trc_clk");
    $display("%s: W=%0d, staged up to word %0d of a block, IDLE read high in cycle %0d after %0d reads", test_name, pins,
             wrptr % BLOCK_WORDS, idle_at, busy_reads);
    review_finish(SNK_ENABLE | SNK_STREAM, 20000);
  endtask

  // ------------------------------------------------------------------
  // each reset alone in mid-stream

  task automatic test_stream_dbg_reset();
    logic [15:0] ports;
    int unsigned pins;
    max_cycles = 200000;
    stream_traffic(3);
    start_up(1'b0);
    run_state = RUN_FREE;
    ports = stream_pick_ports(3);
    stream_trace_ports(ports, 1'b1);
    pins = 8 >> $urandom_range(1);
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    for (int k = 0; k < 2 && !fail_seen; k++) begin
      wait_cycles(1500 + $urandom_range(1000));
      log_cmd($sformatf("MARK debug_reset_%0d", k));
      review_dbg_reset(3 + $urandom_range(9));
      wait_cycles(200);
      review_trace(ports);
      review_start(pins, SNK_STREAM);
    end
    wait_cycles(2000);
    review_finish(SNK_STREAM, 60000);
  endtask

  // trc_clk slow enough that words are always staged when ENABLE falls and the CLEAR comes
  task automatic test_stream_clear_staged();
    logic [31:0] value;
    int unsigned pins;
    int unsigned done;
    max_cycles = 200000;
    trc_clock(2 * TRC_CLK_PS + $urandom_range(TRC_CLK_PS), 0, 0);
    stream_traffic(4);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(3), 1'b1);
    pins = 16;
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    for (int k = 0; k < 4 && !fail_seen; k++) begin
      logic [31:0] wrptr;
      logic [31:0] words;
      wait_cycles(1500 + $urandom_range(1500));
      log_cmd($sformatf("MARK clear_staged_%0d", k));
      reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
      reg_read(ND_REG_SNK_WRPTR, wrptr);
      reg_read(ND_REG_SNK_WORDS, words);
      if (wrptr == words % BUFFER_WORDS) fail($sformatf("nothing staged at the CLEAR (SNK_WRPTR %0d)", wrptr));
      pins = 16 >> $urandom_range(2);
      review_clear(pins, SNK_STREAM, done);
      review_read_after_clear(done, ND_REG_SNK_WORDS, 32'h0);
      reg_read(ND_REG_SNK_PORT_HELD, value);
      if (value != 0) fail($sformatf("SNK_PORT_HELD %0d after the CLEAR", value));
      reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
      $display("%s: CLEAR %0d with %0d words staged, now W=%0d", test_name, k, (wrptr - words) % BUFFER_WORDS, pins);
    end
    wait_cycles(2000);
    review_finish(SNK_STREAM, 80000);
  endtask

  // The clock stops in mid-word, the CLEAR comes, and new words are staged before it runs again.
  task automatic test_stream_clear_stopped();
    logic [31:0] status;
    int unsigned pins;
    int unsigned done;
    int unsigned words;
    max_cycles = 200000;
    stream_traffic(3);
    start_up(1'b0);
    run_state = RUN_FREE;
    stream_trace_ports(stream_pick_ports(3), 1'b1);
    pins = 4;
    review_start(pins, SNK_STREAM);
    traffic_enable(1'b1);
    for (int k = 0; k < 4 && !fail_seen; k++) begin
      int unsigned at;
      wait_cycles(1500 + $urandom_range(1500));
      log_cmd($sformatf("MARK clear_stopped_%0d", k));
      at = 1 + $urandom_range(64 / pins - 2);
      trc_clock_stop_in_word(at, 20000);
      words = u_capture.words();
      reg_write(ND_REG_SNK_CTRL, SNK_STREAM);
      pins = 16 >> $urandom_range(3);
      review_clear(pins, SNK_STREAM, done);
      review_read_after_clear(done, ND_REG_SNK_WRPTR, 32'h0);
      reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_STREAM);
      wait_cycles(300 + $urandom_range(500));
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) fail($sformatf("SNK_STATUS %08h with words staged behind a stopped trc_clk, expected IDLE low", status));
      if (u_capture.words() != words) fail("a word left the pins while trc_clk was stopped");
      trc_clock_start();
      $display("%s: CLEAR %0d with trc_clk stopped after %0d transfers, now W=%0d", test_name, k, at, pins);
    end
    wait_cycles(2000);
    review_finish(SNK_STREAM, 80000);
  endtask
