// Port monitor front end. Every handshake is registered in cycle 0, looked up
// in the outstanding table with its beat address in cycle 1 and compared
// against the four filters in cycle 2, so every match and completion leaves
// three cycles after its handshake. Tracking lives in the functional domain
// and runs with debug disabled or in reset, and entries allocated before the
// last debug reset only pair their responses.

module nd_port_monitor #(
    parameter integer NUM_OUTSTANDING = 32,
    parameter integer WAHEAD_BEATS = 256
) (
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    fn_rst_n_clk,
    aw_valid,
    aw_ready,
    aw_id,
    aw_addr,
    aw_len,
    aw_size,
    aw_burst,
    aw_prot,
    w_valid,
    w_ready,
    w_data,
    w_last,
    b_valid,
    b_ready,
    b_id,
    b_resp,
    ar_valid,
    ar_ready,
    ar_id,
    ar_addr,
    ar_len,
    ar_size,
    ar_burst,
    ar_prot,
    r_valid,
    r_ready,
    r_id,
    r_data,
    r_resp,
    r_last,
    ts_time,
    dbg_en,
    sec_dbg_en,
    cfg_filter,
    mon_match_count,
    mon_beat,
    mon_cplw_valid,
    mon_cplw,
    mon_cplr_valid,
    mon_cplr,
    mon_untracked_lost,
    mon_fnrst_lost_valid,
    mon_fnrst_lost_count,
    mon_untracked_count,
    mon_idle,
    ni_capture,
    ni_index,
    ni_list_id,
    ni_change,
    ni_captured,
    ni_w_nonsecure
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer F = ND_NUM_FILTERS;
  localparam integer T = ND_TIME_W;
  localparam integer COUNT_MATCH_W = 3;
  localparam integer LOST_W = 7;

  // A completion keeps its entry for two cycles after its handshake, and up to
  // one read and one write complete per cycle, so six spares keep a port with
  // NUM_OUTSTANDING open transactions fully tracked.
  localparam integer SPARE_ENTRIES = 6;
  localparam integer ENTRIES = NUM_OUTSTANDING + SPARE_ENTRIES;
  localparam integer IDX_W = $clog2(ENTRIES);

  // A target port can have every initiator's 32 transactions open at once.
  // Untracked counts per ID, in the W order and of early bursts keep two bits
  // of margin above that, and the count of all untracked ones open keeps four.
  localparam integer MAX_OPEN = ND_NUM_INITIATORS * 32;
  localparam integer UNTR_W = $clog2(MAX_OPEN) + 2;
  localparam integer OPEN_W = $clog2(MAX_OPEN) + 4;
  localparam integer EARLY_BURSTS = 4;
  localparam integer POS_W = $clog2(WAHEAD_BEATS);
  localparam integer CNT_W = POS_W + 1;

  // owner of a W beat
  localparam [1:0] W_NONE = 2'd0;
  localparam [1:0] W_ENTRY = 2'd1;
  localparam [1:0] W_EARLY = 2'd2;

  input wire clk;
  input wire dbg_rst_n;
  input wire dbg_rst_n_clk;
  input wire fn_rst_n_clk;

  // port, after the shell
  input wire aw_valid;
  input wire aw_ready;
  input wire [ND_ID_W-1:0] aw_id;
  input wire [ND_ADDR_W-1:0] aw_addr;
  input wire [ND_LEN_W-1:0] aw_len;
  input wire [ND_SIZE_W-1:0] aw_size;
  input wire [ND_BURST_W-1:0] aw_burst;
  input wire [ND_PROT_W-1:0] aw_prot;
  input wire w_valid;
  input wire w_ready;
  input wire [ND_DATA_W-1:0] w_data;
  input wire w_last;
  input wire b_valid;
  input wire b_ready;
  input wire [ND_ID_W-1:0] b_id;
  input wire [ND_RESP_W-1:0] b_resp;
  input wire ar_valid;
  input wire ar_ready;
  input wire [ND_ID_W-1:0] ar_id;
  input wire [ND_ADDR_W-1:0] ar_addr;
  input wire [ND_LEN_W-1:0] ar_len;
  input wire [ND_SIZE_W-1:0] ar_size;
  input wire [ND_BURST_W-1:0] ar_burst;
  input wire [ND_PROT_W-1:0] ar_prot;
  input wire r_valid;
  input wire r_ready;
  input wire [ND_ID_W-1:0] r_id;
  input wire [ND_DATA_W-1:0] r_data;
  input wire [ND_RESP_W-1:0] r_resp;
  input wire r_last;
  input wire [T-1:0] ts_time;

  // configuration
  input wire dbg_en;
  input wire sec_dbg_en;
  input wire [F*ND_FLT_W-1:0] cfg_filter;

  // events, three cycles after the handshake
  output reg [F*COUNT_MATCH_W-1:0] mon_match_count;
  output reg mon_beat;
  output reg mon_cplw_valid;
  output reg [ND_CPL_W-1:0] mon_cplw;
  output reg mon_cplr_valid;
  output reg [ND_CPL_W-1:0] mon_cplr;

  // accounting
  output reg [1:0] mon_untracked_lost;
  output reg mon_fnrst_lost_valid;
  output reg [LOST_W-1:0] mon_fnrst_lost_count;
  output reg [31:0] mon_untracked_count;
  output wire mon_idle;

  // network interface read-out
  input wire ni_capture;
  input wire [5:0] ni_index;
  input wire [ND_ID_W-1:0] ni_list_id;
  output reg [31:0] ni_change;
  output reg [ND_NI_CAP_W-1:0] ni_captured;
  output reg ni_w_nonsecure;

  // --------------------------------------------------------------------------
  // Cycle 0 capture

  reg aw_valid_s1;
  reg w_valid_s1;
  reg b_valid_s1;
  reg ar_valid_s1;
  reg r_valid_s1;
  reg dbg_en_s1;
  reg sec_en_s1;
  reg track_live_q;
  reg [ND_ID_W-1:0] aw_id_s1;
  reg [ND_ADDR_W-1:0] aw_addr_s1;
  reg [ND_LEN_W-1:0] aw_len_s1;
  reg [ND_SIZE_W-1:0] aw_size_s1;
  reg [ND_BURST_W-1:0] aw_burst_s1;
  reg [ND_PROT_W-1:0] aw_prot_s1;
  reg [ND_DATA_W-1:0] w_data_s1;
  reg w_last_s1;
  reg [ND_ID_W-1:0] b_id_s1;
  reg [ND_RESP_W-1:0] b_resp_s1;
  reg [ND_ID_W-1:0] ar_id_s1;
  reg [ND_ADDR_W-1:0] ar_addr_s1;
  reg [ND_LEN_W-1:0] ar_len_s1;
  reg [ND_SIZE_W-1:0] ar_size_s1;
  reg [ND_BURST_W-1:0] ar_burst_s1;
  reg [ND_PROT_W-1:0] ar_prot_s1;
  reg [ND_ID_W-1:0] r_id_s1;
  reg [ND_DATA_W-1:0] r_data_s1;
  reg [ND_RESP_W-1:0] r_resp_s1;
  reg r_last_s1;
  reg [T-1:0] time_s1;

  // Tracking resets on the clocked net, so its clear lands just after a clock
  // edge and every debug-domain flop that samples the pipeline sees a timed path.
  always @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      aw_valid_s1  <= 1'b0;
      w_valid_s1   <= 1'b0;
      b_valid_s1   <= 1'b0;
      ar_valid_s1  <= 1'b0;
      r_valid_s1   <= 1'b0;
      dbg_en_s1    <= 1'b0;
      sec_en_s1    <= 1'b0;
      w_last_s1    <= 1'b0;
      r_last_s1    <= 1'b0;
      track_live_q <= 1'b0;
    end else begin
      aw_valid_s1  <= aw_valid & aw_ready;
      w_valid_s1   <= w_valid & w_ready;
      b_valid_s1   <= b_valid & b_ready;
      ar_valid_s1  <= ar_valid & ar_ready;
      r_valid_s1   <= r_valid & r_ready;
      dbg_en_s1    <= dbg_en;
      sec_en_s1    <= sec_dbg_en;
      w_last_s1    <= w_last;
      r_last_s1    <= r_last;
      track_live_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    aw_id_s1 <= aw_id;
    aw_addr_s1 <= aw_addr;
    aw_len_s1 <= aw_len;
    aw_size_s1 <= aw_size;
    aw_burst_s1 <= aw_burst;
    aw_prot_s1 <= aw_prot;
    w_data_s1 <= w_data;
    b_id_s1 <= b_id;
    b_resp_s1 <= b_resp;
    ar_id_s1 <= ar_id;
    ar_addr_s1 <= ar_addr;
    ar_len_s1 <= ar_len;
    ar_size_s1 <= ar_size;
    ar_burst_s1 <= ar_burst;
    ar_prot_s1 <= ar_prot;
    r_id_s1 <= r_id;
    r_data_s1 <= r_data;
    r_resp_s1 <= r_resp;
    time_s1 <= ts_time;
  end

  // --------------------------------------------------------------------------
  // Cycle 1

  // early-write buffer, stage 1 side
  wire early_pending;
  wire early_claim_drop;
  wire early_claim_open;
  wire [CNT_W-1:0] early_head_count;
  wire [POS_W-1:0] early_head_start;
  wire [ND_DATA_W-1:0] early_head_first;
  wire early_beat_stored;
  wire [POS_W-1:0] early_beat_pos;
  wire early_idle;

  // table lookup
  wire aw_claim;
  wire aw_alloc;
  wire aw_early;
  wire [IDX_W-1:0] aw_idx;
  wire ar_alloc;
  wire [IDX_W-1:0] ar_idx;
  wire w_entry;
  wire w_early;
  wire [IDX_W-1:0] w_idx;
  wire [ND_ADDR_W-1:0] w_beat_addr;
  wire [ND_ID_W-1:0] w_cmd_id;
  wire [ND_PROT_W-1:0] w_cmd_prot;
  wire b_entry;
  wire [IDX_W-1:0] b_idx;
  wire r_entry;
  wire [IDX_W-1:0] r_idx;
  wire [ND_LEN_W-1:0] r_beat;
  wire [ND_ADDR_W-1:0] r_beat_addr;
  wire [ND_ADDR_W-1:0] r_cmd_addr;
  wire [ND_LEN_W-1:0] r_cmd_len;
  wire [ND_SIZE_W-1:0] r_cmd_size;
  wire [ND_BURST_W-1:0] r_cmd_burst;
  wire [ND_PROT_W-1:0] r_cmd_prot;

  // entry fields of this cycle's completions
  wire [ND_ADDR_W-1:0] b_ent_addr;
  wire [ND_LEN_W-1:0] b_ent_len;
  wire [ND_SIZE_W-1:0] b_ent_size;
  wire [ND_BURST_W-1:0] b_ent_burst;
  wire [ND_PROT_W-1:0] b_ent_prot;
  wire [ND_DATA_W-1:0] b_ent_data;
  wire [T-1:0] b_ent_issue;
  wire [ND_DATA_W-1:0] r_ent_data;
  wire [T-1:0] r_ent_issue;
  wire b_ent_new;
  wire r_ent_new;
  wire w_ent_new;
  wire alloc_old;
  wire table_idle;
  wire [8*32-1:0] ni_entry_words;
  wire ni_table_w_nonsecure;
  wire [CNT_W-1:0] early_beats_held;

  // --------------------------------------------------------------------------
  // Cycle 1 to cycle 2

  reg aw_valid_s2;
  reg aw_tracked_s2;
  reg [IDX_W-1:0] aw_idx_s2;
  reg aw_early_s2;
  reg [POS_W-1:0] aw_early_start_s2;
  reg [CNT_W-1:0] aw_early_count_s2;
  reg ar_valid_s2;
  reg ar_tracked_s2;
  reg [IDX_W-1:0] ar_idx_s2;
  reg [1:0] w_owner_s2;
  reg [IDX_W-1:0] w_idx_s2;
  reg [POS_W-1:0] w_pos_s2;
  reg w_any_s2;
  reg b_valid_s2;
  reg b_tracked_s2;
  reg [IDX_W-1:0] b_idx_s2;
  reg [ND_ID_W-1:0] b_id_s2;
  reg [ND_RESP_W-1:0] b_resp_s2;
  reg r_any_s2;
  reg r_entry_s2;
  reg r_done_s2;
  reg [IDX_W-1:0] r_idx_s2;
  reg [ND_DATA_W-1:0] r_data_s2;
  reg [ND_ID_W-1:0] r_id_s2;
  reg [ND_ADDR_W-1:0] r_cmd_addr_s2;
  reg [ND_LEN_W-1:0] r_len_s2;
  reg [ND_SIZE_W-1:0] r_size_s2;
  reg [ND_BURST_W-1:0] r_burst_s2;
  reg [ND_PROT_W-1:0] r_prot_s2;
  reg [ND_RESP_W-1:0] r_resp_s2;
  reg [ND_LEN_W-1:0] r_beat_s2;
  reg dbg_en_s2;
  reg sec_en_s2;
  reg alloc_old_s2;
  reg [T-1:0] time_s2;

  always @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      aw_valid_s2 <= 1'b0;
      aw_tracked_s2 <= 1'b0;
      aw_early_s2 <= 1'b0;
      ar_valid_s2 <= 1'b0;
      ar_tracked_s2 <= 1'b0;
      w_owner_s2 <= W_NONE;
      w_any_s2 <= 1'b0;
      b_valid_s2 <= 1'b0;
      b_tracked_s2 <= 1'b0;
      r_any_s2 <= 1'b0;
      r_entry_s2 <= 1'b0;
      r_done_s2 <= 1'b0;
      dbg_en_s2 <= 1'b0;
      sec_en_s2 <= 1'b0;
      alloc_old_s2 <= 1'b0;
    end else begin
      aw_valid_s2 <= aw_valid_s1;
      aw_tracked_s2 <= aw_alloc;
      aw_early_s2 <= aw_early;
      ar_valid_s2 <= ar_valid_s1;
      ar_tracked_s2 <= ar_alloc;
      w_owner_s2 <= w_entry ? W_ENTRY : ((w_early && early_beat_stored) ? W_EARLY : W_NONE);
      w_any_s2 <= w_valid_s1;
      b_valid_s2 <= b_valid_s1;
      b_tracked_s2 <= b_entry;
      r_any_s2 <= r_valid_s1;
      r_entry_s2 <= r_entry;
      r_done_s2 <= r_valid_s1 & r_last_s1;
      dbg_en_s2 <= dbg_en_s1;
      sec_en_s2 <= sec_en_s1;
      alloc_old_s2 <= alloc_old;
    end
  end

  always @(posedge clk) begin
    aw_idx_s2 <= aw_idx;
    aw_early_start_s2 <= early_head_start;
    aw_early_count_s2 <= early_head_count;
    ar_idx_s2 <= ar_idx;
    w_idx_s2 <= w_idx;
    w_pos_s2 <= early_beat_pos;
    b_idx_s2 <= b_idx;
    b_id_s2 <= b_id_s1;
    b_resp_s2 <= b_resp_s1;
    r_idx_s2 <= r_idx;
    r_data_s2 <= r_data_s1;
    r_id_s2 <= r_id_s1;
    r_cmd_addr_s2 <= r_cmd_addr;
    r_len_s2 <= r_cmd_len;
    r_size_s2 <= r_cmd_size;
    r_burst_s2 <= r_cmd_burst;
    r_prot_s2 <= r_cmd_prot;
    r_resp_s2 <= r_resp_s1;
    r_beat_s2 <= r_beat;
    time_s2 <= time_s1;
  end

  // --------------------------------------------------------------------------
  // Outstanding table

  nd_port_monitor_table #(
      .ENTRIES     (ENTRIES),
      .UNTR_W      (UNTR_W),
      .OPEN_W      (OPEN_W),
      .WAHEAD_BEATS(WAHEAD_BEATS)
  ) u_table (
      .clk             (clk),
      .fn_rst_n_clk    (fn_rst_n_clk),
      .dbg_rst_n_clk   (dbg_rst_n_clk),
      .aw_valid_s1     (aw_valid_s1),
      .aw_id_s1        (aw_id_s1),
      .aw_addr_s1      (aw_addr_s1),
      .aw_len_s1       (aw_len_s1),
      .aw_size_s1      (aw_size_s1),
      .aw_burst_s1     (aw_burst_s1),
      .aw_prot_s1      (aw_prot_s1),
      .w_valid_s1      (w_valid_s1),
      .w_data_s1       (w_data_s1),
      .w_last_s1       (w_last_s1),
      .b_valid_s1      (b_valid_s1),
      .b_id_s1         (b_id_s1),
      .ar_valid_s1     (ar_valid_s1),
      .ar_id_s1        (ar_id_s1),
      .ar_addr_s1      (ar_addr_s1),
      .ar_len_s1       (ar_len_s1),
      .ar_size_s1      (ar_size_s1),
      .ar_burst_s1     (ar_burst_s1),
      .ar_prot_s1      (ar_prot_s1),
      .r_valid_s1      (r_valid_s1),
      .r_id_s1         (r_id_s1),
      .r_data_s1       (r_data_s1),
      .r_last_s1       (r_last_s1),
      .time_s1         (time_s1),
      .early_pending   (early_pending),
      .early_claim_drop(early_claim_drop),
      .early_claim_open(early_claim_open),
      .early_head_count(early_head_count),
      .early_head_first(early_head_first),
      .aw_claim        (aw_claim),
      .aw_alloc        (aw_alloc),
      .aw_early        (aw_early),
      .aw_idx          (aw_idx),
      .ar_alloc        (ar_alloc),
      .ar_idx          (ar_idx),
      .w_entry         (w_entry),
      .w_early         (w_early),
      .w_idx           (w_idx),
      .w_beat_addr     (w_beat_addr),
      .w_cmd_id        (w_cmd_id),
      .w_cmd_prot      (w_cmd_prot),
      .b_entry         (b_entry),
      .b_idx           (b_idx),
      .r_entry         (r_entry),
      .r_idx           (r_idx),
      .r_beat          (r_beat),
      .r_beat_addr     (r_beat_addr),
      .r_cmd_addr      (r_cmd_addr),
      .r_cmd_len       (r_cmd_len),
      .r_cmd_size      (r_cmd_size),
      .r_cmd_burst     (r_cmd_burst),
      .r_cmd_prot      (r_cmd_prot),
      .b_tracked_s2    (b_tracked_s2),
      .b_idx_s2        (b_idx_s2),
      .r_entry_s2      (r_entry_s2),
      .r_done_s2       (r_done_s2),
      .r_idx_s2        (r_idx_s2),
      .w_idx_s2        (w_idx_s2),
      .b_ent_addr      (b_ent_addr),
      .b_ent_len       (b_ent_len),
      .b_ent_size      (b_ent_size),
      .b_ent_burst     (b_ent_burst),
      .b_ent_prot      (b_ent_prot),
      .b_ent_data      (b_ent_data),
      .b_ent_issue     (b_ent_issue),
      .r_ent_data      (r_ent_data),
      .r_ent_issue     (r_ent_issue),
      .b_ent_new       (b_ent_new),
      .r_ent_new       (r_ent_new),
      .w_ent_new       (w_ent_new),
      .alloc_old       (alloc_old),
      .table_idle      (table_idle),
      .ni_index        (ni_index),
      .ni_list_id      (ni_list_id),
      .ni_entry_words  (ni_entry_words),
      .ni_w_nonsecure  (ni_table_w_nonsecure)
  );

  // --------------------------------------------------------------------------
  // Filters, cycles 1 and 2

  wire [F-1:0] early_hit;
  wire w_entry_s2 = (w_owner_s2 == W_ENTRY);

  // Entries from before the last debug reset stay in the table until their
  // responses pair, but their beats match nothing and their completions are
  // reported as untracked.
  wire w_report_s2 = w_entry_s2 & w_ent_new;
  wire r_report_s2 = r_entry_s2 & r_ent_new;
  wire b_report_s2 = b_tracked_s2 & b_ent_new;

  wire [F-1:0] aw_first_valid_s2;
  wire [F*ND_LEN_W-1:0] aw_first_lo_s2;
  wire [F*ND_LEN_W-1:0] aw_first_hi_s2;
  wire [F-1:0] aw_second_valid_s2;
  wire [F*ND_LEN_W-1:0] aw_second_lo_s2;
  wire [F*ND_LEN_W-1:0] aw_second_hi_s2;
  wire [F-1:0] w_data_match;
  wire [F*COUNT_MATCH_W-1:0] match_count;
  wire [F-1:0] b_flags;
  wire [F-1:0] r_final;
  wire [3:0] traced_open;
  wire [1:0] traced_close;
  wire [1:0] untracked_lost;

  nd_port_monitor_match #(
      .ENTRIES(ENTRIES)
  ) u_match (
      .clk               (clk),
      .cfg_filter        (cfg_filter),
      .aw_addr_s1        (aw_addr_s1),
      .aw_len_s1         (aw_len_s1),
      .aw_size_s1        (aw_size_s1),
      .aw_burst_s1       (aw_burst_s1),
      .ar_addr_s1        (ar_addr_s1),
      .ar_len_s1         (ar_len_s1),
      .ar_size_s1        (ar_size_s1),
      .ar_burst_s1       (ar_burst_s1),
      .aw_id_s1          (aw_id_s1),
      .aw_prot_s1        (aw_prot_s1),
      .ar_id_s1          (ar_id_s1),
      .ar_prot_s1        (ar_prot_s1),
      .w_beat_addr       (w_beat_addr),
      .w_data_s1         (w_data_s1),
      .w_cmd_id          (w_cmd_id),
      .w_cmd_prot        (w_cmd_prot),
      .r_beat_addr       (r_beat_addr),
      .aw_first_valid_s2 (aw_first_valid_s2),
      .aw_first_lo_s2    (aw_first_lo_s2),
      .aw_first_hi_s2    (aw_first_hi_s2),
      .aw_second_valid_s2(aw_second_valid_s2),
      .aw_second_lo_s2   (aw_second_lo_s2),
      .aw_second_hi_s2   (aw_second_hi_s2),
      .dbg_en_s2         (dbg_en_s2),
      .sec_en_s2         (sec_en_s2),
      .aw_valid_s2       (aw_valid_s2),
      .aw_tracked_s2     (aw_tracked_s2),
      .aw_idx_s2         (aw_idx_s2),
      .aw_early_hit      (early_hit & {F{aw_early_s2}}),
      .ar_valid_s2       (ar_valid_s2),
      .ar_tracked_s2     (ar_tracked_s2),
      .ar_idx_s2         (ar_idx_s2),
      .w_entry_s2        (w_report_s2),
      .w_idx_s2          (w_idx_s2),
      .r_entry_s2        (r_report_s2),
      .r_done_s2         (r_done_s2),
      .r_idx_s2          (r_idx_s2),
      .r_data_s2         (r_data_s2),
      .r_id_s2           (r_id_s2),
      .r_prot_s2         (r_prot_s2),
      .b_tracked_s2      (b_report_s2),
      .b_idx_s2          (b_idx_s2),
      .w_data_match      (w_data_match),
      .match_count       (match_count),
      .b_flags           (b_flags),
      .r_final           (r_final),
      .traced_open       (traced_open),
      .traced_close      (traced_close),
      .untracked_lost    (untracked_lost)
  );

  nd_port_monitor_early #(
      .WAHEAD_BEATS(WAHEAD_BEATS),
      .NUM_BURSTS  (EARLY_BURSTS),
      .COUNT_W     (UNTR_W)
  ) u_early (
      .clk              (clk),
      .fn_rst_n_clk     (fn_rst_n_clk),
      .claim            (aw_claim),
      .beat_valid       (w_early),
      .beat_data        (w_data_s1),
      .beat_last        (w_last_s1),
      .early_pending    (early_pending),
      .claim_drop       (early_claim_drop),
      .claim_open       (early_claim_open),
      .head_count       (early_head_count),
      .head_start       (early_head_start),
      .head_first       (early_head_first),
      .beat_stored      (early_beat_stored),
      .beat_pos         (early_beat_pos),
      .match_valid      (w_owner_s2 == W_EARLY),
      .match_pos        (w_pos_s2),
      .match_bits       (w_data_match),
      .eval_start       (aw_early_start_s2),
      .eval_count       (aw_early_count_s2),
      .eval_first_valid (aw_first_valid_s2),
      .eval_first_lo    (aw_first_lo_s2),
      .eval_first_hi    (aw_first_hi_s2),
      .eval_second_valid(aw_second_valid_s2),
      .eval_second_lo   (aw_second_lo_s2),
      .eval_second_hi   (aw_second_hi_s2),
      .eval_hit         (early_hit),
      .early_idle       (early_idle),
      .beats_held       (early_beats_held)
  );

  // completion bundles
  reg [ND_CPL_W-1:0] cplw;
  reg [ND_CPL_W-1:0] cplr;

  always @* begin
    cplw = {ND_CPL_W{1'b0}};
    cplw[ND_CPL_TRACKED] = b_report_s2;
    cplw[ND_CPL_WRITE] = 1'b1;
    cplw[ND_CPL_ID_LSB+:ND_ID_W] = b_id_s2;
    cplw[ND_CPL_RESP_LSB+:ND_RESP_W] = b_resp_s2;
    if (b_report_s2) begin
      cplw[ND_CPL_SECURE] = ~b_ent_prot[ND_PROT_NONSECURE_BIT];
      cplw[ND_CPL_DATA_VALID] = 1'b1;
      cplw[ND_CPL_MATCH_LSB+:F] = b_flags;
      cplw[ND_CPL_LEN_LSB+:ND_LEN_W] = b_ent_len;
      cplw[ND_CPL_SIZE_LSB+:ND_SIZE_W] = b_ent_size;
      cplw[ND_CPL_BURST_LSB+:ND_BURST_W] = b_ent_burst;
      cplw[ND_CPL_PROT_LSB+:ND_PROT_W] = b_ent_prot;
      cplw[ND_CPL_ADDR_LSB+:ND_ADDR_W] = b_ent_addr;
      cplw[ND_CPL_DATA_LSB+:ND_DATA_W] = b_ent_data;
      cplw[ND_CPL_ISSUE_LSB+:T] = b_ent_issue;
      cplw[ND_CPL_DONE_LSB+:T] = time_s2;
    end

    cplr = {ND_CPL_W{1'b0}};
    cplr[ND_CPL_TRACKED] = r_report_s2;
    cplr[ND_CPL_ID_LSB+:ND_ID_W] = r_id_s2;
    cplr[ND_CPL_RESP_LSB+:ND_RESP_W] = r_resp_s2;
    if (r_report_s2) begin
      cplr[ND_CPL_SECURE] = ~r_prot_s2[ND_PROT_NONSECURE_BIT];
      cplr[ND_CPL_DATA_VALID] = 1'b1;
      cplr[ND_CPL_MATCH_LSB+:F] = r_final;
      cplr[ND_CPL_LEN_LSB+:ND_LEN_W] = r_len_s2;
      cplr[ND_CPL_SIZE_LSB+:ND_SIZE_W] = r_size_s2;
      cplr[ND_CPL_BURST_LSB+:ND_BURST_W] = r_burst_s2;
      cplr[ND_CPL_PROT_LSB+:ND_PROT_W] = r_prot_s2;
      cplr[ND_CPL_ADDR_LSB+:ND_ADDR_W] = r_cmd_addr_s2;
      cplr[ND_CPL_DATA_LSB+:ND_DATA_W] = (r_beat_s2 == {ND_LEN_W{1'b0}}) ? r_data_s2 : r_ent_data;
      cplr[ND_CPL_ISSUE_LSB+:T] = r_ent_issue;
      cplr[ND_CPL_DONE_LSB+:T] = time_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs, debug domain

  wire [1:0] untracked_now = {1'b0, aw_valid_s2 & ~aw_tracked_s2} + {1'b0, ar_valid_s2 & ~ar_tracked_s2};

  // Traced opens and closes are counted a cycle late, because the close flags come out of the
  // table read. The count taken at a functional reset adds the cycle still pending. A command
  // allocated old (in the debug reset's window) belongs to the session that the debug reset
  // ended, whose open losses are already settled, so its open never counts in the new session.
  localparam integer TRACED_R = 0;
  localparam integer TRACED_AR = 1;
  localparam integer TRACED_W = 2;
  localparam integer TRACED_AW = 3;
  reg [LOST_W-1:0] lost_open_q;
  reg [3:0] lost_opened_q;
  reg [1:0] lost_closed_q;
  wire [2:0] lost_inc = {2'd0, lost_opened_q[0]} + {2'd0, lost_opened_q[1]} + {2'd0, lost_opened_q[2]}
      + {2'd0, lost_opened_q[3]};
  wire [1:0] lost_dec = {1'b0, lost_closed_q[0]} + {1'b0, lost_closed_q[1]};
  wire [LOST_W-1:0] lost_sum = lost_open_q + {{(LOST_W - 3) {1'b0}}, lost_inc};
  wire [LOST_W-1:0] lost_less = {{(LOST_W - 2) {1'b0}}, lost_dec};
  wire [LOST_W-1:0] lost_now = (lost_sum > lost_less) ? lost_sum - lost_less : {LOST_W{1'b0}};
  wire [32:0] untracked_sum = {1'b0, mon_untracked_count} + {31'd0, untracked_now};

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      mon_match_count <= {(F * COUNT_MATCH_W) {1'b0}};
      mon_beat <= 1'b0;
      mon_cplw_valid <= 1'b0;
      mon_cplw <= {ND_CPL_W{1'b0}};
      mon_cplr_valid <= 1'b0;
      mon_cplr <= {ND_CPL_W{1'b0}};
      mon_untracked_lost <= 2'd0;
      mon_fnrst_lost_valid <= 1'b0;
      mon_fnrst_lost_count <= {LOST_W{1'b0}};
      mon_untracked_count <= 32'd0;
      lost_open_q <= {LOST_W{1'b0}};
      lost_opened_q <= 4'd0;
      lost_closed_q <= 2'd0;
    end else begin
      mon_match_count <= match_count;
      mon_beat <= dbg_en_s2 & (w_any_s2 | r_any_s2);
      mon_cplw_valid <= dbg_en_s2 & b_valid_s2;
      mon_cplw <= cplw;
      mon_cplr_valid <= dbg_en_s2 & r_any_s2 & r_done_s2;
      mon_cplr <= cplr;
      mon_untracked_lost <= {1'b0, untracked_lost[1]} + {1'b0, untracked_lost[0]};
      mon_untracked_count <= untracked_sum[32] ? 32'hFFFF_FFFF : untracked_sum[31:0];

      // A functional reset ends every open transaction without a completion,
      // so the traced ones are reported once as lost and the count restarts.
      // The count watches a tracking flop rather than the reset net, so it is
      // taken at the first edge after the clear and the net drives reset pins only.
      mon_fnrst_lost_valid <= 1'b0;
      lost_opened_q[TRACED_AW] <= traced_open[TRACED_AW] & ~alloc_old_s2;
      lost_opened_q[TRACED_W] <= traced_open[TRACED_W];
      lost_opened_q[TRACED_AR] <= traced_open[TRACED_AR] & ~alloc_old_s2;
      lost_opened_q[TRACED_R] <= traced_open[TRACED_R];
      lost_closed_q <= traced_close;
      if (!track_live_q) begin
        if (lost_now != {LOST_W{1'b0}}) begin
          mon_fnrst_lost_valid <= 1'b1;
          mon_fnrst_lost_count <= lost_now;
        end
        lost_open_q <= {LOST_W{1'b0}};
      end else begin
        lost_open_q <= lost_now;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Network interface read-out, debug domain

  // The count follows the input stage, so it moves with the same handshakes
  // as the table, and once at the edge that sees tracking cleared.
  reg ni_track_seen_q;
  wire ni_handshake = aw_valid_s1 | w_valid_s1 | b_valid_s1 | ar_valid_s1 | r_valid_s1;
  wire ni_cleared = ni_track_seen_q & ~track_live_q;
  wire [31:0] ni_open_word = ni_entry_words[ND_NI_WORD_OPEN*32-32+:32]
      | ({{(32 - CNT_W) {1'b0}}, early_beats_held} << ND_NI_EARLY_LSB);

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ni_track_seen_q <= 1'b0;
      ni_change <= 32'd0;
      ni_captured <= {ND_NI_CAP_W{1'b0}};
      ni_w_nonsecure <= 1'b0;
    end else begin
      ni_track_seen_q <= track_live_q;
      ni_change <= ni_change + {31'd0, ni_handshake} + {31'd0, ni_cleared};
      if (ni_capture) begin
        ni_captured <= {
          ni_entry_words[8*32-1:ND_NI_WORD_OPEN*32],
          ni_open_word,
          ni_entry_words[ND_NI_WORD_OPEN*32-33:0],
          ni_change
        };
        ni_w_nonsecure <= ni_table_w_nonsecure;
      end
    end
  end

  // idle: nothing open, nothing in flight
  assign mon_idle = table_idle & early_idle
      & ~(aw_valid_s1 | w_valid_s1 | b_valid_s1 | ar_valid_s1 | r_valid_s1)
      & ~(aw_valid_s2 | w_any_s2 | b_valid_s2 | ar_valid_s2 | r_any_s2)
      & ~(mon_cplw_valid | mon_cplr_valid | mon_beat);

endmodule
