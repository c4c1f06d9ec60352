// Bound assertions on the port monitor's table and pipeline
module nd_port_monitor_checker #(
    parameter integer ENTRIES = 38,
    parameter integer IDX_W = 6,
    parameter integer UNTR_W = 10,
    parameter integer OPEN_W = 12,
    parameter integer F = 4
) (
    input wire clk,
    input wire fn_rst_n,
    input wire dbg_rst_n,
    input wire [ENTRIES-1:0] busy_q,
    input wire aw_alloc,
    input wire [IDX_W-1:0] aw_idx,
    input wire ar_alloc,
    input wire [IDX_W-1:0] ar_idx,
    input wire aw_untracked,
    input wire ar_untracked,
    input wire w_entry,
    input wire w_from_aw,
    input wire [7:0] w_beat,
    input wire aw_early,
    input wire [IDX_W-1:0] w_idx,
    input wire r_entry,
    input wire [IDX_W-1:0] r_idx,
    input wire b_entry,
    input wire [IDX_W-1:0] b_idx,
    input wire [UNTR_W-1:0] wo_untr_q,
    input wire [OPEN_W-1:0] untr_open_q,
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
    input wire mon_fnrst_lost_valid
);

  // allocation
  a_aw_free :
  assert property (@(posedge clk) disable iff (!fn_rst_n) aw_alloc |-> !busy_q[aw_idx]);
  a_ar_free :
  assert property (@(posedge clk) disable iff (!fn_rst_n) ar_alloc |-> !busy_q[ar_idx]);
  a_two_entries :
  assert property (@(posedge clk) disable iff (!fn_rst_n) (aw_alloc && ar_alloc) |-> (aw_idx != ar_idx));
  a_aw_one_outcome :
  assert property (@(posedge clk) disable iff (!fn_rst_n) !(aw_alloc && aw_untracked));
  a_ar_one_outcome :
  assert property (@(posedge clk) disable iff (!fn_rst_n) !(ar_alloc && ar_untracked));

  // lookups land on live entries
  a_w_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n) (w_entry && !w_from_aw) |-> busy_q[w_idx]);
  a_r_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n) r_entry |-> busy_q[r_idx]);
  a_b_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n) b_entry |-> busy_q[b_idx]);

  // the early first beat and a W first beat share one table write
  a_first_beat_port :
  assert property (@(posedge clk) disable iff (!fn_rst_n) !(aw_early && w_entry && (w_beat == 8'd0)));

  // untracked counters never wrap
  a_wo_untr_room :
  assert property (@(posedge clk) disable iff (!fn_rst_n) wo_untr_q != {UNTR_W{1'b1}});
  a_open_room :
  assert property (@(posedge clk) disable iff (!fn_rst_n) untr_open_q != {OPEN_W{1'b1}});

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
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!fn_rst_n) mon_idle |-> (busy_q == {ENTRIES{1'b0}}));

  // cover points
  localparam logic [1:0] W_ENTRY = 2'd1;

  logic w_hit, r_hit;
  logic w_hit_d1, r_hit_d1;
  logic [IDX_W-1:0] w_idx_d1, r_idx_d1;
  logic [ENTRIES-1:0] busy_d1, busy_d2;
  assign w_hit = (w_owner_s2 == W_ENTRY) && (|w_match_raw);
  assign r_hit = r_entry_s2 && (|r_match_raw);

  always_ff @(posedge clk or negedge fn_rst_n) begin
    if (!fn_rst_n) begin
      busy_d1  <= '0;
      busy_d2  <= '0;
      w_hit_d1 <= 1'b0;
      r_hit_d1 <= 1'b0;
      w_idx_d1 <= '0;
      r_idx_d1 <= '0;
    end else begin
      busy_d1  <= busy_q;
      busy_d2  <= busy_d1;
      w_hit_d1 <= w_hit;
      r_hit_d1 <= r_hit;
      w_idx_d1 <= w_idx_s2;
      r_idx_d1 <= r_idx_s2;
    end
  end

  c_untracked_cmd :
  cover property (@(posedge clk) disable iff (!fn_rst_n) aw_untracked || ar_untracked);

  c_early_burst_match :
  cover property (@(posedge clk) disable iff (!fn_rst_n) aw_early_s2 && (|early_hit));

  c_b2b_match_beats :
  cover property (@(posedge clk) disable iff (!fn_rst_n)
      (w_hit && w_hit_d1 && (w_idx_s2 == w_idx_d1)) || (r_hit && r_hit_d1 && (r_idx_s2 == r_idx_d1)));

  // last beat is beat 0, so the burst had one beat
  c_single_read_match :
  cover property (@(posedge clk) disable iff (!fn_rst_n) r_hit && r_done_s2 && r_beat_s2 == 8'd0);

  c_entry_quick_reuse :
  cover property (@(posedge clk) disable iff (!fn_rst_n)
      (aw_alloc && (busy_d1[aw_idx] || busy_d2[aw_idx]))
      || (ar_alloc && (busy_d1[ar_idx] || busy_d2[ar_idx])));

  c_fnrst_lost :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) mon_fnrst_lost_valid);

endmodule

bind nd_port_monitor nd_port_monitor_checker #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .UNTR_W (UNTR_W),
    .OPEN_W (OPEN_W),
    .F      (F)
) u_checker (.*);
