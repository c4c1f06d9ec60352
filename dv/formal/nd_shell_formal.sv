// Proof harness of nd_shell with a legal AXI4 master and slave

module nd_shell_formal (
    input logic clk,
    input logic dbg_rst_n,
    input logic fn_rst_n,
    input logic s_awvalid,
    input logic s_wvalid,
    input logic s_wlast,
    input logic s_bready,
    input logic s_arvalid,
    input logic s_rready,
    input logic m_awready,
    input logic m_wready,
    input logic m_bvalid,
    input logic m_arready,
    input logic m_rvalid,
    input logic m_rlast,
    input logic dbg_en,
    input logic cfg_stop_en,
    input logic [1:0] cfg_gran,
    input logic rc_stop,
    input logic rc_continue,
    input logic rc_step
);

  `include "nd_defs.vh"

  localparam int MAX_OUT = 4;
  localparam int COUNT_W = 3;

  logic s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  logic m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready;
  logic sh_stopped, sh_settled, sh_quiescent, sh_step_pending;
  logic [ND_SH_WAIT_W-1:0] sh_wait;

  // resets through the top-level synchronizers
  logic fn_rst_n_sync, fn_rst_n_gate, fn_rst_n_clk;
  logic dbg_rst_n_sync, dbg_rst_n_gate, dbg_rst_n_clk;

  nd_rst_sync u_fn_rst_sync (
      .clk(clk),
      .rst_n_in(fn_rst_n),
      .rst_n_out(fn_rst_n_sync),
      .rst_n_gate_out(fn_rst_n_gate),
      .rst_n_clk_out(fn_rst_n_clk)
  );

  nd_rst_sync u_dbg_rst_sync (
      .clk(clk),
      .rst_n_in(dbg_rst_n),
      .rst_n_out(dbg_rst_n_sync),
      .rst_n_gate_out(dbg_rst_n_gate),
      .rst_n_clk_out(dbg_rst_n_clk)
  );

  nd_shell #(
      .COUNT_W(COUNT_W)
  ) dut (
      .clk(clk),
      .fn_rst_n_gate(fn_rst_n_gate),
      .fn_rst_n_clk(fn_rst_n_clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rlast(m_rlast),
      .dbg_en(dbg_en),
      .cfg_stop_en(cfg_stop_en),
      .cfg_gran(cfg_gran),
      .rc_stop(rc_stop),
      .rc_continue(rc_continue),
      .rc_step(rc_step),
      .sh_stopped(sh_stopped),
      .sh_settled(sh_settled),
      .sh_quiescent(sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .sh_wait(sh_wait)
  );

  // Both resets are applied in the first cycle only. The port stays closed
  // for four cycles, and tracking and run control leave the reset with it,
  // so checking starts in the fifth.
  logic [2:0] start_q = 3'd0;
  logic init;
  assign init = start_q != 3'd4;
  always_ff @(posedge clk) if (init) start_q <= start_q + 3'd1;

  // handshakes on both sides
  logic aw_hs_s, w_hs_s, wl_hs_s, b_hs_s, ar_hs_s, r_hs_s, rl_hs_s;
  logic aw_hs_m, w_hs_m, wl_hs_m, b_hs_m, ar_hs_m, r_hs_m, rl_hs_m;
  assign aw_hs_s = s_awvalid && s_awready;
  assign w_hs_s  = s_wvalid && s_wready;
  assign wl_hs_s = w_hs_s && s_wlast;
  assign b_hs_s  = s_bvalid && s_bready;
  assign ar_hs_s = s_arvalid && s_arready;
  assign r_hs_s  = s_rvalid && s_rready;
  assign rl_hs_s = r_hs_s && m_rlast;
  assign aw_hs_m = m_awvalid && m_awready;
  assign w_hs_m  = m_wvalid && m_wready;
  assign wl_hs_m = w_hs_m && s_wlast;
  assign b_hs_m  = m_bvalid && m_bready;
  assign ar_hs_m = m_arvalid && m_arready;
  assign r_hs_m  = m_rvalid && m_rready;
  assign rl_hs_m = r_hs_m && m_rlast;

  // Transfer counters, upstream and downstream. pair is AW passed minus
  // W bursts started, wl_nob is W bursts finished and not yet answered.
  logic signed [4:0] up_wr, up_rd, up_pair, up_wl_nob;
  logic signed [4:0] dn_wr, dn_rd, dn_pair, dn_wl_nob;
  logic up_open, dn_open;

  // VALIDs raised and not accepted at the last edge
  logic up_aw_wait, up_w_wait, up_ar_wait, up_wlast_q;
  logic dn_aw_wait, dn_w_wait, dn_ar_wait, dn_b_wait, dn_r_wait, dn_rlast_q;
  logic [1:0] cfg_gran_q;

  always_ff @(posedge clk) begin
    if (init) begin
      up_wr <= '0;
      up_rd <= '0;
      up_pair <= '0;
      up_wl_nob <= '0;
      up_open <= 1'b0;
      dn_wr <= '0;
      dn_rd <= '0;
      dn_pair <= '0;
      dn_wl_nob <= '0;
      dn_open <= 1'b0;
      up_aw_wait <= 1'b0;
      up_w_wait <= 1'b0;
      up_ar_wait <= 1'b0;
      dn_aw_wait <= 1'b0;
      dn_w_wait <= 1'b0;
      dn_ar_wait <= 1'b0;
      dn_b_wait <= 1'b0;
      dn_r_wait <= 1'b0;
    end else begin
      up_wr <= up_wr + 5'(aw_hs_s) - 5'(b_hs_s);
      up_rd <= up_rd + 5'(ar_hs_s) - 5'(rl_hs_s);
      up_pair <= up_pair + 5'(aw_hs_s) - 5'(w_hs_s && !up_open);
      up_wl_nob <= up_wl_nob + 5'(wl_hs_s) - 5'(b_hs_s);
      if (w_hs_s) up_open <= !s_wlast;
      dn_wr <= dn_wr + 5'(aw_hs_m) - 5'(b_hs_m);
      dn_rd <= dn_rd + 5'(ar_hs_m) - 5'(rl_hs_m);
      dn_pair <= dn_pair + 5'(aw_hs_m) - 5'(w_hs_m && !dn_open);
      dn_wl_nob <= dn_wl_nob + 5'(wl_hs_m) - 5'(b_hs_m);
      if (w_hs_m) dn_open <= !s_wlast;
      up_aw_wait <= s_awvalid && !s_awready;
      up_w_wait  <= s_wvalid && !s_wready;
      up_ar_wait <= s_arvalid && !s_arready;
      dn_aw_wait <= m_awvalid && !m_awready;
      dn_w_wait  <= m_wvalid && !m_wready;
      dn_ar_wait <= m_arvalid && !m_arready;
      dn_b_wait  <= m_bvalid && !m_bready;
      dn_r_wait  <= m_rvalid && !m_rready;
    end
    up_wlast_q <= s_wlast;
    dn_rlast_q <= m_rlast;
    cfg_gran_q <= cfg_gran;
  end

  // environment
  always_comb begin
    if (start_q == 3'd0) begin
      am_reset : assume (!fn_rst_n && !dbg_rst_n);
    end else begin
      // functional reset only at the start, a debug reset at any time
      am_fn_up : assume (fn_rst_n);

      // master keeps a raised VALID and its WLAST
      am_aw_held : assume (!up_aw_wait || s_awvalid);
      am_w_held : assume (!up_w_wait || (s_wvalid && s_wlast == up_wlast_q));
      am_ar_held : assume (!up_ar_wait || s_arvalid);

      // at most four outstanding per direction, four W bursts ahead
      am_aw_limit : assume (!s_awvalid || up_wr < MAX_OUT);
      am_ar_limit : assume (!s_arvalid || up_rd < MAX_OUT);
      am_w_limit : assume (!s_wvalid || up_open || up_pair > -MAX_OUT);

      // slave answers only complete writes and issued reads, and holds VALID
      am_b_legal : assume (!m_bvalid || (dn_wr > 0 && dn_wl_nob > 0));
      am_r_legal : assume (!m_rvalid || dn_rd > 0);
      am_b_held : assume (!dn_b_wait || m_bvalid);
      am_r_held : assume (!dn_r_wait || (m_rvalid && m_rlast == dn_rlast_q));

      // the granularity register does not change in the cycle of a command
      am_gran_steady : assume (!(rc_stop || rc_step) || cfg_gran == cfg_gran_q);
    end
  end

  // 1. handshakes and VALIDs through the shell
`ifdef CHECK_HANDSHAKE
  always_comb begin
    if (!init) begin
      as_aw_hs : assert (aw_hs_s == aw_hs_m);
      as_w_hs : assert (w_hs_s == w_hs_m);
      as_ar_hs : assert (ar_hs_s == ar_hs_m);
      as_b_hs : assert (b_hs_s == b_hs_m);
      as_r_hs : assert (r_hs_s == r_hs_m);
      as_aw_no_new : assert ((!m_awvalid || s_awvalid) && (!s_awready || m_awready));
      as_w_no_new : assert ((!m_wvalid || s_wvalid) && (!s_wready || m_wready));
      as_ar_no_new : assert ((!m_arvalid || s_arvalid) && (!s_arready || m_arready));
      as_aw_held : assert (!dn_aw_wait || m_awvalid);
      as_w_held : assert (!dn_w_wait || m_wvalid);
      as_ar_held : assert (!dn_ar_wait || m_arvalid);
      as_b_open : assert (s_bvalid == m_bvalid && m_bready == s_bready);
      as_r_open : assert (s_rvalid == m_rvalid && m_rready == s_rready);
    end
  end
