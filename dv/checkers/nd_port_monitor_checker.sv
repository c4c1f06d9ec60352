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
    input wire mon_idle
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

endmodule

bind nd_port_monitor nd_port_monitor_checker #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .UNTR_W (UNTR_W),
    .OPEN_W (OPEN_W),
    .F      (F)
) u_checker (.*);
