// Bound assertions on the port monitor's pipeline and outputs
module nd_port_monitor_checker #(
    parameter integer ENTRIES = 38,
    parameter integer IDX_W = 6,
    parameter integer F = 4,
    parameter integer CAP_W = 288
) (
    input wire clk,
    input wire fn_rst_n_clk,
    input wire dbg_rst_n,
    input wire [ENTRIES-1:0] busy_q,
    input wire [F*3-1:0] mon_match_count,
    input wire mon_cplw_valid,
    input wire [223:0] mon_cplw,
    input wire mon_cplr_valid,
    input wire [223:0] mon_cplr,
    input wire mon_idle,
    input wire aw_early_s2,
    input wire [F-1:0] early_hit,
    input wire [1:0] w_owner_s2,
    input wire [IDX_W-1:0] w_idx_s2,
    input wire [F-1:0] w_match_raw,
    input wire r_entry_s2,
    input wire r_done_s2,
    input wire [IDX_W-1:0] r_idx_s2,
    input wire [7:0] r_beat_s2,
    input wire [F-1:0] r_match_raw,
    input wire mon_fnrst_lost_valid,
    input wire b_tracked_s2,
    input wire b_ent_new,
    input wire r_ent_new,
    input wire w_ent_new,
    input wire [1:0] traced_close,
    input wire aw_valid_s1,
    input wire w_valid_s1,
    input wire b_valid_s1,
    input wire ar_valid_s1,
    input wire r_valid_s1,
    input wire track_live_q,
    input wire ni_capture,
    input wire [31:0] ni_change,
    input wire [CAP_W-1:0] ni_captured,
    input wire ni_w_nonsecure
);

  `include "nd_defs.vh"

  // outputs
  genvar g;
  generate
    for (g = 0; g < F; g = g + 1) begin : g_count
      a_count_range :
      assert property (@(posedge clk) disable iff (!dbg_rst_n) mon_match_count[g*3+:3] <= 3'd4);
    end
  endgenerate
  a_cplw_write :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) mon_cplw_valid |-> mon_cplw[1]);
  a_cplr_read :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) mon_cplr_valid |-> !mon_cplr[1]);
  a_cplw_data :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) (mon_cplw_valid && mon_cplw[0]) |-> mon_cplw[3]);
  a_cplr_data :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) (mon_cplr_valid && mon_cplr[0]) |-> mon_cplr[3]);
  // entries from before a debug reset
  a_old_cplw_untracked :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || !fn_rst_n_clk)
      (b_tracked_s2 && !b_ent_new) |=> !mon_cplw[0]);
  a_old_cplr_untracked :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || !fn_rst_n_clk)
      (r_entry_s2 && !r_ent_new) |=> !mon_cplr[0]);
  a_old_w_no_match :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      ((w_owner_s2 == 2'd1) && !w_ent_new) |-> (w_match_raw == '0));
  a_old_r_no_match :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      (r_entry_s2 && !r_ent_new) |-> (r_match_raw == '0));
  a_old_b_no_close :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) traced_close[1] |-> (b_tracked_s2 && b_ent_new));
  a_old_r_no_close :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) traced_close[0] |-> (r_entry_s2 && r_ent_new));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) mon_idle |-> (busy_q == {ENTRIES{1'b0}}));

  // Read-out. The reset flag keeps the step and hold checks off the first
  // edge after a debug reset, where the previous sample lies inside it.
  logic ni_reset_seen, ni_track_seen;
  logic ni_handshake, ni_cleared;
  assign ni_handshake = aw_valid_s1 || w_valid_s1 || b_valid_s1 || ar_valid_s1 || r_valid_s1;
  assign ni_cleared = ni_track_seen && !track_live_q;

  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ni_reset_seen <= 1'b1;
      ni_track_seen <= 1'b0;
    end else begin
      ni_reset_seen <= 1'b0;
      ni_track_seen <= track_live_q;
    end
  end

  a_ni_change_step :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || ni_reset_seen)
      ni_change == $past(ni_change) + 32'($past(ni_handshake)) + 32'($past(ni_cleared)));

  a_ni_captured_hold :
  assert property (@(posedge clk) disable iff (!dbg_rst_n || ni_reset_seen)
      $changed(ni_captured) || $changed(ni_w_nonsecure) |-> $past(ni_capture));

  a_ni_entry_invalid_zero :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      !ni_captured[ND_NI_WORD_CTRL*32+ND_NI_VALID]
      |-> ni_captured[ND_NI_WORD_CTRL*32+:32] == '0 && ni_captured[ND_NI_WORD_ADDR*32+:32] == '0
          && ni_captured[ND_NI_WORD_ISSUE_LO*32+:32] == '0
          && ni_captured[ND_NI_WORD_ISSUE_HI*32+:32] == '0
          && ni_captured[ND_NI_WORD_LINKS*32+:32] == '0);

  // cover points
  localparam logic [1:0] W_ENTRY = 2'd1;

  logic w_hit, r_hit;
  logic w_hit_d1, r_hit_d1;
  logic [IDX_W-1:0] w_idx_d1, r_idx_d1;
  assign w_hit = (w_owner_s2 == W_ENTRY) && (|w_match_raw);
  assign r_hit = r_entry_s2 && (|r_match_raw);

  always_ff @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      w_hit_d1 <= 1'b0;
      r_hit_d1 <= 1'b0;
      w_idx_d1 <= '0;
      r_idx_d1 <= '0;
    end else begin
      w_hit_d1 <= w_hit;
      r_hit_d1 <= r_hit;
      w_idx_d1 <= w_idx_s2;
      r_idx_d1 <= r_idx_s2;
    end
  end

  c_early_burst_match :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) aw_early_s2 && (|early_hit));

  c_b2b_match_beats :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk)
      (w_hit && w_hit_d1 && (w_idx_s2 == w_idx_d1)) || (r_hit && r_hit_d1 && (r_idx_s2 == r_idx_d1)));

  // last beat is beat 0, so the burst had one beat
  c_single_read_match :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) r_hit && r_done_s2 && r_beat_s2 == 8'd0);

  c_fnrst_lost :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) mon_fnrst_lost_valid);

  c_old_completion :
  cover property (@(posedge clk) disable iff (!dbg_rst_n || !fn_rst_n_clk)
      (b_tracked_s2 && !b_ent_new) || (r_entry_s2 && r_done_s2 && !r_ent_new));

endmodule

// entry busy flags and raw beat matches come from the submodules
bind nd_port_monitor nd_port_monitor_checker #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .F      (F),
    .CAP_W  (ND_NI_CAP_W)
) u_checker (
    .*,
    .busy_q     (u_table.busy_q),
    .w_match_raw(u_match.w_match_raw),
    .r_match_raw(u_match.r_match_raw)
);
