// Trigger sequencer tests of tb_top (included in the module body)

  localparam logic [31:0] SEQ_EN = 32'h1;
  localparam logic [31:0] SEQ_ARM = 32'h2;
  localparam logic [3:0] SEQ_STOP = 4'(1 << ND_ACT_STOP);
  localparam logic [3:0] SEQ_HALT = 4'(1 << ND_ACT_HALT);
  localparam logic [3:0] SEQ_IRQ = 4'(1 << ND_ACT_IRQ);
  localparam logic [3:0] SEQ_TRACE = 4'(1 << ND_ACT_TRACE);

  // lines above the ports, in the order of SEQ_MASK_EXT: halt_in[3:0], then dbg_req
  localparam int SEQ_EXT_LINES = CLUSTERS + 1;
  localparam int SEQ_PIN = CLUSTERS;

  typedef struct {
    logic [ND_SEQ_LINES-1:0] mask;
    logic [15:0] count;
    logic [31:0] timeout;
    logic [3:0] action;
    bit restart;
  } seq_stage_t;

  // LAST as the bench last wrote it together with EN
  int unsigned seq_last = 0;

  // APB latency from the edge at which a transfer is started to its PREADY
  int unsigned seq_apb_latency = 0;

  // ------------------------------------------------------------------
  // registers

  function automatic logic [15:0] seq_reg(int stage, logic [15:0] offset);
    return ND_REG_SEQ_STAGE_BASE + 16'(stage) * ND_REG_SEQ_STAGE_STRIDE + offset;
  endfunction

  function automatic logic [ND_SEQ_LINES-1:0] seq_port_line(int p, int f);
    logic [ND_SEQ_LINES-1:0] mask;
    mask = '0;
    mask[4*p+f] = 1'b1;
    return mask;
  endfunction

  function automatic logic [ND_SEQ_LINES-1:0] seq_ext_line(logic [SEQ_EXT_LINES-1:0] lines);
    logic [ND_SEQ_LINES-1:0] mask;
    mask = '0;
    mask[ND_SEQ_LINE_HALT+:SEQ_EXT_LINES] = lines;
    return mask;
  endfunction

  function automatic seq_stage_t seq_stage(logic [ND_SEQ_LINES-1:0] mask, int count, int timeout,
                                           logic [3:0] action, bit restart);
    seq_stage_t st;
    st.mask = mask;
    st.count = 16'(count);
    st.timeout = 32'(timeout);
    st.action = action;
    st.restart = restart;
    return st;
  endfunction

  task automatic seq_program(input int stage, input seq_stage_t st);
    reg_write(seq_reg(stage, ND_REG_SEQ_MASK_LO), st.mask[31:0]);
    reg_write(seq_reg(stage, ND_REG_SEQ_MASK_HI), st.mask[63:32]);
    reg_write(seq_reg(stage, ND_REG_SEQ_MASK_EXT), 32'(st.mask[ND_SEQ_LINE_HALT+:SEQ_EXT_LINES]));
    reg_write(seq_reg(stage, ND_REG_SEQ_COUNT), 32'(st.count));
    reg_write(seq_reg(stage, ND_REG_SEQ_TIMEOUT), st.timeout);
    reg_write(seq_reg(stage, ND_REG_SEQ_ACTION), 32'(st.action) | (32'(st.restart) << ND_SEQ_ACTION_RESTART));
  endtask

  function automatic logic [31:0] seq_ctrl_word(bit enable, bit arm, int unsigned last);
    return (enable ? SEQ_EN : 32'h0) | (arm ? SEQ_ARM : 32'h0) | (32'(last) << ND_SEQ_CTRL_LAST_LSB);
  endfunction

  // EN from clear, so the write may carry a new LAST
  task automatic seq_enable(input int unsigned last);
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, last));
    seq_last = last;
  endtask

  // EN clear with LAST unchanged, which is accepted while enabled
  task automatic seq_disable();
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, seq_last));
  endtask

  task automatic seq_rearm();
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b1, seq_last));
  endtask

  // a write whose PSLVERR the bench knows from EN alone
  task automatic seq_write_check(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                                 input bit refused);
    logic [31:0] unused;
    bit err;
    u_apb.access(1'b1, addr, data, strb, u_apb.default_prot, unused, err);
    if (err != refused)
      fail($sformatf("write of %08h to %04h (strobes %1h) %s", data, addr, strb,
                     refused ? "accepted while the sequencer is enabled" : "refused"));
  endtask

  task automatic seq_show(input string what);
    logic [31:0] status;
    reg_read(ND_REG_SEQ_STATUS, status);
    $display("%s: SEQ_STATUS %08h (stage %0d, count %0d, done %0d) at cycle %0d", what, status,
             status[ND_SEQ_STATUS_STAGE_LSB+:ND_SEQ_STAGE_W], status[ND_SEQ_STATUS_COUNT_LSB+:ND_SEQ_COUNT_W],
             status[ND_SEQ_STATUS_DONE], now());
  endtask

  // everything the model predicts about a finished attempt
  task automatic seq_read_results(input string what);
    logic [31:0] status;
    logic [31:0] done_lo;
    logic [31:0] src;
    logic [31:0] stop_lo;
    logic [31:0] irq_status;
    logic [31:0] rc_status;
    logic [31:0] stopped;
    logic [31:0] unused;
    reg_read(ND_REG_SEQ_CTRL, unused);
    reg_read(ND_REG_SEQ_STATUS, status);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, done_lo);
    reg_read(ND_REG_SEQ_DONE_TIME_HI, unused);
    reg_read(ND_REG_RC_STOP_SRC, src);
    reg_read(ND_REG_RC_STOP_TIME_LO, stop_lo);
    reg_read(ND_REG_RC_STOP_TIME_HI, unused);
    reg_read(ND_REG_RC_IRQ_STATUS, irq_status);
    reg_read(ND_REG_RC_STATUS, rc_status);
    reg_read(ND_REG_RC_STOPPED, stopped);
    $display("%s: SEQ_STATUS %08h, done time %0d, RC_STOP_SRC %08h, stop time %0d, RC_IRQ_STATUS %0h, RC_STATUS %02h, RC_STOPPED %04h",
             what, status, done_lo, src, stop_lo, irq_status, rc_status, stopped);
  endtask

  // The model checks that its own prediction for the next SEQ_STATUS read has DONE as the stimulus
  // intends, so a stimulus that misses its case fails instead of passing on "nothing happened".
  task automatic seq_expect_done(input bit done);
    log_cmd(done ? "MARK seq_expect_done" : "MARK seq_expect_not_done");
  endtask

  task automatic seq_clear_status();
    reg_write(ND_REG_RC_IRQ_STATUS, 32'h7);
    reg_write(ND_REG_RC_STATUS, 32'h10);
  endtask

  task automatic seq_continue();
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(20);
  endtask

  // Edge to PREADY of an APB transfer started right after a clock edge, with the bus free. The
  // tests that line up a register write with a halt edge use it.
  task automatic seq_measure_apb();
    logic [31:0] unused;
    int unsigned start;
    @(posedge clk);
    start = now();
    reg_read(ND_REG_SEQ_CTRL, unused);
    seq_apb_latency = now() - start;
    $display("APB transfer started after edge %0d completed at %0d", start, now());
  endtask

  task automatic seq_bring_up(input int gen_pct);
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = gen_pct;
    start_up(1'b0);
    run_state = RUN_FREE;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    reg_write(ND_REG_RC_SRC_EN, 32'h1);
  endtask

  // ------------------------------------------------------------------
  // halt and pin lines

  // A pulse schedules its own fall, so the caller does not wait for it. Lines are always changed
  // at the falling clk edge, half a cycle from the synchronizer's sampling edge.
  int unsigned seq_fall_at[SEQ_EXT_LINES];
  bit seq_toggle_on = 1'b0;
  int unsigned seq_toggle_next = 0;
  int unsigned seq_toggle_edges = 0;

  initial foreach (seq_fall_at[k]) seq_fall_at[k] = 0;

  function automatic logic seq_ext_level(int k);
    return (k == SEQ_PIN) ? dbg_req : halt_in[k];
  endfunction

  function automatic void seq_ext_set(int k, logic level);
    if (k == SEQ_PIN) begin
      dbg_req = level;
      log_cmd($sformatf("PIN %0d", level));
    end else begin
      halt_in[k] = level;
      log_cmd($sformatf("HALT %0d %0d", k, level));
    end
  endfunction

  always @(negedge clk) begin
    for (int k = 0; k < SEQ_EXT_LINES; k++) begin
      if (seq_fall_at[k] != 0 && now() >= seq_fall_at[k]) begin
        seq_fall_at[k] = 0;
        seq_ext_set(k, 1'b0);
      end
    end
    if (seq_toggle_on && now() >= seq_toggle_next) begin
      int k;
      k = $urandom_range(SEQ_EXT_LINES - 1);
      if (seq_fall_at[k] == 0 && !seq_ext_level(k)) begin
        seq_ext_set(k, 1'b1);
        seq_fall_at[k] = now() + 2 + $urandom_range(6);
        seq_toggle_edges++;
      end
      seq_toggle_next = now() + 30 + $urandom_range(400);
    end
  end

  // Raise the lines at the falling edge before edge at (logged in cycle at), for high cycles. With
  // high 0 the lines stay up.
  task automatic seq_raise_at(input logic [SEQ_EXT_LINES-1:0] lines, input int unsigned at, input int high);
    do @(negedge clk); while (now() < at);
    if (now() != at) fail($sformatf("halt or pin edge due in cycle %0d placed in %0d", at, now()));
    for (int k = 0; k < SEQ_EXT_LINES; k++) begin
      if (lines[k]) begin
        if (seq_ext_level(k) || seq_fall_at[k] != 0) fail($sformatf("line %0d raised again while high", k));
        seq_ext_set(k, 1'b1);
        if (high > 0) seq_fall_at[k] = now() + high;
      end
    end
  endtask

  task automatic seq_pulse(input logic [SEQ_EXT_LINES-1:0] lines, output int unsigned at);
    at = now() + 1;
    seq_raise_at(lines, at, 3);
  endtask

  task automatic seq_lower(input logic [SEQ_EXT_LINES-1:0] lines);
    @(negedge clk);
    for (int k = 0; k < SEQ_EXT_LINES; k++) if (lines[k] && seq_ext_level(k)) seq_ext_set(k, 1'b0);
  endtask

  // ------------------------------------------------------------------
  // watchers

  // first cycle in which any shell withholds a request handshake
  bit seq_block_watch = 1'b0;
  bit seq_block_follow = 1'b0;
  int unsigned seq_block_first = 0;
  int unsigned seq_block_ports = 0;

  always @(posedge clk) begin
    if (seq_block_watch && seq_block_first == 0 && fn_sync3) begin
      int n;
      n = 0;
      for (int p = 0; p < P; p++) begin
        logic [4:0] sv;
        logic [4:0] sr;
        logic [4:0] dv;
        logic [4:0] dr;
        logic [4:0] withhold;
        view_a(p, sv, sr, dv, dr);
        withhold = (sv & ~dv) | (dr & ~sr);
        if (withhold[CH_AW] || withhold[CH_W] || withhold[CH_AR]) n++;
      end
      if (n > 0) begin
        seq_block_first = now();
        seq_block_ports = n;
      end
    end
  end

  // From the cycle after the first withheld handshake every port must keep to the beat stop rule.
  always @(negedge clk) begin
    if (seq_block_follow && seq_block_first != 0 && run_state == RUN_ANY) run_state = RUN_STOPPED;
  end

  task automatic seq_block_arm();
    seq_block_first = 0;
    seq_block_ports = 0;
    seq_block_watch = 1'b1;
  endtask

  // first command handshake at one port with a beat in a range, as a filter without data compare sees it
  bit seq_hit_on = 1'b0;
  int seq_hit_port = 0;
  logic [31:0] seq_hit_lo;
  logic [31:0] seq_hit_hi;
  int unsigned seq_hit_cycle = 0;
  int unsigned seq_hit_cycles[$];

  always @(posedge clk) begin
    if (seq_hit_on) begin
      int p;
      bit hit;
      p = seq_hit_port;
      hit = 1'b0;
      if (a_m_awvalid[p] && a_m_awready[p] && a_m_awprot[p*3+1] && burst_hits(aw_cmd_a(p), seq_hit_lo, seq_hit_hi))
        hit = 1'b1;
      if (a_m_arvalid[p] && a_m_arready[p] && a_m_arprot[p*3+1] && burst_hits(ar_cmd_a(p), seq_hit_lo, seq_hit_hi))
        hit = 1'b1;
      if (hit) begin
        if (seq_hit_cycle == 0) seq_hit_cycle = now();
        seq_hit_cycles.push_back(now());
      end
    end
  end

  task automatic seq_hit_arm(input int port, input logic [31:0] lo, input logic [31:0] hi);
    seq_hit_port = port;
    seq_hit_lo = lo;
    seq_hit_hi = hi;
    seq_hit_cycle = 0;
    seq_hit_cycles.delete();
    seq_hit_on = 1'b1;
  endtask

  // Steer one initiator's commands into the hot range until the watched port sees one.
  task automatic seq_hot_until_hit(input int initiator, input int timeout);
    hot_lo = seq_hit_lo;
    hot_hi = seq_hit_hi;
    hot_mask = 8'(1 << initiator);
    hot_pct = 100;
    hot_on = 1'b1;
    for (int w = 0; w < timeout && seq_hit_cycle == 0; w++) wait_cycles(1);
    hot_on = 1'b0;
    if (seq_hit_cycle == 0) fail($sformatf("no command of initiator %0d reached the hot range", initiator));
  endtask

  task automatic seq_wait_irq(input int timeout, output bit seen);
    for (int w = 0; w < timeout && !irq; w++) wait_cycles(1);
    seen = irq;
  endtask

  // ------------------------------------------------------------------
  // seq_random: random sequences under random traffic

  task automatic seq_random_filters();
    for (int p = 0; p < P; p++) begin
      int target;
      logic [31:0] lo;
      logic [31:0] id;
      target = (p >= NUM_INIT) ? p - NUM_INIT : $urandom_range(NUM_TARGETS - 1);
      lo = {1'b0, 3'(target), 28'h0} + 32'($urandom_range(7)) * 32'h800;
      id = 32'($urandom_range(7));
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'($urandom_range(50)), 32'h0);
      program_filter(p, 1, FC_EN | FC_DIR_EN | FC_DIR_WRITE, 32'h0, 32'hFFFF_FFFF, 32'($urandom_range(50)), 32'h0);
      program_filter(p, 2, FC_EN | FC_DIR_EN | FC_ADDR_EN, lo, lo + 32'h3FF, 32'h0, 32'h0);
      program_filter(p, 3, FC_EN | FC_ID_EN | (id << 16) | (32'h07 << 24), 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
    end
  endtask

  // Filters 0 and 1 match often, 2 and 3 rarely, and halt and pin lines come from the toggler.
  function automatic seq_stage_t seq_random_stage(bit last_stage);
    seq_stage_t st;
    int lines;
    st.mask = '0;
    lines = 1 + $urandom_range(2);
    for (int k = 0; k < lines; k++) begin
      int p;
      int f;
      p = $urandom_range(P - 1);
      f = ($urandom_range(9) < 7) ? 2 + $urandom_range(1) : $urandom_range(1);
      st.mask[4*p+f] = 1'b1;
    end
    if ($urandom_range(3) == 0) st.mask[ND_SEQ_LINE_HALT+$urandom_range(SEQ_EXT_LINES-1)] = 1'b1;
    if ($urandom_range(7) == 0) st.mask = seq_ext_line(SEQ_EXT_LINES'($urandom_range((1 << SEQ_EXT_LINES) - 1, 1)));
    st.count = ($urandom_range(9) == 0) ? 16'(5 + $urandom_range(15)) : 16'($urandom_range(4));
    case ($urandom_range(4))
      0, 1: st.timeout = 32'h0;
      2: st.timeout = 32'(20 + $urandom_range(280));
      default: st.timeout = 32'(300 + $urandom_range(2700));
    endcase
    st.restart = $urandom_range(3) == 0;
    st.action = 4'($urandom_range(15)) & ~SEQ_STOP;
    if (last_stage) st.action |= SEQ_STOP;
    return st;
  endfunction

  task automatic test_seq_random();
    int rounds = 10;
    int done_rounds = 0;
    int stopped_rounds = 0;
    max_cycles = 900000;
    seq_bring_up(20);
    reg_write(ND_REG_RC_IRQ_EN, 32'(1 << ND_RC_IRQ_SEQ_DONE));
    seq_random_filters();
    commit_ports(32'hFFFF, 4000);
    traffic_enable(1'b1);
    wait_cycles(1000);

    for (int r = 0; r < rounds && !fail_seen; r++) begin
      int last;
      bit done;
      string shape;
      log_cmd($sformatf("MARK seq_round_%0d", r));
      last = $urandom_range(ND_SEQ_STAGES - 1);
      shape = "";
      for (int s = 0; s <= last; s++) begin
        seq_stage_t st;
        st = seq_random_stage(s == last);
        seq_program(s, st);
        shape = {shape, $sformatf(" [%0d: lines %0d count %0d timeout %0d restart %0d action %1h]", s,
                                  $countones(st.mask), st.count, st.timeout, st.restart, st.action)};
      end
      reg_write(ND_REG_RC_HALT_CTRL, 32'($urandom_range(15)) | (32'($urandom_range(15)) << 8));

      // armed: halt and pin edges at random, until the done interrupt or the round's time is up
      run_state = RUN_ANY;
      seq_block_arm();
      seq_block_follow = 1'b1;
      seq_enable(last);
      seq_toggle_next = now() + $urandom_range(200);
      seq_toggle_on = 1'b1;
      seq_wait_irq(30000, done);
      seq_toggle_on = 1'b0;
      wait_cycles(60);

      // disabled, so the status holds still for the reads
      seq_disable();
      wait_cycles(20);
      seq_read_results($sformatf("round %0d", r));
      if (done) done_rounds++;
      if (seq_block_first != 0) stopped_rounds++;
      $display("seq_random: round %0d, LAST %0d%s; %s, first withheld handshake at %0d on %0d ports", r, last, shape,
               done ? "done" : "not done", seq_block_first, seq_block_ports);
      seq_block_watch = 1'b0;
      seq_block_follow = 1'b0;
      seq_clear_status();
      seq_continue();
      run_state = RUN_FREE;
      wait_cycles(200 + $urandom_range(400));
    end
    $display("seq_random: %0d rounds, %0d done, %0d with a stop, %0d halt and pin edges", rounds, done_rounds,
             stopped_rounds, seq_toggle_edges);
    if (done_rounds < 3) fail($sformatf("only %0d of %0d sequences completed", done_rounds, rounds));
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_counts: COUNT 1 (or 0), 2 and 65,535

  task automatic test_seq_counts();
    logic [ND_SEQ_LINES-1:0] every_port;
    int unsigned at;
    int unsigned started;
    bit done;
    max_cycles = 600000;
    seq_bring_up(60);
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].valid_pct = 90;
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].ready_pct = 90;
    reg_write(ND_REG_RC_IRQ_EN, 32'(1 << ND_RC_IRQ_SEQ_DONE));
    every_port = '0;
    for (int p = 0; p < P; p++) begin
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
      every_port |= seq_port_line(p, 0);
    end
    commit_ports(32'hFFFF, 4000);

    seq_program(0, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), (seed % 2) ? 1 : 0, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_ext_line(5'h1), 2, 0, 4'h0, 1'b0));
    seq_program(2, seq_stage(every_port, 65535, 0, SEQ_STOP | SEQ_IRQ, 1'b0));
    run_state = RUN_ANY;
    seq_enable(2);
    wait_cycles(30);
    seq_show("armed");
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(30);
    seq_show("after the pin");
    seq_pulse(5'h1, at);
    wait_cycles(30);
    seq_expect_done(1'b0);
    seq_show("after the first halt edge");
    seq_pulse(5'h1, at);
    wait_cycles(30);
    seq_show("after the second halt edge");

    // Every few thousand cycles the fabric is stopped by command, so that no command passes and
    // the count can be read while it holds still.
    log_cmd("MARK count_65535");
    traffic_enable(1'b1);
    started = now();
    done = 1'b0;
    while (!done && !fail_seen && now() < started + 300000) begin
      seq_wait_irq(8000, done);
      if (done) break;
      reg_write(ND_REG_RC_CMD, 32'h1);
      wait_cycles(40);
      seq_show("stopped by command");
      reg_write(ND_REG_RC_CMD, 32'h2);
    end
    if (!done) fail($sformatf("stage 2 did not complete within %0d cycles of traffic", now() - started));
    $display("seq_counts: stage 2 completed after %0d cycles of traffic", now() - started);
    wait_cycles(60);
    seq_expect_done(1'b1);
    seq_read_results("done");
    seq_clear_status();
    seq_disable();
    seq_continue();
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_restart: a DMA write then a cluster read of the same region within 1,000 cycles

  task automatic seq_issue(input int initiator);
    @(negedge clk);
    init_cfg[initiator].enable = 1'b1;
    @(negedge clk);
    init_cfg[initiator].enable = 1'b0;
  endtask

  task automatic test_seq_restart();
    int dma;
    int cluster;
    int target;
    logic [31:0] lo;
    bit caught[2];
    max_cycles = 200000;
    seq_bring_up(10);
    dma = 4 + $urandom_range(1);
    cluster = $urandom_range(3);
    target = $urandom_range(NUM_TARGETS - 1);
    lo = {1'b0, 3'(target), 28'h0} + 32'h0100_0000;
    init_cfg[dma].gen_pct = 100;
    init_cfg[dma].write_pct = 100;
    init_cfg[dma].valid_pct = 100;
    init_cfg[cluster].gen_pct = 100;
    init_cfg[cluster].write_pct = 0;
    init_cfg[cluster].valid_pct = 100;
    hot_lo = lo;
    hot_hi = lo + 32'h3FF;
    hot_mask = 8'((1 << dma) | (1 << cluster));
    hot_pct = 100;
    hot_on = 1'b1;
    program_filter(dma, 0, FC_EN | FC_ADDR_EN | FC_DIR_EN | FC_DIR_WRITE, hot_lo, hot_hi, 32'h0, 32'h0);
    program_filter(cluster, 0, FC_EN | FC_ADDR_EN | FC_DIR_EN, hot_lo, hot_hi, 32'h0, 32'h0);
    commit_ports((32'(1) << dma) | (32'(1) << cluster), 4000);
    traffic_enable(1'b1);
    init_cfg[dma].enable = 1'b0;
    init_cfg[cluster].enable = 1'b0;
    wait_cycles(1000);

    for (int phase = 0; phase < 2 && !fail_seen; phase++) begin
      bit restart;
      int unsigned start;
      int unsigned writes[$];
      int unsigned read_at;
      restart = phase == 0;
      log_cmd(restart ? "MARK restart_on" : "MARK restart_off");
      seq_program(0, seq_stage(seq_port_line(dma, 0), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_port_line(cluster, 0), 1, 1000, SEQ_STOP, restart));
      run_state = RUN_ANY;
      seq_block_arm();
      seq_enable(1);
      wait_cycles(20);

      // writes at 0, 200, 400, 600 and 800, the read at 1,100
      seq_hit_arm(dma, hot_lo, hot_hi);
      start = now();
      for (int k = 0; k < 5; k++) begin
        while (now() < start + 200 * k) wait_cycles(1);
        seq_issue(dma);
      end
      while (now() < start + 1000) wait_cycles(1);
      writes = seq_hit_cycles;
      seq_hit_arm(cluster, hot_lo, hot_hi);
      while (now() < start + 1100) wait_cycles(1);
      seq_issue(cluster);
      for (int w = 0; w < 200 && seq_hit_cycle == 0; w++) wait_cycles(1);
      read_at = seq_hit_cycle;
      seq_hit_on = 1'b0;
      if (writes.size() != 5 || read_at == 0) begin
        fail($sformatf("%0d writes at port %0d and %s read at port %0d, expected 5 and one", writes.size(), dma,
                       read_at ? "a" : "no", cluster));
        break;
      end
      // the pattern needs the read more than 1,000 cycles after the first write and well within
      // 1,000 of the last
      if (read_at - writes[0] < 1050 || read_at - writes[4] > 950)
        fail($sformatf("writes at %0d and %0d, read at %0d: outside the pattern", writes[0], writes[4], read_at));
      wait_cycles(300);
      caught[phase] = seq_block_first != 0;
      seq_expect_done(restart);
      seq_read_results(restart ? "restart on" : "restart off");
      $display("seq_restart: RESTART %0d, writes at port %0d in cycles %0d %0d %0d %0d %0d, read at port %0d in %0d, %s",
               restart, dma, writes[0], writes[1], writes[2], writes[3], writes[4], cluster, read_at,
               caught[phase] ? $sformatf("first withheld handshake at %0d", seq_block_first) : "no stop");
      seq_block_watch = 1'b0;
      seq_disable();
      seq_clear_status();
      seq_continue();
      run_state = RUN_FREE;
      wait_cycles(500);
    end
    hot_on = 1'b0;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_armed_writes: writes refused while enabled, and the ones that are not

  task automatic test_seq_armed_writes();
    logic [31:0] value;
    int unsigned at;
    max_cycles = 200000;
    seq_bring_up(10);
    traffic_enable(1'b1);
    seq_measure_apb();

    seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_ext_line(5'h2), 1, 5000, SEQ_IRQ, 1'b1));
    seq_program(2, seq_stage(seq_ext_line(5'h4 | 5'(1 << SEQ_PIN)), 3, 0, SEQ_TRACE | SEQ_STOP, 1'b0));
    seq_program(3, seq_stage(seq_ext_line(5'h8), 2, 700, SEQ_HALT, 1'b1));
    run_state = RUN_ANY;
    seq_enable(2);
    wait_cycles(20);

    // every offset of the stage block, and LAST changes through SEQ_CTRL
    log_cmd("MARK refused");
    for (int s = 0; s < ND_SEQ_STAGES; s++) begin
      for (int offset = 0; offset < 32'(ND_REG_SEQ_STAGE_STRIDE); offset += 4)
        seq_write_check(seq_reg(s, 16'(offset)), $urandom(), 4'hF, 1'b1);
    end
    for (int s = 0; s < ND_SEQ_STAGES; s++) begin
      for (int offset = 0; offset < 32'(ND_REG_SEQ_STAGE_STRIDE); offset += 4) reg_read(seq_reg(s, 16'(offset)), value);
    end
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, 1), 4'hF, 1'b1);
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 3), 4'hF, 1'b1);
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b1, 0), 4'hF, 1'b1);
    reg_read(ND_REG_SEQ_CTRL, value);
    reg_read(ND_REG_SEQ_STATUS, value);

    // LAST outside the strobes is not written, so it is not a change
    log_cmd("MARK strobes");
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b1, 1), 4'h1, 1'b0);
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 1), 4'h2, 1'b1);
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, 2), 4'h2, 1'b0);
    seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 3), 4'hD, 1'b0);
    reg_read(ND_REG_SEQ_CTRL, value);

    // read-only and unused offsets outside the stage block are answered and ignored
    log_cmd("MARK outside_stages");
    seq_write_check(ND_REG_SEQ_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    seq_write_check(ND_REG_SEQ_DONE_TIME_LO, 32'hFFFF_FFFF, 4'hF, 1'b0);
    seq_write_check(ND_REG_SEQ_DONE_TIME_HI, 32'hFFFF_FFFF, 4'hF, 1'b0);
    seq_write_check(ND_REGION_SEQ + 16'h010, 32'hFFFF_FFFF, 4'hF, 1'b0);
    seq_write_check(ND_REGION_SEQ + 16'h0C0, 32'hFFFF_FFFF, 4'hF, 1'b0);
    seq_write_check(ND_REGION_SEQ + 16'h0FC, 32'hFFFF_FFFF, 4'hF, 1'b0);
    reg_read(ND_REG_SEQ_STATUS, value);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, value);
    reg_read(ND_REGION_SEQ + 16'h010, value);
    reg_read(ND_REGION_SEQ + 16'h0C0, value);
    reg_read(ND_REGION_SEQ + 16'h0FC, value);

    // A refused write whose bus cycle is two cycles before to two after a stage change. The halt
    // edge of cycle c is present in the merge cycle c + 2, and the bus carries a write three
    // cycles before its PREADY.
    log_cmd("MARK stage_change");
    for (int offset = -2; offset <= 2 && !fail_seen; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int unsigned edge0;
        int unsigned change;
        int unsigned done_at;
        seq_rearm();
        wait_cycles(20);
        @(posedge clk);
        edge0 = now();
        change = edge0 + 4 + seq_apb_latency - 3 + offset;
        fork
          begin
            wait_cycles(4);
            if (kind == 0) seq_write_check(seq_reg(1, ND_REG_SEQ_COUNT), 32'h7, 4'hF, 1'b1);
            else seq_write_check(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 3), 4'hF, 1'b1);
            done_at = now();
          end
          seq_raise_at(5'h1, change - 2, 3);
        join
        if (done_at - 3 != change - offset)
          fail($sformatf("write carried in cycle %0d, meant for %0d", done_at - 3, change - offset));
        wait_cycles(30);
        reg_read(ND_REG_SEQ_STATUS, value);
        reg_read(ND_REG_SEQ_CTRL, value);
        reg_read(seq_reg(1, ND_REG_SEQ_COUNT), value);
        $display("seq_armed_writes: %s refused with its bus cycle %0d from the stage change in cycle %0d",
                 kind ? "SEQ_CTRL LAST change" : "SEQ_COUNT(1)", offset, change);
      end
    end

    // disable in stage 1, LAST below it, change the stages, enable with a new LAST, ARM while
    // enabled
    log_cmd("MARK accepted");
    seq_disable();
    wait_cycles(20);
    reg_read(ND_REG_SEQ_CTRL, value);
    seq_expect_done(1'b0);
    reg_read(ND_REG_SEQ_STATUS, value);
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, 0));
    seq_last = 0;
    wait_cycles(20);
    reg_read(ND_REG_SEQ_CTRL, value);
    seq_show("disabled in stage 1 with LAST 0");
    seq_program(1, seq_stage(seq_ext_line(5'h2), 2, 0, SEQ_IRQ | SEQ_STOP, 1'b0));
    for (int offset = 0; offset < 24; offset += 4) reg_read(seq_reg(1, 16'(offset)), value);
    seq_enable(1);
    wait_cycles(20);
    reg_read(ND_REG_SEQ_CTRL, value);
    seq_pulse(5'h1, at);
    wait_cycles(20);
    seq_show("stage 1 after a halt edge");
    seq_rearm();
    wait_cycles(20);
    seq_show("armed again while enabled");
    seq_pulse(5'h1, at);
    wait_cycles(10);
    seq_pulse(5'h2, at);
    wait_cycles(10);
    seq_pulse(5'h2, at);
    wait_cycles(30);
    seq_expect_done(1'b1);
    seq_read_results("done");

    // ARM with EN ending clear does nothing, ARM after done starts again
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b1, 1));
    wait_cycles(20);
    seq_show("ARM with EN clear");
    reg_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 1));
    wait_cycles(20);
    seq_show("enabled after done");
    seq_rearm();
    wait_cycles(20);
    seq_show("armed after done");
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_port_alone: completion while one port is stopped alone for a commit

  task automatic test_seq_port_alone();
    int alone;
    int other;
    int unsigned at;
    logic [31:0] value;
    longint unsigned count_from;
    bit done;
    max_cycles = 200000;
    seq_bring_up(15);
    alone = (seed % 2) ? $urandom_range(NUM_INIT - 1) : NUM_INIT + $urandom_range(NUM_TARGETS - 1);
    do other = $urandom_range(NUM_INIT - 1); while (other == alone);

    // Commands for a target port that is stopped pile up in the initiator until it can issue no
    // more, so the initiator that drives the sequence leaves that target alone.
    if (alone >= NUM_INIT) init_cfg[other].target_mask = 8'hFF & ~8'(1 << (alone - NUM_INIT));
    init_cfg[other].gen_pct = 30;
    reg_write(ND_REG_RC_IRQ_EN, 32'h7);
    program_filter(other, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
    commit_ports(32'(1) << other, 4000);
    traffic_enable(1'b1);
    wait_cycles(1000);

    seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
    // The scoped stop freezes the timer, so stage 1 outlives its TIMEOUT while the port runs.
    seq_program(1, seq_stage(seq_port_line(other, 0), 40, 100, SEQ_STOP | SEQ_IRQ, 1'b0));
    run_state = RUN_ANY;
    seq_enable(1);

    // One port stopped alone, its commit waiting for it to drain. At transaction granularity it
    // finishes its open writes and outstanding transactions, so the monitor becomes idle.
    log_cmd("MARK port_alone");
    reg_write(port_reg(alone, ND_REG_PORT_RC), 32'(ND_GRAN_TXN));
    reg_write(ND_REG_RC_PORT_EN, 32'(1) << alone);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(50);
    program_filter(alone, 1, FC_EN | FC_DIR_EN, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
    commit_ports(32'(1) << alone, 20000);
    seq_read_results("port stopped alone");
    reg_write(ND_REG_RC_IRQ_STATUS, 32'h7);
    wait_cycles(20);

    // the sequence completes in that window
    log_cmd("MARK sequence");
    seq_pulse(5'h1, at);
    seq_wait_irq(5000, done);
    if (!done) fail("the sequence did not complete within 5,000 cycles of its halt edge");
    count_from = cmds_at[other];
    wait_cycles(300);
    if (cmds_at[other] == count_from) fail($sformatf("port %0d passed no command after the sequenced stop", other));
    seq_expect_done(1'b1);
    seq_read_results("sequence done");
    reg_read(ND_REG_COMMIT_PENDING, value);
    $display("seq_port_alone: port %0d stopped alone, sequence on port %0d, %0d commands there since the stop", alone,
             other, cmds_at[other] - count_from);

    seq_disable();
    seq_clear_status();
    seq_continue();
    reg_write(ND_REG_RC_PORT_EN, 32'hFFFF);
    wait_cycles(20);
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_stop_long: a stop far longer than the stage's timeout

  task automatic test_seq_stop_long();
    bit by_port;
    int port;
    int unsigned at;
    logic [31:0] lo;
    max_cycles = 200000;
    by_port = (seed % 2) == 0;
    seq_bring_up(10);
    port = $urandom_range(NUM_INIT - 1);
    lo = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    program_filter(port, 0, FC_EN | FC_ADDR_EN, lo, lo + 32'h3FF, 32'h0, 32'h0);
    commit_ports(32'(1) << port, 4000);
    traffic_enable(1'b1);
    wait_cycles(1000);

    for (int phase = 0; phase < 2 && !fail_seen; phase++) begin
      int after;
      after = phase ? 700 : 100;
      log_cmd(phase ? "MARK missed" : "MARK caught");
      seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(by_port ? seq_port_line(port, 0) : seq_ext_line(5'(1 << SEQ_PIN)), 1, 500, SEQ_STOP,
                               1'b0));
      run_state = RUN_ANY;
      seq_block_arm();
      seq_enable(1);
      wait_cycles(20);
      seq_pulse(5'h1, at);
      wait_cycles(10);
      reg_write(ND_REG_RC_CMD, 32'h1);
      wait_cycles(5000);
      seq_show("stopped for 5,000 cycles");
      reg_write(ND_REG_RC_CMD, 32'h2);
      wait_cycles(20);
      seq_show("after continue");
      seq_block_arm();
      wait_cycles(after - 20);
      if (by_port) begin
        seq_hit_arm(port, lo, lo + 32'h3FF);
        seq_hot_until_hit(port, 2000);
        seq_hit_on = 1'b0;
        at = seq_hit_cycle;
      end else begin
        seq_pulse(5'(1 << SEQ_PIN), at);
      end
      wait_cycles(200);
      seq_expect_done(phase == 0);
      seq_read_results(phase ? "event after the timeout" : "event within the timeout");
      $display("seq_stop_long: stage 1 event in cycle %0d, %0d cycles after the continue, %s", at, after,
               seq_block_first ? $sformatf("first withheld handshake at %0d", seq_block_first) : "no stop");
      seq_block_watch = 1'b0;
      seq_disable();
      seq_clear_status();
      seq_continue();
      run_state = RUN_FREE;
      wait_cycles(300);
    end
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_counter_state: a counter past its THRESH and a counter just cleared

  task automatic test_seq_counter_state();
    int port;
    int clears;
    int unsigned started;
    logic [31:0] value;
    max_cycles = 200000;
    seq_bring_up(10);
    port = $urandom_range(NUM_INIT - 1);
    init_cfg[port].gen_pct = 40;
    program_filter(port, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'h1, 32'(SEQ_IRQ));
    program_filter(port, 1, FC_EN | FC_DIR_EN | FC_DIR_WRITE, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
    commit_ports(32'(1) << port, 4000);
    traffic_enable(1'b1);
    wait_cycles(2000);
    reg_read(ev_reg(port, ND_REG_EV_TRIG_STATUS), value);
    $display("seq_counter_state: port %0d, EV_TRIG_STATUS %0h before arming", port, value);

    // stage 0 counts matches of a filter that fired long ago, stage 1 those of a filter with
    // THRESH 0, and the counters are cleared all the while
    seq_program(0, seq_stage(seq_port_line(port, 0), 40, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_port_line(port, 1), 40, 0, SEQ_STOP, 1'b0));
    run_state = RUN_ANY;
    seq_block_arm();
    seq_enable(1);
    started = now();
    clears = 0;
    while (seq_block_first == 0 && now() < started + 20000 && !fail_seen) begin
      reg_write(ev_reg(port, ND_REG_EV_CTRL), 32'h2);
      clears++;
      wait_cycles(10 + $urandom_range(30));
    end
    if (seq_block_first == 0) fail("the sequence did not stop the fabric within 20,000 cycles");
    wait_cycles(60);
    reg_read(ev_reg(port, ND_REG_EV_MATCH), value);
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h4), value);
    reg_read(ev_reg(port, ND_REG_EV_TRIG_STATUS), value);
    seq_expect_done(1'b1);
    seq_read_results("done");
    $display("seq_counter_state: %0d clears while counting, first withheld handshake at %0d", clears, seq_block_first);
    seq_block_watch = 1'b0;
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_same_cycle: events, timeouts, restarts and commands meeting in one cycle

  localparam int SEQ_CASE_TIMEOUT = 300;

  task automatic seq_case_begin(input string name, input int offset, input int unsigned last);
    log_cmd($sformatf("MARK same_%s_%0d", name, offset + 1));
    run_state = RUN_ANY;
    seq_block_arm();
    seq_enable(last);
    wait_cycles(20);
  endtask

  task automatic seq_case_end(input string name, input int offset, input bit done);
    wait_cycles(60);
    seq_expect_done(done);
    seq_read_results($sformatf("%s, offset %0d", name, offset));
    seq_block_watch = 1'b0;
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    wait_cycles(100);
  endtask

  // two halt or pin pulses, at cycles a and b
  task automatic seq_two_pulses(input logic [SEQ_EXT_LINES-1:0] first, input int unsigned at_first,
                                input logic [SEQ_EXT_LINES-1:0] second, input int unsigned at_second);
    if (at_first == at_second) begin
      seq_raise_at(first | second, at_first, 3);
    end else if (at_first < at_second) begin
      seq_raise_at(first, at_first, 3);
      seq_raise_at(second, at_second, 3);
    end else begin
      seq_raise_at(second, at_second, 3);
      seq_raise_at(first, at_first, 3);
    end
  endtask

  task automatic test_seq_same_cycle();
    int port;
    int unsigned base;
    int unsigned limit;
    logic [31:0] lo;
    logic [31:0] value;
    max_cycles = 300000;
    seq_bring_up(10);
    port = $urandom_range(NUM_INIT - 1);
    lo = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    program_filter(port, 0, FC_EN | FC_ADDR_EN, lo, lo + 32'h3FF, 32'h1, 32'(SEQ_STOP));
    commit_ports(32'(1) << port, 4000);
    traffic_enable(1'b1);
    wait_cycles(500);
    seq_measure_apb();

    // two stages' lines in one cycle complete stage 0 only
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_ext_line(5'h2), 1, 0, SEQ_STOP, 1'b0));
      seq_case_begin("two_stages", offset, 1);
      base = now() + 5;
      seq_two_pulses(5'h1, base, 5'h2, base + offset);
      seq_case_end("two stages' lines", offset, offset > 0);
    end
    begin
      int unsigned at;
      seq_program(0, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, SEQ_STOP, 1'b0));
      seq_case_begin("one_line_two_stages", 0, 1);
      seq_pulse(5'(1 << SEQ_PIN), at);
      wait_cycles(30);
      seq_expect_done(1'b0);
      seq_show("pin in both stages, one edge");
      seq_pulse(5'(1 << SEQ_PIN), at);
      seq_case_end("pin in both stages, second edge", 0, 1'b1);
    end

    // completion on the TIMEOUT-th counted cycle of stage 1
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_ext_line(5'h2), 1, SEQ_CASE_TIMEOUT, SEQ_STOP, 1'b0));
      seq_case_begin("complete_timeout", offset, 1);
      base = now() + 5;
      seq_two_pulses(5'h1, base, 5'h2, base + SEQ_CASE_TIMEOUT + offset);
      seq_case_end("completion and timeout", offset, offset <= 0);
    end

    // restart on the TIMEOUT-th counted cycle, then a read halfway through the next period
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_ext_line(5'h2), 1, SEQ_CASE_TIMEOUT, SEQ_STOP, 1'b1));
      seq_case_begin("restart_timeout", offset, 1);
      base = now() + 5;
      seq_two_pulses(5'h1, base, 5'h1, base + SEQ_CASE_TIMEOUT + offset);
      while (now() < base + SEQ_CASE_TIMEOUT + SEQ_CASE_TIMEOUT / 2) wait_cycles(1);
      seq_expect_done(1'b0);
      seq_show("halfway after the restart");
      seq_case_end("restart and timeout", offset, 1'b0);
    end

    // a stage-0 line in the cycle of the return to stage 0
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      seq_program(0, seq_stage(seq_ext_line(5'h1), 1, 0, 4'h0, 1'b0));
      seq_program(1, seq_stage(seq_ext_line(5'h2), 1, SEQ_CASE_TIMEOUT, SEQ_STOP, 1'b0));
      seq_case_begin("return_event", offset, 1);
      base = now() + 5;
      seq_two_pulses(5'h1, base, 5'h1, base + SEQ_CASE_TIMEOUT + offset);
      wait_cycles(50);
      seq_show("after the return");
      seq_case_end("stage-0 line at the return", offset, 1'b0);
    end

    // a sequenced stop in the merge cycle of a filter trigger: the handshake of cycle h is in the
    // merge in h + 4, a halt edge of cycle c in c + 2
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      seq_program(0, seq_stage(seq_ext_line(5'h4), 1, 0, SEQ_STOP | SEQ_IRQ, 1'b0));
      seq_case_begin("stop_trigger", offset, 0);
      seq_hit_arm(port, lo, lo + 32'h3FF);
      hot_lo = lo;
      hot_hi = lo + 32'h3FF;
      hot_mask = 8'(1 << port);
      hot_pct = 30;
      hot_on = 1'b1;
      limit = cyc + 20000;
      wait (seq_hit_cycle != 0 || cyc >= limit);
      hot_on = 1'b0;
      if (seq_hit_cycle == 0) begin
        fail($sformatf("no command reached the hot range of port %0d", port));
        break;
      end
      seq_raise_at(5'h4, seq_hit_cycle + 2 + offset, 3);
      seq_hit_on = 1'b0;
      $display("seq_same_cycle: filter match at %0d, halt edge in cycle %0d", seq_hit_cycle, seq_hit_cycle + 2 + offset);
      reg_read(ev_reg(port, ND_REG_EV_TRIG_STATUS), value);
      seq_case_end("sequenced stop and filter trigger", offset, 1'b1);

      // Commands steered into the range before the hit pass after the continue and count. The
      // filter is cleared only once they are through, or one of them would fire it again.
      run_state = RUN_ANY;
      wait_cycles(1000);
      reg_write(ev_reg(port, ND_REG_EV_CTRL), 32'h2);
      wait_cycles(50);
      run_state = RUN_FREE;
    end

    // A stage-0 line in the cycle before the arming cycle, in it and after it. The bus carries the
    // arming write three cycles before its PREADY, and the arming cycle follows. Only the first
    // and last offsets have the same outcome whether the halt edge reaches the merge two or three
    // cycles after its change, so the middle one carries no expectation.
    for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
      int unsigned edge0;
      int unsigned done_at;
      int unsigned halt_at;
      seq_program(0, seq_stage(seq_ext_line(5'h2), 1, 0, SEQ_STOP, 1'b0));
      log_cmd($sformatf("MARK same_arm_event_%0d", offset + 1));
      run_state = RUN_ANY;
      seq_block_arm();
      @(posedge clk);
      edge0 = now();
      halt_at = edge0 + 4 + seq_apb_latency - 4 + offset;
      fork
        begin
          wait_cycles(4);
          seq_enable(0);
          done_at = now();
        end
        seq_raise_at(5'h2, halt_at, 3);
      join
      if (done_at - 4 + offset != halt_at)
        fail($sformatf("arming cycle %0d, meant for %0d", done_at - 2, halt_at + 2 - offset));
      wait_cycles(60);
      if (offset != 0) seq_expect_done(offset > 0);
      seq_read_results($sformatf("stage-0 line and the arming cycle, offset %0d", offset));
      seq_block_watch = 1'b0;
      seq_disable();
      seq_clear_status();
      seq_continue();
      run_state = RUN_FREE;
      wait_cycles(100);
    end

    // a sequenced stop in the merge cycle of a continue, with the fabric stopped before or running
    for (int stopped = 0; stopped < 2 && !fail_seen; stopped++) begin
      for (int offset = -1; offset <= 1 && !fail_seen; offset++) begin
        int unsigned edge0;
        int unsigned done_at;
        int unsigned halt_at;
        seq_program(0, seq_stage(seq_ext_line(5'h8), 1, 0, SEQ_STOP, 1'b0));
        if (stopped) begin
          run_state = RUN_ANY;
          reg_write(ND_REG_RC_CMD, 32'h1);
          wait_cycles(30);
        end
        seq_case_begin(stopped ? "stop_continue_stopped" : "stop_continue_running", offset, 0);
        @(posedge clk);
        edge0 = now();
        halt_at = edge0 + 4 + seq_apb_latency - 4 + offset;
        fork
          begin
            wait_cycles(4);
            reg_write(ND_REG_RC_CMD, 32'h2);
            done_at = now();
          end
          seq_raise_at(5'h8, halt_at, 3);
        join
        if (done_at - 4 + offset != halt_at)
          fail($sformatf("continue merged in cycle %0d, meant for %0d", done_at - 2, halt_at + 2 - offset));
        wait_cycles(30);
        reg_read(ND_REG_RC_STOPPED, value);
        seq_case_end(stopped ? "sequenced stop and continue, stopped before" : "sequenced stop and continue, running",
                     offset, 1'b1);
      end
    end
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_halt_pin: halt and pin lines with their stop sources off

  task automatic test_seq_halt_pin();
    int order[$];
    logic [SEQ_EXT_LINES-1:0] line[CLUSTERS];
    int unsigned at;
    max_cycles = 200000;
    seq_bring_up(10);
    for (int k = 0; k < CLUSTERS; k++) order.push_back(k);
    if (seed != 1) order.shuffle();
    foreach (line[k]) line[k] = SEQ_EXT_LINES'(1 << order[k]);
    reg_write(ND_REG_RC_SRC_EN, 32'h0);
    reg_write(ND_REG_RC_HALT_CTRL, 32'($urandom_range(15)) | 32'hF00);
    reg_write(ND_REG_RC_IRQ_EN, 32'h5);
    traffic_enable(1'b1);
    wait_cycles(500);

    seq_program(0, seq_stage(seq_ext_line(line[0]), 1, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_ext_line(line[1] | line[2]), 2, 0, 4'h0, 1'b0));
    seq_program(2, seq_stage(seq_ext_line(line[3]), 1, 0, SEQ_HALT | SEQ_IRQ, 1'b0));
    seq_program(3, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, SEQ_STOP | SEQ_HALT | SEQ_TRACE, 1'b0));

    // a line already high when the sequencer is armed gives no event
    seq_raise_at(line[1], now() + 1, 0);
    wait_cycles(10);
    run_state = RUN_ANY;
    seq_enable(3);
    wait_cycles(30);
    seq_show("armed with one halt line high");
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(30);
    seq_show("pin in stage 0");
    seq_pulse(line[0], at);
    wait_cycles(30);
    seq_show("stage 0 line");
    seq_lower(line[1]);
    wait_cycles(5);
    seq_raise_at(line[1] | line[2], now() + 1, 3);
    wait_cycles(30);
    seq_show("two lines of stage 1 in one cycle");
    seq_pulse(line[2], at);
    wait_cycles(30);
    seq_show("second event of stage 1");
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(30);
    seq_show("pin in stage 2");
    seq_pulse(line[3], at);
    wait_cycles(30);
    seq_read_results("stage 2 done, halt and interrupt");
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(60);
    seq_expect_done(1'b1);
    seq_read_results("stage 3 done on the pin");
    $display("seq_halt_pin: halt lines in stage order %0d %0d %0d %0d", order[0], order[1], order[2], order[3]);
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_resets: functional reset, debug reset and dbg_en low in mid-sequence

  task automatic test_seq_resets();
    int port;
    int unsigned at;
    int unsigned rel;
    int unsigned done;
    bit by_pin;
    logic [31:0] value;
    max_cycles = 300000;
    by_pin = (seed % 2) == 0;
    seq_bring_up(10);
    port = $urandom_range(NUM_INIT - 1);
    program_filter(port, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0);
    commit_ports(32'(1) << port, 4000);

    // armed before a functional reset, completed by the first command after it
    log_cmd("MARK fn_reset");
    seq_program(0, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_port_line(port, 0), 1, 0, SEQ_STOP, 1'b0));
    run_state = RUN_ANY;
    seq_enable(1);
    wait_cycles(20);
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(30);
    seq_show("before the functional reset");
    fn_reset_pulse(10 + $urandom_range(20), rel);
    wait_cycles(20);
    seq_show("after the functional reset");
    seq_block_arm();
    traffic_enable(1'b1);
    for (int w = 0; w < 5000 && seq_block_first == 0; w++) wait_cycles(1);
    if (seq_block_first == 0) fail("no stop within 5,000 cycles of traffic after the functional reset");
    wait_cycles(60);
    seq_expect_done(1'b1);
    seq_read_results("first command after the functional reset");
    seq_block_watch = 1'b0;
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    wait_cycles(500);

    // debug reset in stage 1, with an access waiting through the release
    log_cmd("MARK dbg_reset");
    seq_program(0, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_ext_line(5'h1), 3, 2000, SEQ_STOP, 1'b0));
    run_state = RUN_ANY;
    seq_enable(1);
    wait_cycles(20);
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(10);
    seq_pulse(5'h1, at);
    wait_cycles(30);
    seq_show("before the debug reset");
    set_dbg_rst(1'b0);
    wait_cycles(20 + $urandom_range(20));
    fork
      begin
        if (seed % 2) begin
          timed_read(ND_REG_SEQ_STATUS, value, done);
        end else begin
          reg_write(seq_reg(0, ND_REG_SEQ_MASK_LO), 32'h0000_1234);
          done = now();
        end
      end
    join_none
    wait_cycles(6);
    set_dbg_rst(1'b1);
    rel = now();
    wait fork;
    if (done != rel + 9)
      fail($sformatf("access waiting through the debug reset completed in cycle %0d, expected %0d", done, rel + 9));
    reg_read(ND_REG_SEQ_CTRL, value);
    reg_read(ND_REG_SEQ_STATUS, value);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, value);
    reg_read(ND_REG_SEQ_DONE_TIME_HI, value);
    for (int s = 0; s < ND_SEQ_STAGES; s++) begin
      for (int offset = 0; offset < 24; offset += 4) reg_read(seq_reg(s, 16'(offset)), value);
    end
    reg_read(ND_REG_RC_IRQ_EN, value);
    $display("seq_resets: debug reset released at %0d, waiting %s completed at %0d", rel,
             (seed % 2) ? "read" : "write", done);

    // debug on again and a short sequence
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    reg_write(ND_REG_RC_SRC_EN, 32'h1);
    seq_program(0, seq_stage(seq_ext_line(5'h2), 1, 0, SEQ_STOP, 1'b0));
    seq_enable(0);
    wait_cycles(20);
    seq_pulse(5'h2, at);
    wait_cycles(60);
    seq_expect_done(1'b1);
    seq_read_results("sequence after the debug reset");
    seq_disable();
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    traffic_enable(1'b1);
    wait_cycles(500);

    // dbg_en low in stage 1: back to stage 0 and no count until it returns
    log_cmd("MARK dbg_en");
    seq_program(0, seq_stage(seq_ext_line(5'(1 << SEQ_PIN)), 1, 0, 4'h0, 1'b0));
    seq_program(1, seq_stage(seq_ext_line(5'h1), 3, 0, SEQ_STOP, 1'b0));
    run_state = RUN_ANY;
    seq_enable(1);
    wait_cycles(20);
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(10);
    seq_pulse(5'h1, at);
    wait_cycles(30);
    seq_show("stage 1 with one event");
    for (int round = 0; round < 2 && !fail_seen; round++) begin
      if (by_pin) set_dbgen(1'b0);
      else reg_write(ND_REG_DBG_CTRL, 32'h0);
      wait_cycles(20);
      seq_pulse(5'(1 << SEQ_PIN), at);
      wait_cycles(10);
      seq_pulse(5'h1, at);
      wait_cycles(30);
      seq_show(round ? "done, debug disabled" : "debug disabled");
      if (by_pin) set_dbgen(1'b1);
      else reg_write(ND_REG_DBG_CTRL, 32'h1);
      wait_cycles(30);
      seq_show(round ? "done, debug enabled again" : "debug enabled again");
      if (round == 0) begin
        seq_pulse(5'(1 << SEQ_PIN), at);
        for (int k = 0; k < 3; k++) begin
          wait_cycles(10);
          seq_pulse(5'h1, at);
        end
        wait_cycles(60);
        seq_expect_done(1'b1);
        seq_read_results("done after debug was enabled again");
      end
    end
    seq_read_results("end");
    seq_disable();
    seq_clear_status();
    seq_continue();

    // with EN clear, dbg_en low leaves the stage and count as they are
    log_cmd("MARK dbg_en_disabled");
    run_state = RUN_ANY;
    seq_enable(1);
    wait_cycles(20);
    seq_pulse(5'(1 << SEQ_PIN), at);
    wait_cycles(10);
    seq_pulse(5'h1, at);
    wait_cycles(30);
    seq_show("stage 1 with one event, before disabling");
    seq_disable();
    wait_cycles(20);
    if (by_pin) set_dbgen(1'b0);
    else reg_write(ND_REG_DBG_CTRL, 32'h0);
    wait_cycles(20);
    seq_pulse(5'h1, at);
    wait_cycles(30);
    if (by_pin) set_dbgen(1'b1);
    else reg_write(ND_REG_DBG_CTRL, 32'h1);
    wait_cycles(30);
    seq_expect_done(1'b0);
    seq_show("disabled through a time with debug off");
    seq_enable(1);
    wait_cycles(20);
    seq_show("enabled again");
    seq_disable();
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask

  // ------------------------------------------------------------------
  // seq_tap: the sequencer registers through the TAP window

  task automatic seq_tap_write_status(input logic [15:0] addr, input logic [31:0] data, output bit err);
    bit busy;
    logic [31:0] unused;
    tap_scan(1'b1, 1'b1, addr, data, busy, err, unused);
    tap_scan(1'b0, 1'b0, 16'h0, 32'h0, busy, err, unused);
    log_cmd($sformatf("TAPW %04h %08h %0d", addr, data, {busy, err}));
    if (busy) fail($sformatf("TAP write of %04h returned busy", addr));
  endtask

  // the same registers through the TAP and APB, which must agree while nothing moves them
  task automatic seq_tap_compare(input logic [15:0] addrs[$], input string what);
    logic [31:0] tap_values[$];
    logic [31:0] value;
    bit tap_err;
    tap_read_words(addrs, tap_values, tap_err);
    foreach (addrs[k]) begin
      reg_read(addrs[k], value);
      if (k < tap_values.size() && tap_values[k] != value)
        fail($sformatf("%s: %04h reads %08h through the TAP and %08h through APB", what, addrs[k], tap_values[k], value));
    end
  endtask

  task automatic test_seq_tap();
    logic [63:0] idcode;
    logic [15:0] addrs[$];
    logic [31:0] mask_lo;
    logic [31:0] timeout;
    int unsigned at;
    bit err;
    max_cycles = 300000;
    seq_bring_up(10);
    traffic_enable(1'b1);
    u_jtag.logic_reset();
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, idcode);
    u_jtag.idle(TAP_IDLE);

    // stages written through the TAP while disabled
    log_cmd("MARK tap_writes");
    mask_lo = $urandom();
    timeout = $urandom();
    tap_write(seq_reg(0, ND_REG_SEQ_MASK_EXT), 32'h1);
    tap_write(seq_reg(0, ND_REG_SEQ_COUNT), 32'h2);
    tap_write(seq_reg(1, ND_REG_SEQ_MASK_EXT), 32'h2);
    tap_write(seq_reg(1, ND_REG_SEQ_TIMEOUT), 32'd5000);
    tap_write(seq_reg(1, ND_REG_SEQ_ACTION), 32'(SEQ_STOP | SEQ_IRQ) | (32'h1 << ND_SEQ_ACTION_RESTART));
    tap_write(seq_reg(2, ND_REG_SEQ_MASK_LO), mask_lo);
    tap_write(seq_reg(3, ND_REG_SEQ_TIMEOUT), timeout);
    for (int s = 0; s < ND_SEQ_STAGES; s++) begin
      for (int offset = 0; offset < 24; offset += 4) addrs.push_back(seq_reg(s, 16'(offset)));
    end
    seq_tap_compare(addrs, "stages");

    // armed through the TAP, then refused writes
    log_cmd("MARK tap_armed");
    run_state = RUN_ANY;
    tap_write(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b1, 1'b0, 1));
    seq_last = 1;
    wait_cycles(20);
    addrs.delete();
    addrs.push_back(ND_REG_SEQ_CTRL);
    addrs.push_back(ND_REG_SEQ_STATUS);
    seq_tap_compare(addrs, "armed");
    seq_tap_write_status(seq_reg(0, ND_REG_SEQ_COUNT), 32'h9, err);
    if (!err) fail("TAP write of SEQ_COUNT(0) accepted while the sequencer is enabled");
    seq_tap_write_status(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, 3), err);
    if (!err) fail("TAP write of SEQ_CTRL with a new LAST accepted while the sequencer is enabled");
    addrs.delete();
    addrs.push_back(seq_reg(0, ND_REG_SEQ_COUNT));
    addrs.push_back(ND_REG_SEQ_CTRL);
    seq_tap_compare(addrs, "after refused writes");

    // the sequence runs to done
    log_cmd("MARK tap_sequence");
    seq_pulse(5'h1, at);
    wait_cycles(20);
    seq_pulse(5'h1, at);
    wait_cycles(20);
    seq_pulse(5'h2, at);
    wait_cycles(60);
    seq_expect_done(1'b1);
    addrs.delete();
    addrs.push_back(ND_REG_SEQ_STATUS);
    addrs.push_back(ND_REG_SEQ_DONE_TIME_LO);
    addrs.push_back(ND_REG_SEQ_DONE_TIME_HI);
    seq_tap_compare(addrs, "done");
    seq_read_results("done");

    // the bus cycle of a TAP write is known only to some hundred cycles, so nothing moves before it
    wait_cycles(600);
    seq_tap_write_status(ND_REG_SEQ_CTRL, seq_ctrl_word(1'b0, 1'b0, 1), err);
    if (err) fail("TAP write of SEQ_CTRL that clears EN and keeps LAST was refused");
    addrs.delete();
    addrs.push_back(ND_REG_SEQ_CTRL);
    seq_tap_compare(addrs, "disabled");
    seq_clear_status();
    seq_continue();
    run_state = RUN_FREE;
    traffic_drain(6000);
  endtask