`endif

  // 2. every accepted transaction completes once, counted on both sides
`ifdef CHECK_COMPLETE
  always_comb begin
    if (!init) begin
      as_same_writes : assert (up_wr == dn_wr && up_pair == dn_pair && up_open == dn_open);
      as_same_reads : assert (up_rd == dn_rd);
      as_b_accepted : assert (!b_hs_s || (up_wr > 0 && up_wl_nob > 0));
      as_r_accepted : assert (!r_hs_s || up_rd > 0);
      as_bounded : assert (dn_wr <= MAX_OUT && dn_rd <= MAX_OUT && dn_pair >= -MAX_OUT);
      as_wait_writes : assert (sh_wait[ND_SH_WAIT_WRITES] == (dn_wr != 0));
      as_wait_reads : assert (sh_wait[ND_SH_WAIT_READS] == (dn_rd != 0));
      as_wait_burst : assert (sh_wait[ND_SH_WAIT_BURST] == (dn_pair != 0 || dn_open));
      as_wait_pend :
      assert (sh_wait[ND_SH_WAIT_AW] == dn_aw_wait
          && sh_wait[ND_SH_WAIT_W_PEND] == dn_w_wait && sh_wait[ND_SH_WAIT_AR] == dn_ar_wait);
      as_quiescent :
      assert (sh_quiescent == (dn_wr == 0 && dn_rd == 0 && dn_pair == 0 && !dn_open));
    end
  end
