// Run-control shell of one AXI4 port. Every channel is a wire, and on AW, W
// and AR a single block bit masks VALID downstream and READY upstream together,
// so both sides always see the same handshakes. Stop, continue and step come in
// as one-cycle pulses and the latched granularity decides which open units may
// still close and what a step admits. Own transfer counters in the functional
// domain give quiescence, AW to W burst pairing and the wait status.

module nd_shell #(
    parameter integer MAX_OPEN = 256,
    parameter integer COUNT_W  = $clog2(MAX_OPEN + 1)
) (
    clk,
    fn_rst_n_gate,
    fn_rst_n_clk,
    dbg_rst_n_clk,
    s_awvalid,
    s_awready,
    s_wvalid,
    s_wready,
    s_wlast,
    s_bvalid,
    s_bready,
    s_arvalid,
    s_arready,
    s_rvalid,
    s_rready,
    m_awvalid,
    m_awready,
    m_wvalid,
    m_wready,
    m_bvalid,
    m_bready,
    m_arvalid,
    m_arready,
    m_rvalid,
    m_rready,
    m_rlast,
    dbg_en,
    cfg_stop_en,
    cfg_gran,
    rc_stop,
    rc_continue,
    rc_step,
    sh_stopped,
    sh_settled,
    sh_quiescent,
    sh_step_pending,
    sh_wait,
    sh_held
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input fn_rst_n_gate;
  // The clocked net changes only just after clock edges, so it may clear
  // tracking on its reset pins and be sampled by run control as well.
  /* verilator lint_off SYNCASYNCNET */
  input fn_rst_n_clk;
  /* verilator lint_on SYNCASYNCNET */
  input dbg_rst_n_clk;

  // upstream side
  input s_awvalid;
  output s_awready;
  input s_wvalid;
  output s_wready;
  input s_wlast;
  output s_bvalid;
  input s_bready;
  input s_arvalid;
  output s_arready;
  output s_rvalid;
  input s_rready;

  // downstream side
  output m_awvalid;
  input m_awready;
  output m_wvalid;
  input m_wready;
  input m_bvalid;
  output m_bready;
  output m_arvalid;
  input m_arready;
  input m_rvalid;
  output m_rready;
  input m_rlast;

  // control
  input dbg_en;
  input cfg_stop_en;
  input [ND_GRAN_W-1:0] cfg_gran;
  input rc_stop;
  input rc_continue;
  input rc_step;

  // status
  output sh_stopped;
  output sh_settled;
  output sh_quiescent;
  output sh_step_pending;
  output [ND_SH_WAIT_W-1:0] sh_wait;
  output [2:0] sh_held;

  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // functional domain state
  reg sh_aw_pend_q;
  reg sh_w_pend_q;
  reg sh_ar_pend_q;
  reg [COUNT_W-1:0] sh_wr_count_q;
  reg [COUNT_W-1:0] sh_rd_count_q;
  reg [COUNT_W-1:0] sh_aw_owed_q;
  reg [COUNT_W-1:0] sh_wl_ahead_q;
  reg sh_wb_open_q;

  // run-control state
  reg sh_active_q;
  reg [ND_GRAN_W-1:0] sh_gran_cfg_q;
  reg sh_stop_q;
  reg [ND_GRAN_W-1:0] sh_gran_q;
  reg [ND_GRAN_W-1:0] sh_gran_next_q;
  reg sh_step_q;
  reg sh_close_q;
  reg sh_armed_q;
  reg sh_need_aw_q;
  reg sh_need_w_q;
  reg sh_need_ar_q;
  reg sh_read_turn_q;

  // pairing view
  wire sh_w_owed = |sh_aw_owed_q;
  wire sh_w_ahead = (|sh_wl_ahead_q) | (~sh_w_owed & sh_wb_open_q);
  wire sh_w_due = sh_w_owed | sh_wb_open_q;
  wire sh_write_open = sh_w_owed | (|sh_wl_ahead_q) | sh_wb_open_q;
  wire sh_pend_any = sh_aw_pend_q | sh_w_pend_q | sh_ar_pend_q;
  wire sh_idle = ~sh_write_open & ~(|sh_wr_count_q) & ~(|sh_rd_count_q);

  // commands, stop beats continue beats step
  wire sh_stop_cmd = sh_active_q & rc_stop;
  wire sh_new_stop = sh_stop_cmd & ~sh_stop_q;
  wire sh_stop_now = sh_stop_cmd | (sh_active_q & sh_stop_q & ~rc_continue);
  wire sh_step_cmd = sh_active_q & sh_stop_q & rc_step & ~rc_stop & ~rc_continue & ~sh_step_q;

  // granularity in force this cycle
  wire [ND_GRAN_W-1:0] sh_gran_cfg = sh_gran_cfg_q[1] ? ND_GRAN_TXN : sh_gran_cfg_q;
  wire [ND_GRAN_W-1:0] sh_gran_rule = sh_new_stop ? sh_gran_cfg : sh_gran_q;
  wire sh_rule_beat = sh_gran_rule == ND_GRAN_BEAT;

  // what must still pass while stopped
  wire sh_aw_pass = sh_aw_pend_q
                  | (sh_w_pend_q & ~sh_w_owed)
                  | sh_need_aw_q
                  | (~sh_rule_beat & sh_w_ahead);
  wire sh_w_pass = sh_w_pend_q
                 | (sh_aw_pend_q & ~sh_w_ahead)
                 | sh_need_w_q
                 | (~sh_rule_beat & sh_w_due);
  wire sh_ar_pass = sh_ar_pend_q | sh_need_ar_q;

  wire sh_block_aw = sh_stop_now & ~sh_aw_pass;
  wire sh_block_w = sh_stop_now & ~sh_w_pass;
  wire sh_block_ar = sh_stop_now & ~sh_ar_pass;

  // channel gates
  wire sh_aw_offer = s_awvalid & ~sh_block_aw;
  wire sh_w_offer = s_wvalid & ~sh_block_w;
  wire sh_ar_offer = s_arvalid & ~sh_block_ar;

  assign m_awvalid = sh_aw_offer & fn_rst_n_gate;
  assign s_awready = m_awready & ~sh_block_aw & fn_rst_n_gate;
  assign m_wvalid  = sh_w_offer & fn_rst_n_gate;
  assign s_wready  = m_wready & ~sh_block_w & fn_rst_n_gate;
  assign m_arvalid = sh_ar_offer & fn_rst_n_gate;
  assign s_arready = m_arready & ~sh_block_ar & fn_rst_n_gate;
  assign s_bvalid  = m_bvalid & fn_rst_n_gate;
  assign m_bready  = s_bready & fn_rst_n_gate;
  assign s_rvalid  = m_rvalid & fn_rst_n_gate;
  assign m_rready  = s_rready & fn_rst_n_gate;

  // The gate falls at an arbitrary point in the cycle, so tracking and run
  // control count handshakes without it and no flop here samples the fall.
  // What they count while the gate is closed goes with the tracking just
  // after edge 1 and with the step at edge 2.
  wire sh_aw_hs = sh_aw_offer & m_awready;
  wire sh_w_hs = sh_w_offer & m_wready;
  wire sh_wl_hs = sh_w_hs & s_wlast;
  wire sh_b_hs = m_bvalid & s_bready;
  wire sh_ar_hs = sh_ar_offer & m_arready;
  wire sh_rl_hs = m_rvalid & s_rready & m_rlast;

  // settled test per granularity
  wire sh_settle_beat = ~sh_pend_any;
  wire sh_settle_burst = sh_settle_beat & ~sh_write_open;
  wire sh_settle_txn = sh_settle_burst & sh_idle;
  wire sh_settle_rule = (sh_gran_rule == ND_GRAN_BEAT) ? sh_settle_beat
                      : (sh_gran_rule == ND_GRAN_BURST) ? sh_settle_burst : sh_settle_txn;
  wire sh_settle_step = (sh_gran_q == ND_GRAN_BEAT) ? sh_settle_beat
                      : (sh_gran_q == ND_GRAN_BURST) ? sh_settle_burst : sh_settle_txn;

  // A step after a granularity change, or on a port that is not settled,
  // only closes what is open and admits no new unit.
  wire sh_step_close = (sh_gran_cfg != sh_gran_q) | ~sh_settle_step;

  // Step pick. A withheld VALID is still raised next cycle, and the read
  // and write sides take turns so that neither starves the other.
  wire sh_pick_en = (sh_armed_q | (sh_step_cmd & ~sh_step_close)) & fn_rst_n_clk;
  wire sh_cand_aw = s_awvalid & sh_block_aw;
  wire sh_cand_w = s_wvalid & sh_block_w;
  wire sh_cand_ar = s_arvalid & sh_block_ar;
  // A beat step takes a W beat only while W is owed, so only once its own AW
  // has passed, and an AW only while no W is owed. With data ahead it takes
  // that AW alone, because a slave may hold the beat for it. A W beat whose
  // AW has not passed is no candidate, and above beat granularity a step
  // takes only an AW, whose burst then passes by the stopping rules.
  wire sh_write_pick_w = sh_rule_beat & sh_cand_w & sh_w_owed;
  wire sh_write_pick_aw = sh_cand_aw & ~(sh_rule_beat & sh_w_owed);
  wire sh_take_ar = sh_cand_ar & (sh_read_turn_q | ~(sh_write_pick_w | sh_write_pick_aw));
  wire sh_pick_ar = sh_pick_en & sh_take_ar;
  wire sh_pick_w = sh_pick_en & ~sh_take_ar & sh_write_pick_w;
  wire sh_pick_aw = sh_pick_en & ~sh_take_ar & sh_write_pick_aw;
  wire sh_picked = sh_pick_w | sh_pick_aw | sh_pick_ar;

  // A W beat is picked only while W is owed, so only a picked AW opens AW,
  // and a beat step takes the AW and first W beat of one write together.
  wire sh_set_w = sh_pick_w | (sh_pick_aw & sh_rule_beat & ~sh_w_ahead);
  wire sh_need_any = sh_need_aw_q | sh_need_w_q | sh_need_ar_q;
  wire sh_step_done = sh_step_q & ~sh_armed_q & ~sh_need_any & sh_settle_step;
  wire [ND_GRAN_W-1:0] sh_gran_wide = (sh_gran_cfg > sh_gran_q) ? sh_gran_cfg : sh_gran_q;

  // Tracking takes the clocked net on its reset pins, so it clears just after
  // edge 1 and the flops of run control, the port registers and the stop
  // network that read it see an ordinary clocked path.
  always @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      sh_aw_pend_q  <= 1'b0;
      sh_w_pend_q   <= 1'b0;
      sh_ar_pend_q  <= 1'b0;
      sh_wr_count_q <= {COUNT_W{1'b0}};
      sh_rd_count_q <= {COUNT_W{1'b0}};
      sh_aw_owed_q  <= {COUNT_W{1'b0}};
      sh_wl_ahead_q <= {COUNT_W{1'b0}};
      sh_wb_open_q  <= 1'b0;
    end else begin
      sh_aw_pend_q <= sh_aw_offer & ~m_awready;
      sh_w_pend_q  <= sh_w_offer & ~m_wready;
      sh_ar_pend_q <= sh_ar_offer & ~m_arready;

      if (sh_aw_hs & ~sh_b_hs) begin
        sh_wr_count_q <= sh_wr_count_q + COUNT_ONE;
      end else if (~sh_aw_hs & sh_b_hs) begin
        sh_wr_count_q <= sh_wr_count_q - COUNT_ONE;
      end

      if (sh_ar_hs & ~sh_rl_hs) begin
        sh_rd_count_q <= sh_rd_count_q + COUNT_ONE;
      end else if (~sh_ar_hs & sh_rl_hs) begin
        sh_rd_count_q <= sh_rd_count_q - COUNT_ONE;
      end

      // Only one of the two pairing counts is ever nonzero
      if (sh_aw_hs & ~sh_wl_hs) begin
        if (|sh_wl_ahead_q) begin
          sh_wl_ahead_q <= sh_wl_ahead_q - COUNT_ONE;
        end else begin
          sh_aw_owed_q <= sh_aw_owed_q + COUNT_ONE;
        end
      end else if (~sh_aw_hs & sh_wl_hs) begin
        if (sh_w_owed) begin
          sh_aw_owed_q <= sh_aw_owed_q - COUNT_ONE;
        end else begin
          sh_wl_ahead_q <= sh_wl_ahead_q + COUNT_ONE;
        end
      end

      if (sh_w_hs) begin
        sh_wb_open_q <= ~s_wlast;
      end
    end
  end

  // Run control takes the debug reset at a clock edge, never asynchronously,
  // because the block bits gate live VALID and READY.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      sh_active_q    <= 1'b0;
      sh_gran_cfg_q  <= ND_GRAN_BEAT;
      sh_stop_q      <= 1'b0;
      sh_gran_q      <= ND_GRAN_BEAT;
      sh_gran_next_q <= ND_GRAN_BEAT;
      sh_step_q      <= 1'b0;
      sh_close_q     <= 1'b0;
      sh_armed_q     <= 1'b0;
      sh_need_aw_q   <= 1'b0;
      sh_need_w_q    <= 1'b0;
      sh_need_ar_q   <= 1'b0;
      sh_read_turn_q <= 1'b0;
    end else begin
      sh_active_q   <= dbg_en & cfg_stop_en;

      // Every register bit has one flop here and is normalized behind it.
      // The register clears at the fall of the debug reset, and a mix of
      // old and new bits is still a legal granularity.
      sh_gran_cfg_q <= cfg_gran;

      if (~sh_stop_now) begin
        sh_stop_q    <= 1'b0;
        sh_step_q    <= 1'b0;
        sh_close_q   <= 1'b0;
        sh_armed_q   <= 1'b0;
        sh_need_aw_q <= 1'b0;
        sh_need_w_q  <= 1'b0;
        sh_need_ar_q <= 1'b0;
      end else if (sh_new_stop) begin
        sh_stop_q      <= 1'b1;
        sh_gran_q      <= sh_gran_cfg;
        sh_read_turn_q <= 1'b0;
      end else if (~fn_rst_n_clk | sh_step_done) begin
        // functional reset ends a step in progress
        sh_step_q    <= 1'b0;
        sh_close_q   <= 1'b0;
        sh_armed_q   <= 1'b0;
        sh_need_aw_q <= 1'b0;
        sh_need_w_q  <= 1'b0;
        sh_need_ar_q <= 1'b0;
        if (sh_close_q) begin
          sh_gran_q <= sh_gran_next_q;
        end
      end else if (sh_step_cmd & sh_step_close) begin
        // first step after a change only closes what is open
        sh_step_q      <= 1'b1;
        sh_close_q     <= 1'b1;
        sh_gran_q      <= sh_gran_wide;
        sh_gran_next_q <= sh_gran_cfg;
      end else begin
        if (sh_step_cmd) begin
          sh_step_q <= 1'b1;
        end
        sh_armed_q   <= sh_pick_en & ~sh_picked;
        sh_need_aw_q <= (sh_need_aw_q & ~sh_aw_hs) | sh_pick_aw;
        sh_need_w_q  <= (sh_need_w_q & ~sh_w_hs) | sh_set_w;
        sh_need_ar_q <= (sh_need_ar_q & ~sh_ar_hs) | sh_pick_ar;
        if (sh_picked) begin
          sh_read_turn_q <= ~sh_pick_ar;
        end
      end
    end
  end

  // status
  assign sh_stopped = sh_stop_now;
  assign sh_step_pending = sh_stop_now & (sh_step_q | sh_step_cmd);
  assign sh_settled = sh_stop_now & ~sh_step_pending & sh_settle_rule;
  assign sh_quiescent = sh_idle;
  assign sh_wait[ND_SH_WAIT_AW] = sh_aw_pend_q;
  assign sh_wait[ND_SH_WAIT_W_PEND] = sh_w_pend_q;
  assign sh_wait[ND_SH_WAIT_AR] = sh_ar_pend_q;
  assign sh_wait[ND_SH_WAIT_BURST] = sh_write_open;
  assign sh_wait[ND_SH_WAIT_WRITES] = |sh_wr_count_q;
  assign sh_wait[ND_SH_WAIT_READS] = |sh_rd_count_q;

  // Withheld requests (AW, W, AR) for the read-out. Only the read-out's
  // capture flops see the gate, and a capture in the cycle it falls is a
  // snapshot of a port that is already in reset.
  assign sh_held[0] = s_awvalid & ~sh_aw_hs & fn_rst_n_clk & fn_rst_n_gate;
  assign sh_held[1] = s_wvalid & ~sh_w_hs & fn_rst_n_clk & fn_rst_n_gate;
  assign sh_held[2] = s_arvalid & ~sh_ar_hs & fn_rst_n_clk & fn_rst_n_gate;

endmodule
