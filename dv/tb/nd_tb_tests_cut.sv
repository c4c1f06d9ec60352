// Debug resets around a global stop and around the time base (included in the module body)

  // ------------------------------------------------------------------
  // consistent cut of the shells

  // A port is held when a request channel is withheld, and free when a request passes that no
  // stop rule would let through (neither it nor its AW/W partner waited downstream before).
  bit cut_on = 1'b0;
  logic [2:0] cut_wait_prev[P];
  int unsigned cut_first_held = 0;
  int unsigned cut_last_held = 0;
  int unsigned cut_mixed = 0;
  int unsigned cut_free_at[int unsigned];
  int unsigned cut_held_at[int unsigned];

  always @(posedge clk) begin
    logic [4:0] sv;
    logic [4:0] sr;
    logic [4:0] dv;
    logic [4:0] dr;
    logic [P-1:0] held;
    logic [P-1:0] free;
    held = '0;
    free = '0;
    for (int p = 0; p < P; p++) begin
      logic [4:0] withhold;
      logic [2:0] wait_prev;
      view_a(p, sv, sr, dv, dr);
      withhold = (sv & ~dv) | (dr & ~sr);
      held[p] = withhold[CH_AW] || withhold[CH_W] || withhold[CH_AR];
      wait_prev = cut_wait_prev[p];
      if (sv[CH_AW] && dv[CH_AW] && wait_prev[0] == 1'b0 && wait_prev[1] == 1'b0) free[p] = 1'b1;
      if (sv[CH_W] && dv[CH_W] && wait_prev[1] == 1'b0 && wait_prev[0] == 1'b0) free[p] = 1'b1;
      if (sv[CH_AR] && dv[CH_AR] && wait_prev[2] == 1'b0) free[p] = 1'b1;
      cut_wait_prev[p] = {dv[CH_AR] & ~dr[CH_AR], dv[CH_W] & ~dr[CH_W], dv[CH_AW] & ~dr[CH_AW]};
    end
    if (cut_on) begin
      if (held != '0 && free != '0) begin
        cut_mixed++;
        fail($sformatf("inconsistent cut: ports %04h withhold while ports %04h pass new requests", held, free));
      end
      if (held != '0) begin
        if (cut_first_held == 0) cut_first_held = now();
        cut_last_held = now();
        cut_held_at[now()] = $countones(held);
      end
      if (free != '0) cut_free_at[now()] = $countones(free);
    end
  end

  // halt_req and irq change only at clock edges
  bit out_edge_watch = 1'b0;
  always @(halt_req or irq) begin
    if (out_edge_watch && !on_edge())
      fail($sformatf("halt_req %1h or irq %0d changed between clock edges", halt_req, irq));
  end

  // ------------------------------------------------------------------
  // dbg_reset_stop_cut

  // Run-state plan of one round, in log cycles. The stop comes into force in cycle stop_at. It is
  // certain when it was in force before the fall and may come when it is due in cycles 0 and 1.
  int unsigned plan_stop_at = 0;
  int unsigned plan_release = 0;
  bit plan_certain = 1'b0;
  bit plan_possible = 1'b0;
  bit plan_late = 1'b0;
  bit plan_on = 1'b0;

  always @(negedge clk) begin
    if (plan_on) begin
      int unsigned k;
      k = now();
      if (k < plan_stop_at) run_state = RUN_FREE;
      else if (k < plan_release) run_state = plan_certain ? RUN_STOPPED : plan_possible ? RUN_ANY : RUN_FREE;
      else if (k < plan_release + int'(plan_late)) run_state = RUN_ANY;
      else run_state = RUN_FREE;
    end
  end

  // Samples halt_req and irq after every edge, in mid-cycle and before the next edge, from the
  // fall to a few cycles after the release. From cycle 2 both must read zero.
  int unsigned outputs_low_checks = 0;
  task automatic outputs_after_fall(input int unsigned low_from, input int cycles);
    for (int n = 0; n < cycles; n++) begin
      logic [CLUSTERS-1:0] halt_after;
      logic irq_after;
      int unsigned k;
      @(posedge clk);
      #1;
      k = now();
      halt_after = halt_req;
      irq_after = irq;
      #(CLK_HALF_PS - 1);
      if (halt_req !== halt_after || irq !== irq_after)
        fail($sformatf("cycle %0d: halt_req %1h irq %0d after the edge, %1h %0d in mid-cycle", k, halt_after,
                       irq_after, halt_req, irq));
      #(CLK_HALF_PS - 2);
      if (halt_req !== halt_after || irq !== irq_after)
        fail($sformatf("cycle %0d: halt_req %1h irq %0d after the edge, %1h %0d just before the next", k, halt_after,
                       irq_after, halt_req, irq));
      if (k >= low_from) begin
        outputs_low_checks++;
        if (halt_after !== '0 || irq_after !== 1'b0)
          fail($sformatf("cycle %0d: halt_req %1h irq %0d, expected both low from cycle %0d (cycle 2 of the debug reset)",
                         k, halt_after, irq_after, low_from));
      end
    end
  endtask

  // Intra-cycle place of the fall: 0 early, 1 middle, 2 one ps before the edge, 3 on the edge.
  function automatic int fall_ps(input int place);
    case (place)
      0: return 1 + $urandom_range(40);
      1: return CLK_HALF_PS - 300 + $urandom_range(600) + 1;
      2: return CLK_PERIOD_PS - 1;
      default: return 0;
    endcase
  endfunction

  string place_names[4] = '{"early", "middle", "before the edge", "on the edge"};

  // Waits from edge 'from' (the current time step) and lets dbg_rst_n fall in log cycle 'fall', or
  // on edge 'fall' itself for place 3. Logs the fall and any RC_CMD write it catches in flight.
  bit cut_cmd_pending = 1'b0;
  bit cut_cmd_done = 1'b0;

  task automatic cut_fall(input int unsigned from, input int unsigned fall, input int place,
                          input int unsigned cmd_due, input logic [31:0] cmd_data);
    int unsigned edges;
    edges = fall - 1 - from;
    repeat (edges) @(posedge clk);
    if (place == 3) @(posedge clk);
    else #(fall_ps(place));
    dbg_rst_n = 1'b0;
    mid_cycle_watch = 1'b1;
    if (fd_cmds != 0) begin
      if (place == 3) $fdisplay(fd_cmds, "%0d RST DBG 0 edge", fall);
      else $fdisplay(fd_cmds, "%0d RST DBG 0", fall);
    end
    if (cut_cmd_pending && !cut_cmd_done && fd_cmds != 0)
      $fdisplay(fd_cmds, "%0d APBCUT %04h %08h", cmd_due, ND_REG_RC_CMD, cmd_data);
  endtask

  int unsigned cut_rounds_stopped = 0;
  int unsigned cut_rounds_none = 0;
  int unsigned cut_halt_high = 0;
  int unsigned cut_free_release = 0;

  // One round: traffic pending everywhere, a stop due in cycle stop_at, the fall 'offset' cycles
  // after it, then the release and the checks of the cut.
  task automatic cut_round(input bit by_trigger, input int offset, input int place, input int latency,
                           input int round);
    int unsigned e0;
    int unsigned stop_at;
    int unsigned fall;
    int unsigned release_at;
    int unsigned rel;
    int unsigned first_free;
    int unsigned free_ports;
    int hold;
    int port;
    bit late;
    logic [31:0] hot;
    logic [31:0] value;
    int unsigned cmd_finish;

    // debug on, halt and interrupt on every stop
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    reg_write(ND_REG_RC_HALT_CTRL, 32'hF0F);
    reg_write(ND_REG_RC_IRQ_EN, 32'h3);
    port = $urandom_range(P - 1);
    hot = {1'b0, 3'(port >= 8 ? port - 8 : $urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0200_0000 +
        32'(round) * 32'h1000;
    if (by_trigger) begin
      traffic_enable(1'b0);
      program_filter(port, 0, FC_EN | FC_ADDR_EN, hot, hot + 32'h3FF, 32'd1, 32'h5);
      commit_ports(32'(1) << port, 6000);
    end
    traffic_enable(1'b1);
    run_state = RUN_FREE;
    wait_cycles(150 + $urandom_range(100));

    // stop point
    cut_cmd_pending = !by_trigger;
    cut_cmd_done = 1'b0;
    cmd_finish = 0;
    late = place == 3;
    if (by_trigger) begin
      stop_port = port;
      stop_lo = hot;
      stop_hi = hot + 32'h3FF;
      stop_match_cycle = 0;
      stop_cycle = 0;
      stop_first_withhold = 0;
      stop_ports_at_t = 0;
      stop_armed = 1'b1;
      hot_lo = stop_lo;
      hot_hi = stop_hi;
      hot_mask = port >= 8 ? 8'hFF : 8'(1 << port);
      hot_pct = 30;
      hot_on = 1'b1;
      for (int w = 0; w < 20000 && stop_match_cycle == 0; w++) @(posedge clk);
      stop_armed = 1'b0;
      hot_on = 1'b0;
      if (stop_match_cycle == 0) begin
        fail($sformatf("round %0d: no command reached the hot range of port %0d", round, port));
        return;
      end
      e0 = now();
      stop_at = stop_match_cycle + STOP_LATENCY;
    end else begin
      @(posedge clk);
      e0 = now();
      stop_at = e0 + latency;
    end
    fall = stop_at + offset;
    release_at = fall + 3;
    plan_stop_at = stop_at;
    plan_release = release_at;
    plan_certain = stop_at <= fall;
    plan_possible = stop_at <= fall + 2 + int'(late);
    plan_late = late;
    cut_first_held = 0;
    cut_last_held = 0;
    cut_free_at.delete();
    cut_held_at.delete();
    plan_on = 1'b1;
    cut_on = 1'b1;
    out_edge_watch = 1'b1;

    // the command and the fall race each other
    fork
      if (!by_trigger) begin
        reg_write(ND_REG_RC_CMD, 32'h1);
        cut_cmd_done = 1'b1;
        cmd_finish = now();
      end
      begin
        cut_fall(e0, fall, place, stop_at, 32'h1);
        if (!by_trigger && cut_cmd_done && cmd_finish != stop_at)
          fail($sformatf("round %0d: RC_CMD write completed in cycle %0d, expected %0d", round, cmd_finish, stop_at));
        if (halt_req == '1) cut_halt_high++;
        fork
          outputs_after_fall(release_at + int'(late), 16);
        join_none
        hold = 6 + $urandom_range(6);
        wait_cycles(hold);
        dbg_rst_at(1'b1, edge_offset());
        rel = now();
      end
    join
    if (!by_trigger && cmd_finish != stop_at && cmd_finish != rel + 9)
      fail($sformatf("round %0d: RC_CMD write waiting through the debug reset completed in cycle %0d, expected %0d",
                     round, cmd_finish, rel + 9));
    wait_cycles(20);
    mid_cycle_watch = 1'b0;
    out_edge_watch = 1'b0;
    plan_on = 1'b0;
    cut_on = 1'b0;
    run_state = RUN_FREE;

    // the cut against the plan
    first_free = 0;
    free_ports = 0;
    foreach (cut_free_at[k]) begin
      if (k >= release_at && first_free == 0) begin
        first_free = k;
        free_ports = cut_free_at[k];
      end
    end
    if (cut_first_held != 0 && cut_first_held < stop_at)
      fail($sformatf("round %0d: first withheld request in cycle %0d, the stop was due in %0d", round, cut_first_held,
                     stop_at));
    if (cut_last_held >= release_at + int'(late))
      fail($sformatf("round %0d: a port still withheld in cycle %0d, fall in %0d so every port passes from %0d", round,
                     cut_last_held, fall, release_at + int'(late)));
    if (plan_certain && cut_last_held + 1 < release_at)
      fail($sformatf("round %0d: the stop ended in cycle %0d, it must hold through cycle %0d (cycle 1 of the debug reset)",
                     round, cut_last_held, release_at - 1));
    if (!plan_possible && cut_first_held != 0)
      fail($sformatf("round %0d: ports withheld in cycle %0d from a stop due in %0d, after cycle 1 of the debug reset",
                     round, cut_first_held, stop_at));
    if (cut_first_held != 0) cut_rounds_stopped++;
    else cut_rounds_none++;
    if (cut_first_held != 0 && first_free == cut_last_held + 1) cut_free_release++;

    reg_read(ND_REG_RC_STOPPED, value);
    if (value != 0) fail($sformatf("round %0d: RC_STOPPED %08h after the debug reset", round, value));
    $display("dbg_reset_stop_cut: round %0d, %s stop due in %0d, fall %0d cycles after it (%s), released %0d, withheld %0d to %0d, %0d ports pass first in %0d",
             round, by_trigger ? "trigger" : "command", stop_at, offset, place_names[place], rel, cut_first_held,
             cut_last_held, free_ports, first_free);
  endtask

  task automatic test_dbg_reset_stop_cut();
    int latency;
    int unsigned e0;
    int round;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 40;
      init_cfg[i].valid_pct = 90;
      init_cfg[i].secure_pct = 0;
    end
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].err_pct = 0;
    start_up(1'b0);
    run_state = RUN_FREE;

    // PREADY cycle of a write on the idle bus, counted from the edge it is issued at
    @(posedge clk);
    e0 = now();
    reg_write(ND_REG_SNK_POST_TRIG, 32'd2048);
    latency = int'(now() - e0);

    log_cmd("MARK dbg_reset_stop_cut");
    round = 0;
    for (int offset = -4; offset <= 4 && !fail_seen; offset++) begin
      for (int place = 0; place < 4 && !fail_seen; place++) begin
        bit by_trigger;
        by_trigger = seed == 2 || (seed != 1 && round % 2 == 1);
        cut_round(by_trigger, offset, place, latency, round);
        round++;
        wait_cycles(50 + $urandom_range(50));
      end
    end

    traffic_drain(6000);
    $display("dbg_reset_stop_cut: %0d rounds, %0d with a stop seen and %0d without, %0d released on all ports in one cycle, halt_req high at %0d falls, %0d low checks of halt_req and irq",
             round, cut_rounds_stopped, cut_rounds_none, cut_free_release, cut_halt_high, outputs_low_checks);
    if (cut_rounds_stopped == 0) fail("no round saw a stop");
    if (cut_free_release == 0) fail("no round saw the ports pass right after the stop");
    if (cut_halt_high == 0) fail("halt_req was never high at a fall");
  endtask

  // ------------------------------------------------------------------
  // dbg_reset_time

  // Commands at the held target's port in the cycles the time reads 0, and latency statistics of
  // every port read back through snapshots.
  int unsigned zero_window_from = 0;
  int unsigned zero_window_to = 0;
  int unsigned zero_window_port = 0;
  int unsigned zero_window_cmds = 0;
  always @(posedge clk) begin
    if (zero_window_from != 0 && now() >= zero_window_from && (zero_window_to == 0 || now() <= zero_window_to)) begin
      int p;
      p = int'(zero_window_port);
      zero_window_cmds += int'(a_m_awvalid[p] && a_m_awready[p]) + int'(a_m_arvalid[p] && a_m_arready[p]);
    end
  end

  task automatic test_dbg_reset_time();
    int target;
    int hold;
    int unsigned fall;
    int unsigned rel;
    int unsigned done;
    int unsigned running;
    logic [31:0] value;
    logic [31:0] count;
    max_cycles = 200000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 15;
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].max_reads = 32;
    tgt_max_writes = 32;
    start_up(1'b0);
    run_state = RUN_FREE;
    traffic_enable(1'b1);
    wait_cycles(200 + $urandom_range(200));

    // commands into one held target from just before the fall to just after the release
    log_cmd("MARK dbg_reset_time");
    target = $urandom_range(NUM_TARGETS - 1);
    hot_lo = {1'b0, 3'(target), 28'h0} + 32'h0100_0000;
    hot_hi = hot_lo + 32'h3FF;
    hot_mask = 8'hFF;
    hot_pct = 60;
    hot_on = 1'b1;
    tgt_hold[target] = 1'b1;
    wait_cycles(2);
    dbg_rst_at(1'b0, edge_offset());
    fall = now();
    running = fall - dbg_release - 3;
    zero_window_port = NUM_INIT + target;
    zero_window_from = fall + 2;
    zero_window_to = 0;
    hold = 4 + $urandom_range(8);
    wait_cycles(hold);
    dbg_rst_at(1'b1, edge_offset());
    rel = now();
    zero_window_to = rel + 3;

    // time 3 in cycle L+5, the bus cycle of a read set up in cycle L+1
    @(posedge clk);
    timed_read(ND_REG_TIME_LO, value, done);
    if (done != rel + 9) fail($sformatf("TIME_LO read set up after the release completed in cycle %0d, expected %0d",
                                        done, rel + 9));
    if (value != 32'(time_of(done - 3)))
      fail($sformatf("TIME_LO %0d in cycle %0d, expected %0d", value, done - 3, time_of(done - 3)));
    reg_read(ND_REG_TIME_HI, value);
    if (value != 0) fail($sformatf("TIME_HI %08h after the debug reset", value));
    wait_cycles(10);
    hot_on = 1'b0;
    $display("dbg_reset_time: fall at cycle %0d (time %0d), release at %0d, %0d commands at port %0d in cycles %0d to %0d",
             fall, running, rel, zero_window_cmds, NUM_INIT + target, fall + 2, rel + 3);
    if (zero_window_cmds == 0)
      fail($sformatf("no command at port %0d while the time read 0", NUM_INIT + target));

    // Statistics from a time past the fall's, so no latency counted here runs backwards.
    wait_cycles(int'(running) + 100);
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    wait_cycles(20);
    tgt_hold[target] = 1'b0;
    wait_cycles(1500);
    traffic_drain(6000);
    wait_cycles(100);
    for (int p = 0; p < P; p++) begin
      reg_write(ev_reg(p, ND_REG_EV_CTRL), 32'h1);
      wait_cycles(20);
      reg_read(ev_reg(p, ND_REG_EV_RLAT_COUNT), count);
      reg_read(ev_reg(p, ND_REG_EV_RLAT_MIN), value);
      reg_read(ev_reg(p, ND_REG_EV_RLAT_MAX), value);
      reg_read(ev_reg(p, ND_REG_EV_RLAT_SUM_LO), value);
      reg_read(ev_reg(p, ND_REG_EV_RLAT_SUM_HI), value);
      reg_read(ev_reg(p, ND_REG_EV_WLAT_COUNT), value);
      count += value;
      reg_read(ev_reg(p, ND_REG_EV_WLAT_MIN), value);
      reg_read(ev_reg(p, ND_REG_EV_WLAT_MAX), value);
      reg_read(ev_reg(p, ND_REG_EV_WLAT_SUM_LO), value);
      reg_read(ev_reg(p, ND_REG_EV_WLAT_SUM_HI), value);
      for (int b = 0; b < 16; b++) begin
        reg_read(ev_reg(p, ND_REG_EV_RHIST + 16'(4 * b)), value);
        reg_read(ev_reg(p, ND_REG_EV_WHIST + 16'(4 * b)), value);
      end
      if (p == NUM_INIT + target && count == 0)
        fail($sformatf("held port %0d counted no completion after debug was enabled", p));
    end

    // trace and a stop under the new time base
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), 32'h1);
    end
    commit_ports(32'hFFFF, 4000);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 2;
    traffic_enable(1'b1);
    wait_cycles(800);
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(50);
    reg_read(ND_REG_RC_STOP_TIME_LO, value);
    reg_read(ND_REG_RC_STOP_TIME_HI, value);
    continue_fabric(20);
    wait_cycles(800);
    traffic_drain(4000);
    begin
      logic [63:0] words[$];
      sink_dump(words);
      $display("dbg_reset_time: %0d trace words after the reset", words.size());
      if (words.size() == 0) fail("nothing traced after the debug reset");
    end
  endtask