`endif

  // 3. stop and step, observed from the handshakes alone

  function automatic logic [1:0] gran_of(input logic [1:0] value);
    return value[1] ? ND_GRAN_TXN : value;
  endfunction

  function automatic logic settled_at(input logic [1:0] gran);
    logic none_waiting;
    none_waiting = !dn_aw_wait && !dn_w_wait && !dn_ar_wait;
    if (gran == ND_GRAN_BEAT) return none_waiting;
    if (gran == ND_GRAN_BURST) return none_waiting && dn_pair == 0 && !dn_open;
    return none_waiting && dn_pair == 0 && !dn_open && dn_wr == 0 && dn_rd == 0;
  endfunction

  logic stopped_q, pending_q;
  logic [1:0] gran_q;  // granularity the port stopped or last stepped at
  logic win_close_q, win_check_q, win_aw_lone_q, win_w_lone_q;
  logic [1:0] win_new_q, win_units_q;

  logic stop_rise, step_rise, step_end, closing;
  logic [1:0] gran_now, gran_wide, gran_cur, gran_rule;
  logic win_close, win_check, aw_lone, w_lone;
  logic [1:0] units_before, units_now, win_new;
  logic pair_unit, aw_unit, wf_unit, wn_unit;
  logic wf_hs;

  assign stop_rise = sh_stopped && !stopped_q;
  assign step_rise = sh_step_pending && !pending_q;
  assign step_end = !sh_step_pending && pending_q && sh_stopped && stopped_q;
  assign gran_now = gran_of(cfg_gran);
  assign closing = gran_now != gran_q;
  assign win_close = step_rise ? closing : win_close_q;
  assign win_check = step_rise ? (!closing && settled_at(gran_q)) : win_check_q;
  assign win_new = step_rise ? gran_now : win_new_q;
  assign gran_wide = (win_new > gran_q) ? win_new : gran_q;

  // granularity of the blocking rules in force this cycle; the shell takes
  // the new one in the cycle a closing step ends
  assign gran_cur = (step_end && win_close_q) ? win_new_q : gran_q;
  assign gran_rule = stop_rise ? gran_now : (sh_step_pending && win_close) ? gran_wide : gran_cur;

  // units admitted by a step, an AW and the first beat of its own burst count once
  assign wf_hs = w_hs_m && !dn_open;
  assign units_before = step_rise ? 2'd0 : win_units_q;
  assign aw_lone = !step_rise && win_aw_lone_q;
  assign w_lone = !step_rise && win_w_lone_q;
  assign pair_unit = aw_hs_m && wf_hs && dn_pair == 0;
  assign aw_unit = aw_hs_m && !pair_unit && !(dn_pair == -1 && w_lone);
  assign wf_unit = wf_hs && !pair_unit && !(dn_pair == 1 && aw_lone);
  assign wn_unit = w_hs_m && dn_open && gran_q == ND_GRAN_BEAT;

  always_comb begin
    units_now = units_before;
    if (pair_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (aw_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (wf_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (wn_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (ar_hs_m && units_now != 2'd3) units_now = units_now + 2'd1;
  end

  always_ff @(posedge clk) begin
    if (init) begin
      stopped_q <= 1'b0;
      pending_q <= 1'b0;
      gran_q <= ND_GRAN_BEAT;
      win_close_q <= 1'b0;
      win_check_q <= 1'b0;
      win_new_q <= ND_GRAN_BEAT;
      win_units_q <= 2'd0;
      win_aw_lone_q <= 1'b0;
      win_w_lone_q <= 1'b0;
    end else begin
      stopped_q <= sh_stopped;
      pending_q <= sh_step_pending;
      if (stop_rise) gran_q <= gran_now;
      else if (step_end && win_close_q) gran_q <= win_new_q;
      win_close_q <= win_close;
      win_check_q <= win_check;
      win_new_q <= win_new;
      win_units_q <= units_now;
      win_aw_lone_q <= (aw_hs_m && !pair_unit && dn_pair == 0) || (aw_lone && !(wf_hs && dn_pair == 1));
      win_w_lone_q <= (wf_hs && !pair_unit && dn_pair == 0) || (w_lone && !(aw_hs_m && dn_pair == -1));
    end
  end

  // what a stopped port may still pass: waiting VALIDs, coupled partners and,
  // above beat granularity, whatever closes an open burst
  logic aw_allowed, w_allowed, ar_allowed, in_step;
  assign aw_allowed = dn_aw_wait
      || (dn_w_wait && (dn_open ? dn_pair < 0 : dn_pair <= 0))
      || (gran_rule != ND_GRAN_BEAT && dn_pair < 0);
  assign w_allowed = dn_w_wait
      || (dn_aw_wait && dn_pair >= 0)
      || (gran_rule != ND_GRAN_BEAT && (dn_open || dn_pair > 0));
  assign ar_allowed = dn_ar_wait;
  assign in_step = sh_step_pending && !win_close;

  // The observer tells steps apart by the pending flag, so a new step is
  // sent only after the port has shown the last one finished.
`ifdef CHECK_STOP
  `define STEP_OBSERVED
`endif
`ifdef CHECK_STEP
  `define STEP_OBSERVED
