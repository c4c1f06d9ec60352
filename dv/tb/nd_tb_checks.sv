// Port monitors, logs and cycle checks of tb_top (included in the module body)

  // channel view of one port of copy A: bit 0 AW, 1 W, 2 B, 3 AR, 4 R.
  // Source is where VALID comes from, destination where it goes.
  function automatic void view_a(input int p, output logic [4:0] sv, output logic [4:0] sr, output logic [4:0] dv,
                                 output logic [4:0] dr);
    sv = {a_m_rvalid[p], a_s_arvalid[p], a_m_bvalid[p], a_s_wvalid[p], a_s_awvalid[p]};
    sr = {a_m_rready[p], a_s_arready[p], a_m_bready[p], a_s_wready[p], a_s_awready[p]};
    dv = {a_s_rvalid[p], a_m_arvalid[p], a_s_bvalid[p], a_m_wvalid[p], a_m_awvalid[p]};
    dr = {a_s_rready[p], a_m_arready[p], a_s_bready[p], a_m_wready[p], a_m_awready[p]};
  endfunction

  function automatic void view_b(input int p, output logic [4:0] sv, output logic [4:0] sr, output logic [4:0] dv,
                                 output logic [4:0] dr);
    sv = {b_m_rvalid[p], b_s_arvalid[p], b_m_bvalid[p], b_s_wvalid[p], b_s_awvalid[p]};
    sr = {b_m_rready[p], b_s_arready[p], b_m_bready[p], b_s_wready[p], b_s_awready[p]};
    dv = {b_s_rvalid[p], b_m_arvalid[p], b_s_bvalid[p], b_m_wvalid[p], b_m_awvalid[p]};
    dr = {b_s_rready[p], b_m_arready[p], b_s_bready[p], b_m_wready[p], b_m_awready[p]};
  endfunction

  // payload of a channel at its destination side
  function automatic logic [127:0] payload_a(int p, int ch);
    case (ch)
      CH_AW:
      return 128'({a_m_awid[p*6+:6], a_m_awaddr[p*32+:32], a_m_awlen[p*8+:8], a_m_awsize[p*3+:3],
                   a_m_awburst[p*2+:2], a_m_awlock[p], a_m_awcache[p*4+:4], a_m_awprot[p*3+:3], a_m_awqos[p*4+:4]});
      CH_W: return 128'({a_m_wdata[p*64+:64], a_m_wstrb[p*8+:8], a_m_wlast[p]});
      CH_B: return 128'({a_s_bid[p*6+:6], a_s_bresp[p*2+:2]});
      CH_AR:
      return 128'({a_m_arid[p*6+:6], a_m_araddr[p*32+:32], a_m_arlen[p*8+:8], a_m_arsize[p*3+:3],
                   a_m_arburst[p*2+:2], a_m_arlock[p], a_m_arcache[p*4+:4], a_m_arprot[p*3+:3], a_m_arqos[p*4+:4]});
      default: return 128'({a_s_rid[p*6+:6], a_s_rdata[p*64+:64], a_s_rresp[p*2+:2], a_s_rlast[p]});
    endcase
  endfunction

  function automatic logic [127:0] payload_b(int p, int ch);
    case (ch)
      CH_AW:
      return 128'({b_m_awid[p*6+:6], b_m_awaddr[p*32+:32], b_m_awlen[p*8+:8], b_m_awsize[p*3+:3],
                   b_m_awburst[p*2+:2], b_m_awlock[p], b_m_awcache[p*4+:4], b_m_awprot[p*3+:3], b_m_awqos[p*4+:4]});
      CH_W: return 128'({b_m_wdata[p*64+:64], b_m_wstrb[p*8+:8], b_m_wlast[p]});
      CH_B: return 128'({b_s_bid[p*6+:6], b_s_bresp[p*2+:2]});
      CH_AR:
      return 128'({b_m_arid[p*6+:6], b_m_araddr[p*32+:32], b_m_arlen[p*8+:8], b_m_arsize[p*3+:3],
                   b_m_arburst[p*2+:2], b_m_arlock[p], b_m_arcache[p*4+:4], b_m_arprot[p*3+:3], b_m_arqos[p*4+:4]});
      default: return 128'({b_s_rid[p*6+:6], b_s_rdata[p*64+:64], b_s_rresp[p*2+:2], b_s_rlast[p]});
    endcase
  endfunction

  function automatic cmd_t aw_cmd_a(int p);
    cmd_t c;
    c = {a_m_awid[p*6+:6], a_m_awaddr[p*32+:32], a_m_awlen[p*8+:8], a_m_awsize[p*3+:3], a_m_awburst[p*2+:2],
         a_m_awlock[p], a_m_awcache[p*4+:4], a_m_awprot[p*3+:3], a_m_awqos[p*4+:4]};
    return c;
  endfunction

  function automatic cmd_t ar_cmd_a(int p);
    cmd_t c;
    c = {a_m_arid[p*6+:6], a_m_araddr[p*32+:32], a_m_arlen[p*8+:8], a_m_arsize[p*3+:3], a_m_arburst[p*2+:2],
         a_m_arlock[p], a_m_arcache[p*4+:4], a_m_arprot[p*3+:3], a_m_arqos[p*4+:4]};
    return c;
  endfunction

  // any beat of the burst inside [lo, hi]
  function automatic bit burst_hits(cmd_t c, logic [31:0] lo, logic [31:0] hi);
    for (int n = 0; n <= c.len; n++) begin
      logic [31:0] a;
      a = beat_addr(c, n);
      if (a >= lo && a <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // run-state expectations
  localparam int RUN_ANY = 0;  // no expectation
  localparam int RUN_FREE = 1;  // no port withholds anything
  localparam int RUN_STOPPED = 2;  // beat-granularity stop in force on every port
  localparam int RUN_STOPPED_BURST = 3;  // burst-granularity stop in force on every port

  int run_state = RUN_ANY;
  bit checks_on = 1'b0;

  // armed command-match filter that is expected to stop the fabric
  bit stop_armed = 1'b0;
  int unsigned stop_port;
  logic [31:0] stop_lo;
  logic [31:0] stop_hi;
  int unsigned stop_match_cycle = 0;
  int unsigned stop_cycle = 0;
  int unsigned stop_first_withhold = 0;
  int unsigned stop_ports_at_t = 0;
  int unsigned stop_blocked_checks = 0;

  // per-port shell view for the stop rule
  logic [4:0] pend_prev[P];
  int unsigned aw_count[P];
  int unsigned wb_count[P];
  bit w_open[P];
  logic [4:0] withhold_prev[P];
  logic [4:0] dv_prev[P];
  logic [4:0] dr_prev[P];
  logic [127:0] payload_prev[P][5];
  bit stable_ok_prev = 1'b0;

  // downstream VALID rises for the model (valid.log)
  int fd_valid = 0;

  // statistics
  longint unsigned fn_quiet_checks = 0;
  longint unsigned fn_held_offers = 0;
  longint unsigned fn_mid_checks = 0;
  longint unsigned fn_mid_offers = 0;
  longint unsigned handshakes_a[P];
  longint unsigned compared_handshakes = 0;
  longint unsigned compared_cycles = 0;
  bit compare_on = 1'b0;

  function automatic string chan_name(int ch);
    case (ch)
      CH_AW: return "AW";
      CH_W: return "W";
      CH_B: return "B";
      CH_AR: return "AR";
      default: return "R";
    endcase
  endfunction

  always @(posedge clk) begin
    logic [4:0] sv;
    logic [4:0] sr;
    logic [4:0] dv;
    logic [4:0] dr;
    logic [4:0] hs;
    logic [4:0] withhold;
    logic [4:0] raised;
    bit stable_ok;
    stable_ok = fn_rst_n && model_rst_n && fn_sync3;

    for (int p = 0; p < P; p++) begin
      view_a(p, sv, sr, dv, dr);
      hs = dv & dr;
      withhold = (sv & ~dv) | (dr & ~sr);

      // handshake log
      if (hs[CH_AW]) begin
        log_port($sformatf("%1h AW %02h %08h %02h %1h %1h %1h", p, a_m_awid[p*6+:6], a_m_awaddr[p*32+:32],
                           a_m_awlen[p*8+:8], a_m_awsize[p*3+:3], a_m_awburst[p*2+:2], a_m_awprot[p*3+:3]));
      end
      if (hs[CH_W]) begin
        log_port($sformatf("%1h W %016h %02h %1h", p, a_m_wdata[p*64+:64], a_m_wstrb[p*8+:8], a_m_wlast[p]));
      end
      if (hs[CH_B]) begin
        log_port($sformatf("%1h B %02h %1h", p, a_m_bid[p*6+:6], a_m_bresp[p*2+:2]));
      end
      if (hs[CH_AR]) begin
        log_port($sformatf("%1h AR %02h %08h %02h %1h %1h %1h", p, a_m_arid[p*6+:6], a_m_araddr[p*32+:32],
                           a_m_arlen[p*8+:8], a_m_arsize[p*3+:3], a_m_arburst[p*2+:2], a_m_arprot[p*3+:3]));
      end
      if (hs[CH_R]) begin
        log_port($sformatf("%1h R %02h %016h %1h %1h", p, a_m_rid[p*6+:6], a_m_rdata[p*64+:64], a_m_rresp[p*2+:2],
                           a_m_rlast[p]));
      end
      foreach (hs[ch]) if (hs[ch]) handshakes_a[p]++;
      if (withhold[CH_AW] && !withhold_prev[p][CH_AW]) log_port($sformatf("%1h BLOCK AW", p));
      if (withhold[CH_W] && !withhold_prev[p][CH_W]) log_port($sformatf("%1h BLOCK W", p));
      if (withhold[CH_AR] && !withhold_prev[p][CH_AR]) log_port($sformatf("%1h BLOCK AR", p));

      // A VALID still waiting from the last edge is the same offer, so only a new one is logged.
      raised = dv & ~(dv_prev[p] & ~dr_prev[p]);
      if (fd_valid != 0) begin
        if (raised[CH_AW]) $fdisplay(fd_valid, "%0d %1h RAISE AW", now(), p);
        if (raised[CH_W]) $fdisplay(fd_valid, "%0d %1h RAISE W", now(), p);
        if (raised[CH_AR]) $fdisplay(fd_valid, "%0d %1h RAISE AR", now(), p);
      end

      if (checks_on) begin
        // one handshake on both sides
        if ((sv & sr) != hs)
          fail($sformatf("port %0d: handshake on one side only, source %b destination %b", p, sv & sr, hs));

        // B and R pass as wires outside the functional reset
        if (fn_sync3 && fn_rst_n && (withhold[CH_B] || withhold[CH_R]))
          fail($sformatf("port %0d: response channel withheld (B %0d R %0d)", p, withhold[CH_B], withhold[CH_R]));

        // a raised VALID stays, with its payload, until accepted
        if (stable_ok && stable_ok_prev) begin
          for (int ch = 0; ch < 5; ch++) begin
            if (dv_prev[p][ch] && !dr_prev[p][ch]) begin
              if (!dv[ch]) fail($sformatf("port %0d: %s VALID dropped before its handshake", p, chan_name(ch)));
              else if (payload_a(p, ch) != payload_prev[p][ch])
                fail($sformatf("port %0d: %s payload changed while VALID waited", p, chan_name(ch)));
            end
          end
        end

        // run-state rules on the request channels
        if (run_state == RUN_FREE && stable_ok) begin
          if (withhold[CH_AW] || withhold[CH_W] || withhold[CH_AR])
            fail($sformatf("port %0d: withheld %s%s%s while no stop was due", p, withhold[CH_AW] ? "AW " : "",
                           withhold[CH_W] ? "W " : "", withhold[CH_AR] ? "AR" : ""));
        end
        if (run_state == RUN_STOPPED) begin
          logic [4:0] open;
          // A pending AW keeps W open up to the first beat of its own write, and a pending W keeps AW
          // open up to the command of its own write, so a slave that waits for both never hangs.
          open = pend_prev[p];
          if (pend_prev[p][CH_W] && aw_count[p] <= wb_count[p]) open[CH_AW] = 1'b1;
          if (pend_prev[p][CH_AW] && (wb_count[p] < aw_count[p] || (wb_count[p] == aw_count[p] && !w_open[p])))
            open[CH_W] = 1'b1;
          foreach (open[ch]) begin
            if (ch == CH_AW || ch == CH_W || ch == CH_AR) begin
              if (open[ch]) begin
                if (dv[ch] != sv[ch] || sr[ch] != dr[ch])
                  fail($sformatf("port %0d: %s held although its VALID was already raised downstream", p,
                                 chan_name(ch)));
              end else begin
                stop_blocked_checks += sv[ch];
                if (dv[ch] || sr[ch])
                  fail($sformatf("port %0d: %s not withheld while stopped (stop cycle %0d, valid/ready src %b%b dst %b%b, pending before %b, AW %0d W bursts %0d open %0d)",
                                 p, chan_name(ch), stop_cycle, sv[ch], sr[ch], dv[ch], dr[ch], pend_prev[p], aw_count[p],
                                 wb_count[p], w_open[p]));
              end
            end
          end
          if (now() == stop_cycle && (withhold[CH_AW] || withhold[CH_W] || withhold[CH_AR])) stop_ports_at_t++;
        end
        if (run_state == RUN_STOPPED_BURST) begin
          logic [4:0] open;
          bit owed;
          bit ahead;
          owed = aw_count[p] > wb_count[p];
          ahead = wb_count[p] > aw_count[p] || (wb_count[p] == aw_count[p] && w_open[p]);
          open = pend_prev[p];
          if (pend_prev[p][CH_W] && aw_count[p] <= wb_count[p]) open[CH_AW] = 1'b1;
          if (ahead) open[CH_AW] = 1'b1;
          if (pend_prev[p][CH_AW] && (wb_count[p] < aw_count[p] || (wb_count[p] == aw_count[p] && !w_open[p])))
            open[CH_W] = 1'b1;
          if (owed || w_open[p]) open[CH_W] = 1'b1;
          foreach (open[ch]) begin
            if (ch == CH_AW || ch == CH_W || ch == CH_AR) begin
              if (open[ch]) begin
                if (dv[ch] != sv[ch] || sr[ch] != dr[ch])
                  fail($sformatf("port %0d: %s held at burst granularity although it may pass (AW %0d W bursts %0d open %0d, pending before %b)",
                                 p, chan_name(ch), aw_count[p], wb_count[p], w_open[p], pend_prev[p]));
              end else begin
                stop_blocked_checks += sv[ch];
                if (dv[ch] || sr[ch])
                  fail($sformatf("port %0d: %s not withheld at burst granularity (valid/ready src %b%b dst %b%b, pending before %b, AW %0d W bursts %0d open %0d)",
                                 p, chan_name(ch), sv[ch], sr[ch], dv[ch], dr[ch], pend_prev[p], aw_count[p],
                                 wb_count[p], w_open[p]));
              end
            end
          end
        end

        // functional reset: nothing raised on either side of any channel up to cycle L+1
        if (!fn_rst_n || !fn_sync3) begin
          fn_quiet_checks++;
          fn_held_offers += $countones(sv | dr);
          if ((dv | sr) != 5'b0)
            fail($sformatf("port %0d: VALID or READY high during the functional reset (valid/ready src %b%b dst %b%b)",
                           p, sv, sr, dv, dr));
        end

        // unskewed models are in reset with the block's own reset pins
        if ((!fn_rst_n || !fn_sync2) && !model_rst_skew && (sv | dr) != 5'b0)
          fail($sformatf("port %0d: a model drove VALID or READY in reset (valid/ready src %b%b)", p, sv, dr));

        if (stop_match_cycle != 0 && stop_first_withhold == 0 && now() > stop_match_cycle &&
            (withhold[CH_AW] || withhold[CH_W] || withhold[CH_AR]))
          stop_first_withhold = now();
      end

      // shell pairing view, after the rule used the previous state
      if (!fn_sync2) begin
        aw_count[p] = 0;
        wb_count[p] = 0;
        w_open[p] = 1'b0;
      end else begin
        if (hs[CH_AW]) aw_count[p]++;
        if (hs[CH_W]) begin
          if (a_m_wlast[p]) begin
            wb_count[p]++;
            w_open[p] = 1'b0;
          end else begin
            w_open[p] = 1'b1;
          end
        end
      end
      pend_prev[p] = dv & ~dr;
      withhold_prev[p] = withhold;
      dv_prev[p] = dv;
      dr_prev[p] = dr;
      for (int ch = 0; ch < 5; ch++) payload_prev[p][ch] = payload_a(p, ch);

      // armed filter: the first command at its port that has a beat in range
      if (stop_armed && stop_match_cycle == 0 && p == int'(stop_port)) begin
        bit hit;
        hit = 1'b0;
        if (hs[CH_AW] && a_m_awprot[p*3+1] && burst_hits(aw_cmd_a(p), stop_lo, stop_hi)) hit = 1'b1;
        if (hs[CH_AR] && a_m_arprot[p*3+1] && burst_hits(ar_cmd_a(p), stop_lo, stop_hi)) hit = 1'b1;
        if (hit) begin
          stop_match_cycle = now();
          stop_cycle = now() + STOP_LATENCY;
        end
      end
    end
    stable_ok_prev = stable_ok;
  end

  // The gates are combinational, so the ports are also checked in the middle of every reset cycle,
  // and the sink port in every cycle in which its writer is held in reset. The check waits 1 ps
  // because some tests move the reset pin on the falling edge.
  always @(negedge clk) begin
    #1;
    if (checks_on && (!fn_rst_n || !fn_sync3)) begin
      logic [P-1:0] driven;
      driven = a_m_awvalid | a_m_wvalid | a_m_arvalid | a_s_bvalid | a_s_rvalid | a_s_awready | a_s_wready |
          a_s_arready | a_m_bready | a_m_rready;
      fn_mid_checks += P;
      fn_mid_offers += $countones(a_s_awvalid | a_s_wvalid | a_s_arvalid | a_m_bvalid | a_m_rvalid) +
          $countones(a_m_awready | a_m_wready | a_m_arready | a_s_bready | a_s_rready);
      if (driven != '0)
        fail($sformatf("ports %04h drive VALID or READY in the middle of a functional reset cycle", driven));
    end
    if (checks_on && (snk_quiet_cycle || !snk_rst_n)) snk_quiet_check();
  end

  // The sink's writer is cleared at edges 2 to L+2, where the clocked net is low, so its port is
  // quiet in cycles 2 to L+2. The port flops fall with snk_rst_n already in cycle 1, so the port
  // is also quiet in every cycle in which snk_rst_n is low.
  logic snk_clk_meta = 1'b0;
  logic snk_clk_net = 1'b0;
  logic snk_quiet_cycle = 1'b1;
  always @(posedge clk) begin
    snk_clk_meta <= fn_sync1;
    snk_clk_net <= snk_clk_meta;
    snk_quiet_cycle <= !snk_clk_net;
  end

  function automatic void snk_quiet_check();
    if (snk_awvalid || snk_wvalid || snk_bready)
      fail($sformatf("sink port AWVALID %0d WVALID %0d BREADY %0d during the functional reset", snk_awvalid, snk_wvalid,
                     snk_bready));
  endfunction

  // the stop rule starts in the predicted cycle on every port
  always @(negedge clk) begin
    if (stop_armed && stop_cycle != 0 && now() == stop_cycle && run_state == RUN_FREE) run_state = RUN_STOPPED;
  end

  // ------------------------------------------------------------------
  // copy A against copy B, every cycle
  always @(posedge clk) begin
    if (compare_on) begin
      compared_cycles++;
      for (int p = 0; p < P; p++) begin
        logic [4:0] sva;
        logic [4:0] sra;
        logic [4:0] dva;
        logic [4:0] dra;
        logic [4:0] svb;
        logic [4:0] srb;
        logic [4:0] dvb;
        logic [4:0] drb;
        view_a(p, sva, sra, dva, dra);
        view_b(p, svb, srb, dvb, drb);
        if (sva != svb || sra != srb || dva != dvb || dra != drb)
          fail($sformatf("port %0d: handshake signals differ from the wire copy (valid/ready %b%b%b%b vs %b%b%b%b)", p,
                         sva, sra, dva, dra, svb, srb, dvb, drb));
        for (int ch = 0; ch < 5; ch++) begin
          if (dva[ch] && dra[ch]) begin
            compared_handshakes++;
            if (payload_a(p, ch) != payload_b(p, ch))
              fail($sformatf("port %0d: %s payload differs from the wire copy", p, chan_name(ch)));
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // trace sink memory port and top-level outputs
  int unsigned snk_w_cycles[$];
  logic [CLUSTERS-1:0] halt_req_prev;
  logic irq_prev;
  logic fn_rst_req_prev;

  always @(posedge clk) begin
    if (snk_awvalid && snk_awready)
      log_port($sformatf("snk AW %02h %08h %02h %1h %1h %1h %1h", snk_awid, snk_awaddr, snk_awlen, snk_awsize,
                         snk_awburst, snk_awcache, snk_awprot));
    if (snk_wvalid && snk_wready) begin
      log_port($sformatf("snk W %016h %02h %1h", snk_wdata, snk_wstrb, snk_wlast));
      snk_w_cycles.push_back(now());
    end
    if (snk_bvalid && snk_bready) log_port($sformatf("snk B %02h %1h", snk_bid, snk_bresp));
    if (now() == 1 || halt_req !== halt_req_prev) log_port($sformatf("top HALTREQ %1h", halt_req));
    if (now() == 1 || irq !== irq_prev) log_port($sformatf("top IRQ %0d", irq));
    if (now() == 1 || fn_rst_req !== fn_rst_req_prev) log_port($sformatf("top FNRSTREQ %0d", fn_rst_req));
    halt_req_prev <= halt_req;
    irq_prev <= irq;
    fn_rst_req_prev <= fn_rst_req;
  end

  initial begin
    for (int p = 0; p < P; p++) begin
      pend_prev[p] = '0;
      aw_count[p] = 0;
      wb_count[p] = 0;
      w_open[p] = 1'b0;
      withhold_prev[p] = '0;
      dv_prev[p] = '0;
      dr_prev[p] = '0;
      handshakes_a[p] = 0;
    end
  end

  // ports with write data ahead of its address (pairing view)
  function automatic logic [P-1:0] data_ahead_ports();
    logic [P-1:0] m;
    m = '0;
    for (int p = 0; p < P; p++) m[p] = wb_count[p] > aw_count[p] || (wb_count[p] == aw_count[p] && w_open[p]);
    return m;
  endfunction

  // first command handshake on two watched ports
  bit pair_armed = 1'b0;
  int unsigned pair_port[2];
  int unsigned pair_first[2];

  always @(posedge clk) begin
    if (pair_armed) begin
      for (int k = 0; k < 2; k++) begin
        int p;
        p = int'(pair_port[k]);
        if (pair_first[k] == 0 && ((a_m_awvalid[p] && a_m_awready[p]) || (a_m_arvalid[p] && a_m_arready[p])))
          pair_first[k] = now();
      end
    end
  end

  // commands seen on one port, for record checks
  typedef struct {
    bit write;
    bit secure;
    cmd_t c;
    int unsigned cycle;
  } seen_cmd_t;

  bit seen_on = 1'b0;
  int unsigned seen_port = 0;
  seen_cmd_t seen_cmds[$];

  always @(posedge clk) begin
    if (seen_on) begin
      int p;
      seen_cmd_t e;
      p = int'(seen_port);
      if (a_m_awvalid[p] && a_m_awready[p]) begin
        e.write = 1'b1;
        e.c = aw_cmd_a(p);
        e.secure = !e.c.prot[1];
        e.cycle = now();
        seen_cmds.push_back(e);
      end
      if (a_m_arvalid[p] && a_m_arready[p]) begin
        e.write = 1'b0;
        e.c = ar_cmd_a(p);
        e.secure = !e.c.prot[1];
        e.cycle = now();
        seen_cmds.push_back(e);
      end
    end
  end
