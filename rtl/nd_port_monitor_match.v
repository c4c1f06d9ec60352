// Filter evaluation of the port monitor. In cycle 1 each filter's address
// range becomes beat intervals of the AW and AR bursts, registered together
// with the attributes and beat addresses the compares need. In cycle 2 the
// commands and the two data beats are compared, and the per-entry match flags
// make every transaction match a filter at most once.

module nd_port_monitor_match #(
    parameter integer ENTRIES = 38
) (
    clk,
    cfg_filter,
    aw_addr_s1,
    aw_len_s1,
    aw_size_s1,
    aw_burst_s1,
    ar_addr_s1,
    ar_len_s1,
    ar_size_s1,
    ar_burst_s1,
    aw_id_s1,
    aw_prot_s1,
    ar_id_s1,
    ar_prot_s1,
    w_beat_addr,
    w_data_s1,
    w_cmd_id,
    w_cmd_prot,
    r_beat_addr,
    aw_first_valid_s2,
    aw_first_lo_s2,
    aw_first_hi_s2,
    aw_second_valid_s2,
    aw_second_lo_s2,
    aw_second_hi_s2,
    dbg_en_s2,
    sec_en_s2,
    aw_valid_s2,
    aw_tracked_s2,
    aw_idx_s2,
    aw_early_hit,
    ar_valid_s2,
    ar_tracked_s2,
    ar_idx_s2,
    w_entry_s2,
    w_idx_s2,
    r_entry_s2,
    r_done_s2,
    r_idx_s2,
    r_data_s2,
    r_id_s2,
    r_prot_s2,
    b_tracked_s2,
    b_idx_s2,
    w_data_match,
    match_count,
    b_flags,
    r_final,
    traced_open,
    traced_close,
    untracked_lost
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer F = ND_NUM_FILTERS;
  localparam integer COUNT_MATCH_W = 3;
  localparam integer IDX_W = $clog2(ENTRIES);

  input wire clk;
  input wire [F*ND_FLT_W-1:0] cfg_filter;

  // cycle 1 commands
  input wire [ND_ADDR_W-1:0] aw_addr_s1;
  input wire [ND_LEN_W-1:0] aw_len_s1;
  input wire [ND_SIZE_W-1:0] aw_size_s1;
  input wire [ND_BURST_W-1:0] aw_burst_s1;
  input wire [ND_ADDR_W-1:0] ar_addr_s1;
  input wire [ND_LEN_W-1:0] ar_len_s1;
  input wire [ND_SIZE_W-1:0] ar_size_s1;
  input wire [ND_BURST_W-1:0] ar_burst_s1;

  // cycle 1 attributes, beat addresses and data
  input wire [ND_ID_W-1:0] aw_id_s1;
  input wire [ND_PROT_W-1:0] aw_prot_s1;
  input wire [ND_ID_W-1:0] ar_id_s1;
  input wire [ND_PROT_W-1:0] ar_prot_s1;
  input wire [ND_ADDR_W-1:0] w_beat_addr;
  input wire [ND_DATA_W-1:0] w_data_s1;
  input wire [ND_ID_W-1:0] w_cmd_id;
  input wire [ND_PROT_W-1:0] w_cmd_prot;
  input wire [ND_ADDR_W-1:0] r_beat_addr;

  // AW beat intervals for the early-write summary
  output reg [F-1:0] aw_first_valid_s2;
  output reg [F*ND_LEN_W-1:0] aw_first_lo_s2;
  output reg [F*ND_LEN_W-1:0] aw_first_hi_s2;
  output reg [F-1:0] aw_second_valid_s2;
  output reg [F*ND_LEN_W-1:0] aw_second_lo_s2;
  output reg [F*ND_LEN_W-1:0] aw_second_hi_s2;

  // cycle 2 handshakes
  input wire dbg_en_s2;
  input wire sec_en_s2;
  input wire aw_valid_s2;
  input wire aw_tracked_s2;
  input wire [IDX_W-1:0] aw_idx_s2;
  input wire [F-1:0] aw_early_hit;
  input wire ar_valid_s2;
  input wire ar_tracked_s2;
  input wire [IDX_W-1:0] ar_idx_s2;
  input wire w_entry_s2;
  input wire [IDX_W-1:0] w_idx_s2;
  input wire r_entry_s2;
  input wire r_done_s2;
  input wire [IDX_W-1:0] r_idx_s2;
  input wire [ND_DATA_W-1:0] r_data_s2;
  input wire [ND_ID_W-1:0] r_id_s2;
  input wire [ND_PROT_W-1:0] r_prot_s2;
  input wire b_tracked_s2;
  input wire [IDX_W-1:0] b_idx_s2;

  // results
  output wire [F-1:0] w_data_match;
  output reg [F*COUNT_MATCH_W-1:0] match_count;
  output wire [F-1:0] b_flags;
  output wire [F-1:0] r_final;
  output wire [3:0] traced_open;
  output wire [1:0] traced_close;
  output wire [1:0] untracked_lost;

  // ---- cycle 1: per-filter beat ranges of both commands
  wire [F-1:0] aw_range_any;
  wire [F-1:0] aw_first_valid;
  wire [F*ND_LEN_W-1:0] aw_first_lo;
  wire [F*ND_LEN_W-1:0] aw_first_hi;
  wire [F-1:0] aw_second_valid;
  wire [F*ND_LEN_W-1:0] aw_second_lo;
  wire [F*ND_LEN_W-1:0] aw_second_hi;
  wire [F-1:0] ar_range_any;

  genvar g;
  generate
    for (g = 0; g < F; g = g + 1) begin : g_range
      /* verilator lint_off UNUSEDSIGNAL */
      // a read needs only the summary, its intervals go unused
      wire ar_first_valid;
      wire [ND_LEN_W-1:0] ar_first_lo;
      wire [ND_LEN_W-1:0] ar_first_hi;
      wire ar_second_valid;
      wire [ND_LEN_W-1:0] ar_second_lo;
      wire [ND_LEN_W-1:0] ar_second_hi;
      /* verilator lint_on UNUSEDSIGNAL */

      nd_port_monitor_range u_aw_range (
          .cmd_addr    (aw_addr_s1),
          .cmd_len     (aw_len_s1),
          .cmd_size    (aw_size_s1),
          .cmd_burst   (aw_burst_s1),
          .range_lo    (cfg_filter[g*ND_FLT_W+ND_FLT_ADDR_LO_LSB+:ND_ADDR_W]),
          .range_hi    (cfg_filter[g*ND_FLT_W+ND_FLT_ADDR_HI_LSB+:ND_ADDR_W]),
          .range_any   (aw_range_any[g]),
          .first_valid (aw_first_valid[g]),
          .first_lo    (aw_first_lo[g*ND_LEN_W+:ND_LEN_W]),
          .first_hi    (aw_first_hi[g*ND_LEN_W+:ND_LEN_W]),
          .second_valid(aw_second_valid[g]),
          .second_lo   (aw_second_lo[g*ND_LEN_W+:ND_LEN_W]),
          .second_hi   (aw_second_hi[g*ND_LEN_W+:ND_LEN_W])
      );

      nd_port_monitor_range u_ar_range (
          .cmd_addr    (ar_addr_s1),
          .cmd_len     (ar_len_s1),
          .cmd_size    (ar_size_s1),
          .cmd_burst   (ar_burst_s1),
          .range_lo    (cfg_filter[g*ND_FLT_W+ND_FLT_ADDR_LO_LSB+:ND_ADDR_W]),
          .range_hi    (cfg_filter[g*ND_FLT_W+ND_FLT_ADDR_HI_LSB+:ND_ADDR_W]),
          .range_any   (ar_range_any[g]),
          .first_valid (ar_first_valid),
          .first_lo    (ar_first_lo),
          .first_hi    (ar_first_hi),
          .second_valid(ar_second_valid),
          .second_lo   (ar_second_lo),
          .second_hi   (ar_second_hi)
      );
    end
  endgenerate

  // early beats of a filter without an address condition are all in range
  reg [F-1:0] aw_early_first_valid;
  reg [F*ND_LEN_W-1:0] aw_early_first_lo;
  reg [F*ND_LEN_W-1:0] aw_early_first_hi;
  reg [F-1:0] aw_early_second_valid;

  always @* begin : early_first_range
    integer f;
    aw_early_first_valid = aw_first_valid;
    aw_early_first_lo = aw_first_lo;
    aw_early_first_hi = aw_first_hi;
    aw_early_second_valid = aw_second_valid;
    for (f = 0; f < F; f = f + 1) begin
      if (!cfg_filter[f*ND_FLT_W+ND_FLT_ADDR_EN]) begin
        aw_early_first_valid[f] = 1'b1;
        aw_early_first_lo[f*ND_LEN_W+:ND_LEN_W] = {ND_LEN_W{1'b0}};
        aw_early_first_hi[f*ND_LEN_W+:ND_LEN_W] = aw_len_s1;
        aw_early_second_valid[f] = 1'b0;
      end
    end
  end

  reg [F-1:0] aw_range_any_s2;
  reg [F-1:0] ar_range_any_s2;
  reg [ND_ID_W-1:0] aw_id_s2;
  reg [ND_PROT_W-1:0] aw_prot_s2;
  reg [ND_ID_W-1:0] ar_id_s2;
  reg [ND_PROT_W-1:0] ar_prot_s2;
  reg [ND_ADDR_W-1:0] w_addr_s2;
  reg [ND_DATA_W-1:0] w_data_s2;
  reg [ND_ID_W-1:0] w_id_s2;
  reg [ND_PROT_W-1:0] w_prot_s2;
  reg [ND_ADDR_W-1:0] r_addr_s2;

  always @(posedge clk) begin
    aw_range_any_s2 <= aw_range_any;
    ar_range_any_s2 <= ar_range_any;
    aw_first_valid_s2 <= aw_early_first_valid;
    aw_first_lo_s2 <= aw_early_first_lo;
    aw_first_hi_s2 <= aw_early_first_hi;
    aw_second_valid_s2 <= aw_early_second_valid;
    aw_second_lo_s2 <= aw_second_lo;
    aw_second_hi_s2 <= aw_second_hi;
    aw_id_s2 <= aw_id_s1;
    aw_prot_s2 <= aw_prot_s1;
    ar_id_s2 <= ar_id_s1;
    ar_prot_s2 <= ar_prot_s1;
    w_addr_s2 <= w_beat_addr;
    w_data_s2 <= w_data_s1;
    w_id_s2 <= w_cmd_id;
    w_prot_s2 <= w_cmd_prot;
    r_addr_s2 <= r_beat_addr;
  end

  // ---- cycle 2: filter compares
  wire [F-1:0] aw_match;
  wire [F-1:0] ar_match;
  wire [F-1:0] w_match_raw;
  wire [F-1:0] r_match_raw;

  generate
    for (g = 0; g < F; g = g + 1) begin : g_filter
      nd_port_monitor_filter u_filter (
          .cfg         (cfg_filter[g*ND_FLT_W+:ND_FLT_W]),
          .dbg_en      (dbg_en_s2),
          .sec_dbg_en  (sec_en_s2),
          .aw_valid    (aw_valid_s2),
          .aw_range_any(aw_range_any_s2[g]),
          .aw_early_hit(aw_early_hit[g]),
          .aw_id       (aw_id_s2),
          .aw_prot     (aw_prot_s2),
          .aw_match    (aw_match[g]),
          .ar_valid    (ar_valid_s2),
          .ar_range_any(ar_range_any_s2[g]),
          .ar_id       (ar_id_s2),
          .ar_prot     (ar_prot_s2),
          .ar_match    (ar_match[g]),
          .w_valid     (w_entry_s2),
          .w_addr      (w_addr_s2),
          .w_data      (w_data_s2),
          .w_id        (w_id_s2),
          .w_prot      (w_prot_s2),
          .w_match     (w_match_raw[g]),
          .w_data_match(w_data_match[g]),
          .r_valid     (r_entry_s2),
          .r_addr      (r_addr_s2),
          .r_data      (r_data_s2),
          .r_id        (r_id_s2),
          .r_prot      (r_prot_s2),
          .r_match     (r_match_raw[g])
      );
    end
  endgenerate

  // Match flags are read and written in this stage only, so back-to-back
  // beats of one entry always see each other's result.
  reg [F-1:0] ent_match_q[0:ENTRIES-1];

  wire w_shares_aw = aw_tracked_s2 & w_entry_s2 & (w_idx_s2 == aw_idx_s2);
  wire [F-1:0] w_flags = w_shares_aw ? {F{1'b0}} : ent_match_q[w_idx_s2];
  wire [F-1:0] r_flags = ent_match_q[r_idx_s2];
  wire [F-1:0] w_match = w_match_raw & ~(w_shares_aw ? aw_match : {F{1'b0}});
  wire [F-1:0] w_new = w_match & ~w_flags;
  wire [F-1:0] r_new = r_match_raw & ~r_flags;
  assign r_final = r_flags | r_match_raw;
  assign b_flags = ent_match_q[b_idx_s2];

  always @(posedge clk) begin : match_flag_regs
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (r_entry_s2 && (r_idx_s2 == i[IDX_W-1:0])) begin
        ent_match_q[i] <= r_final;
      end else if (ar_tracked_s2 && (ar_idx_s2 == i[IDX_W-1:0])) begin
        ent_match_q[i] <= ar_match;
      end else if (w_entry_s2 && !w_shares_aw && (w_idx_s2 == i[IDX_W-1:0])) begin
        ent_match_q[i] <= w_flags | w_match_raw;
      end else if (aw_tracked_s2 && (aw_idx_s2 == i[IDX_W-1:0])) begin
        ent_match_q[i] <= aw_match | (w_shares_aw ? w_match_raw : {F{1'b0}});
      end
    end
  end

  // new matches per filter
  always @* begin : match_count_sum
    integer f;
    for (f = 0; f < F; f = f + 1) begin
      match_count[f*COUNT_MATCH_W+:COUNT_MATCH_W] =
          {{(COUNT_MATCH_W - 1) {1'b0}}, aw_match[f]} + {{(COUNT_MATCH_W - 1) {1'b0}}, ar_match[f]}
          + {{(COUNT_MATCH_W - 1) {1'b0}}, w_new[f]} + {{(COUNT_MATCH_W - 1) {1'b0}}, r_new[f]};
    end
  end

  // traced transactions: opened, closed and untracked
  reg [F-1:0] trace_en;

  always @* begin : trace_enables
    integer f;
    for (f = 0; f < F; f = f + 1) begin
      trace_en[f] = cfg_filter[f*ND_FLT_W+ND_FLT_TRACE_EN];
    end
  end

  wire aw_traced = aw_tracked_s2 & (|((aw_match | (w_shares_aw ? w_match_raw : {F{1'b0}})) & trace_en));
  wire w_traced = w_entry_s2 & ~w_shares_aw & (|(w_match_raw & trace_en)) & ~(|(w_flags & trace_en));
  wire ar_traced = ar_tracked_s2 & (|(ar_match & trace_en));
  wire r_traced = r_entry_s2 & (|(r_match_raw & trace_en)) & ~(|(r_flags & trace_en));
  wire b_closed = b_tracked_s2 & (|(b_flags & trace_en));
  wire r_closed = r_entry_s2 & r_done_s2 & (|(r_final & trace_en));
  wire aw_lost = aw_valid_s2 & ~aw_tracked_s2 & (|(aw_match & trace_en));
  wire ar_lost = ar_valid_s2 & ~ar_tracked_s2 & (|(ar_match & trace_en));

  assign traced_open = {aw_traced, w_traced, ar_traced, r_traced};
  assign traced_close = {b_closed, r_closed};
  assign untracked_lost = {aw_lost, ar_lost};

endmodule