`endif
`ifdef COVER
  `define STEP_OBSERVED
`endif
`ifdef STEP_OBSERVED
  always_comb begin
    if (!init) begin
      am_step_after_done : assume (!(rc_step && pending_q));
    end
  end
`endif

`ifdef CHECK_STOP
  always_comb begin
    if (!init) begin
      as_stop_only_closes :
      assert (!sh_stopped || in_step
          || ((!aw_hs_m || aw_allowed) && (!w_hs_m || w_allowed) && (!ar_hs_m || ar_allowed)));
      as_settled_status :
      assert (sh_settled == (sh_stopped && !sh_step_pending && settled_at(gran_rule)));
      as_stop_raises_only_allowed :
      assert (!sh_stopped || in_step
          || ((!m_awvalid || aw_allowed) && (!m_wvalid || w_allowed) && (!m_arvalid || ar_allowed)));
    end
  end
`endif

  // The shell's own counters agree with the observer. Proven with
  // coupling_later, which closes much faster with it. The coupling task
  // closes faster without it, because tracking counts the handshakes before
  // the reset gate and the observer counts them after it.
`ifdef CHECK_COUPLING_LATER
  `define COUNTERS_AGREE
`endif
`ifdef COUNTERS_AGREE
  always_comb begin
    if (!init) begin
      as_counters_agree :
      assert (dn_open == dut.sh_wb_open_q
          && dn_pair == 5'(dut.sh_aw_owed_q) - 5'(dut.sh_wl_ahead_q) - 5'(dn_open)
          && dn_wr == 5'(dut.sh_wr_count_q) && dn_rd == 5'(dut.sh_rd_count_q));
    end
  end
