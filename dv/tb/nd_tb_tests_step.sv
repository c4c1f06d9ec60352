// Step pick tests of tb_top (included in the module body after nd_tb_tests_ni.sv)

  // A write's AW and its W burst go into the initiator's queues separately, so the bench chooses
  // which VALID it raises first. The master pairs them in queue order.
`define STEP_PUSH(I) \
      I: begin \
        if (to_aw) u_sys_a.g_init[I].u_master.aw_queue.push_back(c); \
        if (to_w) u_sys_a.g_init[I].u_master.w_queue.push_back(c); \
        if (to_ar) u_sys_a.g_init[I].u_master.ar_queue.push_back(c); \
        if (to_w || to_ar) u_sys_a.g_init[I].u_master.open_count++; \
      end

  task automatic step_push(input int initiator, input bit to_aw, input bit to_w, input bit to_ar, input cmd_t c);
    @(negedge clk);
    case (initiator)
      `STEP_PUSH(0)
      `STEP_PUSH(1)
      `STEP_PUSH(2)
      `STEP_PUSH(3)
      `STEP_PUSH(4)
      `STEP_PUSH(5)
      `STEP_PUSH(6)
      `STEP_PUSH(7)
      default: fail($sformatf("no initiator %0d", initiator));
    endcase
  endtask
`undef STEP_PUSH

  // request handshakes of a port so far
  typedef struct {
    longint unsigned aw;
    longint unsigned w;
    longint unsigned ar;
  } step_counts_t;

  function automatic step_counts_t step_counts(int port);
    step_counts_t n;
    n.aw = corner_aw[port];
    n.w = corner_w[port];
    n.ar = corner_ar[port];
    return n;
  endfunction

  function automatic string step_show(step_counts_t n);
    return $sformatf("AW %0d W %0d AR %0d", n.aw, n.w, n.ar);
  endfunction

  // upstream VALID raised and not passed downstream
  function automatic logic [2:0] step_held(int port);
    return {a_s_arvalid[port] && !a_m_arvalid[port], a_s_wvalid[port] && !a_m_wvalid[port],
            a_s_awvalid[port] && !a_m_awvalid[port]};
  endfunction

  task automatic step_expect(input int port, input step_counts_t base, input int aw, input int w, input int ar,
                             input string what);
    step_counts_t now_counts;
    now_counts = step_counts(port);
    if (now_counts.aw != base.aw + aw || now_counts.w != base.w + w || now_counts.ar != base.ar + ar)
      fail($sformatf("%s: port %0d passed %s since %s, expected AW +%0d W +%0d AR +%0d", what, port,
                     step_show(now_counts), step_show(base), aw, w, ar));
  endtask

  localparam int STEP_TIMEOUT = 1000;

  task automatic step_wait_settled(input int port, input string what);
    wait_reg(ND_REG_RC_SETTLED, 32'(1) << port, 32'(1) << port, 4000, what);
  endtask

  // One step. It must end with the port settled again, the given handshakes passed and the
  // channels in held_after still withheld.
  task automatic step_once(input int port, input int aw, input int w, input int ar, input logic [2:0] held_after,
                           input string what);
    step_counts_t base;
    logic [31:0] value;
    int unsigned issued;
    base = step_counts(port);
    log_cmd($sformatf("MARK %s", what));
    reg_write(ND_REG_RC_CMD, 32'h4);
    issued = now();

    // a step that stays pending is reported with what it let through
    do begin
      wait_cycles(10);
      reg_read(ND_REG_RC_STEP_PENDING, value);
    end while (value[port] && now() < issued + STEP_TIMEOUT);
    if (value[port]) begin
      fail($sformatf("%s: step on port %0d still pending %0d cycles after cycle %0d, passed %s since %s, withholds %b (AR W AW)",
                     what, port, STEP_TIMEOUT, issued, step_show(step_counts(port)), step_show(base), step_held(port)));
      return;
    end
    step_wait_settled(port, what);
    wait_cycles(20);
    step_expect(port, base, aw, w, ar, what);
    if (step_held(port) != held_after)
      fail($sformatf("%s: port %0d withholds %b (AR W AW), expected %b", what, port, step_held(port), held_after));
    reg_read(port_reg(port, ND_REG_PORT_STATUS), value);
  endtask

  // ------------------------------------------------------------------
  // step_w_before_aw: a W beat whose AW has not passed is no candidate of a step

  task automatic step_round(input int port, input int t, input logic [1:0] gran, input int round);
    cmd_t wr;
    cmd_t rd;
    cmd_t rd2;
    step_counts_t base;
    int unsigned w_raised;
    string tag;
    tag = $sformatf("gran %0d", gran);
    wr = readout_cmd(t, 6'(2 * round), 32'h100 * round, 8'd1, 1'b0);
    rd = readout_cmd(t, 6'(2 * round + 1), 32'h4000 + 32'h100 * round, 8'd0, 1'b0);
    rd2 = readout_cmd(t, 6'(2 * round + 9), 32'h6000 + 32'h100 * round, 8'd1, 1'b0);

    // stop with no write open
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(gran));
    expect_reg(port_reg(port, ND_REG_PORT_STATUS), 32'h3F0, 32'h0, {tag, ": nothing open before the stop"});
    log_cmd($sformatf("MARK stop %0d", gran));
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(10);
    expect_reg(ND_REG_RC_STOPPED, 32'(1) << port, 32'(1) << port, {tag, ": stopped"});
    expect_reg(ND_REG_RC_SETTLED, 32'(1) << port, 32'(1) << port, {tag, ": settled"});

    // the first W beat well ahead of its AW, and a read two cycles behind it
    base = step_counts(port);
    step_push(port, 1'b0, 1'b1, 1'b0, wr);
    w_raised = now();
    wait_cycles(2);
    step_push(port, 1'b0, 1'b0, 1'b1, rd);
    wait_cycles(10);
    if (step_held(port) != 3'b110)
      fail($sformatf("%s: port %0d withholds %b (AR W AW) before the step, expected 110", tag, port, step_held(port)));

    // the write side has no candidate, so the read passes
    step_once(port, 0, 0, 1, 3'b010, {tag, ": step with W ahead of its AW"});

    // the AW arrives and waits
    while (now() < w_raised + 200) wait_cycles(1);
    step_push(port, 1'b1, 1'b0, 1'b0, wr);
    step_push(port, 1'b0, 1'b0, 1'b1, rd2);
    wait_cycles(20);
    step_expect(port, base, 0, 0, 1, {tag, ": stopped with the AW raised"});
    if (step_held(port) != 3'b111)
      fail($sformatf("%s: port %0d withholds %b (AR W AW) with every channel raised, expected 111", tag, port,
                     step_held(port)));

    // A read went last, so the write side goes first. At beat granularity the AW takes its first
    // beat along and the owed last beat stays behind.
    if (gran == ND_GRAN_BEAT) begin
      step_once(port, 1, 1, 0, 3'b110, {tag, ": step with AW, W and AR raised"});
      step_once(port, 0, 0, 1, 3'b010, {tag, ": step after a write"});
      step_once(port, 0, 1, 0, 3'b000, {tag, ": step for the owed beat"});
    end else begin
      step_once(port, 1, 2, 0, 3'b100, {tag, ": step with AW, W and AR raised"});
      step_once(port, 0, 0, 1, 3'b000, {tag, ": step after a write"});
    end

    // continue and let everything complete
    log_cmd($sformatf("MARK continue %0d", gran));
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(200);
    step_expect(port, base, 1, 2, 2, {tag, ": after the continue"});
    expect_reg(port_reg(port, ND_REG_PORT_STATUS), 32'h3F0, 32'h0, {tag, ": quiescent after the continue"});
  endtask

  task automatic test_step_w_before_aw();
    int port;
    int t;
    max_cycles = 40000;
    traffic_default();
    port = $urandom_range(NUM_INIT - 1);
    t = $urandom_range(NUM_TARGETS - 1);

    // only the bench's commands, ready on every channel
    init_cfg[port].gen_pct = 0;
    init_cfg[port].valid_pct = 100;
    init_cfg[port].bready_pct = 100;
    init_cfg[port].rready_pct = 100;
    init_cfg[port].early_bursts = 0;
    tgt_cfg[t].ready_pct = 100;
    tgt_cfg[t].rvalid_pct = 100;
    tgt_cfg[t].bvalid_pct = 100;
    tgt_cfg[t].coupled = 1'b0;
    tgt_cfg[t].err_pct = 0;
    noc_ready_pct = 100;
    noc_valid_pct = 100;
    corner_start();
    init_cfg[port].enable = 1'b1;
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_PORT_EN, 32'(1) << port);
    reg_write(ND_REG_RC_STEP_MASK, 32'(1) << port);
    $display("step_w_before_aw: port %0d, target %0d", port, t);

    // each seed starts at another granularity and goes through all three
    for (int k = 0; k < 3 && !fail_seen; k++) step_round(port, t, 2'((seed - 1 + k) % 3), k);
    traffic_drain(2000);
  endtask
