// Handshake, blocking and counter properties of nd_shell

module nd_shell_checker #(
    parameter int COUNT_W = 9
) (
    input logic clk,
    input logic dbg_rst_n_clk,
    input logic fn_rst_n_gate,
    input logic fn_rst_n_clk,
    input logic [2:0] held,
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
    input logic dbg_en,
    input logic cfg_stop_en,
    input logic block_aw,
    input logic block_w,
    input logic block_ar,
    input logic [COUNT_W-1:0] wr_count,
    input logic [COUNT_W-1:0] rd_count,
    input logic [COUNT_W-1:0] aw_owed,
    input logic [COUNT_W-1:0] wl_ahead,
    input logic rc_stop,
    input logic rc_continue,
    input logic active,
    input logic stop_q,
    input logic [1:0] gran_cfg,
    input logic [1:0] gran,
    input logic step_q,
    input logic step_cmd,
    input logic armed,
    input logic need_any,
    input logic need_w,
    input logic aw_pend,
    input logic w_ahead,
    input logic quiescent
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic aw_hs, w_hs, wl_hs, b_hs, ar_hs, rl_hs;
  assign aw_hs = m_awvalid && m_awready;
  assign w_hs  = m_wvalid && m_wready;
  assign wl_hs = w_hs && s_wlast;
  assign b_hs  = m_bvalid && m_bready;
  assign ar_hs = m_arvalid && m_arready;
  assign rl_hs = m_rvalid && m_rready && m_rlast;

  // own view of pending VALIDs and AW to W pairing
  logic up_aw_pend, up_w_pend, up_ar_pend;
  logic dn_aw_pend, dn_w_pend, dn_ar_pend;
  logic dn_b_pend, dn_r_pend;
  int   pair;
  logic burst_open;

  always_ff @(posedge clk or negedge fn_rst_n_gate) begin
    if (!fn_rst_n_gate) begin
      up_aw_pend <= 1'b0;
      up_w_pend  <= 1'b0;
      up_ar_pend <= 1'b0;
      dn_aw_pend <= 1'b0;
      dn_w_pend  <= 1'b0;
      dn_ar_pend <= 1'b0;
      dn_b_pend  <= 1'b0;
      dn_r_pend  <= 1'b0;
      pair       <= 0;
      burst_open <= 1'b0;
    end else begin
      up_aw_pend <= s_awvalid && !s_awready;
      up_w_pend  <= s_wvalid && !s_wready;
      up_ar_pend <= s_arvalid && !s_arready;
      dn_aw_pend <= m_awvalid && !m_awready;
      dn_w_pend  <= m_wvalid && !m_wready;
      dn_ar_pend <= m_arvalid && !m_arready;
      dn_b_pend  <= m_bvalid && !m_bready;
      dn_r_pend  <= m_rvalid && !m_rready;
      pair       <= pair + int'(aw_hs) - int'(wl_hs);
      if (w_hs) burst_open <= !s_wlast;
    end
  end

  // enables as the shell samples them
  logic enabled;
  always_ff @(posedge clk) begin
    if (!dbg_rst_n_clk) enabled <= 1'b0;
    else enabled <= dbg_en && cfg_stop_en;
  end

  // environment: both neighbours keep a raised VALID
  am_up_aw_held :
  assume property (@(posedge clk) disable iff (!fn_rst_n_gate) up_aw_pend |-> s_awvalid);
  am_up_w_held :
  assume property (@(posedge clk) disable iff (!fn_rst_n_gate) up_w_pend |-> s_wvalid);
  am_up_ar_held :
  assume property (@(posedge clk) disable iff (!fn_rst_n_gate) up_ar_pend |-> s_arvalid);
  am_dn_b_held :
  assume property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_b_pend |-> m_bvalid);
  am_dn_r_held :
  assume property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_r_pend |-> m_rvalid);

  // raised VALID is never dropped downstream
  as_aw_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_aw_pend |-> m_awvalid);
  as_w_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_w_pend |-> m_wvalid);
  as_ar_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_ar_pend |-> m_arvalid);
  as_b_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_b_pend |-> s_bvalid);
  as_r_held :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_r_pend |-> s_rvalid);

  // a handshake on one side is a handshake on the other
  as_aw_hs_equal :
  assert property (@(posedge clk) (s_awvalid && s_awready) == aw_hs);
  as_w_hs_equal :
  assert property (@(posedge clk) (s_wvalid && s_wready) == w_hs);
  as_b_hs_equal :
  assert property (@(posedge clk) (s_bvalid && s_bready) == b_hs);
  as_ar_hs_equal :
  assert property (@(posedge clk) (s_arvalid && s_arready) == ar_hs);
  as_r_hs_equal :
  assert property (@(posedge clk) (s_rvalid && s_rready) == (m_rvalid && m_rready));

  // no block on a pending channel
  as_aw_pend_open :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_aw_pend |-> !block_aw);
  as_w_pend_open :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_w_pend |-> !block_w);
  as_ar_pend_open :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) dn_ar_pend |-> !block_ar);

  // A waiting AW keeps W open until its own first beat has passed, owed beats
  // of earlier commands included. A waiting first W beat whose command has
  // not passed keeps AW open, commands of data that went ahead included.
  as_aw_couples_w :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (dn_aw_pend && (pair > 0 || (pair == 0 && !burst_open))) |-> !block_w);
  as_w_couples_aw :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (dn_w_pend && pair <= 0 && !burst_open) |-> !block_aw);

  // disabled shell blocks nothing
  as_disabled_open :
  assert property (@(posedge clk) !enabled |-> (!block_aw && !block_w && !block_ar));

  // functional reset holds every VALID and READY low
  as_fn_reset_quiet :
  assert property (@(posedge clk) !fn_rst_n_gate |->
      (!m_awvalid && !s_awready && !m_wvalid && !s_wready && !s_bvalid && !m_bready
       && !m_arvalid && !s_arready && !s_rvalid && !m_rready));

  // withheld requests of the read-out: upstream VALID without a handshake,
  // low while either functional reset is asserted
  as_held :
  assert property (@(posedge clk)
      held == ({s_arvalid && !s_arready, s_wvalid && !s_wready, s_awvalid && !s_awready}
               & {3{fn_rst_n_clk && fn_rst_n_gate}}));

  // counters
  as_wr_no_underflow :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) b_hs |-> wr_count != '0);
  as_rd_no_underflow :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) rl_hs |-> rd_count != '0);
  as_wr_no_overflow :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) (aw_hs && !b_hs) |-> wr_count != COUNT_MAX);
  as_rd_no_overflow :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) (ar_hs && !rl_hs) |-> rd_count != COUNT_MAX);
  as_pair_no_overflow :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate)
      (aw_owed != COUNT_MAX) && (wl_ahead != COUNT_MAX));
  as_pair_one_sided :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) (aw_owed == '0) || (wl_ahead == '0));
  as_pair_matches :
  assert property (@(posedge clk) disable iff (!fn_rst_n_gate) pair == (int'(aw_owed) - int'(wl_ahead)));

  // cover points
  localparam logic [1:0] GRAN_BEAT = 2'd0;
  localparam logic [1:0] GRAN_BURST = 2'd1;
  localparam logic [1:0] GRAN_TXN = 2'd2;

  logic held_back;
  assign held_back = (s_awvalid && block_aw) || (s_wvalid && block_w) || (s_arvalid && block_ar);

  c_stop_beat_holds :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate) stop_q && gran == GRAN_BEAT && held_back);
  c_stop_burst_holds :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate) stop_q && gran == GRAN_BURST && held_back);
  c_stop_txn_holds :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate) stop_q && gran == GRAN_TXN && held_back);

  // AW already passed by the step, its first W beat not yet raised
  c_beat_step_aw_waits_w :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate)
      step_q && gran == GRAN_BEAT && aw_pend && need_w && !s_wvalid);

  c_burst_stop_data_ahead :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate)
      stop_q && gran == GRAN_BURST && w_ahead && m_awvalid);

  // VALID raised while stopped, for a waiting partner or to close a burst
  c_stop_raises_coupled :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate)
      stop_q && !step_q
      && ((dn_aw_pend && m_wvalid && !dn_w_pend) || (dn_w_pend && m_awvalid && !dn_aw_pend)));
  c_stop_raises_closing_w :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate)
      stop_q && !step_q && gran != GRAN_BEAT && burst_open && !dn_aw_pend && m_wvalid && !dn_w_pend);

  // unit passed, step still open for the responses
  c_txn_step_waits_idle :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate)
      step_q && gran == GRAN_TXN && !armed && !need_any && !quiescent);

  c_gran_change_close_step :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate) step_cmd && gran_cfg != gran);

  c_stop_continue_same_cycle :
  cover property (@(posedge clk) disable iff (!fn_rst_n_gate) active && rc_stop && rc_continue);

endmodule

bind nd_shell nd_shell_checker #(
    .COUNT_W(COUNT_W)
) u_nd_shell_checker (
    .clk(clk),
    .dbg_rst_n_clk(dbg_rst_n_clk),
    .fn_rst_n_gate(fn_rst_n_gate),
    .fn_rst_n_clk(fn_rst_n_clk),
    .held(sh_held),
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
    .block_aw(sh_block_aw),
    .block_w(sh_block_w),
    .block_ar(sh_block_ar),
    .wr_count(sh_wr_count_q),
    .rd_count(sh_rd_count_q),
    .aw_owed(sh_aw_owed_q),
    .wl_ahead(sh_wl_ahead_q),
    .rc_stop(rc_stop),
    .rc_continue(rc_continue),
    .active(sh_active_q),
    .stop_q(sh_stop_q),
    .gran_cfg(sh_gran_cfg),
    .gran(sh_gran_q),
    .step_q(sh_step_q),
    .step_cmd(sh_step_cmd),
    .armed(sh_armed_q),
    .need_any(sh_need_any),
    .need_w(sh_need_w_q),
    .aw_pend(sh_aw_pend_q),
    .w_ahead(sh_w_ahead),
    .quiescent(sh_idle)
);
