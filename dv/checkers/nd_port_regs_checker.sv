// Access and secure rules of the network interface read-out in nd_port_regs
module nd_port_regs_checker #(
    parameter int PORT_IDX_W = 4,
    parameter int CMD_W = 54,
    parameter int CAP_W = 288
) (
    input logic clk,
    input logic dbg_rst_n,
    input logic [PORT_IDX_W-1:0] port_index,
    input logic rb_valid,
    input logic rb_write,
    input logic [15:0] rb_addr,
    input logic rb_hit,
    input logic [31:0] rb_rdata,
    input logic sh_stopped,
    input logic dbg_en,
    input logic sec_dbg_en,
    input logic [2:0] sh_held,
    input logic [CMD_W-1:0] up_aw,
    input logic [CMD_W-1:0] up_ar,
    input logic [CAP_W-1:0] ni_captured,
    input logic ni_w_nonsecure,
    input logic ni_capture,
    input logic [5:0] ni_index,
    input logic [5:0] ni_list_id,
    input logic [207:0] held_words
);

  `include "nd_defs.vh"

  localparam int ENT_PROT_BIT = ND_NI_WORD_CTRL * 32 + ND_NI_PROT_LSB + ND_PROT_NONSECURE_BIT;
  localparam int ENT_VALID_BIT = ND_NI_WORD_CTRL * 32 + ND_NI_VALID;
  localparam int CMD_PROT_BIT = ND_NI_CMD_PROT_LSB + ND_PROT_NONSECURE_BIT;

  // Request decode
  `include "nd_ni_decode.svh"

  // High from a debug reset up to the first edge after it, so that no
  // property compares across the reset, also after a pulse between edges.
  logic reset_seen;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  // no read-out access yet since the debug reset
  logic first_access_q;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) first_access_q <= 1'b1;
    else if (readout) first_access_q <= 1'b0;
  end

  // Withheld requests as the inputs showed them at the capture
  logic aw_public_q, ar_public_q, w_held_q;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      aw_public_q <= 1'b0;
      ar_public_q <= 1'b0;
      w_held_q <= 1'b0;
    end else if (ni_capture) begin
      aw_public_q <= sh_held[0] && up_aw[CMD_PROT_BIT];
      ar_public_q <= sh_held[2] && up_ar[CMD_PROT_BIT];
      w_held_q <= sh_held[1];
    end
  end

  // Captured state as the read mux sees it, one cycle after the request.
  // NONSECURE is the monitor's own flag, taken at the same edge as the capture.
  logic entry_public, entry_secret, w_public;
  logic entry_public_d1, aw_public_d1, ar_public_d1, w_public_d1, w_held_d1;
  assign entry_public = ni_captured[ENT_PROT_BIT];
  assign entry_secret = ni_captured[ENT_VALID_BIT] && !ni_captured[ENT_PROT_BIT];
  assign w_public = w_held_q && ni_w_nonsecure;

  always_ff @(posedge clk) begin
    entry_public_d1 <= entry_public;
    aw_public_d1 <= aw_public_q;
    ar_public_d1 <= ar_public_q;
    w_public_d1 <= w_public;
    w_held_d1 <= w_held_q;
  end

  // access rule
  a_ni_refused_quiet :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      readout && !open |-> ##2 !rb_hit && rb_rdata == '0);

  a_ni_answered :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) readout && open |-> ##2 rb_hit);

  a_ni_index_refused :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      index_write && !open |=> !ni_capture && $stable(ni_index) && $stable(ni_list_id));

  a_ni_capture_cause :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || reset_seen)
      ni_capture |-> $past(index_write && open));

  // captured registers
  a_ni_index_hold :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || reset_seen)
      $changed(ni_index) || $changed(ni_list_id) |-> $past(index_write && open));

  a_ni_held_hold :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || reset_seen)
      $changed(held_words) |-> $past(ni_capture));

  // secure rule, with sec_dbg_en of the request cycle
  a_ni_ent_addr_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ADDR) && !sec_dbg_en |-> ##2 entry_public_d1 || rb_rdata == '0);

  a_ni_aw_addr_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AW_ADDR) && !sec_dbg_en |-> ##2 aw_public_d1 || rb_rdata == '0);

  a_ni_ar_addr_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AR_ADDR) && !sec_dbg_en |-> ##2 ar_public_d1 || rb_rdata == '0);

  a_ni_w_strb_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_CTRL) && !sec_dbg_en
      |-> ##2 w_public_d1 || rb_rdata[ND_NI_W_STRB_LSB+:ND_STRB_W] == '0);

  a_ni_w_data_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      (reads(ND_REG_NI_W_DATA_LO) || reads(ND_REG_NI_W_DATA_HI)) && !sec_dbg_en
      |-> ##2 w_public_d1 || rb_rdata == '0);

  a_ni_w_nonsecure_shown :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_CTRL) && open |-> ##2 rb_rdata[ND_NI_W_NONSECURE] == w_public_d1);

  // Walk tracking for the cover points. The value of an answered NI_CHANGE
  // read is kept, and a later one that differs after a capture is a walk that
  // software would repeat.
  logic change_read_d1, change_read_d2;
  logic walk_started_q, walk_captured_q;
  logic [31:0] walk_change_q;
  logic change_answer;

  assign change_answer = change_read_d2 && rb_hit;

  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      change_read_d1 <= 1'b0;
      change_read_d2 <= 1'b0;
      walk_started_q <= 1'b0;
      walk_captured_q <= 1'b0;
      walk_change_q <= '0;
    end else begin
      change_read_d1 <= reads(ND_REG_NI_CHANGE);
      change_read_d2 <= change_read_d1;
      if (change_answer) begin
        walk_started_q <= 1'b1;
        walk_captured_q <= 1'b0;
        walk_change_q <= rb_rdata;
      end else if (ni_capture) begin
        walk_captured_q <= 1'b1;
      end
    end
  end

  // every register read while answered
  c_ni_read_index :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) reads(ND_REG_NI_INDEX) && open ##2 rb_hit);
  c_ni_read_change :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) reads(ND_REG_NI_CHANGE) && open ##2 rb_hit);
  c_ni_read_cap_change :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_CAP_CHANGE) && open ##2 rb_hit);
  c_ni_read_ent_ctrl :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_CTRL) && open ##2 rb_hit);
  c_ni_read_ent_addr :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ADDR) && open ##2 rb_hit);
  c_ni_read_ent_issue_lo :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ISSUE_LO) && open ##2 rb_hit);
  c_ni_read_ent_issue_hi :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ISSUE_HI) && open ##2 rb_hit);
  c_ni_read_ent_links :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_LINKS) && open ##2 rb_hit);
  c_ni_read_sum_open :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_SUM_OPEN) && open ##2 rb_hit);
  c_ni_read_sum_untr :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_SUM_UNTR) && open ##2 rb_hit);
  c_ni_read_sum_heads :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_SUM_HEADS) && open ##2 rb_hit);
  c_ni_read_aw_ctrl :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AW_CTRL) && open ##2 rb_hit);
  c_ni_read_aw_addr :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AW_ADDR) && open ##2 rb_hit);
  c_ni_read_ar_ctrl :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AR_CTRL) && open ##2 rb_hit);
  c_ni_read_ar_addr :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_AR_ADDR) && open ##2 rb_hit);
  c_ni_read_w_ctrl :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) reads(ND_REG_NI_W_CTRL) && open ##2 rb_hit);
  c_ni_read_w_data_lo :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_DATA_LO) && open ##2 rb_hit);
  c_ni_read_w_data_hi :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_DATA_HI) && open ##2 rb_hit);

  // refused accesses
  c_ni_refused_running :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) readout && dbg_en && !sh_stopped);
  c_ni_refused_dbg_off :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) readout && !dbg_en);
  c_ni_refused_stop_ended :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) readout && dbg_en && !sh_stopped && $past(sh_stopped));
  c_ni_refused_after_dbg_reset :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) readout && first_access_q && !open);
  c_ni_index_refused :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) index_write && !open);

  // a walk that the change count rejected
  c_ni_walk_rejected :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      change_answer && walk_started_q && walk_captured_q && rb_rdata != walk_change_q);

  // secure entry address, hidden and shown
  c_ni_ent_addr_hidden :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ADDR) && open && !sec_dbg_en ##1 entry_secret);
  c_ni_ent_addr_shown :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_ENT_ADDR) && open && sec_dbg_en ##1 entry_secret);

  // withheld W beat read with sec_dbg_en low, owner non-secure or not known to be
  c_ni_w_shown :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_DATA_LO) && open && !sec_dbg_en ##1 w_held_q && w_public);
  c_ni_w_hidden :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      reads(ND_REG_NI_W_DATA_LO) && open && !sec_dbg_en ##1 w_held_q && !w_public);

