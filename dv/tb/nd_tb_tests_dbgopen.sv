// Transactions open across a debug reset at the top level (included in the module body)

  // dbg_reset_open_stats

  localparam int OPEN_FIRST = -3;
  localparam int OPEN_LAST = 3;
  localparam int OPEN_ROUNDS = 4;

  // Command handshakes at the held target's port by log cycle while open_watch is set. Log cycle
  // n holds the handshakes taken at edge n, so cycle k of a debug reset whose fall is logged in
  // cycle f is log cycle f + 1 + k.
  bit open_watch = 1'b0;
  int open_port = 0;
  int unsigned open_taken[int unsigned];
  int unsigned open_cmds[OPEN_LAST-OPEN_FIRST+1];
  int unsigned open_cmds_after = 0;

  always @(posedge clk) begin
    if (open_watch)
      open_taken[now()] = int'(a_m_awvalid[open_port] && a_m_awready[open_port]) +
          int'(a_m_arvalid[open_port] && a_m_arready[open_port]);
  end

  // commands of cycles -3 to 3 added to the totals, and those of cycles 1 to L+2 returned
  function automatic int unsigned open_count_round(int unsigned fall, int hold);
    int unsigned fresh = 0;
    for (int k = OPEN_FIRST; k <= hold + 2; k++) begin
      int unsigned taken;
      taken = open_taken.exists(fall + 1 + k) ? open_taken[fall+1+k] : 0;
      if (k <= OPEN_LAST) open_cmds[k-OPEN_FIRST] += taken;
      else open_cmds_after += taken;
      if (k >= 1) fresh += taken;
    end
    open_taken.delete();
    return fresh;
  endfunction

  // Every command matches filter 0, writes filter 1 and the hot range filter 2. Statistics use
  // every tracked completion or only those of one filter, with a random histogram.
  task automatic open_filters(input bit traced);
    for (int p = 0; p < P; p++) begin
      logic [31:0] trace;
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      program_filter(p, 1, FC_EN | FC_DIR_EN | FC_DIR_WRITE, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      program_filter(p, 2, FC_EN | FC_ADDR_EN, hot_lo, hot_hi, 32'd0, 32'h0);
      trace = traced ? 32'h17 : 32'h0;
      if ($urandom_range(2) == 0) trace |= 32'h20 | (32'($urandom_range(2)) << 6);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), trace);
      reg_write(port_reg(p, ND_REG_PORT_HIST), 32'($urandom_range(40)) | (32'($urandom_range(4)) << 16));
    end
    reg_write(ND_REG_COMMIT, 32'hFFFF);
  endtask

  // snapshot of every port, each statistic and the signature read back for the model
  task automatic open_read_stats(output int unsigned held_count);
    logic [31:0] value;
    held_count = 0;
    for (int p = 0; p < P; p++) begin
      reg_write(ev_reg(p, ND_REG_EV_CTRL), 32'h1);
      wait_cycles(20);
      reg_read(ev_reg(p, ND_REG_EV_CRC), value);
      for (int dir = 0; dir < 2; dir++) begin
        logic [15:0] base;
        logic [15:0] hist;
        base = dir ? ND_REG_EV_WLAT_MIN : ND_REG_EV_RLAT_MIN;
        hist = dir ? ND_REG_EV_WHIST : ND_REG_EV_RHIST;
        reg_read(ev_reg(p, base), value);
        reg_read(ev_reg(p, base + 16'h4), value);
        reg_read(ev_reg(p, base + 16'h8), value);
        reg_read(ev_reg(p, base + 16'hC), value);
        reg_read(ev_reg(p, base + 16'h10), value);
        if (p == open_port) held_count += value;
        for (int b = 0; b < 16; b++) reg_read(ev_reg(p, hist + 16'(4 * b)), value);
      end
    end
  endtask

  task automatic test_dbg_reset_open_stats();
    int target;
    int hold;
    int unsigned fall;
    int unsigned rel;
    int unsigned counted;
    int unsigned fresh;
    string offsets;
    max_cycles = 400000;
    traffic_default();
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].max_reads = 18;
    tgt_max_writes = 18;
    noc_ready_pct = 100;
    noc_valid_pct = 100;
    start_up(1'b0);
    run_state = RUN_FREE;
    target = $urandom_range(NUM_TARGETS - 1);
    open_port = NUM_INIT + target;
    hot_lo = {1'b0, 3'(target), 28'h0} + 32'h0100_0000;
    hot_hi = hot_lo + 32'h3FF;
    hot_mask = 8'hFF;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    open_filters(1'b0);
    commit_ports(32'hFFFF, 4000);
    log_cmd("MARK dbg_reset_open_stats");

    for (int round = 0; round < OPEN_ROUNDS; round++) begin
      bit last;
      last = round == OPEN_ROUNDS - 1;
      for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 10;
      tgt_cfg[target].ready_pct = 100;
      traffic_enable(1'b1);
      wait_cycles(300 + $urandom_range(300));

      // From a few cycles before the fall most commands go to one target, which holds its
      // responses, so commands pile up there until after the release. The traffic before is light,
      // because a target whose read queue is full takes no AR while it holds. At most 36 are open
      // there, within the 38 table entries.
      for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 60;
      hot_pct = 90;
      hot_on = 1'b1;
      tgt_hold[target] = 1'b1;
      open_watch = 1'b1;
      wait_cycles(6 + $urandom_range(6));
      hold = 3 + $urandom_range(5);
      if ($urandom_range(1)) set_dbg_rst(1'b0);
      else dbg_rst_at(1'b0, edge_offset());
      fall = now();
      wait_cycles(hold);
      set_dbg_rst(1'b1);
      rel = now();

      // debug on again before the held transactions complete, then the configuration, which each
      // port takes once it is idle
      reg_write(ND_REG_DBG_CTRL, 32'h1);
      hot_on = 1'b0;
      traffic_enable(1'b0);
      open_filters(last);
      tgt_hold[target] = 1'b0;
      open_watch = 1'b0;
      fresh = open_count_round(fall, hold);
      if (fresh == 0)
        fail($sformatf("no command at port %0d from cycle 1 to L+2 of the debug reset released at %0d", open_port, rel));
      wait_cycles(500);
      commit_ports(32'hFFFF, 20000);
      if (last) begin
        reg_write(ND_REG_SNK_CTRL, 32'h8);
        reg_write(ND_REG_SNK_CTRL, 32'h1);
      end

      // traffic under the new configuration, then every statistic
      for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 4;
      traffic_enable(1'b1);
      wait_cycles(600);
      traffic_drain(6000);
      wait_cycles(50);
      open_read_stats(counted);
      if (counted == 0) fail($sformatf("port %0d counted no latency after the debug reset of round %0d", open_port, round));
      $display("dbg_reset_open_stats: round %0d, fall at %0d, L=%0d, %0d commands at port %0d in cycles 1 to L+2, %0d completions counted there",
               round, fall, hold, fresh, open_port, counted);
    end

    offsets = "";
    for (int k = OPEN_FIRST; k <= OPEN_LAST; k++) begin
      offsets = {offsets, $sformatf(" %0d:%0d", k, open_cmds[k-OPEN_FIRST])};
      if (open_cmds[k-OPEN_FIRST] == 0)
        fail($sformatf("no command at port %0d in cycle %0d of any debug reset", open_port, k));
    end
    $display("dbg_reset_open_stats: commands at port %0d by reset cycle%s, %0d in cycles 4 to L+2", open_port,
             offsets, open_cmds_after);

    begin
      logic [63:0] words[$];
      sink_dump(words);
      $display("dbg_reset_open_stats: %0d trace words after the last reset", words.size());
      if (words.size() == 0) fail("nothing traced after the last debug reset");
    end
  endtask
