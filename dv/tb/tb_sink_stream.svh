// Stream mode of the sink, checked word by word on the trace port pins (included in tb_sink)

  localparam logic [15:0] R_PORT_WIDTH = 16'h0434;
  localparam logic [15:0] R_PORT_HELD = 16'h0438;
  localparam logic [15:0] R_PORT_LOST = 16'h043C;
  localparam int C_STREAM = 32;
  localparam int RAM_WORDS = 4096;
  // Pads up to a block end are taken with the header but written one per cycle,
  // so the pins may idle only while fewer words than a block and the queue wait.
  localparam int STAGED_BUSY = 80;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [28:0] TAIL_MAX = 29'h1FFF_FFFF;

  localparam int TYPE_COMPACT = 1;
  localparam int TYPE_FULL = 2;
  localparam int TYPE_LOSS = 3;

  always @(u_capture.faults) begin
    if (u_capture.faults != 0) fail({"trace port: ", u_capture.fault_text});
  end

  // ---------------------------------------------------------------------------
  // Words the pins must carry: exp_stream after the secure replacement
  // ---------------------------------------------------------------------------
  logic [63:0] pin_expect[$];
  int walk_left = 0;
  bit walk_replace = 1'b0;
  bit walk_held[16];
  longint model_held = 0;
  longint model_lost = 0;

  // sec_dbg_en as the reader sees it when it pushes stream word sec_from[i] and later ones
  int sec_from[$];
  bit sec_level[$];

  bit stream_ready = 1'b0;
  int pins_next = 0;
  int width_code = 4;

  function automatic bit sec_at(input int index);
    bit level;
    level = 1'b1;
    foreach (sec_from[i]) if (sec_from[i] <= index) level = sec_level[i];
    return level;
  endfunction

  // The reader decides a whole record at its header and keeps a replaced record's
  // length. A port is held from a replaced record of it, and from every CLEAR,
  // until a loss record or a full record without REDACTED goes out whole.
  function automatic void walk_to(input int upto);
    while (pin_expect.size() <= upto && pin_expect.size() < exp_stream.size()) begin
      int index;
      logic [63:0] word;
      index = pin_expect.size();
      word = exp_stream[index];
      if (walk_left == 0 && word != 64'd0) begin
        int kind;
        int port;
        kind = int'(word[3:0]);
        port = int'(word[7:4]);
        walk_left = int'(word[9:8]) + 1;
        walk_replace = (word[10] && !sec_at(index)) || (kind == TYPE_COMPACT && walk_held[port]);
        if (walk_replace) begin
          walk_held[port] = 1'b1;
          model_held++;
          if (kind == TYPE_FULL) model_lost += longint'(word[63:35]);
        end else if ((kind == TYPE_FULL && !word[13]) || kind == TYPE_LOSS) begin
          walk_held[port] = 1'b0;
        end
      end
      pin_expect.push_back((walk_left != 0 && walk_replace) ? 64'd0 : word);
      if (walk_left != 0) walk_left--;
    end
  endfunction

  function automatic logic [31:0] saturated(input longint value);
    return (value > longint'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : 32'(value);
  endfunction

  function automatic int width_of(input int code);
    return 1 << ((code > 4) ? 4 : code);
  endfunction

  // ---------------------------------------------------------------------------
  // Pins against the prediction, and the port reset windows
  // ---------------------------------------------------------------------------
  // Only the bounds of the port reset are known from the bench: a CLEAR raised at
  // edge k is applied at edge k+2, so the port reset has fallen by edge k+3 and
  // rises no earlier than just after it.
  longint reset_fall_time = NEVER;
  longint reset_rise_time = NEVER;
  int rises_after_fall = 0;
  int rises_after_rise = 0;
  bit reset_watch = 1'b0;

  logic [63:0] old_words[$];
  int old_base = 0;
  int old_next = 0;
  longint new_from_edge = 0;
  int words_checked = 0;
  longint rise_cycle = 0;
  longint last_transfer_cycle = 0;
  bit stop_armed = 1'b0;

  always @(posedge trc_clk) begin
    rise_cycle = cycle;
    if (longint'($time) > reset_fall_time) rises_after_fall++;
    if (longint'($time) > reset_rise_time) rises_after_rise++;

    // stop with the word on the pins still in the shift register
    if (stop_armed && u_capture.transfers >= 1 && u_capture.transfers <= 64 / u_capture.word_width - 2) begin
      trc_hold = 1'b1;
      stop_armed = 1'b0;
    end
  end

  always @(negedge trc_clk_out) begin
    if (capture_on) begin
      if (trc_valid) last_transfer_cycle = rise_cycle;
      if (reset_watch && rises_after_fall >= 3 && rises_after_rise < 5 && (trc_valid || trc_start || trc_data != '0)) begin
        fail($sformatf("pins driven at trace clock edge %0d after the port reset fell, %0d after it rose", rises_after_fall,
                       rises_after_rise));
      end
      if (reset_watch && rises_after_rise >= 5) reset_watch = 1'b0;
      check_words();
      if (!trc_valid && !reset_watch && stream_ready && pins_next > 0 && exp_stream.size() - pins_next >= STAGED_BUSY) begin
        fail($sformatf("idle transfer after word %0d with %0d words taken and not sent", pins_next,
                       exp_stream.size() - pins_next));
      end
    end
  end

  task automatic check_words();
    while (words_checked < u_capture.words()) begin
      logic [63:0] seen;
      logic [63:0] expected;
      int index;
      string which;
      seen = u_capture.word_values[words_checked];
      if (u_capture.word_edges[words_checked] <= new_from_edge) begin
        which = "word from before the port reset";
        index = old_base + old_next;
        if (old_next >= old_words.size()) fail($sformatf("%s %0d on the pins (%h), none was staged", which, index, seen));
        expected = old_words[old_next];
        old_next++;
      end else begin
        which = "stream word";
        index = pins_next;
        if (!stream_ready) fail($sformatf("word %h on the pins before the stream was started", seen));
        walk_to(pins_next);
        if (pins_next >= pin_expect.size()) begin
          fail($sformatf("stream word %0d on the pins (%h), the sink took only %0d", pins_next, seen, pin_expect.size()));
        end
        expected = pin_expect[pins_next];
        pins_next++;
      end
      if (seen !== expected) begin
        fail($sformatf("%s %0d: expected %h, pins carried %h, last transfer in clk cycle %0d", which, index, expected, seen,
                       u_capture.word_cycles[words_checked]));
      end
      words_checked++;
    end
  endtask

  // The word on the pins and up to seven staged ones may still come out whole or cut.
  task automatic port_reset_begin(input longint fall_time, input longint rise_time);
    check_words();
    old_words.delete();
    old_next = 0;
    old_base = pins_next;
    if (stream_ready) begin
      walk_to(pins_next + 7);
      for (int i = pins_next; i < pins_next + 8 && i < pin_expect.size(); i++) old_words.push_back(pin_expect[i]);
    end
    stream_ready = 1'b0;
    reset_fall_time = fall_time;
    reset_rise_time = rise_time;
    rises_after_fall = 0;
    rises_after_rise = 0;
    reset_watch = 1'b1;
    u_capture.port_reset_begin();
    new_from_edge = u_capture.edges;
  endtask

  task automatic port_reset_end(input int width);
    u_capture.set_width(width);
    u_capture.port_reset_end();
    new_from_edge = u_capture.edges;
    pins_next = 0;
  endtask

  // CLEAR raised at the next edge
  task automatic port_clear(input int ctrl_bits);
    longint edge_time;
    @(negedge clk);
    edge_time = longint'($time) + PERIOD / 2;
    port_reset_begin(edge_time + 3 * PERIOD, edge_time + 3 * PERIOD);
    wr(R_CTRL, C_CLEAR | ctrl_bits);
    port_reset_end(width_of(width_code));
  endtask

  // Debug reset from the middle of a cycle, held 3 to 10 cycles. The port reset
  // falls just after edge 1 and rises just after edge L+3.
  task automatic port_debug_reset(output longint edge0);
    int hold;
    int offset;
    @(negedge clk);
    edge0 = edge_no + 1;
    port_reset_begin(longint'($time) + PERIOD / 2 + PERIOD, NEVER);
    dbg_rst_n = 1'b0;
    gen_run = 1'b0;
    rec_active = 1'b0;
    fn_valid = 1'b0;
    in_rec = 1'b0;
    hold = $urandom_range(10, 3);
    offset = $urandom_range(PERIOD - 1, 1);
    into_cycle(edge0 + hold - 1, offset);
    dbg_rst_n = 1'b1;
    reset_rise_time = longint'($time) - offset + 4 * PERIOD;
    rises_after_rise = 0;
    width_code = 4;
    port_reset_end(16);

    // the register bus delivers nothing before cycle L+3
    wait_cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Stream control
  // ---------------------------------------------------------------------------
  task automatic stream_init();
    capture_on = 1'b1;
    trc_high = 5;
    trc_low = 5;
    trc_stretch = 0;
    trc_shift = $urandom_range(9);
    wait_cycles(20);
  endtask

  task automatic set_width(input int code);
    wr(R_PORT_WIDTH, 32'(code));
    width_code = ((code & 7) > 4) ? 4 : (code & 7);
  endtask

  task automatic stream_restart();
    exp_stream.delete();
    pin_expect.delete();
    accepted = 0;
    accepted_after_trig = 0;
    trig_seen = 1'b0;
    walk_left = 0;
    foreach (walk_held[i]) walk_held[i] = 1'b1;
    model_held = 0;
    model_lost = 0;
    sec_from = '{0};
    sec_level = '{sec_dbg_en};
    sync_pulses = 0;
    stream_ready = 1'b1;
  endtask

  task automatic wait_record_end(input string what);
    int guard;
    guard = 0;
    while (in_rec) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail({"record in progress not taken to its end ", what});
    end
  endtask

  // code below zero keeps SNK_PORT_WIDTH as it is
  task automatic start_stream(input int code, input int extra);
    if (code >= 0) set_width(code);
    port_clear(C_STREAM | extra);
    wait_record_end("after the CLEAR");
    stream_restart();
    wr(R_CTRL, C_ENABLE | C_STREAM | extra);
  endtask

  // ENABLE low while the source runs: the record in progress ends, then nothing
  // more is taken, and the record offered next is withdrawn
  task automatic disable_stream(input int extra);
    int size;
    wr(R_CTRL, C_STREAM | extra);
    wait_record_end("after ENABLE fell");
    size = exp_stream.size();
    wait_cycles(40);
    if (exp_stream.size() != size) fail("sink took a record after ENABLE fell");
    gen_run = 1'b0;
    rec_active = 1'b0;
    fn_valid = 1'b0;
  endtask

  function automatic int trc_cycles_per_word();
    return 64 / width_of(width_code);
  endfunction

  // every word out of the sink and on the pins, and STATUS.IDLE up
  task automatic drain(input string what);
    longint guard;
    longint limit;
    limit = longint'(exp_stream.size() - pins_next + 8) * trc_cycles_per_word() * (trc_high + trc_low + 1) / PERIOD + 2000;
    guard = 0;
    do begin
      @(negedge clk);
      check_words();
      guard++;
      if (guard > limit) begin
        fail($sformatf("%s: %0d of %0d words on the pins after %0d cycles", what, pins_next, exp_stream.size(), guard));
      end
    end while (pins_next < exp_stream.size() || u_capture.transfers != 0);
    wait_status(S_IDLE, 100, {what, ", idle after the last word"});
  endtask

  task automatic check_port_counts(input string what);
    expect_reg(R_PORT_HELD, saturated(model_held), {what, ": SNK_PORT_HELD"});
    expect_reg(R_PORT_LOST, saturated(model_lost), {what, ": SNK_PORT_LOST"});
  endtask

  task automatic check_stream_end(input string what);
    logic [31:0] data;
    int n;
    n = exp_stream.size();
    walk_to(n - 1);
    expect_reg(R_WORDS, 32'(n), {what, ": SNK_WORDS"});
    expect_reg(R_WRPTR, 32'(n % RAM_WORDS), {what, ": SNK_WRPTR"});
    check_port_counts(what);
    rd(R_STATUS, data);
    if (data[S_FULL] || !data[S_IDLE] || data[S_ERROR]) fail($sformatf("%s: STATUS %h at the end", what, data));
    if (n != RAM_WORDS && data[S_WRAPPED] != (n > RAM_WORDS)) fail($sformatf("%s: STATUS %h after %0d words", what, data, n));
    check_sync(1024);
    $display("%s: %0d words on the pins at W = %0d, %0d replaced records, %0d cut words and %0d idle transfers so far",
             what, n, width_of(width_code), model_held, u_capture.cuts, u_capture.idle_transfers);
  endtask

  task automatic finish_stream(input string what);
    stop_source();
    drain(what);
    check_stream_end(what);
  endtask

  task automatic run_accepted(input int words);
    gen_run = 1'b1;
    while (accepted < words) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Trace clock control
  // ---------------------------------------------------------------------------
  task automatic trc_shape(input int high, input int low, input int stretch);
    trc_high = high;
    trc_low = low;
    trc_stretch = stretch;
    trc_shift = $urandom_range(9);
  endtask

  // mid_word stops with at least two transfers of the word on the pins to go
  task automatic trc_stop(input bit mid_word, input bit high);
    int guard;
    trc_hold_high = high;
    if (mid_word) stop_armed = 1'b1;
    else trc_hold = 1'b1;
    guard = 0;
    while (!trc_held) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail("trace clock did not stop");
    end
    stop_armed = 1'b0;
  endtask

  task automatic trc_run();
    trc_hold = 1'b0;
    wait (!trc_held);
  endtask

  // With the clock stopped inside word p, the FIFO settles holding p+1 to p+4 and
  // the reader decides p+5 and later at their push.
  task automatic settled_stop(output int p);
    trc_stop(1'b1, 1'($urandom_range(1)));
    wait_cycles(40);
    check_words();
    p = pins_next;
    if (exp_stream.size() < p + 7) fail($sformatf("bench: %0d words staged behind word %0d at the stop", exp_stream.size(), p));
  endtask

  task automatic secure_change(input bit level);
    int p;
    settled_stop(p);
    walk_to(p + 4);
    check_port_counts($sformatf("clock stopped in word %0d", p));
    sec_dbg_en = level;
    sec_from.push_back(p + 5);
    sec_level.push_back(level);
    wait_cycles(20);
    trc_run();
  endtask

  task automatic secure_change_drained(input bit level);
    drain("before a change of sec_dbg_en");
    sec_dbg_en = level;
    sec_from.push_back(exp_stream.size());
    sec_level.push_back(level);
    wait_cycles(8);
  endtask

  task automatic wait_words(input int words);
    int target;
    check_words();
    target = pins_next + words;
    while (pins_next < target) begin
      @(negedge clk);
      check_words();
    end
  endtask

  // one record handed to the driver while gen_run is low
  task automatic send_record(input int kind, input int port, input bit secure, input int words, input logic [28:0] tail,
                             input bit redacted = 1'b0);
    int guard;
    guard = 0;
    while (rec_active || fn_valid) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail("bench: driver busy");
    end
    for (int w = 0; w < 4; w++) rec_words[w] = {$urandom, $urandom};
    rec_words[0][3:0] = 4'(kind);
    rec_words[0][7:4] = 4'(port);
    rec_words[0][9:8] = 2'(words - 1);
    rec_words[0][10] = secure;
    rec_words[0][13] = redacted;
    rec_words[0][63:35] = tail;
    rec_len = words;
    rec_pos = 0;
    fn_secure = secure;
    rec_active = 1'b1;
    @(negedge clk);
  endtask

  // the funnel stuck inside a record because the RAM is full
  task automatic wait_stall(input int quiet, input int limit, input string what);
    int guard;
    guard = 0;
    while (cycle - last_accept_cycle < quiet) begin
      @(negedge clk);
      guard++;
      if (guard > limit) fail({"sink never stopped taking words ", what});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_stream_widths();
    int codes[$];
    int words[5];
    codes = '{0, 1, 2, 3, 4};
    words = '{110, 160, 240, 400, 700};
    codes.shuffle();
    stream_init();
    valid_pct = 100;
    foreach (codes[i]) begin
      int code;
      code = codes[i];
      start_stream(code, 0);
      run_accepted(words[code] / 2);
      wr(R_CTRL, C_ENABLE | C_STREAM | C_FLUSH);
      run_accepted(words[code]);
      valid_pct = 4;
      run_accepted(words[code] + 40);
      valid_pct = 100;
      finish_stream($sformatf("width code %0d", code));
      wr(R_CTRL, C_STREAM);
    end
  endtask

  task automatic test_stream_clocks();
    int stops;
    stream_init();
    valid_pct = 100;

    // equal frequency, the phase moving one unit every seventh period, first
    // with a source slower than the port so the FIFO runs empty between words
    trc_shape(5, 5, 7);
    start_stream(4, 0);
    valid_pct = 5;
    run_accepted(200);
    valid_pct = 100;
    run_accepted(1100);
    finish_stream("phase drift");
    wr(R_CTRL, C_STREAM);

    trc_shape(20, 20, 0);
    start_stream(4, 0);
    run_accepted(250);
    finish_stream("quarter of clk");
    wr(R_CTRL, C_STREAM);

    trc_shape(13, 14, 0);
    start_stream(3 + $urandom_range(1), 0);
    run_accepted(300);
    finish_stream("clk over 2.7");
    wr(R_CTRL, C_STREAM);

    // stops inside words, short ones inside the synchronizers' latency and long ones that fill the FIFO
    trc_shape(5, 5, 0);
    start_stream(3, 0);
    run_accepted(700);
    stop_source();
    stops = 0;
    for (int i = 0; i < 12; i++) begin
      int words;
      wait_cycles($urandom_range(200, 30));
      trc_stop(i % 4 != 3, 1'($urandom_range(1)));
      words = u_capture.words();
      wait_cycles((i % 2 == 0) ? $urandom_range(4, 1) : $urandom_range(300, 50));
      if (u_capture.words() != words) fail("a word completed while the trace clock was stopped");
      trc_run();
      stops++;
    end
    finish_stream($sformatf("%0d clock stops", stops));
  endtask

  task automatic test_stream_secure();
    int held_before;
    int port_p;
    int port_q;
    int port_s;
    int port_r;
    stream_init();
    sec_dbg_en = 1'b1;
    secure_pct = 40;
    valid_pct = 100;
    start_stream(4, 0);

    // random records across two changes of sec_dbg_en, each with the clock stopped and the FIFO settled
    run_accepted(500);
    secure_change(1'b0);
    run_accepted(1300);
    secure_change(1'b1);
    run_accepted(2100);
    stop_source();
    drain("random records");
    walk_to(exp_stream.size() - 1);
    check_port_counts("random records");
    $display("random records: %0d replaced, loss counts %0d", model_held, model_lost);
    if (model_held == 0) fail("no record replaced in the random part");

    // Secure records of mostly one word, so a header sits at the words pushed
    // just before and just after each change of sec_dbg_en.
    fork
      for (int i = 0; i < 90; i++) send_record(TYPE_FULL, $urandom_range(15), 1'b1, (i % 6 == 5) ? 4 : 1, 29'($urandom));
      begin
        wait_words(25);
        secure_change(1'b0);
        wait_words(40);
        secure_change(1'b1);
      end
    join
    drain("secure records at the changes");
    walk_to(exp_stream.size() - 1);
    check_port_counts("secure records at the changes");

    // the per-port rule with chosen records
    port_p = $urandom_range(15);
    port_q = (port_p + 1 + $urandom_range(13)) % 16;
    port_s = (port_q + 1) % 16 == port_p ? (port_q + 2) % 16 : (port_q + 1) % 16;
    port_r = 0;
    while (port_r == port_p || port_r == port_q || port_r == port_s) port_r++;
    send_record(TYPE_FULL, port_p, 1'b0, 3, 29'($urandom));
    send_record(TYPE_FULL, port_q, 1'b0, 3, 29'($urandom));
    send_record(TYPE_LOSS, port_s, 1'b0, 2, 29'($urandom));

    secure_change_drained(1'b0);
    held_before = int'(model_held);
    send_record(TYPE_FULL, port_p, 1'b1, 4, 29'($urandom));
    send_record(TYPE_COMPACT, port_q, 1'b0, 2, 29'($urandom));
    send_record(TYPE_COMPACT, port_s, 1'b1, 3, 29'($urandom));
    send_record(TYPE_FULL, port_s, 1'b1, 3, 29'($urandom));
    send_record(TYPE_LOSS, port_q, 1'b0, 2, 29'($urandom));

    secure_change_drained(1'b1);
    walk_to(exp_stream.size() - 1);
    if (model_held - held_before != 3) fail($sformatf("bench: %0d records replaced with sec_dbg_en low", model_held - held_before));
    check_port_counts("sec_dbg_en low, chosen records");
    held_before = int'(model_held);

    // a redacted full record goes out whole and leaves its port held
    send_record(TYPE_COMPACT, port_p, 1'b0, 2, 29'($urandom));
    send_record(TYPE_COMPACT, port_p, 1'b1, 3, 29'($urandom));
    send_record(TYPE_COMPACT, port_s, 1'b0, 2, 29'($urandom));
    send_record(TYPE_FULL, port_p, 1'b0, 3, 29'($urandom), 1'b1);
    send_record(TYPE_COMPACT, port_p, 1'b0, 2, 29'($urandom));
    send_record(TYPE_LOSS, port_p, 1'b0, 2, 29'($urandom));
    send_record(TYPE_COMPACT, port_p, 1'b0, 3, 29'($urandom));
    send_record(TYPE_FULL, port_s, 1'b1, 3, 29'($urandom));
    send_record(TYPE_COMPACT, port_s, 1'b1, 2, 29'($urandom));
    send_record(TYPE_COMPACT, port_q, 1'b0, 2, 29'($urandom));
    drain("sec_dbg_en back, chosen records");
    walk_to(exp_stream.size() - 1);
    if (model_held - held_before != 4) fail($sformatf("bench: %0d records replaced after sec_dbg_en rose", model_held - held_before));
    check_port_counts("sec_dbg_en back, chosen records");

    // loss counts that add up past 2^32 - 1
    secure_change_drained(1'b0);
    for (int i = 0; i < 9; i++) send_record(TYPE_FULL, port_r, 1'b1, 3, TAIL_MAX);
    drain("saturating loss counts");
    walk_to(exp_stream.size() - 1);
    if (model_lost <= longint'(32'hFFFF_FFFF)) fail("bench: loss counts below saturation");
    sec_dbg_en = 1'b1;
    check_stream_end("secure records");
  endtask

  task automatic test_stream_clear();
    logic [31:0] data;
    int dropped;
    int staged;
    stream_init();
    valid_pct = 100;
    secure_pct = 40;
    dropped = 0;

    // words staged with the clock running, replaced records counted, then a CLEAR at a new width
    sec_dbg_en = 1'b0;
    start_stream(2, 0);
    run_accepted(900);
    disable_stream(0);
    check_words();
    staged = exp_stream.size() - pins_next;
    walk_to(exp_stream.size() - 1);
    if (staged < 100 || model_held == 0) fail($sformatf("bench: %0d words staged, %0d replaced", staged, model_held));
    set_width(4);
    port_clear(C_STREAM);
    sec_dbg_en = 1'b1;
    check_cleared("CLEAR with the clock running");
    wait_record_end("after the CLEAR");
    stream_restart();

    // the CLEAR holds every port until a full record of it goes out
    wr(R_CTRL, C_ENABLE | C_STREAM);
    for (int port = 0; port < 16; port++) send_record(TYPE_COMPACT, port, 1'b0, 2, 29'($urandom));
    for (int port = 0; port < 16; port++) send_record(TYPE_FULL, port, 1'b0, 3, 29'($urandom));
    for (int port = 0; port < 16; port++) send_record(TYPE_COMPACT, port, 1'b0, 2, 29'($urandom));
    run_accepted(600);
    finish_stream($sformatf("after a CLEAR with %0d words staged", staged));
    if (model_held != 16) fail($sformatf("bench: %0d records replaced after the CLEAR", model_held));

    // the RAM full with the clock stopped and the funnel inside a record
    wr(R_CTRL, C_STREAM);
    start_stream(3, 0);
    run_accepted(200);
    settle_stall_in_record();
    if (in_rec) dropped++;
    wr(R_CTRL, C_STREAM);
    set_width(1);
    port_clear(C_STREAM);
    wait_record_end("after the CLEAR with the clock stopped");
    check_cleared("CLEAR with the clock stopped");
    stream_restart();
    wr(R_CTRL, C_ENABLE | C_STREAM);
    wait_cycles(300);
    stop_source();
    expect_reg(R_WRPTR, 32'(exp_stream.size()), "SNK_WRPTR with the words held by a stopped clock");
    rd(R_WORDS, data);
    if (data < 4 || data > 6) fail($sformatf("SNK_WORDS %0d with the port side held in reset, expected 4 to 6", data));
    $display("SNK_WORDS %0d with %0d words staged behind a stopped clock", data, exp_stream.size());
    trc_run();
    gen_run = 1'b1;
    run_accepted(exp_stream.size() + 200);
    finish_stream("after a CLEAR with the clock stopped");

    // the RAM full at W = 1 with the clock running, the CLEAR while the funnel is inside a record
    wr(R_CTRL, C_STREAM);
    start_stream(0, 0);
    run_accepted(RAM_WORDS + 20);
    begin
      int guard;
      guard = 0;
      while (!(in_rec && cycle - last_accept_cycle >= 2)) begin
        @(negedge clk);
        guard++;
        if (guard > 40000) fail("funnel never stuck inside a record");
      end
    end
    wr(R_CTRL, C_STREAM);
    if (in_rec) dropped++;
    set_width(4);
    port_clear(C_STREAM);
    wait_record_end("after the CLEAR at W = 1");
    check_cleared("CLEAR with the RAM full at W = 1");
    stream_restart();
    wr(R_CTRL, C_ENABLE | C_STREAM);
    run_accepted(400);
    finish_stream("after a CLEAR with the RAM full");
    $display("%0d CLEARs with a record still arriving from the funnel", dropped);
    if (dropped == 0) fail("no CLEAR found a record arriving");
  endtask

  // with the clock stopped, one word at a time until the funnel stalls inside a record
  task automatic settle_stall_in_record();
    int steps;
    trc_stop(1'b1, 1'b0);
    wait_stall(200, 20000, "with the clock stopped");
    steps = 0;
    while (!in_rec) begin
      int target;
      check_words();
      target = pins_next + 1;
      trc_run();
      while (pins_next < target) begin
        @(negedge clk);
        check_words();
      end
      trc_stop(1'b1, 1'b0);
      wait_stall(200, 20000, "after one more word");
      steps++;
      if (steps > 100) fail("funnel never stalled inside a record");
    end
  endtask

  // counters, pointers and status bits right after an accepted CLEAR
  task automatic check_cleared(input string what);
    logic [31:0] data;
    expect_reg(R_WORDS, 32'h0, {what, ": SNK_WORDS"});
    expect_reg(R_WRPTR, 32'h0, {what, ": SNK_WRPTR"});
    expect_reg(R_PORT_HELD, 32'h0, {what, ": SNK_PORT_HELD"});
    expect_reg(R_PORT_LOST, 32'h0, {what, ": SNK_PORT_LOST"});
    rd(R_STATUS, data);
    if (data[6:0] != 7'h0) fail($sformatf("%s: STATUS %h", what, data));
  endtask

  task automatic check_reset_values(input string what);
    expect_reg(R_CTRL, 32'h0, {what, ": SNK_CTRL"});
    expect_reg(R_POST_TRIG, 32'd2048, {what, ": SNK_POST_TRIG"});
    expect_reg(R_PORT_WIDTH, 32'd4, {what, ": SNK_PORT_WIDTH"});
    expect_reg(R_PORT_HELD, 32'h0, {what, ": SNK_PORT_HELD"});
    expect_reg(R_PORT_LOST, 32'h0, {what, ": SNK_PORT_LOST"});
    expect_reg(R_WORDS, 32'h0, {what, ": SNK_WORDS"});
    expect_reg(R_WRPTR, 32'h0, {what, ": SNK_WRPTR"});
    wait_status(S_IDLE, 100, {what, ", idle"});
    expect_reg(R_STATUS, 32'h80, {what, ": SNK_STATUS"});
  endtask

  // buffer mode straight after a debug reset, with the pins quiet
  task automatic buffer_after_reset(input int words);
    exp_stream.delete();
    accepted = 0;
    sync_pulses = 0;
    wr(R_CTRL, C_ENABLE);
    run_words(words);
    wait_status(S_IDLE, 100, "idle in buffer mode");
    check_buffer();
    wr(R_CTRL, 0);
  endtask

  task automatic test_stream_dbg_reset();
    longint edge0;
    stream_init();
    valid_pct = 100;
    secure_pct = 40;

    // words staged and records replaced, the clock running
    sec_dbg_en = 1'b0;
    start_stream(1 + $urandom_range(2), 0);
    run_accepted(1200);
    walk_to(pins_next);
    if (model_held == 0) fail("bench: no record replaced before the debug reset");
    port_debug_reset(edge0);
    sec_dbg_en = 1'b1;
    check_reset_values("debug reset with the clock running");
    buffer_after_reset(300);
    start_stream(-1, 0);
    run_accepted(800);
    finish_stream("after the debug reset, W from its reset value");

    // the clock stopped inside a word through the reset
    wr(R_CTRL, C_STREAM);
    start_stream(3, 0);
    run_accepted(300);
    trc_stop(1'b1, 1'($urandom_range(1)));
    wait_cycles($urandom_range(50, 5));
    port_debug_reset(edge0);
    wait_cycles(50);
    trc_run();
    wait_cycles(100);
    check_reset_values("debug reset with the clock stopped");
    buffer_after_reset(200);
    start_stream($urandom_range(4), 0);
    run_accepted(500);
    finish_stream("after the debug reset with the clock stopped");
  endtask

  task automatic test_stream_full();
    logic [31:0] data;
    logic [31:0] words;
    int p;
    int limit;
    int taken;
    stream_init();
    valid_pct = 100;
    limit = $urandom_range(100, 10);
    wr(R_POST_TRIG, 32'(limit));

    // STOP set, which stream mode ignores
    start_stream(3 + $urandom_range(1), C_STOP);
    run_accepted(300);
    settled_stop(p);
    wait_stall(300, 10000, "with the clock stopped");
    check_words();
    if (pins_next != p) fail("a word left the pins with the clock stopped");
    rd(R_STATUS, data);
    if (!data[S_FULL] || !data[S_WRAPPED] || data[S_IDLE]) fail($sformatf("STATUS %h with the RAM full", data));
    rd(R_WORDS, words);
    if (words < p + 5 || words > p + 6) fail($sformatf("SNK_WORDS %0d with word %0d on the pins and the FIFO full", words, p));
    $display("RAM full: SNK_WORDS %0d with word %0d on the pins", words, p);
    expect_reg(R_WRPTR, words % RAM_WORDS, "SNK_WRPTR with 4,096 words staged");
    if (exp_stream.size() < words + RAM_WORDS) fail($sformatf("%0d words taken, the RAM holds %0d behind %0d", exp_stream.size(), RAM_WORDS, words));
    taken = accepted;
    wait_cycles(500);
    if (accepted != taken || !fn_valid) fail("funnel not held back with the RAM full");

    // trigger while full: the count waits for words taken after the restart
    post_limit = limit;
    @(posedge clk);
    trace_trigger <= 1'b1;
    @(posedge clk);
    trace_trigger <= 1'b0;
    wait_cycles(20);
    rd(R_STATUS, data);
    if (!data[S_TRIG] || data[S_FROZEN] || !data[S_FULL]) fail($sformatf("STATUS %h after a trigger with the RAM full", data));
    trc_run();
    wait_status(S_FROZEN, 5000, "frozen after the restart");
    wait_cycles(20);
    if (in_rec) fail("frozen inside a record");
    if (accepted_after_trig < limit || accepted_after_trig > limit + 3) begin
      fail($sformatf("%0d words taken after the trigger for a count of %0d", accepted_after_trig, limit));
    end
    gen_run = 1'b0;
    rec_active = 1'b0;
    fn_valid = 1'b0;
    drain("frozen, staged words out");
    check_stream_end("RAM full");
    rd(R_STATUS, data);
    if (!data[S_TRIG] || !data[S_FROZEN]) fail($sformatf("STATUS %h at the end", data));
  endtask

  // STATUS.IDLE against the last transfer: high in no read raised before its
  // cycle, and in every read raised five cycles after it
  task automatic watch_idle(input string what);
    logic [31:0] data;
    longint raised;
    int reads;
    reads = 0;
    forever begin
      rd_edge(R_STATUS, data, raised);
      check_words();
      reads++;
      if (reads > 40000) fail({what, ": STATUS.IDLE never rose"});
      if (data[S_IDLE]) begin
        if (pins_next < exp_stream.size() || u_capture.transfers != 0) begin
          fail($sformatf("%s: STATUS.IDLE in a read raised in cycle %0d with %0d words still to send", what, raised,
                         exp_stream.size() - pins_next));
        end
        if (raised < last_transfer_cycle - 1) begin
          fail($sformatf("%s: STATUS.IDLE in cycle %0d, last transfer in cycle %0d", what, raised, last_transfer_cycle));
        end
        $display("%s: IDLE read in a read raised %0d cycles after the last transfer", what, raised - last_transfer_cycle);
        return;
      end
      if (pins_next == exp_stream.size() && u_capture.transfers == 0 && raised >= last_transfer_cycle + 5) begin
        fail($sformatf("%s: STATUS.IDLE low in cycle %0d, last transfer in cycle %0d", what, raised, last_transfer_cycle));
      end
    end
  endtask

  task automatic test_stream_idle();
    logic [31:0] data;
    stream_init();
    valid_pct = 100;

    // one word every 256 cycles
    trc_shape(20, 20, 0);
    start_stream(0, 0);
    run_accepted(40);
    disable_stream(0);
    watch_idle("W = 1, quarter clock");
    check_stream_end("W = 1, quarter clock");

    // stopped inside the last word, with the RAM and the FIFO empty
    trc_shape(5, 5, 0);
    start_stream(0, 0);
    run_accepted(30);
    disable_stream(0);
    begin
      int guard;
      guard = 0;
      while (pins_next < exp_stream.size() - 1) begin
        @(negedge clk);
        check_words();
        guard++;
        if (guard > 20000) fail("bench: last word never reached the pins");
      end
    end
    trc_stop(1'b1, 1'($urandom_range(1)));
    for (int i = 0; i < 100; i++) begin
      rd(R_STATUS, data);
      if (data[S_IDLE]) fail($sformatf("STATUS %h with the clock stopped inside the last word", data));
    end
    trc_run();
    watch_idle("W = 1 after a stop in the last word");
    check_stream_end("W = 1 after a stop in the last word");

    // the last word going out at full rate, and a single word
    start_stream(4, 0);
    run_accepted(200);
    disable_stream(0);
    watch_idle("W = 16");
    check_stream_end("W = 16");
    start_stream(4, 0);
    send_record(TYPE_FULL, 2, 1'b0, 1, 29'($urandom));
    while (exp_stream.size() == 0) @(negedge clk);
    watch_idle("one word");
    check_stream_end("one word");
  endtask

  // ---------------------------------------------------------------------------
  // Stale words
  // ---------------------------------------------------------------------------
  logic [63:0] ram_image[RAM_WORDS];

  function automatic void image_update();
    foreach (exp_stream[i]) ram_image[i % RAM_WORDS] = exp_stream[i];
  endfunction

  // Reads alternate a written word, so the HI latch holds data, with a stale one.
  task automatic check_stale(input int written, input string what);
    int picks[$];
    int stale_data;
    logic [63:0] word;
    picks = '{0, RAM_WORDS - 1};
    if (written > 0) picks.push_back(written - 1);
    if (written < RAM_WORDS) picks.push_back(written % RAM_WORDS);
    if (written + 1 < RAM_WORDS) picks.push_back(written + 1);
    for (int i = 0; i < 24; i++) picks.push_back($urandom_range(RAM_WORDS - 1));
    stale_data = 0;
    foreach (picks[i]) begin
      int index;
      bit is_written;
      logic [63:0] expected;
      index = picks[i];
      is_written = index < written || written >= RAM_WORDS;
      if (is_written) expected = exp_stream[index + ((written - 1 - index) / RAM_WORDS) * RAM_WORDS];
      else expected = 64'd0;
      if (!is_written && ram_image[index] != 64'd0) stale_data++;
      if (written > 0 && written < RAM_WORDS) begin
        int other;
        other = $urandom_range(written - 1);
        read_buf_word(other, 1'b1, word);
        if (word !== exp_stream[other]) fail($sformatf("%s: written word %0d read %h, expected %h", what, other, word, exp_stream[other]));
      end
      read_buf_word(index, 1'b1, word);
      if (word !== expected) begin
        fail($sformatf("%s: word %0d (%s) read %h, expected %h", what, index, is_written ? "written" : "not written", word,
                       expected));
      end
    end
    $display("%s: %0d words written, %0d reads of stale words holding data", what, written, stale_data);
    if (written < RAM_WORDS && stale_data == 0) fail({what, ": no stale word held data"});
  endtask

  task automatic test_stale_read();
    longint edge0;
    int n;
    stream_init();
    valid_pct = 100;

    // every word of the RAM written, across the wrap
    start_buffer(1'b0);
    run_words(4300);
    wait_status(S_IDLE, 100, "idle");
    check_stale(exp_stream.size(), "buffer mode past the wrap");
    image_update();

    exp_stream.delete();
    accepted = 0;
    wr(R_CTRL, 0);
    start_buffer(1'b0);
    run_words($urandom_range(1500, 200));
    wait_status(S_IDLE, 100, "idle");
    check_stale(exp_stream.size(), "buffer mode");
    image_update();

    // a ring of 1,024 words keeps the RAM index and the ring offset equal
    exp_stream.delete();
    accepted = 0;
    wr(R_CTRL, 0);
    start_memory(13, 1'b0, 1024);
    run_words($urandom_range(700, 100));
    finish_memory();
    check_stale(exp_stream.size(), "memory mode");
    image_update();
    mem_mode = 1'b0;

    wr(R_CTRL, C_MODE);
    start_stream($urandom_range(2, 4), 0);
    run_accepted($urandom_range(900, 100));
    finish_stream("stream mode");
    check_stale(exp_stream.size(), "stream mode");
    image_update();

    // nothing written since the debug reset, then buffer mode without a CLEAR
    wr(R_CTRL, C_STREAM);
    port_debug_reset(edge0);
    wait_status(S_IDLE, 100, "idle after the debug reset");
    exp_stream.delete();
    check_stale(0, "after a debug reset");
    accepted = 0;
    wr(R_CTRL, C_ENABLE);
    run_words($urandom_range(600, 100));
    wait_status(S_IDLE, 100, "idle");
    n = exp_stream.size();
    check_stale(n, "buffer mode after a debug reset");

    // a CLEAR zeroes the half latched by a SNK_BUF_DATA_LO read
    begin
      logic [31:0] half;
      int last;
      last = exp_stream.size() - 1;
      while (exp_stream[last][63:32] == 32'd0) last--;
      wr(R_CTRL, 0);
      wr(R_BUF_ADDR, 32'(last % RAM_WORDS));
      rd(R_BUF_LO, half);
      wr(R_CTRL, C_CLEAR);
      expect_reg(R_WORDS, 32'd0, "SNK_WORDS after the CLEAR");
      rd(R_BUF_HI, half);
      if (half !== 32'd0) fail($sformatf("SNK_BUF_DATA_HI read %h after a CLEAR", half));
    end
  endtask

  task automatic test_stream_registers();
    logic [31:0] data;
    logic [31:0] words;
    int p;
    int aw_before;
    stream_init();
    valid_pct = 100;
    expect_reg(R_PORT_WIDTH, 32'd4, "SNK_PORT_WIDTH reset");
    expect_reg(R_PORT_HELD, 32'd0, "SNK_PORT_HELD reset");
    expect_reg(R_PORT_LOST, 32'd0, "SNK_PORT_LOST reset");
    for (int value = 0; value < 8; value++) begin
      wr(R_PORT_WIDTH, 32'(value));
      expect_reg(R_PORT_WIDTH, (value > 4) ? 32'd4 : 32'(value), $sformatf("SNK_PORT_WIDTH after writing %0d", value));
      wr(R_PORT_WIDTH, {29'h1FFF_FFFF, 3'(value)});
      expect_reg(R_PORT_WIDTH, (value > 4) ? 32'd4 : 32'(value), $sformatf("SNK_PORT_WIDTH after writing %0d with bits 31:3 set", value));
    end
    wr(R_PORT_HELD, 32'hFFFF_FFFF);
    wr(R_PORT_LOST, 32'hFFFF_FFFF);
    expect_reg(R_PORT_HELD, 32'd0, "SNK_PORT_HELD after a write");
    expect_reg(R_PORT_LOST, 32'd0, "SNK_PORT_LOST after a write");
    wr(R_CTRL, C_STREAM);
    expect_reg(R_CTRL, 32'h20, "SNK_CTRL with MODE 2");
    wr(R_CTRL, C_STREAM | C_MODE | C_STOP | C_FLUSH);
    expect_reg(R_CTRL, 32'h26, "SNK_CTRL with MODE 3 and STOP");
    wr(R_CTRL, 0);

    // MODE 3 streams, and nothing goes to memory
    aw_before = aw_count;
    start_stream(3, C_MODE);
    run_accepted(400);
    settled_stop(p);
    stop_source();
    wait_cycles(20);
    expect_reg(R_WRPTR, 32'(exp_stream.size()), "SNK_WRPTR with the clock stopped");
    rd(R_WORDS, words);
    if (words < p + 5 || words > p + 6) fail($sformatf("SNK_WORDS %0d with word %0d on the pins and the FIFO full", words, p));
    rd(R_STATUS, data);
    if (data[S_FULL] || data[S_IDLE]) fail($sformatf("STATUS %h with words staged", data));
    trc_run();
    drain("MODE 3");
    check_stream_end("MODE 3");
    if (aw_count != aw_before) fail("MODE 3 wrote to memory");

    // a width written while streaming waits for the CLEAR
    wr(R_CTRL, C_STREAM);
    start_stream(4, 0);
    run_accepted(300);
    wr(R_PORT_WIDTH, 32'd0);
    expect_reg(R_PORT_WIDTH, 32'd0, "SNK_PORT_WIDTH written while streaming");
    run_accepted(600);
    finish_stream("W = 16 with 1 written");
    wr(R_CTRL, C_STREAM);
    width_code = 0;
    start_stream(-1, 0);
    run_accepted(60);
    finish_stream("W = 1 from the CLEAR");

    // past the end of the RAM
    wr(R_CTRL, C_STREAM);
    start_stream(4, 0);
    run_accepted(RAM_WORDS + 100 + $urandom_range(200));
    finish_stream("past the end of the RAM");

    // a CLEAR from memory mode into stream mode still needs the sink idle
    wr(R_CTRL, C_STREAM);
    stream_ready = 1'b0;
    exp_stream.delete();
    mem.delete();
    accepted = 0;
    model_clear();
    start_memory(13, 1'b0, 1024);
    run_words(300);
    hold_b = 1'b1;
    wait_cycles(100);
    wr(R_CTRL, C_MODE);
    model_pad_to(16);
    wait_cycles(100);
    rd(R_WORDS, words);
    wr(R_CTRL, C_CLEAR | C_STREAM);
    expect_reg(R_WORDS, words, "SNK_WORDS after a CLEAR into stream mode with a burst open");
    rd(R_STATUS, data);
    if (data[S_IDLE]) fail($sformatf("STATUS %h with a response held back", data));
    hold_b = 1'b0;
    wait_status(S_IDLE, 4000, "idle in memory mode");
    check_ring(exp_stream.size());
    expect_reg(R_WORDS, 32'(exp_stream.size()), "SNK_WORDS in memory mode");
    mem_mode = 1'b0;
  endtask

  // Buffer reads on both banks while the port fetches. The read takes the
  // bank first and the fetch waits a cycle, so the pins and the reads stay exact.
  task automatic test_stream_buf_reads();
    int reads;
    stream_init();
    valid_pct = 100;
    start_stream(4, 0);
    reads = 0;
    fork
      run_accepted(1800);
      begin
        logic [63:0] word;
        while (accepted < 1800) begin
          if (exp_stream.size() > 48) begin
            int index;
            index = exp_stream.size() - 48 + $urandom_range(24);
            // a random gap, so the reads do not lock to the port's fetch period
            repeat ($urandom_range(3)) @(posedge clk);
            read_buf_word(index, 1'b1, word);
            if (word !== exp_stream[index]) begin
              fail($sformatf("buffer read of word %0d while streaming: %h, expected %h", index, word, exp_stream[index]));
            end
            reads++;
          end else begin
            @(posedge clk);
          end
        end
      end
    join
    finish_stream("buffer reads while streaming");
    $display("%0d buffer reads while the port fetched", reads);
    if (reads < 50) fail($sformatf("only %0d buffer reads while streaming", reads));
  endtask

  task automatic run_stream_test();
    case (test_name)
      "stream_widths": test_stream_widths();
      "stream_clocks": test_stream_clocks();
      "stream_secure": test_stream_secure();
      "stream_clear": test_stream_clear();
      "stream_dbg_reset": test_stream_dbg_reset();
      "stream_full": test_stream_full();
      "stream_idle": test_stream_idle();
      "stale_read": test_stale_read();
      "stream_registers": test_stream_registers();
      "stream_buf_reads": test_stream_buf_reads();
      default: fail({"unknown test ", test_name});
    endcase
  endtask
