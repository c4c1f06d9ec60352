// Reset tests of tb_top with the reset pins moved between clock edges (included in the module body)

  localparam int CLK_PERIOD_PS = 2 * CLK_HALF_PS;

  int unsigned edge_first_cmds = 0;
  int unsigned edge_releases = 0;
  int unsigned edge_carried_valids = 0;

  // somewhere strictly inside the cycle, never on the falling edge the other tests use
  function automatic int edge_offset();
    int offset;
    offset = $urandom_range(CLK_PERIOD_PS - 2, 1);
    if (offset == CLK_HALF_PS) offset++;
    return offset;
  endfunction

  task automatic fn_rst_at(input logic level, input int offset);
    @(posedge clk);
    #(offset);
    fn_rst_n = level;
    log_cmd($sformatf("RST FN %0d", level));
  endtask

  task automatic dbg_rst_at(input logic level, input int offset);
    @(posedge clk);
    #(offset);
    dbg_rst_n = level;
    log_cmd($sformatf("RST DBG %0d", level));
    if (level) dbg_release = now();
  endtask

  // VALID and READY the shells drive on copy A, per port
  function automatic logic [P-1:0] shell_driven();
    return a_m_awvalid | a_m_wvalid | a_m_arvalid | a_s_bvalid | a_s_rvalid | a_s_awready | a_s_wready |
        a_s_arready | a_m_bready | a_m_rready;
  endfunction

  // request channels with VALID raised downstream and no READY, per port
  function automatic logic [P-1:0] downstream_waiting();
    return (a_m_awvalid & ~a_m_awready) | (a_m_wvalid & ~a_m_wready) | (a_m_arvalid & ~a_m_arready);
  endfunction

  // transactions open at each port of copy A, from commands and last responses
  int open_at_port[P];
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (!fn_sync2) begin
        open_at_port[p] = 0;
      end else begin
        open_at_port[p] += int'(a_m_awvalid[p] && a_m_awready[p]) + int'(a_m_arvalid[p] && a_m_arready[p]);
        open_at_port[p] -= int'(a_m_bvalid[p] && a_m_bready[p]) + int'(a_m_rvalid[p] && a_m_rready[p] && a_m_rlast[p]);
      end
    end
  end

  function automatic bit on_edge();
    return (($time - CLK_HALF_PS) % CLK_PERIOD_PS) == 0;
  endfunction

  // Run control must not move between edges around a debug reset. The models only change at
  // rising edges, so any change of these signals inside the cycle comes from the block.
  bit mid_cycle_watch = 1'b0;
  always @(a_m_awvalid or a_m_wvalid or a_m_arvalid or a_s_awready or a_s_wready or a_s_arready) begin
    if (mid_cycle_watch && !on_edge())
      fail("shell VALID or READY changed between clock edges around a debug reset");
  end

  // ------------------------------------------------------------------
  // traced filters on every port

  localparam logic [31:0] EDGE_HOT_SPAN = 32'h3FF;

  // filter 0 part of one target window, filter 1 data compare (some ports), filter 2 untraced
  // reads, filter 3 the hot range
  task automatic edge_filters(input logic [31:0] hot_base);
    string data_ports;
    data_ports = "";
    for (int p = 0; p < P; p++) begin
      int target;
      bit with_data;
      logic [31:0] base;
      logic [31:0] trace;
      logic [31:0] ctrl;
      target = (p >= 8) ? p - 8 : $urandom_range(NUM_TARGETS - 1);
      base = {1'b0, 3'(target), 28'h0};
      program_filter(p, 0, FC_EN | FC_ADDR_EN, base + 32'(2048 * $urandom_range(3)), base + 32'(2048 * $urandom_range(7, 4)) - 1,
                     32'd0, 32'h0);

      with_data = $urandom_range(1);
      if (with_data) begin
        target = $urandom_range(NUM_TARGETS - 1);
        base = {1'b0, 3'(target), 28'h0};
        ctrl = FC_EN | FC_ADDR_EN | FC_DATA_EN | FC_DIR_EN | ($urandom_range(1) ? FC_DIR_WRITE : 32'h0);
        reg_write(flt_reg(p, 1, ND_REG_FLT_DATA_LO), 32'($urandom_range(15)));
        reg_write(flt_reg(p, 1, ND_REG_FLT_DATA_HI), 32'h0);
        reg_write(flt_reg(p, 1, ND_REG_FLT_MASK_LO), 32'h0000_000F);
        reg_write(flt_reg(p, 1, ND_REG_FLT_MASK_HI), 32'h0);
        program_filter(p, 1, ctrl, base, base + 32'h3FFF, 32'd0, 32'h0);
        data_ports = {data_ports, $sformatf(" %0d", p)};
      end

      program_filter(p, 2, FC_EN | FC_DIR_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      program_filter(p, 3, FC_EN | FC_ADDR_EN, hot_base, hot_base + EDGE_HOT_SPAN, 32'd0, 32'h0);
      trace = 32'h9 | (with_data ? 32'h2 : 32'h0) | ($urandom_range(1) ? 32'h10 : 32'h0);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), trace);
    end
    $display("%s: data compare on ports%s", test_name, data_ports);
  endtask

  // ------------------------------------------------------------------
  // fn_reset_edge

  // commands accepted in the first open cycle after the last release (log cycle c + 3)
  int unsigned open_cycle = 0;
  int unsigned open_cycle_cmds = 0;
  always @(posedge clk) begin
    if (open_cycle != 0 && now() == open_cycle)
      open_cycle_cmds = $countones((a_m_awvalid & a_m_awready) | (a_m_arvalid & a_m_arready));
  end

  // the block's side of every port 1 ps after the fall (the sink port runs on to edge 2)
  task automatic fall_quiet_check(input int fall_offset);
    logic [P-1:0] driven;
    #1;
    driven = shell_driven();
    if (driven != '0)
      fail($sformatf("ports %04h still drive VALID or READY 1 ps after fn_rst_n fell %0d ps past the edge", driven,
                     fall_offset));
  endtask

  // Holds and releases a reset whose fall is already applied. Every initiator offers a command into
  // the hot range from the release on, so the first open cycle carries traced work. With with_access
  // a register read is set up in the cycle after release and must end four cycles later.
  task automatic fn_reset_edge_release(input logic [31:0] hot_base, input bit with_access, output int unsigned first);
    init_cfg_t saved[NUM_INIT];
    int unsigned saved_noc_ready;
    int offset;
    int hold;
    int unsigned release_cycle;
    int unsigned done;
    logic [15:0] addr;
    logic [31:0] value;

    // offers ready for the release
    foreach (saved[i]) saved[i] = init_cfg[i];
    saved_noc_ready = noc_ready_pct;
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 100;
      init_cfg[i].valid_pct = 100;
    end
    noc_ready_pct = 100;
    hot_lo = hot_base;
    hot_hi = hot_base + EDGE_HOT_SPAN;
    hot_mask = 8'hFF;
    hot_pct = 100;
    hot_on = 1'b1;

    hold = 3 + $urandom_range(9);
    wait_cycles(hold);
    offset = edge_offset();
    fn_rst_at(1'b1, offset);
    release_cycle = now();
    open_cycle = release_cycle + 3;
    open_cycle_cmds = 0;
    edge_releases++;

    // register read and first commands, then the traffic as before
    addr = edge_releases % 2 ? ND_REG_TIME_LO : ND_REG_RC_PORT_EN;
    fork
      begin
        wait_cycles(4);
        hot_on = 1'b0;
        foreach (saved[i]) init_cfg[i] = saved[i];
        noc_ready_pct = saved_noc_ready;
      end
      if (with_access) begin
        @(posedge clk);
        timed_read(addr, value, done);
        if (done != release_cycle + 8)
          fail($sformatf("read of %04h set up in the cycle after the functional reset completed in cycle %0d, expected %0d",
                         addr, done, release_cycle + 8));
      end
    join
    if (!with_access) @(posedge clk);
    first = open_cycle_cmds;
    edge_first_cmds += first;
    $display("%s: reset held %0d cycles, released %0d ps into cycle %0d, %0d commands in the first open cycle",
             test_name, hold, offset, release_cycle, first);
  endtask

  // One functional reset with both pin changes inside a cycle.
  task automatic fn_reset_edge_pulse(input logic [31:0] hot_base);
    int offset;
    int unsigned first;
    offset = edge_offset();
    fn_rst_at(1'b0, offset);
    fall_quiet_check(offset);
    fn_reset_edge_release(hot_base, 1'b0, first);
  endtask

  task automatic test_fn_reset_edge();
    logic [31:0] stop_mask;
    logic [31:0] status;
    logic [31:0] wrptr;
    logic [31:0] words;
    logic [31:0] hot_base;
    logic [31:0] loss_sum;
    logic [31:0] value;
    logic [63:0] buf_words[$];
    int resets;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 5;
      init_cfg[i].max_len = 16;
    end
    start_up(1'b0);
    run_state = RUN_FREE;
    model_rst_skew = 1'b1;
    fn_offer_on = 1'b1;

    // trace set up before traffic, part of the ports stoppable
    hot_base = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    edge_filters(hot_base);
    commit_ports(32'hFFFF, 4000);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);
    stop_mask = 32'($urandom_range(16'hFFFE, 1));
    reg_write(ND_REG_RC_PORT_EN, stop_mask);
    traffic_enable(1'b1);

    // resets alternately while running and with the stoppable ports stopped
    resets = 4 + $urandom_range(1);
    log_cmd("MARK fn_reset_edge");
    for (int k = 0; k < resets; k++) begin
      bit stopped;
      stopped = k % 2 == 1;
      wait_cycles(300 + $urandom_range(400));
      if (stopped) begin
        run_state = RUN_ANY;
        reg_write(ND_REG_RC_CMD, 32'h1);
        wait_cycles(20 + $urandom_range(80));
      end
      fn_reset_edge_pulse(hot_base);
      wait_cycles(100 + $urandom_range(200));
      if (stopped) continue_fabric(20);
    end

    // drain and read back
    traffic_drain(4000);
    wait_cycles(500);
    sink_disable(status);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    if (status[4]) fail($sformatf("buffer wrapped (%0d words), the test needs less traffic", words));
    sink_read_buffer(wrptr, buf_words);
    loss_sum = 0;
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), value);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), value);
      loss_sum += value;
    end

    $display("fn_reset_edge: %0d resets, stoppable ports %04h, %0d words traced, %0d records lost in all",
             resets, stop_mask, wrptr, loss_sum);
    $display("fn_reset_edge: %0d port-cycles checked quiet at the edges and %0d mid-cycle, %0d and %0d VALID or READY held off by the shells, %0d commands in the first open cycle after %0d releases",
             fn_quiet_checks, fn_mid_checks, fn_held_offers, fn_mid_offers, edge_first_cmds, edge_releases);
    if (fn_held_offers == 0) fail("the models never raised VALID or READY during a functional reset");
    if (edge_first_cmds == 0) fail("no command was accepted in the first open cycle after any release");
  endtask

  // ------------------------------------------------------------------
  // dbg_reset_edge

  // One debug reset with both pin changes inside a cycle and a register read set up in the first
  // cycle after release. When stopped, it waits for a VALID raised downstream and not accepted.
  task automatic dbg_reset_edge_pulse(input bit stopped);
    int offset;
    int hold;
    int unsigned release_cycle;
    int unsigned done;
    logic [P-1:0] waiting;
    logic [31:0] value;
    logic [15:0] addr;

    offset = edge_offset();
    waiting = '0;
    for (int w = 0; w < 4000; w++) begin
      @(posedge clk);
      #(offset);
      waiting = downstream_waiting();
      if (!stopped || waiting != '0) break;
    end
    if (stopped && waiting == '0) begin
      fail("no VALID waited downstream of a stopped port within 4000 cycles");
      return;
    end
    edge_carried_valids += $countones(waiting);

    // a stop stays in force through cycle 1 and nothing is withheld from cycle 2
    dbg_rst_n = 1'b0;
    log_cmd("RST DBG 0");
    mid_cycle_watch = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    run_state = RUN_FREE;

    hold = 3 + $urandom_range(9);
    wait_cycles(hold);
    offset = edge_offset();
    dbg_rst_at(1'b1, offset);
    release_cycle = now();

    // Setup phase in the first cycle after release. The bus request side leaves the reset at edge
    // L+3, so PREADY comes seven cycles later.
    addr = stopped ? ND_REG_RC_STOPPED : ND_REG_TIME_LO;
    @(posedge clk);
    timed_read(addr, value, done);
    mid_cycle_watch = 1'b0;
    if (done != release_cycle + 9)
      fail($sformatf("read of %04h set up in the first cycle after the debug reset completed in cycle %0d, expected %0d",
                     addr, done, release_cycle + 9));
    if (stopped && value != 0) fail($sformatf("RC_STOPPED %08h after the debug reset", value));
    if (!stopped && value > 4) fail($sformatf("TIME_LO %0d in the first access after the debug reset", value));
    $display("dbg_reset_edge: %s, ports %04h waiting downstream, held %0d cycles, released %0d ps into cycle %0d, %04h read %08h",
             stopped ? "stopped" : "running", waiting, hold, offset, release_cycle, addr, value);
  endtask

  task automatic test_dbg_reset_edge();
    logic [31:0] status;
    logic [31:0] wrptr;
    logic [31:0] words;
    logic [31:0] hot_base;
    logic [31:0] value;
    logic [63:0] buf_words[$];
    int stops;
    int held;
    int held_open;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 8;
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].ready_pct = 30;
    noc_ready_pct = 40;
    start_up(1'b0);
    run_state = RUN_FREE;
    traffic_enable(1'b1);
    wait_cycles(1000);

    // debug resets at beat-granularity stops, then one while running
    log_cmd("MARK dbg_reset_edge");
    stops = 2 + $urandom_range(1);
    for (int k = 0; k <= stops; k++) begin
      bit stopped;
      stopped = k < stops;
      reg_write(ND_REG_DBG_CTRL, 32'h1);
      if (stopped) begin
        run_state = RUN_ANY;
        reg_write(ND_REG_RC_CMD, 32'h1);
        wait_cycles(2);
        run_state = RUN_STOPPED;
        wait_cycles(10 + $urandom_range(60));
      end else begin
        held = $urandom_range(NUM_TARGETS - 1);
        tgt_hold[held] = 1'b1;
        wait_cycles(300 + $urandom_range(500));
        held_open = open_at_port[NUM_INIT+held];
        if (held_open == 0) fail($sformatf("nothing open at held port %0d before the debug reset", NUM_INIT + held));
      end
      dbg_reset_edge_pulse(stopped);
      wait_cycles(50 + $urandom_range(200));
    end
    if (edge_carried_valids == 0) fail("no VALID was waiting downstream at any debug reset");

    // One target held its responses through the last reset, so commands issued before it are
    // still open when trace is committed. Their responses must pair as before, or the commit of
    // that port would land early and the records after it would differ.
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 3;
    hot_base = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    edge_filters(hot_base);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);
    reg_write(ND_REG_COMMIT, 32'hFFFF);
    wait_cycles(200);
    tgt_hold[held] = 1'b0;
    commit_ports(32'hFFFF, 20000);
    wait_cycles(3000);

    traffic_drain(4000);
    wait_cycles(500);
    sink_disable(status);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    if (status[4]) fail($sformatf("buffer wrapped (%0d words), the test needs less traffic", words));
    sink_read_buffer(wrptr, buf_words);
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), value);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), value);
    end
    $display("dbg_reset_edge: %0d debug resets, %0d VALIDs waiting downstream at the stopped ones, %0d open at held port %0d, %0d words traced after",
             stops + 1, edge_carried_valids, held_open, NUM_INIT + held, wrptr);
  endtask

  // ------------------------------------------------------------------
  // fn_reset_edge_dir and fn_reset_edge_clear: the fall placed around a chosen event

  localparam logic [31:0] EDGE_RING_BASE = 32'h2000_0000;
  localparam int EDGE_RING_LOG2 = 20;
  localparam logic [31:0] EDGE_SNK_ENABLE = 32'h1;
  localparam logic [31:0] EDGE_SNK_MEMORY = 32'h2;
  localparam logic [31:0] EDGE_SNK_CLEAR = 32'h8;

  // Delay of the fall from now, which is an edge or skew ps after it. The event's own edge is lead
  // edges ahead and becomes edge pos of the reset (1, 0, -1 and so on). An early fall comes just
  // after the edge before edge 0, a late one just before edge 0.
  function automatic int edge_fall_ps(input int lead, input int pos, input bit early, input int skew);
    int delta;
    delta = 2 + $urandom_range(30);
    return (lead - pos - 1) * CLK_PERIOD_PS + (early ? delta : CLK_PERIOD_PS - delta) - skew;
  endfunction

  function automatic int cycle_offset();
    return int'(($time - CLK_HALF_PS) % CLK_PERIOD_PS);
  endfunction

  task automatic edge_fall_now(output int offset);
    fn_rst_n = 1'b0;
    log_cmd("RST FN 0");
    offset = cycle_offset();
    fall_quiet_check(offset);
  endtask

  // Returns at the edge of the next B or last R handshake (kind 0) or command handshake (kind 1) on
  // any port. Its completion or match leaves the monitor two edges later.
  task automatic wait_port_event(input int kind, output int port);
    port = -1;
    for (int w = 0; w < 20000; w++) begin
      logic [P-1:0] hit;
      @(posedge clk);
      if (kind == 0) hit = (a_m_bvalid & a_m_bready) | (a_m_rvalid & a_m_rready & a_m_rlast);
      else hit = (a_m_awvalid & a_m_awready) | (a_m_arvalid & a_m_arready);
      for (int p = 0; p < P; p++) if (hit[p] && port < 0) port = p;
      if (port >= 0) return;
    end
    fail($sformatf("no %s handshake on any port for 20000 cycles", kind == 0 ? "B or last R" : "AW or AR"));
  endtask

  // Returns 1 ps after the edge before a B (response) or W handshake on the sink port. The writer
  // takes the response into its debug-domain state at the edge after the handshake.
  task automatic wait_sink_event(input bit response);
    for (int w = 0; w < 20000; w++) begin
      @(posedge clk);
      #1;
      if (response ? (snk_bvalid && snk_bready) : (snk_wvalid && snk_wready)) return;
    end
    fail($sformatf("no %s handshake on the sink port for 20000 cycles", response ? "B" : "W"));
  endtask

  // transaction records of every port in a stream of whole blocks
  function automatic void count_records(input logic [63:0] words[$], output int unsigned recs[P]);
    int unsigned idx;
    foreach (recs[p]) recs[p] = 0;
    idx = 0;
    while (idx < words.size()) begin
      logic [63:0] h;
      h = words[idx];
      if (h == 64'h0) begin
        idx++;
        continue;
      end
      if (h[3:0] == ND_REC_COMPACT || h[3:0] == ND_REC_FULL) recs[h[7:4]]++;
      idx += h[9:8] + 1;
    end
  endfunction

  // filter 0 traces every command, filter 3 the hot range, filter 2 counts writes untraced
  task automatic edge_trace_all(input logic [31:0] hot_base);
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      program_filter(p, 2, FC_EN | FC_DIR_EN | FC_DIR_WRITE, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      program_filter(p, 3, FC_EN | FC_ADDR_EN, hot_base, hot_base + EDGE_HOT_SPAN, 32'd0, 32'h0);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), 32'h9 | ($urandom_range(1) ? 32'h10 : 32'h0));
    end
    commit_ports(32'hFFFF, 4000);
  endtask

  task automatic edge_traffic_start();
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 1;
      init_cfg[i].max_len = 8;
    end
    start_up(1'b0);
    run_state = RUN_FREE;
    model_rst_skew = 1'b1;
    fn_offer_on = 1'b1;
  endtask

  task automatic test_fn_reset_edge_dir();
    string names[4] = '{"completion leaving the monitor", "command match leaving the monitor", "sink B response",
                        "sink W beat"};
    logic [31:0] hot_base;
    logic [31:0] status;
    logic [31:0] wrptr;
    logic [31:0] words;
    logic [31:0] loss[P];
    logic [31:0] match_count[P];
    logic [31:0] value;
    logic [63:0] ring[$];
    int unsigned recs[P];
    int unsigned resets;
    int unsigned records_all;
    int unsigned loss_all;
    max_cycles = 600000;
    edge_traffic_start();
    hot_base = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    edge_trace_all(hot_base);
    reg_write(ND_REG_SNK_RING_BASE, EDGE_RING_BASE);
    reg_write(ND_REG_SNK_RING_SIZE, 32'(EDGE_RING_LOG2));
    reg_write(ND_REG_SNK_SHARE, 32'd1023);
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_CLEAR | EDGE_SNK_MEMORY);
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_ENABLE | EDGE_SNK_MEMORY);
    traffic_enable(1'b1);
    wait_cycles(2000);

    // every event at edge 1, 0 and -1 of a reset, with an early and a late fall
    log_cmd("MARK fn_reset_edge_dir");
    resets = 0;
    for (int kind = 0; kind < 4 && !fail_seen; kind++) begin
      for (int pos = 1; pos >= -1; pos--) begin
        for (int early = 1; early >= 0; early--) begin
          int port;
          int offset;
          int unsigned first;
          port = -1;
          if (kind < 2) begin
            wait_port_event(kind, port);
            #(edge_fall_ps(2, pos, early, 0));
          end else begin
            wait_sink_event(kind == 2);
            #(edge_fall_ps(2, pos, early, 1));
          end
          edge_fall_now(offset);
          resets++;
          $display("fn_reset_edge_dir: %s%s at edge %0d of the reset, fall %0d ps after edge %0d (%s)", names[kind],
                   port >= 0 ? $sformatf(" on port %0d", port) : "", pos, offset, now() - 1, early ? "early" : "late");
          fn_reset_edge_release(hot_base, 1'b1, first);
          if (first == 0) fail($sformatf("no command in the first open cycle after reset %0d", resets));
          wait_cycles(150 + $urandom_range(150));
        end
      end
    end

    // drain, write out the open burst, then the ring, the counters and the matches
    log_cmd("MARK drain");
    traffic_drain(4000);
    wait_cycles(1000);
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_MEMORY);
    wait_sink_idle(20000);
    reg_read(ND_REG_SNK_STATUS, status);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    if (wrptr % 128 != 0) fail($sformatf("SNK_WRPTR %08h is not at a burst end after disable", wrptr));
    if (words != wrptr / 8) fail($sformatf("SNK_WORDS %0d, SNK_WRPTR %0d bytes", words, wrptr));
    if (status[3]) fail("sink reports an error response, the memory gave none");

    // the model compares FN_LOSS only once the sink port has been quiet for 64 cycles
    wait_cycles(100);
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), value);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), loss[p]);
      reg_read(ev_reg(p, ND_REG_EV_MATCH), match_count[p]);
    end
    for (int unsigned i = 0; i < wrptr / 8; i++) begin
      logic [31:0] a;
      a = EDGE_RING_BASE + 32'(i) * 8;
      ring.push_back(ddr_mem.exists(a[31:3]) ? ddr_mem[a[31:3]] : 64'h0);
      $fdisplay(fd_trace, "MEM %0h %016h", i, ring[i]);
    end

    // filter 0 matches every command once, and each one ends as a record or a loss
    count_records(ring, recs);
    records_all = 0;
    loss_all = 0;
    for (int p = 0; p < P; p++) begin
      records_all += recs[p];
      loss_all += loss[p];
      if (recs[p] + loss[p] != match_count[p])
        fail($sformatf("port %0d: %0d records plus FN_LOSS %0d, EV_MATCH[0] %0d", p, recs[p], loss[p], match_count[p]));
    end
    $display("fn_reset_edge_dir: %0d resets, %0d words in the ring, %0d records and %0d losses for %0d matches",
             resets, words, records_all, loss_all, records_all + loss_all);
    $display("fn_reset_edge_dir: %0d port-cycles checked quiet at the edges and %0d mid-cycle, %0d and %0d VALID or READY held off by the shells, %0d commands in the first open cycles",
             fn_quiet_checks, fn_mid_checks, fn_held_offers, fn_mid_offers, edge_first_cmds);
  endtask

  // One error response from the memory with the fall around its handshake, as for an ordinary
  // response. Returns whether the response was taken before the fall.
  task automatic sink_error_reset(input int pos, input bit early, input logic [31:0] hot_base, output bit taken);
    int unsigned first;
    int offset;
    bit raised;
    raised = 1'b0;
    ddr_bresp = 2'b10;
    for (int w = 0; w < 20000 && !raised; w++) begin
      @(posedge clk);
      #1;
      raised = snk_bvalid && snk_bresp[1];
    end
    ddr_bresp = 2'b00;
    if (!raised) begin
      fail("the memory raised no error response within 20000 cycles");
      taken = 1'b0;
      return;
    end
    for (int w = 0; w < 20000 && !(snk_bvalid && snk_bready); w++) begin
      @(posedge clk);
      #1;
    end
    taken = pos <= 2;
    #(edge_fall_ps(2, pos, early, 1));
    edge_fall_now(offset);
    $display("fn_reset_edge_clear: error response at edge %0d of the reset, fall %0d ps after edge %0d (%s)", pos,
             offset, now() - 1, early ? "early" : "late");
    fn_reset_edge_release(hot_base, 1'b1, first);
  endtask

  task automatic test_fn_reset_edge_clear();
    int rounds = 10;
    int latency;
    int unsigned e0;
    int unsigned errors;
    logic [31:0] hot_base;
    logic [31:0] value;
    logic [31:0] status;
    max_cycles = 600000;
    edge_traffic_start();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 3;
    hot_base = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    edge_trace_all(hot_base);
    reg_write(ND_REG_SNK_SHARE, 32'd1023);
    traffic_enable(1'b1);

    // PREADY cycle of a write on the idle bus, counted from the edge it is called at
    @(posedge clk);
    e0 = now();
    reg_write(ND_REG_SNK_POST_TRIG, 32'd2048);
    latency = int'(now() - e0);

    log_cmd("MARK fn_reset_edge_clear");
    errors = 0;
    for (int r = 0; r < rounds && !fail_seen; r++) begin
      int pos;
      bit early;
      bit taken;
      int fall_offset;
      int unsigned first;
      logic [31:0] base;
      int size_log2;
      pos = 2 - (r % 10) / 2;
      early = r % 2 == 0;
      size_log2 = 12 + r % 4;
      base = EDGE_RING_BASE + 32'(r) * 32'h0010_0000;
      reg_write(ND_REG_SNK_RING_BASE, base);
      reg_write(ND_REG_SNK_RING_SIZE, 32'(size_log2));

      // The CLEAR acts at the edge that starts the second cycle before PREADY. It is issued three
      // cycles from now, so that edge is latency edges ahead.
      @(posedge clk);
      fork
        begin
          wait_cycles(3);
          reg_write(ND_REG_SNK_CTRL, EDGE_SNK_CLEAR | EDGE_SNK_MEMORY);
        end
        begin
          #(edge_fall_ps(latency, pos, early, 0));
          edge_fall_now(fall_offset);
        end
      join
      $display("fn_reset_edge_clear: round %0d, CLEAR at edge %0d of the reset, fall %0d ps into its cycle, ring %08h of 2^%0d bytes",
               r, pos, fall_offset, base, size_log2);
      fn_reset_edge_release(hot_base, 1'b1, first);
      wait_cycles(20);

      // a CLEAR resets the pointers, the count, the error address and every status bit
      reg_read(ND_REG_SNK_WRPTR, value);
      if (value != 0) fail($sformatf("round %0d: SNK_WRPTR %08h after the CLEAR", r, value));
      reg_read(ND_REG_SNK_WORDS, value);
      if (value != 0) fail($sformatf("round %0d: SNK_WORDS %0d after the CLEAR", r, value));
      reg_read(ND_REG_SNK_ERR_ADDR, value);
      if (value != 0) fail($sformatf("round %0d: SNK_ERR_ADDR %08h after the CLEAR", r, value));
      reg_read(ND_REG_SNK_STATUS, status);
      if (status != 32'h80) fail($sformatf("round %0d: SNK_STATUS %08h after the CLEAR, expected 00000080", r, status));

      // capture, in odd rounds with one error response
      reg_write(ND_REG_SNK_CTRL, EDGE_SNK_ENABLE | EDGE_SNK_MEMORY);
      wait_cycles(1500 + $urandom_range(1000));
      taken = 1'b0;
      if (r % 2 == 1) begin
        int error_pos[5] = '{0, 0, -1, -1, 1};
        sink_error_reset(error_pos[(r / 2) % 5], (r / 2) % 5 % 2 == 0, hot_base, taken);
        errors += taken;
      end
      wait_cycles(300);
      reg_write(ND_REG_SNK_CTRL, EDGE_SNK_MEMORY);
      wait_sink_idle(20000);
      reg_read(ND_REG_SNK_STATUS, status);
      reg_read(ND_REG_SNK_WRPTR, value);
      reg_read(ND_REG_SNK_WORDS, value);
      if (!taken && value == 0) fail($sformatf("round %0d: no burst acknowledged", r));
      reg_read(ND_REG_SNK_ERR_ADDR, value);
      if (status[3] != taken)
        fail($sformatf("round %0d: SNK_STATUS.ERROR %0d, error response %s", r, status[3], taken ? "taken" : "not taken"));
      if (taken && (value & ~((32'd1 << size_log2) - 1)) != base)
        fail($sformatf("round %0d: SNK_ERR_ADDR %08h outside the ring at %08h", r, value, base));
    end
    $display("fn_reset_edge_clear: %0d CLEARs with a functional reset around them, %0d error responses taken", rounds,
             errors);
    $display("fn_reset_edge_clear: %0d port-cycles checked quiet at the edges and %0d mid-cycle, %0d commands in the first open cycles",
             fn_quiet_checks, fn_mid_checks, edge_first_cmds);
    if (errors == 0) fail("no error response was taken");
  endtask
