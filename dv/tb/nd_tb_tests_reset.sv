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

  // Run control must not move between edges after a debug reset is asserted. The models only
  // change at rising edges, so any change of these signals inside the cycle comes from the block.
  bit mid_cycle_watch = 1'b0;
  always @(a_m_awvalid or a_m_wvalid or a_m_arvalid or a_s_awready or a_s_wready or a_s_arready) begin
    if (mid_cycle_watch) fail("shell VALID or READY changed between clock edges after the debug reset was asserted");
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

  // One functional reset with both pin changes inside a cycle. Every initiator offers a command
  // into the hot range from the release on, so the first cycle after release carries traced work.
  task automatic fn_reset_edge_pulse(input logic [31:0] hot_base);
    init_cfg_t saved[NUM_INIT];
    int unsigned saved_noc_ready;
    int offset;
    int hold;
    int unsigned release_cycle;
    int unsigned first;
    logic [P-1:0] driven;

    offset = edge_offset();
    fn_rst_at(1'b0, offset);
    #1;
    driven = shell_driven();
    if (driven != '0)
      fail($sformatf("ports %04h still drive VALID or READY 1 ps after fn_rst_n fell %0d ps past the edge", driven,
                     offset));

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
    edge_releases++;

    // commands in the first cycle after release
    wait_cycles(3);
    first = $countones((a_m_awvalid & a_m_awready) | (a_m_arvalid & a_m_arready));
    edge_first_cmds += first;
    hot_on = 1'b0;
    foreach (saved[i]) init_cfg[i] = saved[i];
    noc_ready_pct = saved_noc_ready;
    $display("fn_reset_edge: reset held %0d cycles, released %0d ps into cycle %0d, %0d commands in the first cycle after",
             hold, offset, release_cycle, first);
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
    $display("fn_reset_edge: %0d port-cycles checked quiet, %0d VALID or READY held off by the shells, %0d commands in the first cycle after %0d releases",
             fn_quiet_checks, fn_held_offers, edge_first_cmds, edge_releases);
    if (fn_held_offers == 0) fail("the models never raised VALID or READY during a functional reset");
    if (edge_first_cmds == 0) fail("no command was accepted in the first cycle after any release");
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

    // block bits hold until the edge, nothing is withheld after it
    dbg_rst_n = 1'b0;
    log_cmd("RST DBG 0");
    mid_cycle_watch = 1'b1;
    #(CLK_PERIOD_PS - offset - 1);
    mid_cycle_watch = 1'b0;
    @(posedge clk);
    #1;
    run_state = RUN_FREE;

    hold = 3 + $urandom_range(9);
    wait_cycles(hold);
    offset = edge_offset();
    dbg_rst_at(1'b1, offset);
    release_cycle = now();

    // setup phase in the first cycle after release, PREADY after three wait states
    addr = stopped ? ND_REG_RC_STOPPED : ND_REG_TIME_LO;
    @(posedge clk);
    timed_read(addr, value, done);
    if (done != release_cycle + 6)
      fail($sformatf("read of %04h set up in the first cycle after the debug reset completed in cycle %0d, expected %0d",
                     addr, done, release_cycle + 6));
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
