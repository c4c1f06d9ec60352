// Sink memory port across functional and debug resets (included in the module body)

  localparam logic [31:0] SP_RING_BASE = 32'h3000_0000;
  localparam int SP_RING_LOG2 = 20;
  localparam int SP_READY_PCT = 50;
  localparam int SP_EVENT_AW = 0;
  localparam int SP_EVENT_W = 1;
  localparam int SP_EVENT_B = 2;

  function automatic string sp_event_name(input int kind);
    return (kind == SP_EVENT_AW) ? "AW" : (kind == SP_EVENT_W) ? "W" : "B";
  endfunction

  // sink port handshakes by log cycle
  bit sp_log_on = 1'b0;
  int unsigned sp_aw_edges[$];
  int unsigned sp_w_edges[$];
  int unsigned sp_b_edges[$];

  always @(posedge clk) begin
    if (sp_log_on) begin
      if (snk_awvalid && snk_awready) sp_aw_edges.push_back(now());
      if (snk_wvalid && snk_wready) sp_w_edges.push_back(now());
      if (snk_bvalid && snk_bready) sp_b_edges.push_back(now());
    end
  end

  function automatic bit sp_taken(input int kind, input int unsigned edge_cycle);
    int unsigned found[$];
    case (kind)
      SP_EVENT_AW: found = sp_aw_edges.find_first with (item == edge_cycle);
      SP_EVENT_W: found = sp_w_edges.find_first with (item == edge_cycle);
      default: found = sp_b_edges.find_first with (item == edge_cycle);
    endcase
    return found.size() != 0;
  endfunction

  // at a falling edge, once the next edge is edge n
  task automatic sp_until(input int unsigned n);
    while (now() < n) @(negedge clk);
  endtask

  // Returns at a falling edge with the DDR port stalled and the event able to happen at the next edge
  // the port allows: AWVALID waiting, WVALID waiting inside a burst, or a response due with BREADY up.
  // The writer may hold back an AW until the beats of the burst before it are out, so AWREADY is
  // stalled only once an AW waits.
  task automatic sp_event_ready(input int kind);
    int guard;
    ddr_b_hold = kind == SP_EVENT_B;
    ddr_stall = 1'b0;
    guard = 0;
    forever begin
      @(negedge clk);
      guard++;
      if (guard > 40000) begin
        fail($sformatf("no sink %s handshake could be set up within 40000 cycles", sp_event_name(kind)));
        return;
      end
      if (kind == SP_EVENT_AW && snk_awvalid && !snk_awready) break;
      if (kind == SP_EVENT_W) begin
        if (ddr_stall && snk_wvalid && !snk_wready && u_snk_port_checker.w_beat inside {[1 : 14]}) break;
        ddr_stall = u_snk_port_checker.w_beat inside {[1 : 13]};
      end
      if (kind == SP_EVENT_B && snk_bready && !snk_bvalid && u_ddr_port.w_index > 0 &&
          u_ddr_port.cycle_count >= u_ddr_port.bursts[0].ready_at)
        break;
    end
    ddr_stall = 1'b1;
  endtask

  // The DDR port lets the event through at edge h, four edges on, and the reset falls inside the
  // cycle before edge h + offset, which becomes its edge 0.
  task automatic sp_reset_around(input int kind, input int offset, input bit debug, output int unsigned edge0,
                                 output int unsigned h);
    int fall;
    h = now() + 4;
    edge0 = h + offset;
    fall = edge_offset();
    fork
      begin
        sp_until(h - 1);
        if (kind == SP_EVENT_B) begin
          ddr_b_hold = 1'b0;
        end else begin
          ddr_stall = 1'b0;
          ddr_ready_pct = 100;
        end
        sp_until(h);
        ddr_stall = 1'b1;
        ddr_ready_pct = SP_READY_PCT;
      end
      begin
        sp_until(edge0 - 1);
        if (debug) dbg_rst_at(1'b0, fall);
        else fn_rst_at(1'b0, fall);
      end
    join
  endtask

  // Holds the reset, releases it inside a cycle and sets up a read of one sink register in the first
  // cycle after release. The DDR port stays stalled up to cycle L+2.
  task automatic sp_release(input int unsigned edge0, input bit debug, input logic [15:0] addr,
                            output int unsigned release_cycle, output logic [31:0] value);
    int unsigned done;
    sp_until(edge0 + 3 + $urandom_range(8));
    if (debug) dbg_rst_at(1'b1, edge_offset());
    else fn_rst_at(1'b1, edge_offset());
    release_cycle = now();
    fork
      begin
        sp_until(release_cycle + 2);
        ddr_stall = 1'b0;
        ddr_b_hold = 1'b0;
      end
      begin
        @(posedge clk);
        timed_read(addr, value, done);
        if (done != release_cycle + (debug ? 9 : 8))
          fail($sformatf("read of %04h set up in the first cycle after the %s reset completed in cycle %0d, expected %0d",
                         addr, debug ? "debug" : "functional", done, release_cycle + (debug ? 9 : 8)));
      end
    join
  endtask

  task automatic sp_ring_start();
    reg_write(ND_REG_SNK_RING_BASE, SP_RING_BASE);
    reg_write(ND_REG_SNK_RING_SIZE, 32'(SP_RING_LOG2));
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_CLEAR | EDGE_SNK_MEMORY);
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_ENABLE | EDGE_SNK_MEMORY);
  endtask

  // Filter 0 traces every command on every port. The commit is taken with the initiators idle,
  // because the cycle in which a busy port copies its shadow is not exact in the model.
  task automatic sp_trace_on(input bit traffic_after);
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      reg_write(flt_reg(p, 0, ND_REG_FLT_CTRL), FC_EN);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), 32'h9);
    end
    traffic_drain(2000);
    commit_ports(32'hFFFF, 4000);
    traffic_enable(traffic_after);
  endtask

  task automatic sp_traffic_start();
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 3;
      init_cfg[i].max_len = 8;
    end
    ddr_ready_pct = SP_READY_PCT;
    ddr_b_delay_max = 6;
    start_up(1'b0);
    run_state = RUN_FREE;
    sp_log_on = 1'b1;
  endtask

  // drain, write out the open burst, then the ring and the funnel counters for the model
  task automatic sp_read_out();
    logic [31:0] wrptr;
    logic [31:0] words;
    logic [31:0] status;
    logic [31:0] value;
    log_cmd("MARK drain");
    ddr_stall = 1'b0;
    ddr_b_hold = 1'b0;
    traffic_drain(4000);
    wait_cycles(1000);
    reg_write(ND_REG_SNK_CTRL, EDGE_SNK_MEMORY);
    wait_sink_idle(20000);
    reg_read(ND_REG_SNK_STATUS, status);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    if (wrptr % 128 != 0) fail($sformatf("SNK_WRPTR %08h is not at a burst end after disable", wrptr));
    if (words != wrptr / 8) fail($sformatf("SNK_WORDS %0d, SNK_WRPTR %0d bytes", words, wrptr));
    if (words == 0) fail("nothing reached the ring");
    if (status != 32'h80) fail($sformatf("SNK_STATUS %08h after disable, expected 00000080", status));

    // the model compares FN_LOSS once the sink port has been quiet for 64 cycles
    wait_cycles(100);
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), value);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), value);
    end
    for (int unsigned i = 0; i < wrptr / 8; i++) begin
      logic [31:0] a;
      a = SP_RING_BASE + 32'(i) * 8;
      $fdisplay(fd_trace, "MEM %0h %016h", i, ddr_mem.exists(a[31:3]) ? ddr_mem[a[31:3]] : 64'h0);
    end
    $display("%s: %0d words in the ring, memory port checker saw %0d AW, %0d W and %0d B handshakes, %0d held VALIDs",
             test_name, words, u_snk_port_checker.aw_checked, u_snk_port_checker.w_checked,
             u_snk_port_checker.b_checked, u_snk_port_checker.held_checked);
    if (u_snk_port_checker.held_checked == 0 || u_snk_port_checker.output_changes == 0)
      fail("the memory port checker saw nothing to check");
  endtask

  localparam logic [15:0] SP_REGS[3] = '{ND_REG_SNK_WRPTR, ND_REG_SNK_WORDS, ND_REG_SNK_STATUS};

  task automatic test_sink_port_fn_reset();
    int resets;
    int taken;
    max_cycles = 600000;
    sp_traffic_start();
    sp_trace_on(1'b0);
    reg_write(ND_REG_SNK_SHARE, 32'd512);
    sp_ring_start();
    traffic_enable(1'b1);
    wait_cycles(2000);

    log_cmd("MARK sink_port_fn_reset");
    resets = 0;
    taken = 0;
    for (int kind = 0; kind < 3 && !fail_seen; kind++) begin
      for (int offset = -2; offset <= 3 && !fail_seen; offset++) begin
        int unsigned edge0;
        int unsigned h;
        int unsigned release_cycle;
        logic [15:0] addr;
        logic [31:0] value;
        string outcome;
        wait_cycles(200 + $urandom_range(300));
        sp_event_ready(kind);
        sp_reset_around(kind, offset, 1'b0, edge0, h);
        addr = SP_REGS[resets % 3];
        sp_release(edge0, 1'b0, addr, release_cycle, value);
        outcome = sp_taken(kind, h) ? "taken" : "not taken";
        if (sp_taken(kind, h)) taken++;
        $display("%s: reset %0d, sink %s due at edge %0d %s, released at edge %0d, %04h read %08h", test_name, resets,
                 sp_event_name(kind), int'(h) - int'(edge0), outcome, release_cycle - edge0, addr, value);
        resets++;
      end
    end
    sp_read_out();
    $display("%s: %0d functional resets, %0d planned sink handshakes taken", test_name, resets, taken);
    if (taken == 0) fail("no planned sink handshake was taken");
  endtask

  task automatic test_sink_port_dbg_reset();
    int resets;
    max_cycles = 900000;
    sp_traffic_start();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 6;
    traffic_enable(1'b1);

    log_cmd("MARK sink_port_dbg_reset");
    resets = 0;
    for (int kind = 0; kind < 3 && !fail_seen; kind++) begin
      for (int offset = -2; offset <= 3 && !fail_seen; offset++) begin
        int unsigned edge0;
        int unsigned h;
        int unsigned release_cycle;
        int guard;
        logic [15:0] addr;
        logic [31:0] value;
        string outcome;

        // Trace and the ring come back after every debug reset. Commands from before the reset are
        // left to complete first, so they never meet the new filters.
        wait_cycles(1500);
        sp_trace_on(1'b1);
        sp_ring_start();
        wait_cycles(300 + $urandom_range(300));
        sp_event_ready(kind);
        sp_reset_around(kind, offset, 1'b1, edge0, h);
        addr = SP_REGS[resets % 3];
        sp_release(edge0, 1'b1, addr, release_cycle, value);
        if (addr != ND_REG_SNK_STATUS && value != 0)
          fail($sformatf("register %04h read %08h in the first access after the debug reset, expected 0", addr, value));

        // the memory side stayed live, so a waiting AW or W beat was taken at its READY
        if (kind != SP_EVENT_B && !sp_taken(kind, h))
          fail($sformatf("sink %s waiting at the debug reset not taken at edge %0d", sp_event_name(kind),
                         int'(h) - int'(edge0)));
        outcome = sp_taken(kind, h) ? "taken" : "not taken";

        // every burst raised before edge 2 is finished and answered
        guard = 0;
        while (snk_awvalid || snk_wvalid || snk_bvalid || u_ddr_port.bursts.size() != 0) begin
          @(negedge clk);
          guard++;
          if (guard > 20000) begin
            fail("sink bursts from before the debug reset still open after 20000 cycles");
            break;
          end
        end
        $display("%s: reset %0d, sink %s due at edge %0d %s, released at edge %0d, %04h read %08h, port quiet %0d cycles later",
                 test_name, resets, sp_event_name(kind), int'(h) - int'(edge0), outcome, release_cycle - edge0, addr,
                 value, guard);
        resets++;
      end
    end

    // a last session, read out whole
    wait_cycles(1500);
    sp_trace_on(1'b1);
    sp_ring_start();
    wait_cycles(6000);
    sp_read_out();
    $display("%s: %0d debug resets", test_name, resets);
  endtask
