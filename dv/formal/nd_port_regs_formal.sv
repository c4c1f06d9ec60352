// Proof harness of the read-out access and secure rules of nd_port_regs

module nd_port_regs_formal (
    input logic clk,
    input logic dbg_rst_n,
    input logic dbg_rst_n_clk,
    input logic [3:0] port_index,
    input logic rb_valid,
    input logic rb_write,
    input logic [15:0] rb_addr,
    input logic [31:0] rb_wdata,
    input logic [3:0] rb_wstrb,
    input logic rb_secure,
    input logic commit,
    input logic mon_idle,
    input logic ev_idle,
    input logic enc_idle,
    input logic sh_stopped,
    input logic sh_settled,
    input logic sh_quiescent,
    input logic sh_step_pending,
    input logic [5:0] sh_wait,
    input logic [31:0] mon_untracked_count,
    input logic dbg_en,
    input logic sec_dbg_en,
    input logic [2:0] sh_held,
    input logic [53:0] up_aw,
    input logic [72:0] up_w,
    input logic [53:0] up_ar,
    input logic [31:0] ni_change,
    input logic [287:0] ni_captured,
    input logic ni_w_nonsecure
);

  `include "nd_defs.vh"

  localparam int ENT_PROT_BIT = ND_NI_WORD_CTRL * 32 + ND_NI_PROT_LSB + ND_PROT_NONSECURE_BIT;
  localparam int CMD_PROT_BIT = ND_NI_CMD_PROT_LSB + ND_PROT_NONSECURE_BIT;

  logic rb_hit, commit_pending, ni_capture;
  logic [31:0] rb_rdata;
  logic [5:0] ni_index;
  logic [ND_ID_W-1:0] ni_list_id;
  logic [ND_GRAN_W-1:0] cfg_gran;
  logic [ND_NUM_FILTERS*ND_FLT_W-1:0] cfg_filter;
  logic cfg_trace_data, cfg_stat_filt_en;
  logic [1:0] cfg_stat_filt_sel;
  logic [15:0] cfg_hist_base;
  logic [3:0] cfg_hist_shift;

  nd_port_regs dut (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .port_index(port_index),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_secure(rb_secure),
      .rb_hit(rb_hit),
      .rb_rdata(rb_rdata),
      .commit(commit),
      .mon_idle(mon_idle),
      .ev_idle(ev_idle),
      .enc_idle(enc_idle),
      .sh_stopped(sh_stopped),
      .sh_settled(sh_settled),
      .sh_quiescent(sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .sh_wait(sh_wait),
      .mon_untracked_count(mon_untracked_count),
      .cfg_gran(cfg_gran),
      .cfg_filter(cfg_filter),
      .cfg_trace_data(cfg_trace_data),
      .cfg_stat_filt_en(cfg_stat_filt_en),
      .cfg_stat_filt_sel(cfg_stat_filt_sel),
      .cfg_hist_base(cfg_hist_base),
      .cfg_hist_shift(cfg_hist_shift),
      .commit_pending(commit_pending),
      .dbg_en(dbg_en),
      .sec_dbg_en(sec_dbg_en),
      .sh_held(sh_held),
      .up_aw(up_aw),
      .up_w(up_w),
      .up_ar(up_ar),
      .ni_change(ni_change),
      .ni_captured(ni_captured),
      .ni_w_nonsecure(ni_w_nonsecure),
      .ni_capture(ni_capture),
      .ni_index(ni_index),
      .ni_list_id(ni_list_id)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // Both resets in the first cycle, after that any reset at any time. Bus
  // addresses are word aligned, as nd_config_regs drives them. Everything
  // else is free, so requests may follow each other in every cycle.
  always_comb begin
    if (init) begin
      am_reset : assume (!dbg_rst_n && !dbg_rst_n_clk);
    end
    am_word_address : assume (!rb_valid || rb_addr[1:0] == 2'b00);
  end

  // Request decode
  `include "nd_ni_decode.svh"

  // Index and capture as software sees them
  logic capture_q;
  logic [5:0] entry_q;
  logic [ND_ID_W-1:0] list_q;

  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      capture_q <= 1'b0;
      entry_q <= '0;
      list_q <= '0;
    end else begin
      capture_q <= index_write && open;
      if (index_write && open && rb_wstrb[0]) entry_q <= rb_wdata[5:0];
      if (index_write && open && rb_wstrb[1]) list_q <= rb_wdata[ND_NI_LIST_LSB+:ND_ID_W];
    end
  end

  // Withheld requests at the capture. NONSECURE is the monitor's flag as it
  // stands when the read mux looks, which the monitor changes only at the
  // edge that takes the capture.
  logic aw_public_q, ar_public_q, w_held_q;
  logic entry_public, w_public;

  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      aw_public_q <= 1'b0;
      ar_public_q <= 1'b0;
      w_held_q <= 1'b0;
    end else if (capture_q) begin
      aw_public_q <= sh_held[0] && up_aw[CMD_PROT_BIT];
      ar_public_q <= sh_held[2] && up_ar[CMD_PROT_BIT];
      w_held_q <= sh_held[1];
    end
  end

  assign entry_public = ni_captured[ENT_PROT_BIT];
  assign w_public = w_held_q && ni_w_nonsecure;

  // Requests in flight: cycle 1 takes the request, cycle 2 the captured state
  logic refused_d1, refused_d2, answered_d1, answered_d2;
  logic sec_d1, sec_d2;
  logic ent_addr_d1, ent_addr_d2, aw_addr_d1, aw_addr_d2, ar_addr_d1, ar_addr_d2;
  logic w_ctrl_d1, w_ctrl_d2, w_data_d1, w_data_d2;
  logic entry_public_d2, aw_public_d2, ar_public_d2, w_public_d2;

  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      refused_d1 <= 1'b0;
      refused_d2 <= 1'b0;
      answered_d1 <= 1'b0;
      answered_d2 <= 1'b0;
      sec_d1 <= 1'b0;
      sec_d2 <= 1'b0;
      ent_addr_d1 <= 1'b0;
      ent_addr_d2 <= 1'b0;
      aw_addr_d1 <= 1'b0;
      aw_addr_d2 <= 1'b0;
      ar_addr_d1 <= 1'b0;
      ar_addr_d2 <= 1'b0;
      w_ctrl_d1 <= 1'b0;
      w_ctrl_d2 <= 1'b0;
      w_data_d1 <= 1'b0;
      w_data_d2 <= 1'b0;
      entry_public_d2 <= 1'b0;
      aw_public_d2 <= 1'b0;
      ar_public_d2 <= 1'b0;
      w_public_d2 <= 1'b0;
    end else begin
      refused_d1 <= readout && !open;
      refused_d2 <= refused_d1;
      answered_d1 <= readout && open;
      answered_d2 <= answered_d1;
      sec_d1 <= sec_dbg_en;
      sec_d2 <= sec_d1;
      ent_addr_d1 <= reads(ND_REG_NI_ENT_ADDR);
      ent_addr_d2 <= ent_addr_d1;
      aw_addr_d1 <= reads(ND_REG_NI_AW_ADDR);
      aw_addr_d2 <= aw_addr_d1;
      ar_addr_d1 <= reads(ND_REG_NI_AR_ADDR);
      ar_addr_d2 <= ar_addr_d1;
      w_ctrl_d1 <= reads(ND_REG_NI_W_CTRL);
      w_ctrl_d2 <= w_ctrl_d1;
      w_data_d1 <= reads(ND_REG_NI_W_DATA_LO) || reads(ND_REG_NI_W_DATA_HI);
      w_data_d2 <= w_data_d1;
      entry_public_d2 <= entry_public;
      aw_public_d2 <= aw_public_q;
      ar_public_d2 <= ar_public_q;
      w_public_d2 <= w_public;
    end
  end

  // Access rule: a refused access gives no hit and zero data, and a refused
  // NI_INDEX write neither takes a capture nor changes the index.
