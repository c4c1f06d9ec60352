// Test sequences of tb_top (included in the module body)

  string test_name = "passthrough";
  string log_dir = ".";
  int unsigned max_cycles = 200000;

  `include "nd_defs.vh"

  // ------------------------------------------------------------------
  // pins and resets, applied between two edges and logged for the next one

  task automatic set_dbg_rst(input logic level);
    @(negedge clk);
    dbg_rst_n = level;
    log_cmd($sformatf("RST DBG %0d", level));
  endtask

  task automatic set_fn_rst(input logic level);
    @(negedge clk);
    fn_rst_n = level;
    log_cmd($sformatf("RST FN %0d", level));
  endtask

  task automatic set_pin(input logic level);
    @(negedge clk);
    dbg_req = level;
    log_cmd($sformatf("PIN %0d", level));
  endtask

  task automatic set_halt(input int cluster, input logic level);
    @(negedge clk);
    halt_in[cluster] = level;
    log_cmd($sformatf("HALT %0d %0d", cluster, level));
  endtask

  task automatic set_dbgen(input logic level);
    @(negedge clk);
    dbgen = level;
    log_cmd($sformatf("DBGEN %0d", level));
  endtask

  task automatic set_spiden(input logic level);
    @(negedge clk);
    spiden = level;
    log_cmd($sformatf("SPIDEN %0d", level));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // registers

  function automatic logic [15:0] port_reg(int p, logic [15:0] offset);
    return ND_REGION_PORT + 16'(p) * ND_PORT_STRIDE + offset;
  endfunction

  function automatic logic [15:0] flt_reg(int p, int f, logic [15:0] offset);
    return port_reg(p, ND_REG_FLT_BASE + 16'(f) * ND_REG_FLT_STRIDE + offset);
  endfunction

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  // FLT_CTRL fields
  localparam logic [31:0] FC_EN = 32'h1;
  localparam logic [31:0] FC_ADDR_EN = 32'h2;
  localparam logic [31:0] FC_DATA_EN = 32'h4;
  localparam logic [31:0] FC_ID_EN = 32'h8;
  localparam logic [31:0] FC_DIR_EN = 32'h10;
  localparam logic [31:0] FC_PROT_EN = 32'h20;
  localparam logic [31:0] FC_DIR_WRITE = 32'h40;

  task automatic program_filter(input int p, input int f, input logic [31:0] ctrl, input logic [31:0] lo,
                                input logic [31:0] hi, input logic [31:0] thresh, input logic [31:0] action);
    reg_write(flt_reg(p, f, ND_REG_FLT_ADDR_LO), lo);
    reg_write(flt_reg(p, f, ND_REG_FLT_ADDR_HI), hi);
    reg_write(flt_reg(p, f, ND_REG_FLT_THRESH), thresh);
    reg_write(flt_reg(p, f, ND_REG_FLT_ACTION), action);
    reg_write(flt_reg(p, f, ND_REG_FLT_CTRL), ctrl);
  endtask

  task automatic commit_ports(input logic [31:0] mask, input int timeout);
    logic [31:0] pending;
    int start;
    reg_write(ND_REG_COMMIT, mask);
    start = int'(now());
    forever begin
      reg_read(ND_REG_COMMIT_PENDING, pending);
      if ((pending & mask) == 0) break;
      if (int'(now()) - start > timeout) begin
        fail($sformatf("commit of %04h still pending after %0d cycles (%04h)", mask, timeout, pending));
        break;
      end
      wait_cycles(20);
    end
  endtask

  // ------------------------------------------------------------------
  // traffic presets

  task automatic traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].enable = 1'b0;
      init_cfg[i].gen_pct = 20;
      init_cfg[i].write_pct = 50;
      init_cfg[i].max_out = 32;
      init_cfg[i].max_len = 32;
      init_cfg[i].early_bursts = (i % 3);
      init_cfg[i].valid_pct = 70;
      init_cfg[i].bready_pct = 80;
      init_cfg[i].rready_pct = 80;
      init_cfg[i].target_mask = 8'hFF;
      init_cfg[i].window = 16384;
      init_cfg[i].id_mask = (i % 2) ? 6'h3F : 6'h07;
      init_cfg[i].secure_pct = 10;
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      tgt_cfg[t].ready_pct = 75;
      tgt_cfg[t].coupled = (t % 4) == 3;
      tgt_cfg[t].rvalid_pct = 80;
      tgt_cfg[t].bvalid_pct = 80;
      tgt_cfg[t].max_reads = 8;
      tgt_cfg[t].latency = 2 + t;
      tgt_cfg[t].err_pct = 3;
    end
    noc_ready_pct = 85;
    noc_valid_pct = 85;
  endtask

  task automatic traffic_enable(input bit on);
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].enable = on;
  endtask

  // ------------------------------------------------------------------
  // bring-up: pins, resets, checks

  task automatic start_up(input bit with_copy_b);
    dbg_rst_n = 1'b0;
    fn_rst_n = 1'b0;
    halt_in = '0;
    dbg_req = 1'b0;
    dbgen = 1'b1;
    spiden = 1'b0;
    copy_b_on = with_copy_b;
    log_cmd("RST DBG 0");
    log_cmd("RST FN 0");
    log_cmd("RST TRST 0");
    log_cmd("PIN 0");
    for (int k = 0; k < CLUSTERS; k++) log_cmd($sformatf("HALT %0d 0", k));
    log_cmd("DBGEN 1");
    log_cmd("SPIDEN 0");
    wait_cycles(4);
    set_dbg_rst(1'b1);
    set_fn_rst(1'b1);
    u_jtag.set_trst(1'b1);
    wait_cycles(4);
    checks_on = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // passthrough: stops disabled, debug on, every handshake against the wire copy

  task automatic test_passthrough();
    int unsigned cycles = 100000;
    int unsigned start;
    longint unsigned least;
    max_cycles = cycles + 20000;
    traffic_default();
    traffic_enable(1'b1);
    start_up(1'b1);
    compare_on = 1'b1;
    run_state = RUN_FREE;
    start = now();

    // debug on with triggers armed everywhere, but no port takes a stop
    reg_write(ND_REG_RC_PORT_EN, 32'h0);
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd40, 32'h5);
      program_filter(p, 1, FC_EN | FC_ADDR_EN, 32'h0000_0000, 32'h0000_1FFF, 32'd10, 32'hF);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), 32'h13);
    end
    reg_write(ND_REG_COMMIT, 32'hFFFF);
    wait_cycles(5000);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(2000);
    reg_write(ND_REG_RC_STEP_MASK, 32'hFFFF);
    reg_write(ND_REG_RC_CMD, 32'h4);
    wait_cycles(2000);
    reg_write(ND_REG_RC_CMD, 32'h2);
    while (now() < start + cycles) wait_cycles(100);

    least = handshakes_a[0];
    for (int p = 1; p < P; p++) if (handshakes_a[p] < least) least = handshakes_a[p];
    $display("passthrough: %0d cycles, %0d handshakes on 16 ports identical to the wire copy (fewest on one port %0d)",
             compared_cycles, compared_handshakes, least);
    if (compared_cycles < cycles) fail($sformatf("only %0d cycles compared", compared_cycles));
    if (least < 1000) fail($sformatf("a port saw only %0d handshakes", least));
  endtask

  // ------------------------------------------------------------------
  // stop_latency: command-match filters with the stop action under random traffic

  task automatic test_stop_latency();
    int rounds = 12;
    int used[P];
    int round_port[$];
    int round_filter[$];
    logic [31:0] round_lo[$];
    bit [7:0] round_mask[$];
    logic [31:0] commit_mask;
    int unsigned lat_min = '1;
    int unsigned lat_max = 0;
    int rounds_seen_at_t = 0;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 30;
    start_up(1'b0);
    run_state = RUN_FREE;

    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) begin
      logic [31:0] rc;
      reg_read(port_reg(p, ND_REG_PORT_RC), rc);
      if (rc[1:0] != ND_GRAN_BEAT) fail($sformatf("port %0d granularity %0d after reset", p, rc[1:0]));
    end
    foreach (used[p]) used[p] = 0;
    commit_mask = 0;
    for (int r = 0; r < rounds; r++) begin
      int p;
      int t;
      logic [31:0] lo;
      do p = $urandom_range(P - 1); while (used[p] >= 4);
      t = (p >= 8) ? p - 8 : $urandom_range(NUM_TARGETS - 1);
      lo = {1'b0, 3'(t), 28'h0} + 32'h0100_0000 + 32'(r) * 32'h1000;
      program_filter(p, used[p], FC_EN | FC_ADDR_EN, lo, lo + 32'h3FF, 32'd1, 32'h1);
      round_port.push_back(p);
      round_filter.push_back(used[p]);
      round_lo.push_back(lo);
      round_mask.push_back((p >= 8) ? 8'hFF : 8'(1 << p));
      used[p]++;
      commit_mask[p] = 1'b1;
    end
    commit_ports(commit_mask, 2000);
    traffic_enable(1'b1);
    wait_cycles(2000);

    for (int r = 0; r < rounds; r++) begin
      int unsigned waited;
      log_cmd($sformatf("MARK round_%0d", r));
      stop_port = round_port[r];
      stop_lo = round_lo[r];
      stop_hi = round_lo[r] + 32'h3FF;
      stop_match_cycle = 0;
      stop_cycle = 0;
      stop_first_withhold = 0;
      stop_ports_at_t = 0;
      stop_armed = 1'b1;
      hot_lo = stop_lo;
      hot_hi = stop_hi;
      hot_mask = round_mask[r];
      hot_pct = 10;
      hot_on = 1'b1;
      waited = 0;
      while (stop_cycle == 0 && waited < 40000) begin
        wait_cycles(1);
        waited++;
      end
      hot_on = 1'b0;
      if (stop_cycle == 0) begin
        fail($sformatf("round %0d: no command reached the hot range of port %0d", r, stop_port));
        break;
      end
      // hold the stop and check it, then continue
      wait_cycles(STOP_LATENCY + 150);
      if (stop_first_withhold != 0) begin
        int unsigned lat;
        lat = stop_first_withhold - stop_match_cycle;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
      end
      if (stop_ports_at_t > 0) rounds_seen_at_t++;
      $display("round %0d: match on port %0d at cycle %0d, first withheld handshake at %0d, %0d ports withholding then",
               r, stop_port, stop_match_cycle, stop_first_withhold, stop_ports_at_t);
      stop_armed = 1'b0;
      run_state = RUN_ANY;
      reg_write(ND_REG_RC_CMD, 32'h2);
      wait_cycles(20);
      run_state = RUN_FREE;
      wait_cycles(500 + $urandom_range(500));
    end
    $display("stop latency: %0d triggers, first withheld handshake %0d to %0d cycles after the match, %0d triggers with ports withholding in cycle %0d",
             rounds, lat_min, lat_max, rounds_seen_at_t, STOP_LATENCY);
    if (rounds_seen_at_t == 0) fail("no trigger showed a withheld handshake in the predicted cycle");
    if (stop_blocked_checks == 0) fail("no VALID was ever checked against a stop");
  endtask

  // ------------------------------------------------------------------
  // TAP window

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_DBG_ACCESS = 4'b1000;
  localparam int TAP_IDLE = 5;

  // one DBG_ACCESS scan: issue (go) an access and collect the result of the previous one
  task automatic tap_scan(input bit go, input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          output bit busy, output bit err, output logic [31:0] rdata);
    logic [63:0] din;
    logic [63:0] dout;
    din = '0;
    din[0] = go;
    din[1] = write;
    din[17:2] = addr;
    din[49:18] = wdata;
    u_jtag.scan(1'b0, 50, din, dout);
    busy = dout[0];
    err = dout[1];
    rdata = dout[49:18];
    u_jtag.idle(TAP_IDLE);
  endtask

  // a sequence of reads, each result arriving with the next scan
  task automatic tap_read_words(input logic [15:0] addrs[$], output logic [31:0] values[$], output bit any_err);
    bit busy;
    bit err;
    logic [31:0] data;
    int unsigned issued_cycle[$];
    values.delete();
    any_err = 1'b0;
    for (int k = 0; k <= addrs.size(); k++) begin
      bit go;
      go = (k < addrs.size());
      tap_scan(go, 1'b0, go ? addrs[k] : 16'h0, 32'h0, busy, err, data);
      if (go) issued_cycle.push_back(now());
      if (k > 0) begin
        values.push_back(data);
        log_cmd($sformatf("TAPR %04h %08h %0d", addrs[k-1], data, {busy, err}));
        if (busy || err) begin
          any_err = 1'b1;
          fail($sformatf("TAP read of %04h returned busy %0d error %0d", addrs[k-1], busy, err));
        end
      end
    end
  endtask

  task automatic tap_write(input logic [15:0] addr, input logic [31:0] data);
    bit busy;
    bit err;
    logic [31:0] unused;
    tap_scan(1'b1, 1'b1, addr, data, busy, err, unused);
    tap_scan(1'b0, 1'b0, 16'h0, 32'h0, busy, err, unused);
    log_cmd($sformatf("TAPW %04h %08h %0d", addr, data, {busy, err}));
    if (busy || err) fail($sformatf("TAP write of %04h returned busy %0d error %0d", addr, busy, err));
  endtask

  // ------------------------------------------------------------------
  // e2e_trace: one traced filter on one port, buffer mode, read back through APB and the TAP

  int unsigned e2e_port = 0;
  logic [31:0] e2e_lo;
  logic [31:0] e2e_hi;
  bit e2e_count_on = 1'b0;
  int unsigned e2e_matches = 0;

  always @(posedge clk) begin
    if (e2e_count_on) begin
      int p;
      p = int'(e2e_port);
      if (a_m_awvalid[p] && a_m_awready[p] && a_m_awprot[p*3+1] && burst_hits(aw_cmd_a(p), e2e_lo, e2e_hi))
        e2e_matches++;
      if (a_m_arvalid[p] && a_m_arready[p] && a_m_arprot[p*3+1] && burst_hits(ar_cmd_a(p), e2e_lo, e2e_hi))
        e2e_matches++;
    end
  end

  task automatic test_e2e_trace();
    logic [31:0] value;
    logic [31:0] wrptr;
    logic [31:0] status;
    logic [31:0] words;
    logic [31:0] loss;
    logic [63:0] buf_words[$];
    int unsigned records;
    int unsigned losses_in_stream;
    int unsigned idx;
    int tap_count;
    logic [15:0] tap_addrs[$];
    logic [31:0] tap_values[$];
    bit tap_err;
    logic [63:0] idcode;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 10;
    start_up(1'b0);
    run_state = RUN_FREE;

    // TAP identification first
    u_jtag.logic_reset();
    u_jtag.scan(1'b0, 32, 64'h0, idcode);
    u_jtag.idle(TAP_IDLE);
    if (idcode[31:0] != 32'h14E4_4001) fail($sformatf("IDCODE %08h, expected 14e44001", idcode[31:0]));
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, idcode);
    u_jtag.idle(TAP_IDLE);

    // one address filter with trace on an initiator port, first data beat in records
    e2e_port = $urandom_range(7);
    e2e_lo = 32'h0000_0000 + 32'h0000_0800;
    e2e_hi = 32'h0000_17FF;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    program_filter(e2e_port, 0, FC_EN | FC_ADDR_EN, e2e_lo, e2e_hi, 32'd0, 32'h0);
    reg_write(port_reg(e2e_port, ND_REG_PORT_TRACE), 32'h11);
    commit_ports(32'(1) << e2e_port, 2000);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);

    // traffic, then drain
    e2e_count_on = 1'b1;
    traffic_enable(1'b1);
    log_cmd("MARK traffic");
    wait_cycles(20000);
    traffic_enable(1'b0);
    wait_cycles(3000);
    e2e_count_on = 1'b0;
    log_cmd("MARK drained");
    reg_write(ND_REG_SNK_CTRL, 32'h0);
    for (int k = 0; k < 100; k++) begin
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) break;
      wait_cycles(10);
    end
    if (!status[7]) fail("sink never became idle after disable");
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    reg_read(ND_REG_FN_LOSS + 16'(e2e_port * 4), loss);
    if (status[4]) fail($sformatf("buffer wrapped (%0d words), the test needs less traffic", words));

    // APB read-out from index 0
    reg_write(ND_REG_SNK_BUF_ADDR, 32'h0);
    for (int k = 0; k < int'(wrptr); k++) begin
      logic [31:0] lo_half;
      logic [31:0] hi_half;
      reg_read(ND_REG_SNK_BUF_DATA_LO, lo_half);
      reg_read(ND_REG_SNK_BUF_DATA_HI, hi_half);
      buf_words.push_back({hi_half, lo_half});
      $fdisplay(fd_trace, "APB %03h %016h", k, {hi_half, lo_half});
    end

    // decode the framing and count this port's records
    records = 0;
    losses_in_stream = 0;
    idx = 0;
    while (idx < buf_words.size()) begin
      logic [63:0] h;
      h = buf_words[idx];
      if (h == 64'h0) begin
        idx++;
        continue;
      end
      if (h[7:4] != 4'(e2e_port)) fail($sformatf("record at %0d from port %0d, only port %0d traces", idx, h[7:4], e2e_port));
      case (h[3:0])
        ND_REC_COMPACT, ND_REC_FULL: records++;
        ND_REC_LOSS: losses_in_stream += h[63:35];
        default: fail($sformatf("word %0d: record type %0d", idx, h[3:0]));
      endcase
      if ((idx % 64) + h[9:8] + 1 > 64) fail($sformatf("record at %0d crosses a block boundary", idx));
      idx += h[9:8] + 1;
    end

    // the first block once more through the TAP window
    tap_count = (int'(wrptr) < 32) ? int'(wrptr) : 32;
    tap_write(ND_REG_SNK_BUF_ADDR, 32'h0);
    for (int k = 0; k < tap_count; k++) begin
      tap_addrs.push_back(ND_REG_SNK_BUF_DATA_LO);
      tap_addrs.push_back(ND_REG_SNK_BUF_DATA_HI);
    end
    tap_read_words(tap_addrs, tap_values, tap_err);
    for (int k = 0; k < tap_count && 2 * k + 1 < tap_values.size(); k++) begin
      logic [63:0] w;
      w = {tap_values[2*k+1], tap_values[2*k]};
      $fdisplay(fd_trace, "TAP %03h %016h", k, w);
      if (w != buf_words[k]) fail($sformatf("word %0d through the TAP %016h, through APB %016h", k, w, buf_words[k]));
    end

    $display("e2e_trace: port %0d, %0d matching commands, %0d records in %0d words, %0d lost (FN_LOSS %0d), %0d words compared through the TAP",
             e2e_port, e2e_matches, records, wrptr, losses_in_stream, loss, tap_count);
    if (e2e_matches < 20) fail($sformatf("only %0d matching commands on port %0d", e2e_matches, e2e_port));
    if (records + loss != e2e_matches)
      fail($sformatf("records %0d plus losses %0d, expected %0d matching transactions", records, loss, e2e_matches));
  endtask

  // ------------------------------------------------------------------
  // main

  initial begin
    int unsigned s;
    if ($value$plusargs("seed=%d", s)) seed = s;
    if (!$value$plusargs("test=%s", test_name)) test_name = "passthrough";
    if (!$value$plusargs("logdir=%s", log_dir)) log_dir = ".";
    process::self().srandom(seed);
    fd_ports = $fopen({log_dir, "/ports.log"}, "w");
    fd_cmds = $fopen({log_dir, "/cmds.log"}, "w");
    fd_trace = $fopen({log_dir, "/trace.log"}, "w");
    if (fd_ports == 0 || fd_cmds == 0 || fd_trace == 0) begin
      $display("RESULT FAIL %s seed=%0d cycle=0 cannot open logs in %s", test_name, seed, log_dir);
      $fatal(1);
    end
    $fdisplay(fd_cmds, "0 TEST %s %0d", test_name, seed);
    fork
      begin
        case (test_name)
          "passthrough": test_passthrough();
          "stop_latency": test_stop_latency();
          "e2e_trace": test_e2e_trace();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        wait (cyc >= max_cycles);
        fail($sformatf("watchdog: %0d cycles", max_cycles));
      end
      begin
        wait (fail_seen);
        wait_cycles(2);
      end
    join_any
    finish_test();
  end

  task automatic finish_test();
    log_cmd("END");
    $fclose(fd_ports);
    $fclose(fd_cmds);
    $fclose(fd_trace);
    fd_ports = 0;
    fd_cmds = 0;
    fd_trace = 0;
    if (fail_seen) begin
      $display("RESULT FAIL %s seed=%0d cycle=%0d %s (%0d errors)", test_name, seed, fail_cycle, fail_text,
               error_count);
      $fatal(1);
    end else begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end
  endtask
