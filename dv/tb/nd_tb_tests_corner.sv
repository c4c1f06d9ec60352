// Corner-case tests of tb_top (included in the module body after nd_tb_tests.sv)

  // ------------------------------------------------------------------
  // port counts, wait flags for the status model, stop by RC_CMD

  int fd_shell = 0;
  logic [2:0] shell_wait_prev[P];
  logic [2:0] shell_held_prev[P];

  longint unsigned corner_aw[P];
  longint unsigned corner_w[P];
  longint unsigned corner_b[P];
  longint unsigned corner_ar[P];
  longint unsigned corner_rlast[P];
  longint unsigned corner_r_beats[P];
  longint unsigned corner_interleaved[P];
  logic [63:0] corner_r_busy[P];

  // reads open per ID on one watched port
  int corner_watch_port = -1;
  int unsigned corner_open_by_id[64];
  int unsigned corner_open_ids_max = 0;

  bit corner_stop_armed = 1'b0;
  int unsigned corner_stop_cycle = 0;
  int corner_stop_in_flight = 0;
  int unsigned corner_ports_at_stop = 0;

  task automatic corner_counts_clear();
    for (int p = 0; p < P; p++) begin
      corner_aw[p] = 0;
      corner_w[p] = 0;
      corner_b[p] = 0;
      corner_ar[p] = 0;
      corner_rlast[p] = 0;
      corner_r_beats[p] = 0;
      corner_interleaved[p] = 0;
      corner_r_busy[p] = '0;
    end
    foreach (corner_open_by_id[i]) corner_open_by_id[i] = 0;
    corner_open_ids_max = 0;
  endtask

  task automatic shell_log_open();
    fd_shell = $fopen({log_dir, "/shell.log"}, "w");
    if (fd_shell == 0) fail($sformatf("cannot open %s/shell.log", log_dir));
    for (int p = 0; p < P; p++) begin
      shell_wait_prev[p] = '0;
      shell_held_prev[p] = '0;
    end
  endtask

  // bring-up with the shell log and fresh counts, debug on
  task automatic corner_start();
    start_up(1'b0);
    shell_log_open();
    corner_counts_clear();
    run_state = RUN_FREE;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
  endtask

  function automatic longint unsigned corner_commands(int p);
    return corner_aw[p] + corner_ar[p];
  endfunction

  function automatic longint unsigned corner_open(int p);
    return (corner_aw[p] - corner_b[p]) + (corner_ar[p] - corner_rlast[p]);
  endfunction

  // commands past an initiator port that have not reached their target port
  function automatic int corner_in_flight();
    longint signed n;
    n = 0;
    for (int p = 0; p < NUM_INIT; p++) n += longint'(corner_commands(p));
    for (int p = NUM_INIT; p < P; p++) n -= longint'(corner_commands(p));
    return int'(n);
  endfunction

  // quiescent and settled as the bench sees the port now, from its own counts and wires
  function automatic bit corner_quiescent(int p);
    return corner_open(p) == 0 && aw_count[p] == wb_count[p] && !w_open[p];
  endfunction

  function automatic bit corner_waiting(int p);
    return (a_m_awvalid[p] && !a_m_awready[p]) || (a_m_wvalid[p] && !a_m_wready[p]) ||
        (a_m_arvalid[p] && !a_m_arready[p]);
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      logic [2:0] waiting;
      logic [2:0] held;
      logic [5:0] id;
      if (a_m_awvalid[p] && a_m_awready[p]) corner_aw[p]++;
      if (a_m_wvalid[p] && a_m_wready[p]) corner_w[p]++;
      if (a_m_bvalid[p] && a_m_bready[p]) corner_b[p]++;
      if (a_m_arvalid[p] && a_m_arready[p]) begin
        corner_ar[p]++;
        if (p == corner_watch_port) corner_open_by_id[a_m_arid[p*6+:6]]++;
      end
      if (a_m_rvalid[p] && a_m_rready[p]) begin
        id = a_m_rid[p*6+:6];
        corner_r_beats[p]++;
        if ((corner_r_busy[p] & ~(64'(1) << id)) != 0) corner_interleaved[p]++;
        if (a_m_rlast[p]) begin
          corner_rlast[p]++;
          corner_r_busy[p][id] = 1'b0;
          if (p == corner_watch_port && corner_open_by_id[id] > 0) corner_open_by_id[id]--;
        end else begin
          corner_r_busy[p][id] = 1'b1;
        end
      end

      if (now() == corner_stop_cycle &&
          ((a_s_awvalid[p] && !a_m_awvalid[p]) || (a_s_wvalid[p] && !a_m_wvalid[p]) ||
           (a_s_arvalid[p] && !a_m_arvalid[p])))
        corner_ports_at_stop++;

      if (fd_shell != 0) begin
        waiting = {a_m_arvalid[p] && !a_m_arready[p], a_m_wvalid[p] && !a_m_wready[p],
                   a_m_awvalid[p] && !a_m_awready[p]};
        if (waiting != shell_wait_prev[p]) $fdisplay(fd_shell, "%0d %1h WAIT %1h", now(), p, waiting);
        shell_wait_prev[p] = waiting;

        // VALID raised upstream and withheld, for the step pick
        held = {a_s_arvalid[p] && !a_m_arvalid[p], a_s_wvalid[p] && !a_m_wvalid[p],
                a_s_awvalid[p] && !a_m_awvalid[p]};
        if (held != shell_held_prev[p]) $fdisplay(fd_shell, "%0d %1h HELD %1h", now(), p, held);
        shell_held_prev[p] = held;
      end
    end
    if (corner_watch_port >= 0) begin
      int unsigned ids;
      ids = 0;
      foreach (corner_open_by_id[i]) ids += (corner_open_by_id[i] != 0);
      if (ids > corner_open_ids_max) corner_open_ids_max = ids;
    end
  end

  // An RC_CMD stop blocks the shells from the cycle in which its APB transfer completes, so the
  // burst-granularity rule (which transaction granularity shares) starts in that cycle.
  always @(negedge clk) begin
    if (corner_stop_armed && psel && penable && pready && pwrite && paddr == ND_REG_RC_CMD && pwdata[0]) begin
      run_state = RUN_STOPPED_BURST;
      corner_stop_cycle = now();
      corner_stop_in_flight = corner_in_flight();
      corner_stop_armed = 1'b0;
    end
  end

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] want,
                            input string what);
    logic [31:0] seen;
    reg_read(addr, seen);
    if ((seen & mask) != (want & mask))
      fail($sformatf("%s: %04h reads %08h, expected %08h under mask %08h", what, addr, seen, want, mask));
  endtask

  // ------------------------------------------------------------------
  // target_256_*, target_255_*: the initiators keep 256 (or 255) transactions open at one target that
  // holds its responses

  task automatic test_target_open(input bit writes, input int total);
    int t;
    int port;
    string kind;
    logic [31:0] quiet_want;
    longint unsigned commands_before;
    max_cycles = 200000;
    kind = writes ? "writes" : "reads";
    traffic_default();
    t = $urandom_range(NUM_TARGETS - 1);
    port = NUM_INIT + t;
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 50;
      init_cfg[i].write_pct = writes ? 100 : 0;
      init_cfg[i].max_out = (i == 0) ? 32 - (256 - total) : 32;
      init_cfg[i].max_len = 4;
      init_cfg[i].target_mask = 8'(1 << t);
      // eight IDs per initiator fill the NoC's 64 target-side IDs exactly
      init_cfg[i].id_mask = 6'h07;
      init_cfg[i].secure_pct = 0;
    end
    tgt_cfg[t].max_reads = 512;
    tgt_max_writes = 512;
    tgt_hold[t] = 1'b1;
    corner_start();
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_TXN));

    // fill
    log_cmd("MARK fill");
    traffic_enable(1'b1);
    // AWs reach the target ahead of their data, so a write fill also waits for the last W burst
    for (int w = 0; w < 20000 && (corner_commands(port) < total || (writes && wb_count[port] < total)); w++)
      wait_cycles(1);
    wait_cycles(300);
    if (corner_open(port) != total) begin
      fail($sformatf("%0d transactions open at port %0d after the fill, expected %0d", corner_open(port), port,
                     total));
      return;
    end
    for (int p = 0; p < NUM_INIT; p++)
      if (corner_open(p) != init_cfg[p].max_out)
        fail($sformatf("initiator port %0d has %0d open, expected %0d", p, corner_open(p), init_cfg[p].max_out));

    // held and running
    log_cmd("MARK held_running");
    quiet_want = 0;
    for (int p = 0; p < P; p++) quiet_want[p] = corner_quiescent(p);
    expect_reg(ND_REG_RC_QUIESCENT, 32'hFFFF, quiet_want, $sformatf("%0d %s open at port %0d", total, kind, port));
    expect_reg(port_reg(port, ND_REG_PORT_STATUS), 32'h3FF, writes ? 32'h100 : 32'h200,
               $sformatf("PORT_STATUS with %0d %s open", total, kind));

    // stop the target port alone at transaction granularity
    log_cmd("MARK stop_target");
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_PORT_EN, 32'(1) << port);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(50);
    expect_reg(ND_REG_RC_STOPPED, 32'hFFFF, 32'(1) << port, "only the target port stopped");
    expect_reg(ND_REG_RC_SETTLED, 32'hFFFF, 32'h0, $sformatf("stopped with %0d %s outstanding", total, kind));
    expect_reg(ND_REG_RC_QUIESCENT, 32'hFFFF, quiet_want, "quiescent unchanged by the stop");

    // A step on a port that is not settled closes the open units and admits nothing, so with the
    // responses held it stays pending.
    log_cmd("MARK step_held");
    reg_write(ND_REG_RC_STEP_MASK, 32'(1) << port);
    commands_before = corner_commands(port);
    reg_write(ND_REG_RC_CMD, 32'h4);
    wait_cycles(300);
    expect_reg(ND_REG_RC_STEP_PENDING, 32'hFFFF, 32'(1) << port, "closing step with the responses held");
    expect_reg(ND_REG_RC_SETTLED, 32'hFFFF, 32'h0, "closing step with the responses held");
    if (corner_commands(port) != commands_before)
      fail($sformatf("closing step let %0d commands through port %0d", corner_commands(port) - commands_before,
                     port));

    // release the responses; the step ends once the port has settled
    log_cmd("MARK release");
    tgt_hold[t] = 1'b0;
    wait_reg(ND_REG_RC_STEP_PENDING, 32'(1) << port, 32'h0, 40000, "closing step after the release");
    wait_cycles(50);
    if (corner_open(port) != 0) fail($sformatf("step ended with %0d open at port %0d", corner_open(port), port));
    if (corner_commands(port) != commands_before)
      fail($sformatf("%0d commands passed the stopped port %0d", corner_commands(port) - commands_before, port));
    expect_reg(ND_REG_RC_SETTLED, 32'(1) << port, 32'(1) << port, "drained under the closing step");
    expect_reg(ND_REG_RC_QUIESCENT, 32'(1) << port, 32'(1) << port, "drained under the closing step");
    expect_reg(port_reg(port, ND_REG_PORT_STATUS), 32'h3FF, 32'h7, "drained under the closing step");

    // continue, and everything completes
    log_cmd("MARK continue");
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(2000);
    traffic_drain(8000);
    expect_reg(ND_REG_RC_STOPPED, 32'hFFFF, 32'h0, "after continue");
    expect_reg(ND_REG_RC_QUIESCENT, 32'hFFFF, 32'hFFFF, "after the drain");
    $display("target_%0d_%s: port %0d held %0d open, %0d commands in all, %0d passed it after the continue", total,
             kind, port, total, corner_commands(port), corner_commands(port) - commands_before);
  endtask

  // ------------------------------------------------------------------
  // beat_step_interleaved_r: beat steps on an initiator port whose reads interleave their data

  task automatic test_beat_step_interleaved_r();
    int port;
    int t;
    int steps = 40;
    longint unsigned ar_want;
    longint unsigned writes_before;
    longint unsigned interleaved_before;
    longint unsigned beats_before;
    logic [31:0] value;
    max_cycles = 200000;
    traffic_default();
    port = $urandom_range(NUM_INIT - 1);
    t = $urandom_range(NUM_TARGETS - 1);
    init_cfg[port].gen_pct = 60;
    init_cfg[port].write_pct = 0;
    init_cfg[port].target_mask = 8'(1 << t);
    init_cfg[port].id_mask = 6'h3F;
    init_cfg[port].max_len = 16;
    tgt_cfg[t].max_reads = 16;
    tgt_cfg[t].latency = 40;
    tgt_cfg[t].rvalid_pct = 90;
    corner_start();
    corner_watch_port = port;
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_BEAT));
    traffic_enable(1'b1);
    wait_cycles(2000);

    log_cmd("MARK stop");
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_PORT_EN, 32'(1) << port);
    reg_write(ND_REG_RC_STEP_MASK, 32'(1) << port);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(100);
    expect_reg(ND_REG_RC_STOPPED, 32'hFFFF, 32'(1) << port, "beat stop of one port");
    reg_read(ND_REG_RC_SETTLED, value);

    log_cmd("MARK steps");
    ar_want = corner_ar[port];
    writes_before = corner_aw[port] + corner_w[port];
    interleaved_before = corner_interleaved[port];
    beats_before = corner_r_beats[port];
    corner_open_ids_max = 0;
    for (int s = 0; s < steps && !fail_seen; s++) begin
      int w;
      if (corner_ar[port] != ar_want) begin
        fail($sformatf("step %0d: %0d ARs passed port %0d, expected %0d", s, corner_ar[port], port, ar_want));
        break;
      end
      for (w = 0; w < 2000 && !(a_s_arvalid[port] && !a_m_arvalid[port]); w++) wait_cycles(1);
      if (w == 2000) begin
        fail($sformatf("step %0d: no AR raised at port %0d", s, port));
        break;
      end
      reg_write(ND_REG_RC_CMD, 32'h4);
      ar_want++;
      for (w = 0; w < 200 && corner_ar[port] != ar_want; w++) wait_cycles(1);
      if (w == 200) fail($sformatf("step %0d: the withheld AR at port %0d did not pass", s, port));
      wait_cycles(2 + $urandom_range(6));
      if (s % 4 == 3) begin
        reg_read(ND_REG_RC_STEP_PENDING, value);
        if (value[port]) fail($sformatf("step %0d: still pending after its AR passed", s));
        reg_read(port_reg(port, ND_REG_PORT_STATUS), value);
      end
    end
    if (corner_aw[port] + corner_w[port] != writes_before) fail("write handshakes on a port with reads only");
    $display("beat_step_interleaved_r: port %0d, %0d steps, %0d ARs, %0d R beats of which %0d interleaved, up to %0d IDs open",
             port, steps, corner_ar[port], corner_r_beats[port] - beats_before,
             corner_interleaved[port] - interleaved_before, corner_open_ids_max);
    if (corner_interleaved[port] == interleaved_before) fail("no R beat interleaved with another read's burst");
    if (corner_open_ids_max < 3) fail($sformatf("at most %0d read IDs open during the steps", corner_open_ids_max));

    log_cmd("MARK continue");
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(1000);
    traffic_drain(6000);
    expect_reg(ND_REG_RC_QUIESCENT, 32'hFFFF, 32'hFFFF, "after the drain");
  endtask

  // ------------------------------------------------------------------
  // stop_funnel_full: a filter stop while the sink's memory port is stalled and the funnel is full

  localparam logic [31:0] CORNER_RING_BASE = 32'h4000_0000;
  localparam int CORNER_RING_SIZE = 20;

  task automatic test_stop_funnel_full();
    int stop_at;
    int t;
    int traced[$];
    int avail[$];
    logic [31:0] lo;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] wrptr;
    logic [31:0] commit_mask;
    logic [63:0] words[$];
    int unsigned records[P];
    int unsigned loss_records[P];
    int unsigned stream_losses[P];
    logic [31:0] fn_records[P];
    logic [31:0] fn_loss[P];
    logic [31:0] match_counts[P];
    int unsigned total_loss;
    int unsigned delivered_before;
    int unsigned lost_before;
    bit backed_up;
    int idx;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 30;
    start_up(1'b0);
    run_state = RUN_FREE;

    // ring in memory, regulator off, memory port stalled before the sink starts
    ddr_stall = 1'b1;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    reg_write(ND_REG_SNK_RING_BASE, CORNER_RING_BASE);
    reg_write(ND_REG_SNK_RING_SIZE, 32'(CORNER_RING_SIZE));
    reg_write(ND_REG_SNK_SHARE, 32'd1024);
    reg_write(ND_REG_SNK_CTRL, 32'hA);
    reg_write(ND_REG_SNK_CTRL, 32'h3);

    // four initiator ports trace everything, one of them also stops on a hot range
    for (int p = 0; p < NUM_INIT; p++) avail.push_back(p);
    avail.shuffle();
    for (int k = 0; k < 4; k++) traced.push_back(avail[k]);
    stop_at = traced[0];
    t = $urandom_range(NUM_TARGETS - 1);
    lo = {1'b0, 3'(t), 28'h0} + 32'h0100_0000;
    commit_mask = 0;
    foreach (traced[k]) begin
      program_filter(traced[k], 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      reg_write(port_reg(traced[k], ND_REG_PORT_TRACE), 32'h1);
      commit_mask[traced[k]] = 1'b1;
    end
    program_filter(stop_at, 1, FC_EN | FC_ADDR_EN, lo, lo + 32'h3FF, 32'd1, 32'h1);
    commit_ports(commit_mask, 2000);

    // The staging RAM fills first and then the funnel backs up, which shows as FN_RECORDS standing
    // still while the traced ports keep losing records.
    log_cmd("MARK fill");
    traffic_enable(1'b1);
    backed_up = 1'b0;
    delivered_before = 0;
    lost_before = 0;
    for (int w = 0; w < 300 && !backed_up; w++) begin
      int unsigned delivered;
      int unsigned lost;
      wait_cycles(300);
      delivered = 0;
      lost = 0;
      foreach (traced[k]) begin
        reg_read(ND_REG_FN_RECORDS + 16'(traced[k] * 4), value);
        delivered += value;
        reg_read(ND_REG_FN_LOSS + 16'(traced[k] * 4), value);
        lost += value;
      end
      backed_up = delivered != 0 && delivered == delivered_before && lost > lost_before && lost_before != 0;
      delivered_before = delivered;
      lost_before = lost;
    end
    if (!backed_up) begin
      fail($sformatf("the funnel never backed up with the sink's memory stalled (%0d records delivered, %0d lost)",
                     delivered_before, lost_before));
      return;
    end
    if (snk_w_cycles.size() != 0) fail($sformatf("%0d sink W beats on the stalled memory port", snk_w_cycles.size()));

    // stop from the hot range, checked per cycle as in stop_latency
    log_cmd("MARK stop");
    stop_on_hot_range(stop_at, lo, 8'(1 << stop_at));
    if (stop_cycle == 0) begin
      fail($sformatf("no command reached the hot range of port %0d", stop_at));
      return;
    end
    wait_cycles(STOP_LATENCY + 300);
    if (stop_first_withhold != 0 && stop_first_withhold < stop_cycle)
      fail($sformatf("first withheld handshake at %0d, before the stop at %0d", stop_first_withhold, stop_cycle));
    expect_reg(ND_REG_RC_STOP_SRC, 32'hFFFF_FFFF, 32'(1) << stop_at, "stop with the funnel full");
    expect_reg(ND_REG_RC_STOP_TIME_LO, 32'hFFFF_FFFF, 32'(time_of(stop_cycle)), "stop with the funnel full");
    expect_reg(ND_REG_RC_STOPPED, 32'hFFFF, 32'hFFFF, "stop with the funnel full");
    $display("stop_funnel_full: match on port %0d at cycle %0d, first withheld handshake at %0d, %0d ports withholding in cycle %0d",
             stop_at, stop_match_cycle, stop_first_withhold, stop_ports_at_t, stop_cycle);

    // held stopped with the memory still stalled
    log_cmd("MARK stalled");
    wait_cycles(2000);
    reg_read(ND_REG_SNK_STATUS, status);
    if (status[7]) fail("sink idle while its memory port is stalled");
    if (snk_w_cycles.size() != 0) fail("sink wrote to the stalled memory port");

    // release the memory, continue, drain
    log_cmd("MARK release");
    ddr_stall = 1'b0;
    wait_cycles(200);
    continue_fabric(20);
    wait_cycles(3000);
    traffic_drain(6000);
    wait_cycles(2000);
    reg_write(ND_REG_SNK_CTRL, 32'h2);
    wait_reg(ND_REG_SNK_STATUS, 32'h80, 32'h80, 60000, "sink idle after the memory was released");
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    if (wrptr == 0) fail("nothing reached the ring");

    // ring read-out and per-port accounting
    log_cmd("MARK readout");
    for (int k = 0; k < int'(wrptr / 8); k++) begin
      logic [28:0] a;
      logic [63:0] word;
      a = 29'((CORNER_RING_BASE >> 3) + k);
      word = ddr_mem.exists(a) ? ddr_mem[a] : 64'h0;
      words.push_back(word);
      $fdisplay(fd_trace, "MEM %0h %016h", k, word);
    end
    foreach (records[p]) begin
      records[p] = 0;
      loss_records[p] = 0;
      stream_losses[p] = 0;
    end
    idx = 0;
    while (idx < words.size()) begin
      logic [63:0] h;
      h = words[idx];
      if (h == 64'h0) begin
        idx++;
        continue;
      end
      if ((idx % 64) + h[9:8] + 1 > 64) fail($sformatf("record at word %0d crosses a block boundary", idx));
      case (h[3:0])
        ND_REC_COMPACT, ND_REC_FULL: records[h[7:4]]++;
        ND_REC_LOSS: begin
          loss_records[h[7:4]]++;
          stream_losses[h[7:4]] += h[63:35];
        end
        default: fail($sformatf("word %0d: record type %0d", idx, h[3:0]));
      endcase
      idx += h[9:8] + 1;
    end
    wait_cycles(100);
    total_loss = 0;
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(p * 4), fn_records[p]);
      reg_read(ND_REG_FN_LOSS + 16'(p * 4), fn_loss[p]);
      reg_read(ev_reg(p, ND_REG_EV_MATCH), match_counts[p]);
      total_loss += fn_loss[p];
      if (fn_records[p] != records[p] + loss_records[p])
        fail($sformatf("port %0d: FN_RECORDS %0d, %0d transaction and %0d loss records in the ring", p,
                       fn_records[p], records[p], loss_records[p]));
      if (records[p] + fn_loss[p] != match_counts[p])
        fail($sformatf("port %0d: records %0d plus losses %0d, expected EV_MATCH[0] %0d", p, records[p],
                       fn_loss[p], match_counts[p]));
    end
    foreach (traced[k])
      $display("stop_funnel_full: port %0d, %0d matches, %0d records, %0d lost (%0d in loss records)", traced[k],
               match_counts[traced[k]], records[traced[k]], fn_loss[traced[k]], stream_losses[traced[k]]);
    $display("stop_funnel_full: %0d words in the ring, %0d records lost in all", wrptr / 8, total_loss);
  endtask

  // ------------------------------------------------------------------
  // global_stop_settled: transaction-granularity stop of every port with commands inside the NoC

  task automatic test_global_stop_settled();
    int rounds = 3;
    int unsettled_rounds = 0;
    logic [31:0] stopped;
    logic [31:0] settled;
    logic [31:0] quiet;
    logic [31:0] rc_status;
    logic [31:0] settled_want;
    logic [31:0] value;
    max_cycles = 300000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 30;
    corner_start();
    for (int p = 0; p < P; p++) reg_write(port_reg(p, ND_REG_PORT_RC), 32'(ND_GRAN_TXN));
    traffic_enable(1'b1);
    wait_cycles(2000);

    for (int r = 0; r < rounds && !fail_seen; r++) begin
      int w;
      log_cmd($sformatf("MARK round_%0d", r));
      for (w = 0; w < 5000 && corner_in_flight() < 4; w++) wait_cycles(1);
      corner_stop_cycle = 0;
      corner_ports_at_stop = 0;
      corner_stop_armed = 1'b1;
      reg_write(ND_REG_RC_CMD, 32'h1);
      if (corner_stop_cycle == 0) begin
        fail("the RC_CMD stop was not seen completing");
        break;
      end

      // Targets finish what they accepted, but a command still inside the NoC waits at its stopped
      // target, so its initiator port stays unsettled until continue.
      wait_cycles(3000);
      reg_read(ND_REG_RC_STOPPED, stopped);
      reg_read(ND_REG_RC_SETTLED, settled);
      reg_read(ND_REG_RC_QUIESCENT, quiet);
      reg_read(ND_REG_RC_STATUS, rc_status);
      settled_want = 0;
      for (int p = 0; p < P; p++) settled_want[p] = corner_quiescent(p) && !corner_waiting(p);
      if (stopped[15:0] != 16'hFFFF) fail($sformatf("round %0d: RC_STOPPED %08h", r, stopped));
      if (settled[15:0] != settled_want[15:0])
        fail($sformatf("round %0d: RC_SETTLED %08h, expected %08h from the ports' open transactions", r, settled,
                       settled_want));
      if (settled[15:8] != 8'hFF) fail($sformatf("round %0d: target ports not all settled (%08h)", r, settled));
      if (!rc_status[1] || rc_status[2] != (settled[15:0] == 16'hFFFF))
        fail($sformatf("round %0d: RC_STATUS %08h with RC_SETTLED %08h", r, rc_status, settled));
      expect_reg(ND_REG_RC_STOP_TIME_LO, 32'hFFFF_FFFF, 32'(time_of(corner_stop_cycle)),
                 $sformatf("round %0d stop time", r));
      for (int p = 0; p < NUM_INIT; p++) if (!settled[p]) reg_read(port_reg(p, ND_REG_PORT_STATUS), value);
      if (settled[7:0] != 8'hFF) unsettled_rounds++;
      $display("global_stop_settled: round %0d, stop at %0d with %0d commands in the NoC, %0d ports withholding then, settled %04h, quiescent %04h",
               r, corner_stop_cycle, corner_stop_in_flight, corner_ports_at_stop, settled[15:0], quiet[15:0]);

      log_cmd($sformatf("MARK continue_%0d", r));
      continue_fabric(10);
      wait_cycles(1000 + $urandom_range(1000));
    end
    traffic_drain(6000);
    expect_reg(ND_REG_RC_QUIESCENT, 32'hFFFF, 32'hFFFF, "after the drain");
    if (unsettled_rounds == 0) fail("no stop left an initiator port unsettled");
    if (stop_blocked_checks == 0) fail("no VALID was checked against a stop");
  endtask