`ifdef CHECK_ACCESS
  always_comb begin
    if (!init && dbg_rst_n) begin
      as_refused_no_hit : assert (!refused_d2 || !rb_hit);
      as_refused_no_data : assert (!refused_d2 || rb_rdata == '0);
      as_answered : assert (!answered_d2 || rb_hit);
      as_capture : assert (ni_capture == capture_q);
      as_index : assert (ni_index == entry_q && ni_list_id == list_q);
    end
  end
`endif

  // Secure rule with sec_dbg_en of the request cycle
`ifdef CHECK_ENTRY_ADDR
  always_comb begin
    if (!init && dbg_rst_n) begin
      as_entry_addr : assert (!(ent_addr_d2 && !sec_d2 && !entry_public_d2) || rb_rdata == '0);
    end
  end
`endif

`ifdef CHECK_COMMAND_ADDR
  always_comb begin
    if (!init && dbg_rst_n) begin
      as_aw_addr : assert (!(aw_addr_d2 && !sec_d2 && !aw_public_d2) || rb_rdata == '0);
      as_ar_addr : assert (!(ar_addr_d2 && !sec_d2 && !ar_public_d2) || rb_rdata == '0);
    end
  end
`endif

`ifdef CHECK_W_BEAT
  always_comb begin
    if (!init && dbg_rst_n) begin
      as_w_strb :
      assert (!(w_ctrl_d2 && !sec_d2 && !w_public_d2)
          || rb_rdata[ND_NI_W_STRB_LSB+:ND_STRB_W] == '0);
      as_w_data : assert (!(w_data_d2 && !sec_d2 && !w_public_d2) || rb_rdata == '0);
      as_w_nonsecure : assert (!(w_ctrl_d2 && answered_d2) || rb_rdata[ND_NI_W_NONSECURE] == w_public_d2);
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (!init && dbg_rst_n) begin
      cv_answered : cover (answered_d2 && rb_hit);
      cv_refused : cover (refused_d2 && sh_stopped);
      cv_capture : cover (ni_capture && sh_held == 3'b111);
      cv_aw_hidden : cover (aw_addr_d2 && answered_d2 && !sec_d2 && !aw_public_d2 && dut.pr_ni_aw_ctrl_q[0]);
      cv_aw_shown : cover (aw_addr_d2 && answered_d2 && sec_d2 && rb_rdata != '0);
      cv_w_shown : cover (w_data_d2 && answered_d2 && !sec_d2 && rb_rdata != '0);
      cv_w_hidden : cover (w_data_d2 && answered_d2 && !sec_d2 && w_held_q && !w_public_d2);
    end
  end
`endif

endmodule
