// Proof properties of nd_shell as concurrent assertions for simulation

module nd_shell_formal_props (
    input logic clk,
    input logic dbg_rst_n_clk,
    input logic fn_rst_n_gate,
    input logic fn_rst_n_clk,
    input logic s_awvalid,
    input logic s_awready,
    input logic s_wvalid,
    input logic s_wready,
    input logic s_wlast,
    input logic s_bvalid,
    input logic s_bready,
    input logic s_arvalid,
    input logic s_arready,
    input logic s_rvalid,
    input logic s_rready,
    input logic m_awvalid,
    input logic m_awready,
    input logic m_wvalid,
    input logic m_wready,
    input logic m_bvalid,
    input logic m_bready,
    input logic m_arvalid,
    input logic m_arready,
    input logic m_rvalid,
    input logic m_rready,
    input logic m_rlast,
    input logic [1:0] cfg_gran,
    input logic rc_step,
    input logic sh_stopped,
    input logic sh_settled,
    input logic sh_quiescent,
    input logic sh_step_pending,
    input logic [5:0] sh_wait
);

  localparam logic [1:0] GRAN_BEAT = 2'd0;
  localparam logic [1:0] GRAN_BURST = 2'd1;
  localparam logic [1:0] GRAN_TXN = 2'd2;
  localparam int WAIT_AW = 0;
  localparam int WAIT_W = 1;
  localparam int WAIT_AR = 2;
  localparam int WAIT_BURST = 3;
  localparam int WAIT_WRITES = 4;
  localparam int WAIT_READS = 5;

  logic aw_hs_s, w_hs_s, b_hs_s, ar_hs_s, r_hs_s, rl_hs_s;
  logic aw_hs_m, w_hs_m, wl_hs_m, b_hs_m, ar_hs_m, r_hs_m, rl_hs_m;
  assign aw_hs_s = s_awvalid && s_awready;
  assign w_hs_s  = s_wvalid && s_wready;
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

  // transfer counters on both sides
  int up_wr, up_rd, up_pair, dn_wr, dn_rd, dn_pair, dn_wl_nob;
  logic up_open, dn_open;
  logic dn_aw_wait, dn_w_wait, dn_ar_wait, up_aw_wait;

  always_ff @(posedge clk or negedge fn_rst_n_gate) begin
    if (!fn_rst_n_gate) begin
      up_wr <= 0;
      up_rd <= 0;
      up_pair <= 0;
      up_open <= 1'b0;
      dn_wr <= 0;
      dn_rd <= 0;
      dn_pair <= 0;
      dn_wl_nob <= 0;
      dn_open <= 1'b0;
      dn_aw_wait <= 1'b0;
      dn_w_wait <= 1'b0;
      dn_ar_wait <= 1'b0;
      up_aw_wait <= 1'b0;
    end else begin
      up_wr   <= up_wr + int'(aw_hs_s) - int'(b_hs_s);
      up_rd   <= up_rd + int'(ar_hs_s) - int'(rl_hs_s);
      up_pair <= up_pair + int'(aw_hs_s) - int'(w_hs_s && !up_open);
      if (w_hs_s) up_open <= !s_wlast;
      dn_wr <= dn_wr + int'(aw_hs_m) - int'(b_hs_m);
      dn_rd <= dn_rd + int'(ar_hs_m) - int'(rl_hs_m);
      dn_pair <= dn_pair + int'(aw_hs_m) - int'(w_hs_m && !dn_open);
      dn_wl_nob <= dn_wl_nob + int'(wl_hs_m) - int'(b_hs_m);
      if (w_hs_m) dn_open <= !s_wlast;
      dn_aw_wait <= m_awvalid && !m_awready;
      dn_w_wait  <= m_wvalid && !m_wready;
      dn_ar_wait <= m_arvalid && !m_arready;
      up_aw_wait <= s_awvalid && !s_awready;
    end
  end

  // 1. handshakes and VALIDs through the shell
  ap_aw_hs :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) aw_hs_s == aw_hs_m);
  ap_w_hs :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) w_hs_s == w_hs_m);
  ap_ar_hs :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) ar_hs_s == ar_hs_m);
  ap_b_hs :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) b_hs_s == b_hs_m);
  ap_r_hs :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) r_hs_s == r_hs_m);
  ap_aw_no_new :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (!m_awvalid || s_awvalid) && (!s_awready || m_awready));
  ap_w_no_new :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (!m_wvalid || s_wvalid) && (!s_wready || m_wready));
  ap_ar_no_new :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (!m_arvalid || s_arvalid) && (!s_arready || m_arready));
  ap_aw_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_aw_wait |-> m_awvalid);
  ap_w_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_w_wait |-> m_wvalid);
  ap_ar_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_ar_wait |-> m_arvalid);
  ap_b_open :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      s_bvalid == m_bvalid && m_bready == s_bready);
  ap_r_open :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      s_rvalid == m_rvalid && m_rready == s_rready);

  // 2. every accepted transaction completes once
  ap_same_counts :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      up_wr == dn_wr && up_rd == dn_rd && up_pair == dn_pair && up_open == dn_open);
  ap_b_accepted :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) b_hs_s |-> dn_wr > 0 && dn_wl_nob > 0);
  ap_r_accepted :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) r_hs_s |-> dn_rd > 0);
  ap_wait_bits :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      sh_wait[WAIT_WRITES] == (dn_wr != 0) && sh_wait[WAIT_READS] == (dn_rd != 0)
      && sh_wait[WAIT_BURST] == (dn_pair != 0 || dn_open) && sh_wait[WAIT_AW] == dn_aw_wait
      && sh_wait[WAIT_W] == dn_w_wait && sh_wait[WAIT_AR] == dn_ar_wait);
  ap_quiescent :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      sh_quiescent == (dn_wr == 0 && dn_rd == 0 && dn_pair == 0 && !dn_open));

  // AW and W wait for each other, as a slave may hold any beat of a write
  // whose AW it has not seen
  ap_couple_aw_first_w :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (dn_aw_wait && dn_pair >= 0 && s_wvalid) |-> m_wvalid);
  ap_couple_first_w_aw :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (dn_w_wait && !dn_open && dn_pair <= 0 && s_awvalid) |-> m_awvalid);
  ap_couple_later_w_aw :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (dn_w_wait && dn_open && dn_pair < 0 && s_awvalid) |-> m_awvalid);

  // 3. stop and step

  function automatic logic [1:0] gran_of(input logic [1:0] value);
    return value[1] ? GRAN_TXN : value;
  endfunction

  function automatic logic settled_at(input logic [1:0] gran);
    logic none_waiting;
    none_waiting = !dn_aw_wait && !dn_w_wait && !dn_ar_wait;
    if (gran == GRAN_BEAT) return none_waiting;
    if (gran == GRAN_BURST) return none_waiting && dn_pair == 0 && !dn_open;
    return none_waiting && dn_pair == 0 && !dn_open && dn_wr == 0 && dn_rd == 0;
  endfunction

  logic stopped_q, pending_q, unsure_q, gran_unsure_q;
  logic [1:0] cfg_gran_q;
  logic [1:0] gran_q;
  logic win_close_q, win_check_q, win_aw_lone_q, win_w_lone_q, win_taken_q, win_mixed_q;
  logic [1:0] win_new_q, win_max_q, win_units_q;

  logic stop_rise, step_rise, step_end, step_again, closing, unsure;
  logic [1:0] gran_now, gran_wide, gran_cur, gran_rule, gran_end;
  logic win_close, win_check, win_taken, win_mixed, aw_lone, w_lone;
  logic [1:0] units_before, units_now, win_new, win_max;
  logic pair_unit, aw_unit, wf_unit, wn_unit, wf_hs;

  assign stop_rise = sh_stopped && !stopped_q;
  assign step_rise = sh_step_pending && !pending_q;
  assign step_end = !sh_step_pending && pending_q && sh_stopped && stopped_q;
  // the shell samples the granularity register one cycle late
  assign gran_now = gran_of(cfg_gran_q);
  assign closing = gran_now != gran_q;

  // A step sent in the cycle after one ends cannot be told from an ignored
  // one by the pending flag, and a functional reset ends a step early, so
  // such a window is not judged. Run control sees that reset two edges late
  // and drops a step command while it is low, without taking the new
  // granularity of a closing step, so such a step is not judged either.
  assign unsure = (unsure_q && sh_step_pending) || (rc_step && pending_q) || !fn_rst_n_gate || !fn_rst_n_clk
      || gran_unsure_q || (step_end && win_mixed_q);
  assign win_close = step_rise ? (closing && fn_rst_n_clk) : win_close_q;
  assign win_check = step_rise ? (!closing && settled_at(gran_q) && fn_rst_n_clk && !gran_unsure_q)
      : (win_check_q && !unsure);

  // Every step leaves the shell at the granularity it was sent with, closing
  // or not. A step sent while one is pending may or may not be taken, so if
  // such a window saw two granularities, the coarser one is kept and the
  // next steps are not judged until a stop or a step sent on its own.
  assign step_again = rc_step && pending_q && sh_step_pending && fn_rst_n_clk;
  assign win_taken = step_rise ? fn_rst_n_clk : (win_taken_q || step_again);
  assign win_new = step_rise ? gran_now : (step_again && !win_taken_q) ? gran_now : win_new_q;
  assign win_mixed = !step_rise && (win_mixed_q || (step_again && win_taken_q && gran_now != win_new_q));
  assign win_max = step_rise ? gran_now
      : (step_again && (!win_taken_q || gran_now > win_max_q)) ? gran_now : win_max_q;
  assign gran_end = win_mixed_q ? win_max_q : win_new_q;
  assign gran_wide = (win_new > gran_q) ? win_new : gran_q;
  assign gran_cur = (step_end && win_taken_q) ? gran_end : gran_q;
  assign gran_rule = stop_rise ? gran_now : (sh_step_pending && win_close) ? gran_wide : gran_cur;

  assign wf_hs = w_hs_m && !dn_open;
  assign units_before = step_rise ? 2'd0 : win_units_q;
  assign aw_lone = !step_rise && win_aw_lone_q;
  assign w_lone = !step_rise && win_w_lone_q;
  assign pair_unit = aw_hs_m && wf_hs && dn_pair == 0;
  assign aw_unit = aw_hs_m && !pair_unit && !(dn_pair == -1 && w_lone);
  assign wf_unit = wf_hs && !pair_unit && !(dn_pair == 1 && aw_lone);
  assign wn_unit = w_hs_m && dn_open && gran_q == GRAN_BEAT;

  always_comb begin
    units_now = units_before;
    if (pair_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (aw_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (wf_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (wn_unit && units_now != 2'd3) units_now = units_now + 2'd1;
    if (ar_hs_m && units_now != 2'd3) units_now = units_now + 2'd1;
  end

  // run-control view follows the debug reset, as the shell does
  always_ff @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      stopped_q <= 1'b0;
      pending_q <= 1'b0;
      unsure_q <= 1'b0;
      gran_unsure_q <= 1'b0;
      cfg_gran_q <= GRAN_BEAT;
      gran_q <= GRAN_BEAT;
      win_close_q <= 1'b0;
      win_check_q <= 1'b0;
      win_taken_q <= 1'b0;
      win_mixed_q <= 1'b0;
      win_new_q <= GRAN_BEAT;
      win_max_q <= GRAN_BEAT;
      win_units_q <= 2'd0;
      win_aw_lone_q <= 1'b0;
      win_w_lone_q <= 1'b0;
    end else begin
      stopped_q  <= sh_stopped;
      pending_q  <= sh_step_pending;
      unsure_q   <= unsure;
      cfg_gran_q <= cfg_gran;
      if (stop_rise) begin
        gran_q <= gran_now;
        gran_unsure_q <= 1'b0;
      end else if (step_end && win_taken_q) begin
        gran_q <= gran_end;
        gran_unsure_q <= win_mixed_q;
      end
      win_close_q <= win_close;
      win_check_q <= win_check;
      win_taken_q <= win_taken;
      win_mixed_q <= win_mixed;
      win_new_q <= win_new;
      win_max_q <= win_max;
      win_units_q <= units_now;
      win_aw_lone_q <= (aw_hs_m && !pair_unit && dn_pair == 0) || (aw_lone && !(wf_hs && dn_pair == 1));
      win_w_lone_q <= (wf_hs && !pair_unit && dn_pair == 0) || (w_lone && !(aw_hs_m && dn_pair == -1));
    end
  end

  // What a stopped port may still pass. At beat granularity that is a
  // waiting VALID and what it is coupled to: a waiting AW keeps W open up to
  // its own first beat, and a waiting W beat whose AW has not passed keeps AW
  // open. Above beat granularity the W beats that close open bursts and the
  // AW of data that went ahead pass as well.
  logic aw_allowed, w_allowed, in_step;
  assign aw_allowed = dn_aw_wait
      || (dn_w_wait && (dn_open ? dn_pair < 0 : dn_pair <= 0))
      || (gran_rule != GRAN_BEAT && dn_pair < 0);
  assign w_allowed = dn_w_wait
      || (dn_aw_wait && dn_pair >= 0)
      || (gran_rule != GRAN_BEAT && (dn_open || dn_pair > 0));
  assign in_step = sh_step_pending && (!win_close || unsure);

  ap_stop_only_closes :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (sh_stopped && !in_step) |->
      (!aw_hs_m || aw_allowed) && (!w_hs_m || w_allowed) && (!ar_hs_m || dn_ar_wait));

  // A VALID raised downstream while stopped is judged by the same rules as a
  // handshake. Otherwise it turns waiting and its handshake a cycle later
  // passes ap_stop_only_closes. Raised means high without waiting, so a new
  // transfer right after a handshake counts too.
  logic aw_raised, w_raised, ar_raised;
  assign aw_raised = m_awvalid && !dn_aw_wait;
  assign w_raised  = m_wvalid && !dn_w_wait;
  assign ar_raised = m_arvalid && !dn_ar_wait;

  ap_stop_raises_only_allowed :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (sh_stopped && !in_step) |->
      (!aw_raised || aw_allowed) && (!w_raised || w_allowed) && !ar_raised);

  ap_settled_status :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk || unsure)
      sh_settled == (sh_stopped && !sh_step_pending && settled_at(
      gran_rule
  )));
  ap_step_one_unit :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (sh_step_pending && win_check) |-> units_now <= 2'd1);
  ap_step_done_unit :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (step_end && win_check_q) |-> win_units_q == 2'd1);
  ap_step_done_settled :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk || gran_unsure_q)
      (step_end && !win_close_q) |-> settled_at(
      gran_q
  ));
  ap_close_done_settled :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (step_end && win_close_q && !unsure_q) |-> settled_at(
      (win_new_q > gran_q) ? win_new_q : gran_q
  ));
  ap_step_needs_command :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      step_rise |-> rc_step && sh_stopped);

  // A beat step admits a W beat whose own AW has not passed only as the first
  // beat of the AW it picked, which was raised upstream and withheld at the
  // last edge.
  ap_beat_step_w_after_aw :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate || !dbg_rst_n_clk)
      (sh_step_pending && win_check && gran_q == GRAN_BEAT && w_hs_m
       && (dn_open ? dn_pair < 0 : dn_pair <= 0)) |-> dn_pair == 0 && up_aw_wait);

endmodule

bind nd_shell nd_shell_formal_props u_nd_shell_formal_props (
    .clk(clk),
    .dbg_rst_n_clk(dbg_rst_n_clk),
    .fn_rst_n_gate(fn_rst_n_gate),
    .fn_rst_n_clk(fn_rst_n_clk),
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
    .cfg_gran(cfg_gran),
    .rc_step(rc_step),
    .sh_stopped(sh_stopped),
    .sh_settled(sh_settled),
    .sh_quiescent(sh_quiescent),
    .sh_step_pending(sh_step_pending),
    .sh_wait(sh_wait)
);
