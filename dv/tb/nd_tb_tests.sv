// Test sequences of tb_top (included in the module body)

  string test_name = "passthrough";
  string log_dir = ".";
  int unsigned max_cycles = 200000;

  `include "nd_defs.vh"

  // ------------------------------------------------------------------
  // pins and resets, applied between two edges and logged for the next one

  // cycle of the last debug reset release as logged; time t of cycle k is k - dbg_release - 3
  int unsigned dbg_release = 0;

  task automatic set_dbg_rst(input logic level);
    @(negedge clk);
    dbg_rst_n = level;
    log_cmd($sformatf("RST DBG %0d", level));
    if (level) dbg_release = now();
  endtask

  function automatic longint unsigned time_of(int unsigned cycle);
    return longint'(cycle) - longint'(dbg_release) - 3;
  endfunction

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
      init_cfg[i].max_out = OUTSTANDING;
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
    int rounds = (4 * P < 12) ? 4 * P : 12;  // four filters per port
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
      log_cmd($sformatf("MARK round_%0d", r));
      stop_on_hot_range(round_port[r], round_lo[r], round_mask[r]);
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
      continue_fabric(20);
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

  typedef struct {
    logic [63:0] w[4];
    int unsigned n;
    int unsigned index;
  } rec_t;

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
    rec_t recs[$];
    int unsigned records;
    int unsigned losses_in_stream;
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
    e2e_port = $urandom_range((P < 8 ? P : 8) - 1);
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
    sink_disable(status);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    reg_read(ND_REG_FN_LOSS + 16'(e2e_port * 4), loss);
    if (status[4]) fail($sformatf("buffer wrapped (%0d words), the test needs less traffic", words));

    // APB read-out from index 0, then this port's records
    sink_read_buffer(wrptr, buf_words);
    parse_records(buf_words, e2e_port, recs, losses_in_stream);
    records = recs.size();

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
  // shared pieces of the later tests

  function automatic logic [15:0] ev_reg(int p, logic [15:0] offset);
    return port_reg(p, offset);
  endfunction

  task automatic wait_reg(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                          input int timeout, input string what);
    logic [31:0] seen;
    int start;
    start = int'(now());
    forever begin
      reg_read(addr, seen);
      if ((seen & mask) == value) break;
      if (int'(now()) - start > timeout) begin
        fail($sformatf("%s: %04h reads %08h after %0d cycles, expected %08h under mask %08h", what, addr, seen,
                       timeout, value, mask));
        break;
      end
      wait_cycles(10);
    end
  endtask

  // an APB read whose setup phase falls in the cycle after the current edge; returns the completing cycle
  task automatic timed_read(input logic [15:0] addr, output logic [31:0] data, output int unsigned done);
    reg_read(addr, data);
    done = now();
  endtask

  task automatic traffic_drain(input int cycles);
    traffic_enable(1'b0);
    wait_cycles(cycles);
    for (int i = 0; i < NUM_INIT; i++) begin
      int unsigned left;
      case (i)
        0: left = u_sys_a.g_init[0].u_master.open_count;
        1: left = u_sys_a.g_init[1].u_master.open_count;
        2: left = u_sys_a.g_init[2].u_master.open_count;
        3: left = u_sys_a.g_init[3].u_master.open_count;
        4: left = u_sys_a.g_init[4].u_master.open_count;
        5: left = u_sys_a.g_init[5].u_master.open_count;
        6: left = u_sys_a.g_init[6].u_master.open_count;
        default: left = u_sys_a.g_init[7].u_master.open_count;
      endcase
      if (left != 0) fail($sformatf("initiator %0d still has %0d transactions open after %0d cycles", i, left, cycles));
    end
  endtask

  task automatic sink_disable(output logic [31:0] status);
    reg_write(ND_REG_SNK_CTRL, 32'h0);
    for (int k = 0; k < 100; k++) begin
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) break;
      wait_cycles(10);
    end
    if (!status[7]) fail("sink never became idle after disable");
  endtask

  // buffer words from index 0 up to the write pointer through APB
  task automatic sink_read_buffer(input logic [31:0] wrptr, output logic [63:0] words[$]);
    words.delete();
    reg_write(ND_REG_SNK_BUF_ADDR, 32'h0);
    for (int k = 0; k < int'(wrptr); k++) begin
      logic [31:0] lo_half;
      logic [31:0] hi_half;
      reg_read(ND_REG_SNK_BUF_DATA_LO, lo_half);
      reg_read(ND_REG_SNK_BUF_DATA_HI, hi_half);
      words.push_back({hi_half, lo_half});
      $fdisplay(fd_trace, "APB %03h %016h", k, {hi_half, lo_half});
    end
  endtask

  task automatic sink_dump(output logic [63:0] words[$]);
    logic [31:0] status;
    logic [31:0] wrptr;
    sink_disable(status);
    if (status[4]) fail("trace buffer wrapped, the test needs less traffic");
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    sink_read_buffer(wrptr, words);
  endtask

  // Arm the stop check on a range of one port and steer commands into it until the stop, for at
  // most 40,000 cycles. The caller finds stop_cycle still zero when nothing matched.
  task automatic stop_on_hot_range(input int port, input logic [31:0] lo, input bit [7:0] initiators);
    stop_port = port;
    stop_lo = lo;
    stop_hi = lo + 32'h3FF;
    stop_match_cycle = 0;
    stop_cycle = 0;
    stop_first_withhold = 0;
    stop_ports_at_t = 0;
    stop_armed = 1'b1;
    hot_lo = stop_lo;
    hot_hi = stop_hi;
    hot_mask = initiators;
    hot_pct = 10;
    hot_on = 1'b1;
    for (int w = 0; w < 40000 && stop_cycle == 0; w++) wait_cycles(1);
    hot_on = 1'b0;
  endtask

  // continue by RC_CMD; the checks accept any handshake until the shells have let go
  task automatic continue_fabric(input int release_cycles);
    stop_armed = 1'b0;
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(release_cycles);
    run_state = RUN_FREE;
  endtask

  task automatic fn_reset_pulse(input int cycles, output int unsigned release_cycle);
    set_fn_rst(1'b0);
    wait_cycles(cycles);
    set_fn_rst(1'b1);
    release_cycle = now();
  endtask

  // RC_STOPPED read set up in the cycle after a functional reset, due eight cycles after the release
  task automatic stopped_after_fn_reset(input int unsigned release_cycle, input logic [31:0] want,
                                        input string state, output int unsigned done);
    logic [31:0] value;
    @(posedge clk);
    timed_read(ND_REG_RC_STOPPED, value, done);
    if (value != want)
      fail($sformatf("RC_STOPPED %08h after a functional reset while %s, expected %08h", value, state, want));
    if (done != release_cycle + 8)
      fail($sformatf("register read set up in the cycle after the functional reset completed in cycle %0d, expected %0d",
                     done, release_cycle + 8));
  endtask

  // split the buffer into records of one port; loss records add to losses
  task automatic parse_records(input logic [63:0] words[$], input int port, output rec_t recs[$],
                               output int unsigned losses);
    int unsigned idx;
    recs.delete();
    losses = 0;
    idx = 0;
    while (idx < words.size()) begin
      logic [63:0] h;
      rec_t r;
      h = words[idx];
      if (h == 64'h0) begin
        idx++;
        continue;
      end
      r.n = h[9:8] + 1;
      r.index = idx;
      for (int k = 0; k < 4; k++) r.w[k] = (idx + k < words.size()) ? words[idx+k] : 64'h0;
      if (h[7:4] != 4'(port)) fail($sformatf("record at %0d from port %0d, only port %0d traces", idx, h[7:4], port));
      if ((idx % 64) + r.n > 64) fail($sformatf("record at %0d crosses a block boundary", idx));
      case (h[3:0])
        ND_REC_COMPACT, ND_REC_FULL: recs.push_back(r);
        ND_REC_LOSS: losses += h[63:35];
        default: fail($sformatf("word %0d: record type %0d", idx, h[3:0]));
      endcase
      idx += r.n;
    end
  endtask

  // take the first command in the list that a record describes; -1 when none
  function automatic int take_cmd(ref seen_cmd_t cmds[$], input bit write, input logic [5:0] id,
                                  input logic [7:0] len, input bit check_addr, input logic [31:0] addr);
    foreach (cmds[i]) begin
      if (cmds[i].write == write && cmds[i].c.id == id && cmds[i].c.len == len &&
          (!check_addr || cmds[i].c.addr == addr)) begin
        cmds.delete(i);
        return i;
      end
    end
    return -1;
  endfunction

  // ------------------------------------------------------------------
  // resets: TAP, functional and debug reset under traffic

  task automatic test_resets();
    int port;
    int unsigned done;
    int unsigned rel;
    logic [31:0] value;
    logic [63:0] idcode;
    logic [15:0] tap_addrs[$];
    logic [31:0] tap_values[$];
    bit tap_err;
    bit busy;
    bit err;
    logic [31:0] unused;
    logic [31:0] hot_lo_r;
    longint unsigned blocked_before;
    int unsigned fn_rst_cycles;
    max_cycles = 200000;
    traffic_default();
    start_up(1'b0);
    run_state = RUN_FREE;

    // a stop filter on a range no ordinary command reaches, committed before traffic
    port = $urandom_range(7);
    hot_lo_r = {1'b0, 3'($urandom_range(NUM_TARGETS - 1)), 28'h0} + 32'h0100_0000;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    program_filter(port, 0, FC_EN | FC_ADDR_EN, hot_lo_r, hot_lo_r + 32'h3FF, 32'd1, 32'h1);
    program_filter(port, 1, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
    commit_ports(32'(1) << port, 2000);
    traffic_enable(1'b1);
    wait_cycles(2000);

    // TAP reset while an access is in flight, then IDCODE and a read in the first scans after it
    log_cmd("MARK tap_reset");
    u_jtag.logic_reset();
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, idcode);
    u_jtag.idle(TAP_IDLE);
    // no Run-Test/Idle after the issuing scan, so the access is still crossing at the TAP reset
    begin
      logic [63:0] din;
      din = '0;
      din[0] = 1'b1;
      din[1] = 1'b1;
      din[17:2] = ND_REG_SNK_POST_TRIG;
      din[49:18] = 32'h0000_0123;
      u_jtag.scan(1'b0, 50, din, idcode);
    end
    u_jtag.set_trst(1'b0);
    u_jtag.idle(3);
    u_jtag.set_trst(1'b1);
    log_cmd("TAPW 0408 00000123 0");
    u_jtag.idle(1);
    u_jtag.scan(1'b0, 32, 64'h0, idcode);
    u_jtag.idle(TAP_IDLE);
    if (idcode[31:0] != 32'h14E4_4001) fail($sformatf("IDCODE %08h after the TAP reset, expected 14e44001", idcode[31:0]));
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, idcode);
    u_jtag.idle(TAP_IDLE);
    tap_addrs.push_back(ND_REG_SNK_POST_TRIG);
    tap_read_words(tap_addrs, tap_values, tap_err);
    if (tap_values.size() != 1 || tap_values[0] != 32'h0000_0123)
      fail($sformatf("SNK_POST_TRIG through the TAP after the TAP reset %08h, expected 00000123 (access in flight completed)",
                     tap_values.size() ? tap_values[0] : 32'hx));
    reg_read(ND_REG_SNK_POST_TRIG, value);
    if (value != 32'h0000_0123) fail($sformatf("SNK_POST_TRIG through APB %08h, expected 00000123", value));
    $display("resets: TAP reset with a write in flight, SNK_POST_TRIG %08h afterwards", value);

    // functional reset under traffic with the stop filter armed
    log_cmd("MARK fn_reset_running");
    fn_rst_cycles = 10 + $urandom_range(30);
    fn_reset_pulse(fn_rst_cycles, rel);
    stopped_after_fn_reset(rel, 32'h0, "running", done);
    $display("resets: functional reset of %0d cycles released at %0d, APB read completed at %0d", fn_rst_cycles, rel,
             done);

    // the first command in range after the reset stops the fabric
    log_cmd("MARK fn_reset_breakpoint");
    stop_on_hot_range(port, hot_lo_r, 8'(1 << port));
    if (stop_cycle == 0) begin
      fail($sformatf("no command reached the hot range of port %0d", port));
      return;
    end
    wait_cycles(STOP_LATENCY + 100);
    reg_read(ND_REG_RC_STOP_SRC, value);
    if (value != 32'(1) << port) fail($sformatf("RC_STOP_SRC %08h, expected only port %0d", value, port));
    reg_read(ND_REG_RC_STOP_TIME_LO, value);
    if (value != 32'(time_of(stop_cycle)))
      fail($sformatf("RC_STOP_TIME_LO %0d, expected %0d (first matching command at cycle %0d)", value,
                     time_of(stop_cycle), stop_match_cycle));
    reg_read(ND_REG_RC_STOPPED, value);
    if (value != 32'hFFFF) fail($sformatf("RC_STOPPED %08h after the breakpoint", value));
    $display("resets: first matching command after the functional reset at cycle %0d, stop at %0d (time %0d)",
             stop_match_cycle, stop_cycle, time_of(stop_cycle));
    continue_fabric(20);
    wait_cycles(1000);

    // functional reset while stopped: still stopped afterwards, new commands withheld
    log_cmd("MARK fn_reset_stopped");
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(2);
    run_state = RUN_STOPPED;
    wait_cycles(200);
    fn_reset_pulse(fn_rst_cycles, rel);
    blocked_before = stop_blocked_checks;
    stopped_after_fn_reset(rel, 32'hFFFF, "stopped", done);
    wait_cycles(300);
    if (stop_blocked_checks == blocked_before) fail("no command was raised and withheld after the functional reset");
    $display("resets: stopped through a functional reset, %0d withheld VALID cycles checked afterwards",
             stop_blocked_checks - blocked_before);
    continue_fabric(20);
    wait_cycles(1000);

    // debug reset under traffic, with a read already waiting in its access phase at the release
    log_cmd("MARK dbg_reset");
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h4), value);
    if (value == 0) fail($sformatf("filter 1 of port %0d counted nothing before the debug reset", port));
    set_dbg_rst(1'b0);
    wait_cycles(20 + $urandom_range(20));
    fork
      timed_read(ND_REG_TIME_LO, value, done);
    join_none
    wait_cycles(6);
    set_dbg_rst(1'b1);
    rel = now();
    wait fork;
    // held again from edge L+3, so PREADY comes one cycle after that of a read set up in cycle L+1
    if (done != rel + 9)
      fail($sformatf("read waiting through the debug reset completed in cycle %0d, expected %0d", done, rel + 9));
    if (value > 4) fail($sformatf("TIME_LO %0d in the first access after the debug reset", value));
    $display("resets: debug reset released at %0d, waiting read completed at %0d with TIME_LO %0d", rel, done, value);
    reg_read(ND_REG_DBG_CTRL, value);
    if (value != 0) fail($sformatf("DBG_CTRL %08h after the debug reset", value));
    reg_read(ND_REG_RC_PORT_EN, value);
    if (value != 32'hFFFF) fail($sformatf("RC_PORT_EN %08h after the debug reset", value));
    reg_read(flt_reg(port, 0, ND_REG_FLT_CTRL), value);
    if (value != 0) fail($sformatf("FLT_CTRL of port %0d filter 0 %08h after the debug reset", port, value));
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h4), value);
    if (value != 0) fail($sformatf("EV_MATCH[1] of port %0d %0d after the debug reset", port, value));
    reg_read(ND_REG_SNK_POST_TRIG, value);
    if (value != 32'd2048) fail($sformatf("SNK_POST_TRIG %0d after the debug reset", value));
    wait_cycles(1000);
    traffic_drain(4000);
    $display("resets: %0d port-cycles checked quiet during functional resets", fn_quiet_checks);
    if (fn_quiet_checks == 0) fail("no cycle of functional reset was checked");
  endtask

  // ------------------------------------------------------------------
  // secure: redaction with secure debug off, addresses with it on

  task automatic test_secure();
    int port;
    int unsigned n_off;
    int unsigned n_on;
    int unsigned redacted;
    int unsigned clear;
    int unsigned losses;
    int unsigned bad;
    logic [31:0] value;
    logic [31:0] loss;
    logic [31:0] base;
    logic [63:0] words[$];
    rec_t recs[$];
    seen_cmd_t off_cmds[$];
    seen_cmd_t on_cmds[$];
    bit err;
    bit seen_clear;
    max_cycles = 300000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 10;
    start_up(1'b0);
    run_state = RUN_FREE;
    port = $urandom_range(7);
    init_cfg[port].secure_pct = 30;

    // filter 0 secure only, traced; filter 1 adds a full address range, filter 2 a data condition
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    program_filter(port, 0, FC_EN | FC_PROT_EN | 32'h2000, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
    program_filter(port, 1, FC_EN | FC_ADDR_EN | FC_PROT_EN | 32'h2000, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
    program_filter(port, 2, FC_EN | FC_DATA_EN | FC_PROT_EN | 32'h2000, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
    reg_write(port_reg(port, ND_REG_PORT_TRACE), 32'h11);
    commit_ports(32'(1) << port, 2000);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);

    // secure debug off
    log_cmd("MARK secure_off");
    seen_port = port;
    seen_cmds.delete();
    seen_on = 1'b1;
    traffic_enable(1'b1);
    wait_cycles(8000);
    traffic_drain(3000);
    seen_on = 1'b0;
    off_cmds = seen_cmds;
    n_off = 0;
    foreach (off_cmds[i]) n_off += off_cmds[i].secure;
    reg_read(ev_reg(port, ND_REG_EV_MATCH), value);
    if (value != n_off) fail($sformatf("EV_MATCH[0] %0d with secure debug off, expected %0d secure commands", value, n_off));
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h4), value);
    if (value != 0) fail($sformatf("EV_MATCH[1] (address condition) %0d on secure commands without secure debug", value));
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h8), value);
    if (value != 0) fail($sformatf("EV_MATCH[2] (data condition) %0d on secure commands without secure debug", value));

    // secure debug on by a secure write
    log_cmd("MARK secure_on");
    set_spiden(1'b1);
    wait_cycles(5);
    u_apb.write_prot(ND_REG_DBG_CTRL, 32'h3, 3'b001, err);
    if (err) fail("secure DBG_CTRL write got PSLVERR");
    wait_cycles(4);
    reg_read(ND_REG_DBG_STATUS, value);
    if (value[3:0] != 4'hF) fail($sformatf("DBG_STATUS %08h after the secure enable, expected bits 3:0 set", value));
    reg_read(ev_reg(port, ND_REG_EV_MATCH), value);
    seen_cmds.delete();
    seen_on = 1'b1;
    traffic_enable(1'b1);
    wait_cycles(8000);
    traffic_drain(3000);
    seen_on = 1'b0;
    on_cmds = seen_cmds;
    n_on = 0;
    foreach (on_cmds[i]) n_on += on_cmds[i].secure;
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h4), value);
    if (value != n_on) fail($sformatf("EV_MATCH[1] %0d with secure debug on, expected %0d", value, n_on));
    reg_read(ev_reg(port, ND_REG_EV_MATCH + 16'h8), value);
    if (value != n_on) fail($sformatf("EV_MATCH[2] %0d with secure debug on, expected %0d", value, n_on));

    // records: redacted ones first, then records with their secure addresses
    log_cmd("MARK readout");
    reg_read(ND_REG_FN_LOSS + 16'(port * 4), loss);
    sink_dump(words);
    parse_records(words, port, recs, losses);
    redacted = 0;
    clear = 0;
    bad = 0;
    base = 32'h0;
    seen_clear = 1'b0;
    foreach (recs[i]) begin
      logic [63:0] h;
      logic [31:0] addr;
      bit full;
      h = recs[i].w[0];
      full = h[3:0] == ND_REC_FULL;
      if (h[ND_REC_REDACTED]) begin
        redacted++;
        if (seen_clear) fail($sformatf("redacted record at %0d after records with addresses", recs[i].index));
        if (h[ND_REC_SECURE]) fail($sformatf("redacted record at %0d has SECURE set", recs[i].index));
        addr = full ? recs[i].w[2][31:0] : recs[i].w[1][31:0];
        if (addr != 0) fail($sformatf("redacted record at %0d carries address %08h", recs[i].index, addr));
        if (h[ND_REC_DATA] && recs[i].w[recs[i].n-1] != 0)
          fail($sformatf("redacted record at %0d carries data %016h", recs[i].index, recs[i].w[recs[i].n-1]));
        if (take_cmd(off_cmds, h[ND_REC_WRITE], h[34:29], h[23:16], 1'b0, 32'h0) < 0) begin
          bad++;
          fail($sformatf("redacted record at %0d (ID %02h LEN %0d write %0d) matches no secure command of the first phase",
                         recs[i].index, h[34:29], h[23:16], h[ND_REC_WRITE]));
        end
      end else begin
        clear++;
        seen_clear = 1'b1;
        addr = full ? recs[i].w[2][31:0] : base + recs[i].w[1][31:0];
        base = addr;
        if (!h[ND_REC_SECURE]) fail($sformatf("record at %0d of a secure transaction without SECURE", recs[i].index));
        if (take_cmd(on_cmds, h[ND_REC_WRITE], h[34:29], h[23:16], 1'b1, addr) < 0) begin
          bad++;
          fail($sformatf("record at %0d (address %08h ID %02h write %0d) matches no secure command of the second phase",
                         recs[i].index, addr, h[34:29], h[ND_REC_WRITE]));
        end
      end
    end
    $display("secure: port %0d, %0d secure commands with secure debug off, %0d with it on; %0d redacted and %0d addressed records, %0d lost (FN_LOSS %0d)",
             port, n_off, n_on, redacted, clear, losses, loss);
    if (n_off < 10 || n_on < 10) fail($sformatf("too few secure commands (%0d, %0d)", n_off, n_on));
    if (redacted > n_off || clear > n_on) fail("more records than secure commands");
    if (redacted + clear + loss != n_off + n_on)
      fail($sformatf("records %0d plus losses %0d, expected %0d traced transactions", redacted + clear, loss,
                     n_off + n_on));
  endtask

  // ------------------------------------------------------------------
  // two_triggers: two ports match in the same cycle after a continue

  task automatic test_two_triggers();
    int a;
    int b;
    int same = 0;
    int attempts = 0;
    logic [31:0] value;
    logic [31:0] status_a;
    logic [31:0] status_b;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 30;
    start_up(1'b0);
    run_state = RUN_ANY;
    a = $urandom_range(7);
    do b = $urandom_range(7); while (b == a);
    pair_port[0] = a;
    pair_port[1] = b;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) reg_write(port_reg(p, ND_REG_PORT_RC), 32'(ND_GRAN_TXN));
    traffic_enable(1'b1);
    wait_cycles(2000);

    // Only the initiator ports take the stop, so their open transactions can finish at the targets.
    reg_write(ND_REG_RC_PORT_EN, 32'h00FF);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_reg(ND_REG_RC_QUIESCENT, 32'h00FF, 32'h00FF, 20000, "drain under a transaction stop");
    program_filter(a, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd1, 32'h1);
    program_filter(b, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd1, 32'h1);
    commit_ports((32'(1) << a) | (32'(1) << b), 5000);

    while (attempts < 8 && same < 2 && !fail_seen) begin
      int unsigned first;
      logic [31:0] expect_src;
      attempts++;
      wait_cycles(300);
      log_cmd($sformatf("MARK attempt_%0d", attempts));
      pair_first[0] = 0;
      pair_first[1] = 0;
      pair_armed = 1'b1;
      reg_write(ND_REG_RC_CMD, 32'h2);
      wait_cycles(300);
      pair_armed = 1'b0;
      if (pair_first[0] == 0 || pair_first[1] == 0) begin
        fail($sformatf("attempt %0d: no command on port %0d or %0d after continue", attempts, a, b));
        break;
      end
      first = pair_first[0] < pair_first[1] ? pair_first[0] : pair_first[1];
      expect_src = 0;
      if (pair_first[0] == first) expect_src[a] = 1'b1;
      if (pair_first[1] == first) expect_src[b] = 1'b1;
      reg_read(ND_REG_RC_STOP_SRC, value);
      if (value != expect_src)
        fail($sformatf("attempt %0d: RC_STOP_SRC %08h, expected %08h (first commands at %0d on port %0d, %0d on port %0d)",
                       attempts, value, expect_src, pair_first[0], a, pair_first[1], b));
      reg_read(ND_REG_RC_STOP_TIME_LO, value);
      if (value != 32'(time_of(first + STOP_LATENCY)))
        fail($sformatf("attempt %0d: RC_STOP_TIME_LO %0d, expected %0d", attempts, value,
                       time_of(first + STOP_LATENCY)));
      reg_read(ND_REG_RC_STOPPED, value);
      if (value != 32'h00FF) fail($sformatf("attempt %0d: RC_STOPPED %08h, expected 000000ff", attempts, value));
      reg_read(ev_reg(a, ND_REG_EV_TRIG_STATUS), status_a);
      reg_read(ev_reg(b, ND_REG_EV_TRIG_STATUS), status_b);
      if (pair_first[0] == pair_first[1]) begin
        same++;
        if (status_a[0] != 1'b1 || status_b[0] != 1'b1)
          fail($sformatf("attempt %0d: EV_TRIG_STATUS %0h on port %0d and %0h on port %0d, expected filter 0 on both",
                         attempts, status_a, a, status_b, b));
      end
      $display("two_triggers: attempt %0d, first commands at %0d (port %0d) and %0d (port %0d), stop source %08h",
               attempts, pair_first[0], a, pair_first[1], b, expect_src);

      // rearm both filters while stopped
      reg_write(ev_reg(a, ND_REG_EV_CTRL), 32'h2);
      reg_write(ev_reg(b, ND_REG_EV_CTRL), 32'h2);
    end
    $display("two_triggers: %0d attempts, %0d with both ports matching in one cycle", attempts, same);
    if (same == 0) fail("no attempt had both ports match in the same cycle");
    reg_write(ND_REG_RC_SRC_EN, 32'h0);
    reg_write(ND_REG_RC_CMD, 32'h2);
    traffic_drain(5000);
  endtask

  // ------------------------------------------------------------------
  // burst_stop_early_w: burst-granularity stops with write data ahead of its address

  task automatic test_burst_stop_early_w();
    int rounds = 10;
    int ahead_rounds = 0;
    int ahead_ports = 0;
    logic [31:0] value;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 25;
      init_cfg[i].early_bursts = 3;
    end
    start_up(1'b0);
    run_state = RUN_FREE;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    for (int p = 0; p < P; p++) reg_write(port_reg(p, ND_REG_PORT_RC), 32'(ND_GRAN_BURST));
    traffic_enable(1'b1);
    wait_cycles(2000);

    for (int r = 0; r < rounds && !fail_seen; r++) begin
      logic [P-1:0] ahead;
      log_cmd($sformatf("MARK round_%0d", r));
      for (int w = 0; w < 5000 && data_ahead_ports() == 0; w++) wait_cycles(1);
      run_state = RUN_ANY;
      reg_write(ND_REG_RC_CMD, 32'h1);
      @(negedge clk);
      ahead = data_ahead_ports();
      run_state = RUN_STOPPED_BURST;
      if (ahead != 0) begin
        ahead_rounds++;
        ahead_ports += $countones(ahead);
      end
      wait_cycles(400);
      reg_read(ND_REG_RC_STOPPED, value);
      if (value != 32'hFFFF) fail($sformatf("round %0d: RC_STOPPED %08h", r, value));
      $display("burst_stop_early_w: round %0d, data ahead on ports %04h when the stop took effect", r, ahead);
      continue_fabric(10);
      wait_cycles(300 + $urandom_range(500));
    end
    traffic_drain(6000);
    reg_read(ND_REG_RC_QUIESCENT, value);
    if (value != 32'hFFFF) fail($sformatf("RC_QUIESCENT %08h after the drain", value));
    $display("burst_stop_early_w: %0d rounds, %0d stopped with data ahead (%0d ports), %0d withheld VALID cycles checked",
             rounds, ahead_rounds, ahead_ports, stop_blocked_checks);
    if (ahead_rounds == 0) fail("no stop took effect with write data ahead of its address");
    if (stop_blocked_checks == 0) fail("no VALID was checked against a stop");
  endtask


  // ------------------------------------------------------------------
  // filter_rewrite: shadow rewrite under traffic, then a commit

  task automatic test_filter_rewrite();
    int port;
    int tgt;
    logic [31:0] r1_lo;
    logic [31:0] r2_lo;
    logic [31:0] value;
    logic [31:0] loss;
    logic [31:0] base;
    logic [63:0] words[$];
    rec_t recs[$];
    seen_cmd_t cmds[$];
    int unsigned losses;
    int unsigned commit_cycle;
    int unsigned clear_cycle;
    int unsigned n_before = 0;
    int unsigned n_after = 0;
    int unsigned n_window_r1 = 0;
    int unsigned n_window_r2 = 0;
    int unsigned rec_r1 = 0;
    int unsigned rec_r2 = 0;
    bit seen_r2;
    max_cycles = 400000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 10;
    port = $urandom_range(7);
    tgt = $urandom_range(NUM_TARGETS - 1);
    init_cfg[port].gen_pct = 1;
    init_cfg[port].secure_pct = 0;
    init_cfg[port].target_mask = 8'(1 << tgt);
    start_up(1'b0);
    run_state = RUN_FREE;
    r1_lo = {1'b0, 3'(tgt), 28'h0};
    r2_lo = r1_lo + 32'h2000;

    reg_write(ND_REG_DBG_CTRL, 32'h1);
    program_filter(port, 0, FC_EN | FC_ADDR_EN, r1_lo, r1_lo + 32'h1FFF, 32'd0, 32'h0);
    reg_write(port_reg(port, ND_REG_PORT_TRACE), 32'h1);
    commit_ports(32'(1) << port, 2000);
    reg_write(ND_REG_SNK_CTRL, 32'h8);
    reg_write(ND_REG_SNK_CTRL, 32'h1);
    seen_port = port;
    seen_cmds.delete();
    seen_on = 1'b1;
    traffic_enable(1'b1);
    log_cmd("MARK old_filter");
    wait_cycles(6000);

    // shadow rewrite under traffic; the active range stays until the commit
    log_cmd("MARK shadow_written");
    reg_write(flt_reg(port, 0, ND_REG_FLT_ADDR_LO), r2_lo);
    reg_write(flt_reg(port, 0, ND_REG_FLT_ADDR_HI), r2_lo + 32'h1FFF);
    reg_read(flt_reg(port, 0, ND_REG_FLT_ADDR_LO), value);
    if (value != r2_lo) fail($sformatf("FLT_ADDR_LO reads %08h after the shadow write, expected %08h", value, r2_lo));
    wait_cycles(4000);
    log_cmd("MARK commit");
    commit_cycle = now();
    commit_ports(32'(1) << port, 20000);
    clear_cycle = now();
    log_cmd("MARK new_filter");
    wait_cycles(6000);
    traffic_drain(3000);
    seen_on = 1'b0;
    cmds = seen_cmds;

    // expected matches around the commit: the copy falls somewhere between the write and the clear
    foreach (cmds[i]) begin
      bit h1;
      bit h2;
      h1 = burst_hits(cmds[i].c, r1_lo, r1_lo + 32'h1FFF);
      h2 = burst_hits(cmds[i].c, r2_lo, r2_lo + 32'h1FFF);
      if (cmds[i].cycle < commit_cycle) n_before += h1;
      else if (cmds[i].cycle > clear_cycle) n_after += h2;
      else begin
        n_window_r1 += h1;
        n_window_r2 += h2;
      end
    end
    reg_read(ev_reg(port, ND_REG_EV_MATCH), value);
    if (value < n_before + n_after || value > n_before + n_after + n_window_r1 + n_window_r2)
      fail($sformatf("EV_MATCH[0] %0d, expected %0d before the commit, %0d after, and up to %0d/%0d in the commit window",
                     value, n_before, n_after, n_window_r1, n_window_r2));

    // records: old range first, then the new one
    reg_read(ND_REG_FN_LOSS + 16'(port * 4), loss);
    sink_dump(words);
    parse_records(words, port, recs, losses);
    base = 32'h0;
    seen_r2 = 1'b0;
    foreach (recs[i]) begin
      logic [63:0] h;
      logic [31:0] addr;
      int k;
      bit h1;
      bit h2;
      h = recs[i].w[0];
      addr = (h[3:0] == ND_REC_FULL) ? recs[i].w[2][31:0] : base + recs[i].w[1][31:0];
      base = addr;
      k = -1;
      foreach (cmds[j]) begin
        if (cmds[j].write == h[ND_REC_WRITE] && cmds[j].c.id == h[34:29] && cmds[j].c.len == h[23:16] &&
            cmds[j].c.addr == addr) begin
          k = j;
          break;
        end
      end
      if (k < 0) begin
        fail($sformatf("record at %0d (address %08h ID %02h) matches no command of port %0d", recs[i].index, addr,
                       h[34:29], port));
        continue;
      end
      h1 = burst_hits(cmds[k].c, r1_lo, r1_lo + 32'h1FFF);
      h2 = burst_hits(cmds[k].c, r2_lo, r2_lo + 32'h1FFF);
      if (cmds[k].cycle < commit_cycle && !h1)
        fail($sformatf("record at %0d: command at %0d before the commit outside the old range", recs[i].index,
                       cmds[k].cycle));
      if (cmds[k].cycle > clear_cycle && !h2)
        fail($sformatf("record at %0d: command at %0d after the commit outside the new range", recs[i].index,
                       cmds[k].cycle));
      if (!h1 && !h2) fail($sformatf("record at %0d: command at %0d in neither range", recs[i].index, cmds[k].cycle));
      if (h2 && !h1) seen_r2 = 1'b1;
      if (h1 && !h2 && seen_r2) fail($sformatf("record at %0d of the old range after records of the new one", recs[i].index));
      if (h1 && !h2) rec_r1++;
      if (h2 && !h1) rec_r2++;
      cmds.delete(k);
    end
    $display("filter_rewrite: port %0d, commit written at %0d and done by %0d; matches %0d (%0d before, %0d after, window %0d/%0d); records %0d old range, %0d new range, %0d total, FN_LOSS %0d",
             port, commit_cycle, clear_cycle, value, n_before, n_after, n_window_r1, n_window_r2, rec_r1, rec_r2,
             recs.size(), loss);
    if (n_before < 10 || n_after < 10) fail($sformatf("too few matching commands (%0d before, %0d after)", n_before, n_after));
    if (recs.size() + loss != value)
      fail($sformatf("records %0d plus losses %0d, expected EV_MATCH[0] %0d", recs.size(), loss, value));
  endtask

  // ------------------------------------------------------------------
  // port_en_change: RC_PORT_EN changed between two stops and during one

  longint unsigned cmds_at[P];
  initial foreach (cmds_at[p]) cmds_at[p] = 0;
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) cmds_at[p] += int'(a_m_awvalid[p] && a_m_awready[p]) + int'(a_m_arvalid[p] && a_m_arready[p]);
  end

  // Stops by RC_CMD with the given enables; returns the commands the port passed while stopped.
  task automatic port_en_stop(input logic [31:0] mask, input int port, input string phase,
                              output longint unsigned passed);
    logic [31:0] value;
    longint unsigned count_from;
    log_cmd($sformatf("MARK %s", phase));
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(20);
    count_from = cmds_at[port];
    wait_cycles(400);
    passed = cmds_at[port] - count_from;
    reg_read(ND_REG_RC_STOPPED, value);
    if (value != mask) fail($sformatf("%s: RC_STOPPED %08h, expected %08h", phase, value, mask));
  endtask

  task automatic test_port_en_change();
    int port;
    int other;
    logic [31:0] first_mask;
    logic [31:0] second_mask;
    logic [31:0] value;
    longint unsigned passed;
    longint unsigned count_from;
    max_cycles = 200000;
    traffic_default();
    start_up(1'b0);
    run_state = RUN_FREE;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    traffic_enable(1'b1);
    wait_cycles(1000);

    // Port left out of the first stop and taken into the second, another port the other way. Only
    // initiator ports stop, so a port left out is never held by a stopped target inside the NoC.
    port = $urandom_range(NUM_INIT - 1);
    do other = $urandom_range(NUM_INIT - 1); while (other == port);
    first_mask = 32'($urandom_range(8'hFF, 1)) & ~(32'(1) << port) | (32'(1) << other);
    second_mask = (first_mask | (32'(1) << port)) & ~(32'(1) << other);
    reg_write(ND_REG_RC_PORT_EN, first_mask);
    port_en_stop(first_mask, port, "first_stop", passed);
    if (passed == 0) fail($sformatf("port %0d passed no command while left out of the first stop", port));
    $display("port_en_change: first stop with RC_PORT_EN %04h, port %0d passed %0d commands", first_mask, port,
             passed);
    continue_fabric(20);
    wait_cycles(500);

    reg_write(ND_REG_RC_PORT_EN, second_mask);
    port_en_stop(second_mask, port, "second_stop", passed);
    if (passed > 2) fail($sformatf("port %0d passed %0d commands while stopped", port, passed));
    count_from = cmds_at[other];
    wait_cycles(200);
    if (cmds_at[other] == count_from) fail($sformatf("port %0d passed no command while left out of the second stop", other));
    $display("port_en_change: second stop with RC_PORT_EN %04h, port %0d passed %0d commands", second_mask, port,
             passed);

    // clearing the port's enable while stopped lets it go, and the continue passes it by
    log_cmd("MARK release_by_enable");
    reg_write(ND_REG_RC_PORT_EN, second_mask & ~(32'(1) << port));
    wait_cycles(20);
    count_from = cmds_at[port];
    wait_cycles(300);
    reg_read(ND_REG_RC_STOPPED, value);
    if (value != (second_mask & ~(32'(1) << port)))
      fail($sformatf("RC_STOPPED %08h after port %0d lost its enable, expected %08h", value, port,
                     second_mask & ~(32'(1) << port)));
    if (cmds_at[port] == count_from) fail($sformatf("port %0d passed no command after its enable was cleared", port));
    $display("port_en_change: port %0d released by its enable, %0d commands since", port, cmds_at[port] - count_from);
    continue_fabric(20);
    reg_write(ND_REG_RC_PORT_EN, 32'hFFFF);
    wait_cycles(500);
    traffic_drain(6000);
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
    fd_valid = $fopen({log_dir, "/valid.log"}, "w");
    if (fd_ports == 0 || fd_cmds == 0 || fd_trace == 0 || fd_valid == 0) begin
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
          "resets": test_resets();
          "secure": test_secure();
          "two_triggers": test_two_triggers();
          "burst_stop_early_w": test_burst_stop_early_w();
          "filter_rewrite": test_filter_rewrite();
          // corner cases
          "target_256_reads": test_target_open(1'b0, 256);
          "target_256_writes": test_target_open(1'b1, 256);
          "target_255_reads": test_target_open(1'b0, 255);
          "target_255_writes": test_target_open(1'b1, 255);
          "beat_step_interleaved_r": test_beat_step_interleaved_r();
          "stop_funnel_full": test_stop_funnel_full();
          "global_stop_settled": test_global_stop_settled();
          // fairness and sink share
          "fairness_equal": test_fairness_buffer(1'b0);
          "fairness_weights": test_fairness_buffer(1'b1);
          "fairness_mem": test_fairness_mem();
          "fairness_mesh": test_fairness_buffer(1'b0, 1'b1);
          "sink_share_default": test_sink_share(1'b0);
          "sink_share_other": test_sink_share(1'b1);
          // resets between clock edges
          "fn_reset_edge": test_fn_reset_edge();
          "fn_reset_edge_dir": test_fn_reset_edge_dir();
          "fn_reset_edge_clear": test_fn_reset_edge_clear();
          "dbg_reset_edge": test_dbg_reset_edge();
          "dbg_reset_stop_cut": test_dbg_reset_stop_cut();
          "dbg_reset_time": test_dbg_reset_time();
          "dbg_reset_open_stats": test_dbg_reset_open_stats();
          "port_en_change": test_port_en_change();
          "sink_port_fn_reset": test_sink_port_fn_reset();
          "sink_port_dbg_reset": test_sink_port_dbg_reset();
          // trigger sequencer
          "seq_random": test_seq_random();
          "seq_counts": test_seq_counts();
          "seq_restart": test_seq_restart();
          "seq_armed_writes": test_seq_armed_writes();
          "seq_port_alone": test_seq_port_alone();
          "seq_stop_long": test_seq_stop_long();
          "seq_counter_state": test_seq_counter_state();
          "seq_same_cycle": test_seq_same_cycle();
          "seq_halt_pin": test_seq_halt_pin();
          "seq_resets": test_seq_resets();
          "seq_tap": test_seq_tap();
          // trace port
          "stream_w1": test_stream_width(1);
          "stream_w2": test_stream_width(2);
          "stream_w4": test_stream_width(4);
          "stream_w8": test_stream_width(8);
          "stream_w16": test_stream_width(16);
          "stream_clk_drift": test_stream_clk_drift();
          "stream_clk_quarter": test_stream_clk_quarter();
          "stream_clk_ratio": test_stream_clk_ratio();
          "stream_clk_stop": test_stream_clk_stop();
          "stream_throughput": test_stream_throughput();
          "stream_ram_full": test_stream_ram_full();
          "fairness_stream": test_fairness_stream();
          "fairness_mesh_stream": test_fairness_stream(1'b1);
          "stream_trigger": test_stream_trigger();
          "stream_enable_drain": test_stream_enable_drain();
          "stream_mode_change": test_stream_mode_change();
          // trace port: review cases and resets
          "stream_secure": test_stream_secure();
          "stale_buffer": test_stale_words(32'h0);
          "stale_memory": test_stale_words(SNK_MEMORY);
          "stale_stream": test_stale_words(SNK_STREAM);
          "stream_fn_reset": test_stream_fn_reset();
          "stream_reset_phase": test_stream_reset_phase();
          "stream_partial_block": test_stream_partial_block();
          "stream_dbg_reset": test_stream_dbg_reset();
          "stream_clear_staged": test_stream_clear_staged();
          "stream_clear_stopped": test_stream_clear_stopped();
          // standalone loss records
          "loss_idle": test_loss_idle();
          "loss_frozen": test_loss_frozen();
          "loss_mem_stall": test_loss_mem_stall();
          "loss_fnreset": test_loss_fnreset();
          "loss_dbgreset": test_loss_dbgreset();
          "loss_sec_flush": test_loss_sec_flush();
          "step_w_before_aw": test_step_w_before_aw();
          default: begin
            bit found;
            ni_run_test(test_name, found);
            if (!found) fail($sformatf("unknown test %s", test_name));
          end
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
    $fclose(fd_valid);
    fd_ports = 0;
    fd_cmds = 0;
    fd_trace = 0;
    fd_valid = 0;
    if (fail_seen) begin
      $display("RESULT FAIL %s seed=%0d cycle=%0d %s (%0d errors)", test_name, seed, fail_cycle, fail_text,
               error_count);
      $fatal(1);
    end else begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end
  endtask

`include "nd_tb_tests_seq.sv"
