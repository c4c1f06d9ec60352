// Outstanding table of the port monitor. In cycle 1 AW and AR take a free
// entry, a W beat goes to the oldest write still owed data, R and B go to the
// oldest entry of their ID, and the beat address is formed from the entry.
// The monitor's cycle 2 completion frees the entry. Commands that find no room
// are counted per ID and in the W order, so later responses still find their owner.

module nd_port_monitor_table #(
    parameter integer ENTRIES = 38,
    parameter integer UNTR_W = 10,
    parameter integer OPEN_W = 12,
    parameter integer WAHEAD_BEATS = 256
) (
    clk,
    fn_rst_n_clk,
    dbg_rst_n_clk,
    aw_valid_s1,
    aw_id_s1,
    aw_addr_s1,
    aw_len_s1,
    aw_size_s1,
    aw_burst_s1,
    aw_prot_s1,
    w_valid_s1,
    w_data_s1,
    w_last_s1,
    b_valid_s1,
    b_id_s1,
    ar_valid_s1,
    ar_id_s1,
    ar_addr_s1,
    ar_len_s1,
    ar_size_s1,
    ar_burst_s1,
    ar_prot_s1,
    r_valid_s1,
    r_id_s1,
    r_data_s1,
    r_last_s1,
    time_s1,
    early_pending,
    early_claim_drop,
    early_claim_open,
    early_head_count,
    early_head_first,
    aw_claim,
    aw_alloc,
    aw_early,
    aw_idx,
    ar_alloc,
    ar_idx,
    w_entry,
    w_early,
    w_idx,
    w_beat_addr,
    w_cmd_id,
    w_cmd_prot,
    b_entry,
    b_idx,
    r_entry,
    r_idx,
    r_beat,
    r_beat_addr,
    r_cmd_addr,
    r_cmd_len,
    r_cmd_size,
    r_cmd_burst,
    r_cmd_prot,
    b_tracked_s2,
    b_idx_s2,
    r_entry_s2,
    r_done_s2,
    r_idx_s2,
    w_idx_s2,
    b_ent_addr,
    b_ent_len,
    b_ent_size,
    b_ent_burst,
    b_ent_prot,
    b_ent_data,
    b_ent_issue,
    r_ent_data,
    r_ent_issue,
    b_ent_new,
    r_ent_new,
    w_ent_new,
    alloc_old,
    table_idle,
    ni_index,
    ni_list_id,
    ni_entry_words,
    ni_w_nonsecure
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer T = ND_TIME_W;
  localparam integer IDX_W = $clog2(ENTRIES);
  localparam integer NUM_IDS = 1 << ND_ID_W;
  localparam integer POS_W = $clog2(WAHEAD_BEATS);
  localparam integer CNT_W = POS_W + 1;

  input wire clk;
  input wire fn_rst_n_clk;
  input wire dbg_rst_n_clk;

  // cycle 1 handshakes
  input wire aw_valid_s1;
  input wire [ND_ID_W-1:0] aw_id_s1;
  input wire [ND_ADDR_W-1:0] aw_addr_s1;
  input wire [ND_LEN_W-1:0] aw_len_s1;
  input wire [ND_SIZE_W-1:0] aw_size_s1;
  input wire [ND_BURST_W-1:0] aw_burst_s1;
  input wire [ND_PROT_W-1:0] aw_prot_s1;
  input wire w_valid_s1;
  input wire [ND_DATA_W-1:0] w_data_s1;
  input wire w_last_s1;
  input wire b_valid_s1;
  input wire [ND_ID_W-1:0] b_id_s1;
  input wire ar_valid_s1;
  input wire [ND_ID_W-1:0] ar_id_s1;
  input wire [ND_ADDR_W-1:0] ar_addr_s1;
  input wire [ND_LEN_W-1:0] ar_len_s1;
  input wire [ND_SIZE_W-1:0] ar_size_s1;
  input wire [ND_BURST_W-1:0] ar_burst_s1;
  input wire [ND_PROT_W-1:0] ar_prot_s1;
  input wire r_valid_s1;
  input wire [ND_ID_W-1:0] r_id_s1;
  input wire [ND_DATA_W-1:0] r_data_s1;
  input wire r_last_s1;
  input wire [T-1:0] time_s1;

  // early-write buffer, head burst
  input wire early_pending;
  input wire early_claim_drop;
  input wire early_claim_open;
  input wire [CNT_W-1:0] early_head_count;
  input wire [ND_DATA_W-1:0] early_head_first;

  // cycle 1 outcome
  output wire aw_claim;
  output wire aw_alloc;
  output wire aw_early;
  output wire [IDX_W-1:0] aw_idx;
  output wire ar_alloc;
  output wire [IDX_W-1:0] ar_idx;
  output wire w_entry;
  output wire w_early;
  output wire [IDX_W-1:0] w_idx;
  output wire [ND_ADDR_W-1:0] w_beat_addr;
  output wire [ND_ID_W-1:0] w_cmd_id;
  output wire [ND_PROT_W-1:0] w_cmd_prot;
  output wire b_entry;
  output wire [IDX_W-1:0] b_idx;
  output wire r_entry;
  output wire [IDX_W-1:0] r_idx;
  output wire [ND_LEN_W-1:0] r_beat;
  output wire [ND_ADDR_W-1:0] r_beat_addr;
  output wire [ND_ADDR_W-1:0] r_cmd_addr;
  output wire [ND_LEN_W-1:0] r_cmd_len;
  output wire [ND_SIZE_W-1:0] r_cmd_size;
  output wire [ND_BURST_W-1:0] r_cmd_burst;
  output wire [ND_PROT_W-1:0] r_cmd_prot;

  // cycle 2 completions
  input wire b_tracked_s2;
  input wire [IDX_W-1:0] b_idx_s2;
  input wire r_entry_s2;
  input wire r_done_s2;
  input wire [IDX_W-1:0] r_idx_s2;
  input wire [IDX_W-1:0] w_idx_s2;
  output wire [ND_ADDR_W-1:0] b_ent_addr;
  output wire [ND_LEN_W-1:0] b_ent_len;
  output wire [ND_SIZE_W-1:0] b_ent_size;
  output wire [ND_BURST_W-1:0] b_ent_burst;
  output wire [ND_PROT_W-1:0] b_ent_prot;
  output wire [ND_DATA_W-1:0] b_ent_data;
  output wire [T-1:0] b_ent_issue;
  output wire [ND_DATA_W-1:0] r_ent_data;
  output wire [T-1:0] r_ent_issue;
  output wire b_ent_new;
  output wire r_ent_new;
  output wire w_ent_new;
  output wire alloc_old;

  output wire table_idle;

  // read-out selection, from the table flops only
  input wire [5:0] ni_index;
  input wire [ND_ID_W-1:0] ni_list_id;
  output wire [8*32-1:0] ni_entry_words;
  output wire ni_w_nonsecure;

  // entry fields
  reg [ENTRIES-1:0] busy_q;
  reg [ND_ADDR_W-1:0] ent_addr_q[0:ENTRIES-1];
  reg [ND_LEN_W-1:0] ent_len_q[0:ENTRIES-1];
  reg [ND_SIZE_W-1:0] ent_size_q[0:ENTRIES-1];
  reg [ND_BURST_W-1:0] ent_burst_q[0:ENTRIES-1];
  reg [ND_PROT_W-1:0] ent_prot_q[0:ENTRIES-1];
  reg [ND_ID_W-1:0] ent_id_q[0:ENTRIES-1];
  reg [T-1:0] ent_issue_q[0:ENTRIES-1];
  reg [ND_DATA_W-1:0] ent_data_q[0:ENTRIES-1];
  reg [ND_LEN_W-1:0] ent_beat_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_new_q;
  reg [ENTRIES-1:0] ent_write_q;
  reg [ENTRIES-1:0] ent_wdone_q;

  // same-ID order: per-ID lists of reads and of writes
  reg [IDX_W-1:0] ent_next_id_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_linked_q;
  reg [UNTR_W-1:0] ent_ahead_id_q[0:ENTRIES-1];
  reg [NUM_IDS-1:0] rd_busy_q;
  reg [IDX_W-1:0] rd_head_q[0:NUM_IDS-1];
  reg [IDX_W-1:0] rd_tail_q[0:NUM_IDS-1];
  reg [UNTR_W-1:0] rd_untr_q[0:NUM_IDS-1];
  reg [NUM_IDS-1:0] wr_busy_q;
  reg [IDX_W-1:0] wr_head_q[0:NUM_IDS-1];
  reg [IDX_W-1:0] wr_tail_q[0:NUM_IDS-1];
  reg [UNTR_W-1:0] wr_untr_q[0:NUM_IDS-1];

  // W order: list of writes still owed data
  reg [IDX_W-1:0] ent_next_w_q[0:ENTRIES-1];
  reg [UNTR_W-1:0] ent_ahead_w_q[0:ENTRIES-1];
  reg wo_busy_q;
  reg [IDX_W-1:0] wo_head_q;
  reg [IDX_W-1:0] wo_tail_q;
  reg [UNTR_W-1:0] wo_untr_q;

  reg [OPEN_W-1:0] untr_open_q;

  // free entries, AW from the bottom and AR from the top
  reg aw_free;
  reg [IDX_W-1:0] aw_free_idx;
  reg ar_free;
  reg [IDX_W-1:0] ar_free_idx;

  always @* begin : free_search
    integer i;
    aw_free = 1'b0;
    aw_free_idx = {IDX_W{1'b0}};
    ar_free = 1'b0;
    ar_free_idx = {IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!busy_q[i]) begin
        aw_free = 1'b1;
        aw_free_idx = i[IDX_W-1:0];
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (!busy_q[i]) begin
        ar_free = 1'b1;
        ar_free_idx = i[IDX_W-1:0];
      end
    end
  end

  // early beat count as a beat index, for any buffer size
  wire [ND_LEN_W-1:0] early_head_beats;

  generate
    if (CNT_W > ND_LEN_W) begin : g_count_narrow
      assign early_head_beats = early_head_count[ND_LEN_W-1:0];
    end else if (CNT_W == ND_LEN_W) begin : g_count_same
      assign early_head_beats = early_head_count;
    end else begin : g_count_wide
      assign early_head_beats = {{(ND_LEN_W - CNT_W) {1'b0}}, early_head_count};
    end
  endgenerate

  // ---- AW: claim early data, allocate, W order
  assign aw_claim = aw_valid_s1 & early_pending;
  assign aw_alloc = aw_valid_s1 & aw_free & ~(aw_claim & early_claim_drop);
  wire aw_untracked = aw_valid_s1 & ~aw_alloc;
  wire aw_owes_data = ~aw_claim | early_claim_open;
  wire aw_wo_add = aw_alloc & aw_owes_data;
  wire aw_wo_untr = aw_untracked & aw_owes_data;
  wire [ND_LEN_W-1:0] aw_first_beat = aw_claim ? early_head_beats : {ND_LEN_W{1'b0}};
  assign aw_early = aw_alloc & aw_claim & (early_head_count != {CNT_W{1'b0}});
  assign aw_idx   = aw_free_idx;

  // ---- AR: allocate
  assign ar_alloc = ar_valid_s1 & ar_free & ~(aw_alloc & (ar_free_idx == aw_free_idx));
  wire ar_untracked = ar_valid_s1 & ~ar_alloc;
  assign ar_idx = ar_free_idx;

  // ---- W order after this cycle's AW
  wire wo_busy_a = wo_busy_q | aw_wo_add;
  wire head_is_new = ~wo_busy_q;
  wire [IDX_W-1:0] wo_head_a = wo_busy_q ? wo_head_q : aw_idx;
  wire [IDX_W-1:0] wo_tail_a = aw_wo_add ? aw_idx : wo_tail_q;
  wire [UNTR_W-1:0] aw_ahead_w = aw_claim ? {UNTR_W{1'b0}} : wo_untr_q;
  wire [UNTR_W-1:0] wo_untr_a = aw_wo_add ? {UNTR_W{1'b0}} : wo_untr_q + {{(UNTR_W - 1) {1'b0}}, aw_wo_untr};
  wire [UNTR_W-1:0] head_ahead_w = head_is_new ? aw_ahead_w : ent_ahead_w_q[wo_head_q];
  // the head's next pointer may be written by this cycle's AW
  wire [IDX_W-1:0] head_next_w = (aw_wo_add && wo_busy_q && (wo_head_q == wo_tail_q)) ? aw_idx : ent_next_w_q[wo_head_q];

  // ---- W: owner
  assign w_entry = w_valid_s1 & wo_busy_a & (head_ahead_w == {UNTR_W{1'b0}});
  wire w_untr_head = w_valid_s1 & wo_busy_a & (head_ahead_w != {UNTR_W{1'b0}});
  wire w_untr_tail = w_valid_s1 & ~wo_busy_a & (wo_untr_a != {UNTR_W{1'b0}});
  assign w_early = w_valid_s1 & ~wo_busy_a & (wo_untr_a == {UNTR_W{1'b0}});
  assign w_idx   = wo_head_a;
  wire w_from_aw = head_is_new;
  wire [ND_LEN_W-1:0] w_beat = w_from_aw ? aw_first_beat : ent_beat_q[w_idx];
  wire w_pop = w_entry & w_last_s1;

  wire [ND_ADDR_W-1:0] w_cmd_addr = w_from_aw ? aw_addr_s1 : ent_addr_q[w_idx];
  wire [ND_LEN_W-1:0] w_cmd_len = w_from_aw ? aw_len_s1 : ent_len_q[w_idx];
  wire [ND_SIZE_W-1:0] w_cmd_size = w_from_aw ? aw_size_s1 : ent_size_q[w_idx];
  wire [ND_BURST_W-1:0] w_cmd_burst = w_from_aw ? aw_burst_s1 : ent_burst_q[w_idx];
  assign w_cmd_prot = w_from_aw ? aw_prot_s1 : ent_prot_q[w_idx];
  assign w_cmd_id   = w_from_aw ? aw_id_s1 : ent_id_q[w_idx];

  // ---- R: oldest read of this ID, untracked ones ahead of it first
  wire r_list = rd_busy_q[r_id_s1];
  assign r_idx = rd_head_q[r_id_s1];
  wire [UNTR_W-1:0] r_ahead = ent_ahead_id_q[r_idx];
  wire [UNTR_W-1:0] r_untr = rd_untr_q[r_id_s1];
  assign r_entry = r_valid_s1 & r_list & (r_ahead == {UNTR_W{1'b0}});
  wire r_untr_head = r_valid_s1 & r_list & (r_ahead != {UNTR_W{1'b0}});
  wire r_untr_tail = r_valid_s1 & ~r_list & (r_untr != {UNTR_W{1'b0}});
  wire r_pop = r_entry & r_last_s1;
  assign r_beat = ent_beat_q[r_idx];

  // read once here and carried to the completion
  assign r_cmd_addr = ent_addr_q[r_idx];
  assign r_cmd_len = ent_len_q[r_idx];
  assign r_cmd_size = ent_size_q[r_idx];
  assign r_cmd_burst = ent_burst_q[r_idx];
  assign r_cmd_prot = ent_prot_q[r_idx];

  // ---- B: oldest write of this ID
  wire b_list = wr_busy_q[b_id_s1];
  assign b_idx = wr_head_q[b_id_s1];
  wire [UNTR_W-1:0] b_ahead = ent_ahead_id_q[b_idx];
  wire [UNTR_W-1:0] b_untr = wr_untr_q[b_id_s1];
  assign b_entry = b_valid_s1 & b_list & (b_ahead == {UNTR_W{1'b0}});
  wire b_untr_head = b_valid_s1 & b_list & (b_ahead != {UNTR_W{1'b0}});
  wire b_untr_tail = b_valid_s1 & ~b_list & (b_untr != {UNTR_W{1'b0}});

  // per-ID lists after this cycle's response, before this cycle's command
  wire rd_same = r_valid_s1 & (r_id_s1 == ar_id_s1);
  // An entry is linked once a younger command of its ID joins behind it, so
  // a popped head leaves its list busy only when it was linked.
  wire rd_busy_r = r_pop ? ent_linked_q[r_idx] : r_list;
  wire [IDX_W-1:0] rd_head_r = r_pop ? ent_next_id_q[r_idx] : r_idx;
  wire [UNTR_W-1:0] rd_untr_r = r_untr - {{(UNTR_W - 1) {1'b0}}, r_untr_tail & r_last_s1};
  wire ar_list = rd_same ? rd_busy_r : rd_busy_q[ar_id_s1];
  wire [IDX_W-1:0] ar_tail = rd_tail_q[ar_id_s1];
  wire [UNTR_W-1:0] ar_untr = rd_same ? rd_untr_r : rd_untr_q[ar_id_s1];

  wire wr_same = b_valid_s1 & (b_id_s1 == aw_id_s1);
  wire wr_busy_b = b_entry ? ent_linked_q[b_idx] : b_list;
  wire [IDX_W-1:0] wr_head_b = b_entry ? ent_next_id_q[b_idx] : b_idx;
  wire [UNTR_W-1:0] wr_untr_b = b_untr - {{(UNTR_W - 1) {1'b0}}, b_untr_tail};
  wire aw_list = wr_same ? wr_busy_b : wr_busy_q[aw_id_s1];
  wire [IDX_W-1:0] aw_tail = wr_tail_q[aw_id_s1];
  wire [UNTR_W-1:0] aw_untr = wr_same ? wr_untr_b : wr_untr_q[aw_id_s1];

  // ---- beat addresses
  nd_port_monitor_addr u_w_addr (
      .cmd_addr  (w_cmd_addr),
      .cmd_len   (w_cmd_len),
      .cmd_size  (w_cmd_size),
      .cmd_burst (w_cmd_burst),
      .beat_index(w_beat),
      .beat_addr (w_beat_addr)
  );

  nd_port_monitor_addr u_r_addr (
      .cmd_addr  (r_cmd_addr),
      .cmd_len   (r_cmd_len),
      .cmd_size  (r_cmd_size),
      .cmd_burst (r_cmd_burst),
      .beat_index(r_beat),
      .beat_addr (r_beat_addr)
  );

  // ---- table state update
  // Every element below takes the last write of the cycle from a per-element
  // priority chain. Indexed writes to these reset arrays would become one
  // bitwise mux per port on every bit.
  always @(posedge clk or negedge fn_rst_n_clk) begin : id_list_regs
    integer i;
    if (!fn_rst_n_clk) begin
      rd_busy_q <= {NUM_IDS{1'b0}};
      wr_busy_q <= {NUM_IDS{1'b0}};
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        rd_head_q[i] <= {IDX_W{1'b0}};
        rd_tail_q[i] <= {IDX_W{1'b0}};
        rd_untr_q[i] <= {UNTR_W{1'b0}};
        wr_head_q[i] <= {IDX_W{1'b0}};
        wr_tail_q[i] <= {IDX_W{1'b0}};
        wr_untr_q[i] <= {UNTR_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_IDS; i = i + 1) begin
        // Reads: the new command goes after the response. A command that
        // joins a list leaves its head as the response of the cycle left it.
        if (ar_alloc && (ar_id_s1 == i[ND_ID_W-1:0])) begin
          rd_busy_q[i] <= 1'b1;
          rd_tail_q[i] <= ar_idx;
        end else if (r_valid_s1 && (r_id_s1 == i[ND_ID_W-1:0])) begin
          rd_busy_q[i] <= rd_busy_r;
        end
        if (ar_alloc && !ar_list && (ar_id_s1 == i[ND_ID_W-1:0])) begin
          rd_head_q[i] <= ar_idx;
        end else if (r_valid_s1 && (r_id_s1 == i[ND_ID_W-1:0])) begin
          rd_head_q[i] <= rd_head_r;
        end
        if (ar_valid_s1 && (ar_id_s1 == i[ND_ID_W-1:0])) begin
          rd_untr_q[i] <= ar_alloc ? {UNTR_W{1'b0}} : ar_untr + 1'b1;
        end else if (r_valid_s1 && (r_id_s1 == i[ND_ID_W-1:0])) begin
          rd_untr_q[i] <= rd_untr_r;
        end

        // writes: the same order
        if (aw_alloc && (aw_id_s1 == i[ND_ID_W-1:0])) begin
          wr_busy_q[i] <= 1'b1;
          wr_tail_q[i] <= aw_idx;
        end else if (b_valid_s1 && (b_id_s1 == i[ND_ID_W-1:0])) begin
          wr_busy_q[i] <= wr_busy_b;
        end
        if (aw_alloc && !aw_list && (aw_id_s1 == i[ND_ID_W-1:0])) begin
          wr_head_q[i] <= aw_idx;
        end else if (b_valid_s1 && (b_id_s1 == i[ND_ID_W-1:0])) begin
          wr_head_q[i] <= wr_head_b;
        end
        if (aw_valid_s1 && (aw_id_s1 == i[ND_ID_W-1:0])) begin
          wr_untr_q[i] <= aw_alloc ? {UNTR_W{1'b0}} : aw_untr + 1'b1;
        end else if (b_valid_s1 && (b_id_s1 == i[ND_ID_W-1:0])) begin
          wr_untr_q[i] <= wr_untr_b;
        end
      end
    end
  end

  // entry links and counts
  always @(posedge clk or negedge fn_rst_n_clk) begin : entry_link_regs
    integer i;
    if (!fn_rst_n_clk) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_next_id_q[i] <= {IDX_W{1'b0}};
        ent_linked_q[i] <= 1'b0;
        ent_ahead_id_q[i] <= {UNTR_W{1'b0}};
        ent_next_w_q[i] <= {IDX_W{1'b0}};
        ent_ahead_w_q[i] <= {UNTR_W{1'b0}};
        ent_beat_q[i] <= {ND_LEN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        // a read entry and a write entry are never the same
        if (aw_alloc && aw_list && (aw_tail == i[IDX_W-1:0])) begin
          ent_next_id_q[i] <= aw_idx;
          ent_linked_q[i]  <= 1'b1;
        end else if (ar_alloc && ar_list && (ar_tail == i[IDX_W-1:0])) begin
          ent_next_id_q[i] <= ar_idx;
          ent_linked_q[i]  <= 1'b1;
        end else if ((aw_alloc && (aw_idx == i[IDX_W-1:0])) || (ar_alloc && (ar_idx == i[IDX_W-1:0]))) begin
          ent_linked_q[i] <= 1'b0;
        end

        if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
          ent_ahead_id_q[i] <= aw_untr;
        end else if (b_untr_head && (b_idx == i[IDX_W-1:0])) begin
          ent_ahead_id_q[i] <= b_ahead - 1'b1;
        end else if (ar_alloc && (ar_idx == i[IDX_W-1:0])) begin
          ent_ahead_id_q[i] <= ar_untr;
        end else if (r_untr_head && r_last_s1 && (r_idx == i[IDX_W-1:0])) begin
          ent_ahead_id_q[i] <= r_ahead - 1'b1;
        end

        // W order link behind the youngest write owed data
        if (aw_wo_add && wo_busy_q && (wo_tail_q == i[IDX_W-1:0])) begin
          ent_next_w_q[i] <= aw_idx;
        end

        if (w_untr_head && w_last_s1 && (w_idx == i[IDX_W-1:0])) begin
          ent_ahead_w_q[i] <= head_ahead_w - 1'b1;
        end else if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
          ent_ahead_w_q[i] <= aw_ahead_w;
        end

        if (w_entry && (w_idx == i[IDX_W-1:0])) begin
          ent_beat_q[i] <= w_beat + 1'b1;
        end else if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
          ent_beat_q[i] <= aw_first_beat;
        end else if (ar_alloc && (ar_idx == i[IDX_W-1:0])) begin
          ent_beat_q[i] <= {ND_LEN_W{1'b0}};
        end else if (r_entry && (r_idx == i[IDX_W-1:0])) begin
          ent_beat_q[i] <= r_beat + 1'b1;
        end
      end
    end
  end

  // W order and untracked transactions still open
  always @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      wo_busy_q   <= 1'b0;
      wo_head_q   <= {IDX_W{1'b0}};
      wo_tail_q   <= {IDX_W{1'b0}};
      wo_untr_q   <= {UNTR_W{1'b0}};
      untr_open_q <= {OPEN_W{1'b0}};
    end else begin
      wo_busy_q <= w_pop ? (wo_head_a != wo_tail_a) : wo_busy_a;
      wo_head_q <= (w_pop && !head_is_new) ? head_next_w : wo_head_a;
      wo_tail_q <= wo_tail_a;
      wo_untr_q <= wo_untr_a - {{(UNTR_W - 1) {1'b0}}, w_untr_tail & w_last_s1};
      untr_open_q <= untr_open_q
          + {{(OPEN_W - 1) {1'b0}}, aw_untracked} + {{(OPEN_W - 1) {1'b0}}, ar_untracked}
          - {{(OPEN_W - 1) {1'b0}}, b_untr_head | b_untr_tail}
          - {{(OPEN_W - 1) {1'b0}}, (r_untr_head | r_untr_tail) & r_last_s1};
    end
  end

  // An AW claims early data only while no older write owes W beats, and a W
  // beat of its own burst is then past beat 0. The early first beat and a W
  // first beat therefore never meet in one cycle and share one write.
  wire first_write = aw_early | (w_entry & (w_beat == {ND_LEN_W{1'b0}}));
  wire [IDX_W-1:0] first_idx = aw_early ? aw_idx : w_idx;
  wire [ND_DATA_W-1:0] first_data = aw_early ? early_head_first : w_data_s1;
  wire r_first_write = r_entry & (r_beat == {ND_LEN_W{1'b0}});

  // command fields and first data beat
  always @(posedge clk) begin : entry_field_regs
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
        ent_addr_q[i] <= aw_addr_s1;
        ent_len_q[i] <= aw_len_s1;
        ent_size_q[i] <= aw_size_s1;
        ent_burst_q[i] <= aw_burst_s1;
        ent_prot_q[i] <= aw_prot_s1;
        ent_id_q[i] <= aw_id_s1;
      end else if (ar_alloc && (ar_idx == i[IDX_W-1:0])) begin
        ent_addr_q[i] <= ar_addr_s1;
        ent_len_q[i] <= ar_len_s1;
        ent_size_q[i] <= ar_size_s1;
        ent_burst_q[i] <= ar_burst_s1;
        ent_prot_q[i] <= ar_prot_s1;
        ent_id_q[i] <= ar_id_s1;
      end

      if ((aw_alloc && (aw_idx == i[IDX_W-1:0])) || (ar_alloc && (ar_idx == i[IDX_W-1:0]))) begin
        ent_issue_q[i] <= time_s1;
      end

      // a read entry is never a write entry
      if (first_write && (first_idx == i[IDX_W-1:0])) begin
        ent_data_q[i] <= first_data;
      end else if (r_first_write && (r_idx == i[IDX_W-1:0])) begin
        ent_data_q[i] <= r_data_s1;
      end
    end
  end

  // an entry frees once its completion has left the compare stage
  always @(posedge clk or negedge fn_rst_n_clk) begin : busy_regs
    integer i;
    if (!fn_rst_n_clk) begin
      busy_q <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if ((aw_alloc && (aw_idx == i[IDX_W-1:0])) || (ar_alloc && (ar_idx == i[IDX_W-1:0]))) begin
          busy_q[i] <= 1'b1;
        end else if ((b_tracked_s2 && (b_idx_s2 == i[IDX_W-1:0]))
                     || (r_entry_s2 && r_done_s2 && (r_idx_s2 == i[IDX_W-1:0]))) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // direction and data-complete flags for the read-out
  always @(posedge clk or negedge fn_rst_n_clk) begin : write_flag_regs
    integer i;
    if (!fn_rst_n_clk) begin
      ent_write_q <= {ENTRIES{1'b0}};
      ent_wdone_q <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
          ent_write_q[i] <= 1'b1;
        end else if (ar_alloc && (ar_idx == i[IDX_W-1:0])) begin
          ent_write_q[i] <= 1'b0;
        end

        // the WLAST of a write taken with its own AW lands after the allocation
        if (w_pop && (w_idx == i[IDX_W-1:0])) begin
          ent_wdone_q[i] <= 1'b1;
        end else if (aw_alloc && (aw_idx == i[IDX_W-1:0])) begin
          ent_wdone_q[i] <= ~aw_owes_data;
        end else if (ar_alloc && (ar_idx == i[IDX_W-1:0])) begin
          ent_wdone_q[i] <= 1'b0;
        end
      end
    end
  end

  // Entries allocated since the last debug reset. The flags are cleared at
  // the first edge that samples the reset. A command is allocated two edges
  // after its handshake, so one allocated while the clocked net is low or at
  // the edge after it rises (handshakes in cycles 0 to L+1) is old too: its
  // ISSUE time is from the old time base or was taken while the time base was
  // held at 0. The first command with a true ISSUE time comes in cycle L+2.
  reg dbg_rst_prev_q;
  wire session_clear;
  assign session_clear = dbg_rst_prev_q & ~dbg_rst_n_clk;
  assign alloc_old = ~(dbg_rst_prev_q & dbg_rst_n_clk);

  always @(posedge clk or negedge fn_rst_n_clk) begin : new_flag_regs
    integer i;
    if (!fn_rst_n_clk) begin
      dbg_rst_prev_q <= 1'b0;
      ent_new_q <= {ENTRIES{1'b0}};
    end else begin
      dbg_rst_prev_q <= dbg_rst_n_clk;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if ((aw_alloc && (aw_idx == i[IDX_W-1:0])) || (ar_alloc && (ar_idx == i[IDX_W-1:0]))) begin
          ent_new_q[i] <= ~alloc_old;
        end else if (session_clear) begin
          ent_new_q[i] <= 1'b0;
        end
      end
    end
  end

  // ---- completion fields
  assign b_ent_addr  = ent_addr_q[b_idx_s2];
  assign b_ent_len   = ent_len_q[b_idx_s2];
  assign b_ent_size  = ent_size_q[b_idx_s2];
  assign b_ent_burst = ent_burst_q[b_idx_s2];
  assign b_ent_prot  = ent_prot_q[b_idx_s2];
  assign b_ent_data  = ent_data_q[b_idx_s2];
  assign b_ent_issue = ent_issue_q[b_idx_s2];
  assign r_ent_data  = ent_data_q[r_idx_s2];
  assign r_ent_issue = ent_issue_q[r_idx_s2];

  // Read in the compare stage, where the entry is still held, so a beat or
  // response in flight across the clearing edge sees the cleared flag.
  assign b_ent_new   = ent_new_q[b_idx_s2];
  assign r_ent_new   = ent_new_q[r_idx_s2];
  assign w_ent_new   = ent_new_q[w_idx_s2];

  assign table_idle  = ~(|busy_q) & (untr_open_q == {OPEN_W{1'b0}}) & (wo_untr_q == {UNTR_W{1'b0}});

  // ---- read-out selection
  // An entry whose completion is in the compare stage is still busy for one
  // more cycle, so it is shown as closed to match the lists, which already
  // moved on.
  reg [ENTRIES-1:0] ni_closing;
  reg [5:0] ni_reads;
  reg [5:0] ni_writes;

  always @* begin : ni_counts
    integer i;
    ni_closing = {ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if ((b_tracked_s2 && (b_idx_s2 == i[IDX_W-1:0])) || (r_entry_s2 && r_done_s2 && (r_idx_s2 == i[IDX_W-1:0]))) begin
        ni_closing[i] = 1'b1;
      end
    end
    ni_reads  = 6'd0;
    ni_writes = 6'd0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ni_reads  = ni_reads + {5'd0, busy_q[i] & ~ni_closing[i] & ~ent_write_q[i]};
      ni_writes = ni_writes + {5'd0, busy_q[i] & ~ni_closing[i] & ent_write_q[i]};
    end
  end

  wire ni_in_range = ({26'd0, ni_index} < ENTRIES);
  wire [IDX_W-1:0] ni_sel = ni_in_range ? ni_index[IDX_W-1:0] : {IDX_W{1'b0}};
  wire ni_valid = ni_in_range & busy_q[ni_sel] & ~ni_closing[ni_sel];
  wire ni_write = ent_write_q[ni_sel];
  wire ni_owes_data = ni_write & ~ent_wdone_q[ni_sel];
  wire ni_next_w_valid = ni_owes_data & (wo_tail_q != ni_sel);

  wire [31:0] ni_ctrl_word = {
    ent_len_q[ni_sel],
    2'd0,
    ent_id_q[ni_sel],
    1'b0,
    ent_size_q[ni_sel],
    2'd0,
    ent_burst_q[ni_sel],
    1'b0,
    ent_prot_q[ni_sel],
    ni_write & ent_wdone_q[ni_sel],
    ~ent_new_q[ni_sel],
    ni_write,
    1'b1
  };

  // indices as six-bit fields
  function [5:0] index6;
    input [IDX_W-1:0] value;
    begin
      index6 = 6'd0;
      index6[IDX_W-1:0] = value;
    end
  endfunction

  wire [31:0] ni_issue_hi = {{(64 - T) {1'b0}}, ent_issue_q[ni_sel][T-1:32]};

  wire [31:0] ni_links_word = {
    8'd0,
    ni_next_w_valid,
    1'b0,
    ni_next_w_valid ? index6(ent_next_w_q[ni_sel]) : 6'd0,
    ent_linked_q[ni_sel],
    1'b0,
    ent_linked_q[ni_sel] ? index6(ent_next_id_q[ni_sel]) : 6'd0,
    ent_beat_q[ni_sel]
  };

  wire [31:0] ni_open_word = {18'd0, ni_writes, 2'd0, ni_reads};
  wire [31:0] ni_untr_word = {{(32 - OPEN_W) {1'b0}}, untr_open_q};

  wire [31:0] ni_heads_word = {
    8'd0,
    wo_busy_q,
    1'b0,
    wo_busy_q ? index6(wo_head_q) : 6'd0,
    wr_busy_q[ni_list_id],
    1'b0,
    wr_busy_q[ni_list_id] ? index6(wr_head_q[ni_list_id]) : 6'd0,
    rd_busy_q[ni_list_id],
    1'b0,
    rd_busy_q[ni_list_id] ? index6(rd_head_q[ni_list_id]) : 6'd0
  };

  // a closed entry shows nothing of its last owner
  assign ni_entry_words = {
    ni_heads_word,
    ni_untr_word,
    ni_open_word,
    ni_valid ? ni_links_word : 32'd0,
    ni_valid ? ni_issue_hi : 32'd0,
    ni_valid ? ent_issue_q[ni_sel][31:0] : 32'd0,
    ni_valid ? ent_addr_q[ni_sel] : 32'd0,
    ni_valid ? ni_ctrl_word : 32'd0
  };

  // A W beat upstream belongs to the head of the W order unless untracked
  // writes are ahead of it or a W handshake still has to reach the lists.
  assign ni_w_nonsecure = wo_busy_q & (ent_ahead_w_q[wo_head_q] == {UNTR_W{1'b0}})
      & ent_prot_q[wo_head_q][ND_PROT_NONSECURE_BIT] & ~w_valid_s1;

endmodule