endmodule

bind nd_port_regs nd_port_regs_checker #(
    .PORT_IDX_W(ND_PORT_IDX_W),
    .CMD_W     (ND_NI_CMD_W),
    .CAP_W     (ND_NI_CAP_W)
) u_ni_checker (
    .clk          (clk),
    .dbg_rst_n    (dbg_rst_n),
    .port_index   (port_index),
    .rb_valid     (rb_valid),
    .rb_write     (rb_write),
    .rb_addr      (rb_addr),
    .rb_hit       (rb_hit),
    .rb_rdata     (rb_rdata),
    .sh_stopped   (sh_stopped),
    .dbg_en       (dbg_en),
    .sec_dbg_en   (sec_dbg_en),
    .sh_held      (sh_held),
    .up_aw        (up_aw),
    .up_ar        (up_ar),
    .ni_captured  (ni_captured),
    .ni_w_nonsecure(ni_w_nonsecure),
    .ni_capture   (ni_capture),
    .ni_index     (ni_index),
    .ni_list_id   (ni_list_id),
    .held_words   ({
      pr_ni_aw_ctrl_q,
      pr_ni_aw_addr_q,
      pr_ni_ar_ctrl_q,
      pr_ni_ar_addr_q,
      pr_ni_w_ctrl_q,
      pr_ni_w_data_q
    })
);
