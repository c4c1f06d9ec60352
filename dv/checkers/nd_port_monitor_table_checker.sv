// Bound assertions on the port monitor's outstanding table
module nd_port_monitor_table_checker #(
    parameter integer ENTRIES = 38,
    parameter integer IDX_W = 6,
    parameter integer UNTR_W = 10,
    parameter integer OPEN_W = 12
) (
    input wire clk,
    input wire fn_rst_n_clk,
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
    input wire session_clear,
    input wire alloc_old,
    input wire [ENTRIES-1:0] ent_new_q,
    input wire [ENTRIES-1:0] ent_write_q,
    input wire [5:0] ni_index,
    input wire [8*32-1:0] ni_entry_words
);

  `include "nd_defs.vh"

  // allocation
  a_aw_free :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) aw_alloc |-> !busy_q[aw_idx]);
  a_ar_free :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) ar_alloc |-> !busy_q[ar_idx]);
  a_two_entries :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) (aw_alloc && ar_alloc) |-> (aw_idx != ar_idx));
  a_aw_one_outcome :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) !(aw_alloc && aw_untracked));
  a_ar_one_outcome :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) !(ar_alloc && ar_untracked));

  // lookups land on live entries
  a_w_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) (w_entry && !w_from_aw) |-> busy_q[w_idx]);
  a_r_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) r_entry |-> busy_q[r_idx]);
  a_b_live :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) b_entry |-> busy_q[b_idx]);

  // the early first beat and a W first beat share one table write
  a_first_beat_port :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) !(aw_early && w_entry && (w_beat == 8'd0)));

  // untracked counters never wrap
  a_wo_untr_room :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) wo_untr_q != {UNTR_W{1'b1}});
  a_open_room :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) untr_open_q != {OPEN_W{1'b1}});

  // new flags: every entry old after the clearing edge, and an allocation new
  // exactly when it is not made in the debug reset's window
  a_clear_all_old :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) session_clear |=> (ent_new_q == '0));
  a_clear_in_window :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) session_clear |-> alloc_old);
  a_aw_alloc_flag :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      aw_alloc |=> (ent_new_q[$past(aw_idx)] == !$past(alloc_old)));
  a_ar_alloc_flag :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      ar_alloc |=> (ent_new_q[$past(ar_idx)] == !$past(alloc_old)));

  // Read-out selection. A valid entry is busy, its links name busy entries of
  // its own direction (W order: writes), and the open counts leave out at most
  // the two entries that close in the compare stage (a B and an R).
  logic [31:0] ni_ctrl, ni_links, ni_open;
  logic [5:0] ni_next_id, ni_next_w;
  logic ni_sel_valid;
  int ni_busy_count;
  assign ni_ctrl = ni_entry_words[ND_NI_WORD_CTRL*32-32+:32];
  assign ni_links = ni_entry_words[ND_NI_WORD_LINKS*32-32+:32];
  assign ni_open = ni_entry_words[ND_NI_WORD_OPEN*32-32+:32];
  assign ni_next_id = ni_links[ND_NI_NEXT_ID_LSB+:6];
  assign ni_next_w = ni_links[ND_NI_NEXT_W_LSB+:6];
  assign ni_sel_valid = ni_ctrl[ND_NI_VALID];
  assign ni_busy_count = $countones(busy_q);

  a_ni_valid_busy :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      ni_sel_valid |-> 32'(ni_index) < ENTRIES && busy_q[ni_index[IDX_W-1:0]]
          && ni_ctrl[ND_NI_WRITE] == ent_write_q[ni_index[IDX_W-1:0]]);
  a_ni_link_id :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      ni_sel_valid && ni_links[ND_NI_NEXT_ID_VALID]
      |-> 32'(ni_next_id) < ENTRIES && ni_next_id != ni_index && busy_q[ni_next_id[IDX_W-1:0]]
          && ent_write_q[ni_next_id[IDX_W-1:0]] == ni_ctrl[ND_NI_WRITE]);
  a_ni_link_w :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      ni_sel_valid && ni_links[ND_NI_NEXT_W_VALID]
      |-> ni_ctrl[ND_NI_WRITE] && 32'(ni_next_w) < ENTRIES && ni_next_w != ni_index
          && busy_q[ni_next_w[IDX_W-1:0]] && ent_write_q[ni_next_w[IDX_W-1:0]]);
  a_ni_invalid_quiet :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk) !ni_sel_valid |-> ni_ctrl == '0 && ni_links == '0);
  a_ni_open_counts :
  assert property (@(posedge clk) disable iff (!fn_rst_n_clk)
      32'(ni_open[ND_NI_READS_LSB+:6]) + 32'(ni_open[ND_NI_WRITES_LSB+:6]) <= 32'(ni_busy_count)
      && 32'(ni_open[ND_NI_READS_LSB+:6]) + 32'(ni_open[ND_NI_WRITES_LSB+:6]) + 2 >= 32'(ni_busy_count));

  // cover points
  logic [ENTRIES-1:0] busy_d1, busy_d2;

  always_ff @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      busy_d1 <= '0;
      busy_d2 <= '0;
    end else begin
      busy_d1 <= busy_q;
      busy_d2 <= busy_d1;
    end
  end

  c_untracked_cmd :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk) aw_untracked || ar_untracked);

  c_entry_quick_reuse :
  cover property (@(posedge clk) disable iff (!fn_rst_n_clk)
      (aw_alloc && (busy_d1[aw_idx] || busy_d2[aw_idx]))
      || (ar_alloc && (busy_d1[ar_idx] || busy_d2[ar_idx])));

endmodule

bind nd_port_monitor_table nd_port_monitor_table_checker #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .UNTR_W (UNTR_W),
    .OPEN_W (OPEN_W)
) u_checker (.*);