`endif

  // AW and W wait for each other: a waiting AW keeps W open until its first
  // beat has passed, a waiting W beat keeps AW open until its own AW has
  // passed. A slave may hold any beat of a write whose AW it has not seen.
`ifdef CHECK_COUPLING
  always_comb begin
    if (!init) begin
      as_couple_aw_first_w : assert (!(dn_aw_wait && dn_pair >= 0 && s_wvalid) || m_wvalid);
      as_couple_first_w_aw :
      assert (!(dn_w_wait && !dn_open && dn_pair <= 0 && s_awvalid) || m_awvalid);
    end
  end
`endif
`ifdef CHECK_COUPLING_LATER
  always_comb begin
    if (!init) begin
      as_couple_later_w_aw :
      assert (!(dn_w_wait && dn_open && dn_pair < 0 && s_awvalid) || m_awvalid);
    end
  end
`endif

`ifdef CHECK_STEP
  always_comb begin
    if (!init) begin
      as_step_one_unit : assert (!(sh_step_pending && win_check) || units_now <= 2'd1);
      as_step_done_unit : assert (!(step_end && win_check_q) || win_units_q == 2'd1);
      as_step_done_settled : assert (!(step_end && !win_close_q) || settled_at(gran_q));
      as_close_done_settled :
      assert (!(step_end && win_close_q) || settled_at((win_new_q > gran_q) ? win_new_q : gran_q));
      as_step_needs_command : assert (!step_rise || (rc_step && sh_stopped));
      // A beat step admits a W beat whose own AW has not passed only as the
      // first beat of the AW it picked, which was raised upstream and withheld
      // at the last edge.
      as_beat_step_w_after_aw :
      assert (!(sh_step_pending && win_check && gran_q == ND_GRAN_BEAT && w_hs_m
          && (dn_open ? dn_pair < 0 : dn_pair <= 0)) || (dn_pair == 0 && up_aw_wait));
    end
  end
`endif

  // the cases above are reachable
`ifdef COVER
  always_comb begin
    if (!init) begin
      cv_beat_step : cover (step_end && win_check_q && gran_q == ND_GRAN_BEAT);
      cv_burst_step : cover (step_end && win_check_q && gran_q == ND_GRAN_BURST);
      cv_txn_step : cover (step_end && win_check_q && gran_q == ND_GRAN_TXN && win_units_q == 2'd1);
      cv_burst_step_data_first :
      cover (sh_step_pending && win_check && gran_q == ND_GRAN_BURST && w_lone);
      cv_beat_step_pair :
      cover (sh_step_pending && win_check && gran_q == ND_GRAN_BEAT && pair_unit);
      cv_beat_step_w_first :
      cover (sh_step_pending && win_check && gran_q == ND_GRAN_BEAT && wf_hs && !aw_hs_m && dn_pair == 0);
      cv_close_step :
      cover (step_end && win_close_q && gran_q == ND_GRAN_BEAT && win_new_q == ND_GRAN_BURST);
      cv_stop_data_ahead :
      cover (sh_stopped && !sh_step_pending && gran_q != ND_GRAN_BEAT && dn_pair < 0 && aw_hs_m);
      cv_stop_coupled_w : cover (sh_stopped && !sh_step_pending && dn_aw_wait && w_hs_m);
      cv_four_writes : cover (dn_wr == MAX_OUT && sh_stopped);
    end
  end
`endif

endmodule
