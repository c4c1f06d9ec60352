// Write data that arrives ahead of its AW. Each early beat keeps only its
// per-filter data compare in a circular buffer, and each early burst keeps a
// descriptor with its first data beat. The AW that claims a burst gets its
// beats summarised per filter in its own compare stage from index intervals.
// Bursts that find no descriptor or no buffer space are dropped, and their
// AWs go untracked.

module nd_port_monitor_early #(
    parameter integer WAHEAD_BEATS = 256,
    parameter integer NUM_BURSTS = 4,
    parameter integer COUNT_W = 10
) (
    clk,
    fn_rst_n_clk,
    claim,
    beat_valid,
    beat_data,
    beat_last,
    early_pending,
    claim_drop,
    claim_open,
    head_count,
    head_start,
    head_first,
    beat_stored,
    beat_pos,
    match_valid,
    match_pos,
    match_bits,
    eval_start,
    eval_count,
    eval_first_valid,
    eval_first_lo,
    eval_first_hi,
    eval_second_valid,
    eval_second_lo,
    eval_second_hi,
    eval_hit,
    early_idle,
    beats_held
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer F = ND_NUM_FILTERS;
  localparam integer POS_W = $clog2(WAHEAD_BEATS);
  localparam integer CNT_W = POS_W + 1;
  localparam integer SLOT_W = $clog2(NUM_BURSTS);
  localparam integer SLOTS_W = SLOT_W + 1;
  localparam integer LOW_W = POS_W / 2;
  localparam integer HIGH_W = POS_W - LOW_W;
  localparam integer BLOCK_BEATS = 1 << LOW_W;
  localparam integer BLOCKS = 1 << HIGH_W;

  input wire clk;
  input wire fn_rst_n_clk;

  // stage 1
  input wire claim;
  input wire beat_valid;
  input wire [ND_DATA_W-1:0] beat_data;
  input wire beat_last;
  output wire early_pending;
  output wire claim_drop;
  output wire claim_open;
  output wire [CNT_W-1:0] head_count;
  output wire [POS_W-1:0] head_start;
  output wire [ND_DATA_W-1:0] head_first;
  output reg beat_stored;
  output reg [POS_W-1:0] beat_pos;

  // stage 2
  input wire match_valid;
  input wire [POS_W-1:0] match_pos;
  input wire [F-1:0] match_bits;
  input wire [POS_W-1:0] eval_start;
  input wire [CNT_W-1:0] eval_count;
  input wire [F-1:0] eval_first_valid;
  input wire [F*ND_LEN_W-1:0] eval_first_lo;
  input wire [F*ND_LEN_W-1:0] eval_first_hi;
  input wire [F-1:0] eval_second_valid;
  input wire [F*ND_LEN_W-1:0] eval_second_lo;
  input wire [F*ND_LEN_W-1:0] eval_second_hi;
  output wire [F-1:0] eval_hit;

  output wire early_idle;
  output wire [CNT_W-1:0] beats_held;

  // burst descriptors
  reg [POS_W-1:0] desc_start_q[0:NUM_BURSTS-1];
  reg [CNT_W-1:0] desc_count_q[0:NUM_BURSTS-1];
  reg [ND_DATA_W-1:0] desc_first_q[0:NUM_BURSTS-1];
  reg [NUM_BURSTS-1:0] desc_dropped_q;
  reg [COUNT_W-1:0] desc_ahead_q[0:NUM_BURSTS-1];
  reg [SLOT_W-1:0] desc_head_q;
  reg [SLOTS_W-1:0] desc_used_q;

  // early bursts without a descriptor behind the youngest one
  reg [COUNT_W-1:0] tail_dropped_q;
  reg [COUNT_W-1:0] pending_q;
  reg open_q;
  reg open_stored_q;

  // beat buffer
  reg [POS_W-1:0] write_pos_q;
  reg [CNT_W-1:0] beats_used_q;
  reg [WAHEAD_BEATS-1:0] match_q[0:F-1];

  // claim by an AW
  wire head_valid = (desc_used_q != {SLOTS_W{1'b0}});
  wire head_ahead = head_valid & (desc_ahead_q[desc_head_q] != {COUNT_W{1'b0}});
  wire head_taken = head_valid & ~head_ahead;

  assign early_pending = (pending_q != {COUNT_W{1'b0}});
  assign claim_drop = ~head_taken | desc_dropped_q[desc_head_q];
  assign claim_open = open_q & (pending_q == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign head_count = head_taken ? desc_count_q[desc_head_q] : {CNT_W{1'b0}};
  assign head_start = desc_start_q[desc_head_q];
  assign head_first = desc_first_q[desc_head_q];
  assign early_idle = ~early_pending & ~open_q;
  assign beats_held = beats_used_q;

  reg [SLOT_W-1:0] head_nx;
  reg [SLOTS_W-1:0] used_nx;
  reg [COUNT_W-1:0] tail_dropped_nx;
  reg [COUNT_W-1:0] new_ahead;
  reg [COUNT_W-1:0] pending_nx;
  reg open_nx;
  reg open_stored_nx;
  reg [CNT_W-1:0] beats_freed;
  reg new_desc;
  reg grow_desc;
  reg drop_desc;
  reg [SLOT_W-1:0] beat_slot;
  wire buffer_space = (beats_used_q < WAHEAD_BEATS[CNT_W-1:0]);

  // Buffer space freed by a claim counts only from the next cycle, because the
  // claiming AW reads its beats' compare results one cycle later.
  always @* begin
    head_nx = desc_head_q;
    used_nx = desc_used_q;
    tail_dropped_nx = tail_dropped_q;
    new_ahead = tail_dropped_q;
    pending_nx = pending_q;
    open_nx = open_q;
    open_stored_nx = open_stored_q;
    beats_freed = {CNT_W{1'b0}};
    new_desc = 1'b0;
    grow_desc = 1'b0;
    drop_desc = 1'b0;
    beat_stored = 1'b0;
    beat_pos = write_pos_q;

    // claim the oldest early burst
    if (claim) begin
      pending_nx = pending_nx - 1'b1;
      if (head_taken) begin
        head_nx = desc_head_q + 1'b1;
        used_nx = desc_used_q - 1'b1;
        beats_freed = desc_count_q[desc_head_q];
      end else if (!head_valid) begin
        tail_dropped_nx = tail_dropped_q - 1'b1;
      end
      if (claim_open) begin
        open_nx = 1'b0;
        open_stored_nx = 1'b0;
      end
    end

    // append a beat
    beat_slot = head_nx + used_nx[SLOT_W-1:0];
    if (beat_valid) begin
      if (!open_nx) begin
        pending_nx = pending_nx + 1'b1;
        if ((used_nx < NUM_BURSTS[SLOTS_W-1:0]) && buffer_space) begin
          new_desc = 1'b1;
          beat_stored = 1'b1;
          open_stored_nx = 1'b1;
          // dropped bursts still ahead once this cycle's claim is taken
          new_ahead = tail_dropped_nx;
          tail_dropped_nx = {COUNT_W{1'b0}};
          used_nx = used_nx + 1'b1;
        end else begin
          tail_dropped_nx = tail_dropped_nx + 1'b1;
          open_stored_nx  = 1'b0;
        end
      end else if (open_stored_nx) begin
        beat_slot = head_nx + used_nx[SLOT_W-1:0] - 1'b1;
        if (!desc_dropped_q[beat_slot] && buffer_space) begin
          grow_desc   = 1'b1;
          beat_stored = 1'b1;
        end else begin
          drop_desc = 1'b1;
        end
      end
      open_nx = ~beat_last;
    end
  end

  // control state
  always @(posedge clk or negedge fn_rst_n_clk) begin : control_regs
    integer i;
    if (!fn_rst_n_clk) begin
      desc_head_q <= {SLOT_W{1'b0}};
      desc_used_q <= {SLOTS_W{1'b0}};
      desc_dropped_q <= {NUM_BURSTS{1'b0}};
      tail_dropped_q <= {COUNT_W{1'b0}};
      pending_q <= {COUNT_W{1'b0}};
      open_q <= 1'b0;
      open_stored_q <= 1'b0;
      write_pos_q <= {POS_W{1'b0}};
      beats_used_q <= {CNT_W{1'b0}};
      for (i = 0; i < NUM_BURSTS; i = i + 1) begin
        desc_ahead_q[i] <= {COUNT_W{1'b0}};
        desc_count_q[i] <= {CNT_W{1'b0}};
      end
    end else begin
      desc_head_q <= head_nx;
      desc_used_q <= used_nx;
      tail_dropped_q <= tail_dropped_nx;
      pending_q <= pending_nx;
      open_q <= open_nx;
      open_stored_q <= open_stored_nx;
      write_pos_q <= write_pos_q + {{(POS_W - 1) {1'b0}}, beat_stored};
      beats_used_q <= beats_used_q + {{(CNT_W - 1) {1'b0}}, beat_stored} - beats_freed;
      if (claim && head_ahead) begin
        desc_ahead_q[desc_head_q] <= desc_ahead_q[desc_head_q] - 1'b1;
      end
      if (new_desc) begin
        desc_ahead_q[beat_slot]   <= new_ahead;
        desc_count_q[beat_slot]   <= {{(CNT_W - 1) {1'b0}}, 1'b1};
        desc_dropped_q[beat_slot] <= 1'b0;
      end
      if (grow_desc) begin
        desc_count_q[beat_slot] <= desc_count_q[beat_slot] + 1'b1;
      end
      if (drop_desc) begin
        desc_dropped_q[beat_slot] <= 1'b1;
      end
    end
  end

  // descriptor payload
  always @(posedge clk) begin
    if (new_desc) begin
      desc_start_q[beat_slot] <= write_pos_q;
      desc_first_q[beat_slot] <= beat_data;
    end
  end

  // per-beat compare results, written in the beat's compare stage
  always @(posedge clk) begin : match_regs
    integer f;
    if (match_valid) begin
      for (f = 0; f < F; f = f + 1) begin
        match_q[f][match_pos] <= match_bits[f];
      end
    end
  end

  // Positions at or above a bound, built one bound bit at a time, so a mask
  // costs about two gates per position instead of a compare each.
  function [BLOCK_BEATS-1:0] offsets_from;
    input [LOW_W-1:0] bound;
    integer level;
    integer k;
    reg [BLOCK_BEATS-1:0] below;
    begin
      offsets_from = {BLOCK_BEATS{1'b0}};
      offsets_from[0] = 1'b1;
      for (level = 0; level < LOW_W; level = level + 1) begin
        below = offsets_from;
        for (k = 0; k < (2 << level); k = k + 1) begin
          if (k < (1 << level)) offsets_from[k] = ~bound[level] & below[k];
          else offsets_from[k] = ~bound[level] | below[k-(1<<level)];
        end
      end
    end
  endfunction

  function [BLOCKS-1:0] blocks_from;
    input [HIGH_W-1:0] bound;
    integer level;
    integer k;
    reg [BLOCKS-1:0] below;
    begin
      blocks_from = {BLOCKS{1'b0}};
      blocks_from[0] = 1'b1;
      for (level = 0; level < HIGH_W; level = level + 1) begin
        below = blocks_from;
        for (k = 0; k < (2 << level); k = k + 1) begin
          if (k < (1 << level)) blocks_from[k] = ~bound[level] & below[k];
          else blocks_from[k] = ~bound[level] | below[k-(1<<level)];
        end
      end
    end
  endfunction

  // k <= bound is the mirror image of (N - 1 - k) >= ~bound
  function [BLOCK_BEATS-1:0] offsets_to;
    input [LOW_W-1:0] bound;
    integer k;
    reg [BLOCK_BEATS-1:0] mirror;
    begin
      mirror = offsets_from(~bound);
      offsets_to = {BLOCK_BEATS{1'b0}};
      for (k = 0; k < BLOCK_BEATS; k = k + 1) offsets_to[k] = mirror[BLOCK_BEATS-1-k];
    end
  endfunction

  function [BLOCKS-1:0] blocks_above;
    input [HIGH_W-1:0] bound;
    integer k;
    reg [BLOCKS-1:0] mirror;
    begin
      mirror = blocks_from(~bound);
      blocks_above = {BLOCKS{1'b0}};
      for (k = 0; k < BLOCKS; k = k + 1) blocks_above[k] = ~mirror[BLOCKS-1-k];
    end
  endfunction

  // last early beat, one bit wider than a beat index for the clamp
  wire [ CNT_W-1:0] last_beat = eval_count - 1'b1;
  wire [ND_LEN_W:0] last_index;

  generate
    if (CNT_W > ND_LEN_W) begin : g_last_full
      assign last_index = last_beat;
    end else begin : g_last_short
      assign last_index = {{(ND_LEN_W + 1 - CNT_W) {1'b0}}, last_beat};
    end
  endgenerate

  // The ring is cut into blocks, and each block of a filter keeps the OR of
  // its match bits. An interval then reads out and masks only its two end
  // blocks, and the blocks between them count whole. With 256 beats in 16
  // blocks, positions 250 to 40 take block 15 from offset 10, block 2 up to
  // offset 8, and blocks 0 and 1 whole.
  wire [2*F-1:0] span_valid = {eval_second_valid, eval_first_valid};
  wire [2*F*ND_LEN_W-1:0] span_lo = {eval_second_lo, eval_first_lo};
  wire [2*F*ND_LEN_W-1:0] span_hi = {eval_second_hi, eval_first_hi};
  wire [2*F-1:0] span_hit;

  genvar gf;
  genvar gb;
  genvar gs;
  generate
    for (gf = 0; gf < F; gf = gf + 1) begin : g_filter
      wire [BLOCK_BEATS-1:0] word[0:BLOCKS-1];
      wire [BLOCKS-1:0] block_any;

      for (gb = 0; gb < BLOCKS; gb = gb + 1) begin : g_block
        assign word[gb] = match_q[gf][gb*BLOCK_BEATS+:BLOCK_BEATS];
        assign block_any[gb] = |word[gb];
      end

      for (gs = gf; gs < 2 * F; gs = gs + F) begin : g_span
        // beat interval clipped to the early beats, then ring positions
        wire [ND_LEN_W-1:0] lo_beat = span_lo[gs*ND_LEN_W+:ND_LEN_W];
        wire [ND_LEN_W-1:0] hi_given = span_hi[gs*ND_LEN_W+:ND_LEN_W];
        wire [ND_LEN_W-1:0] hi_beat = ({1'b0, hi_given} > last_index) ? last_index[ND_LEN_W-1:0] : hi_given;
        wire live = span_valid[gs] & (lo_beat <= hi_beat);
        wire [POS_W-1:0] first_pos = eval_start + lo_beat[POS_W-1:0];
        wire [POS_W-1:0] last_pos = eval_start + hi_beat[POS_W-1:0];
        wire wraps = (first_pos > last_pos);
        wire [HIGH_W-1:0] first_block = first_pos[POS_W-1:LOW_W];
        wire [HIGH_W-1:0] last_block = last_pos[POS_W-1:LOW_W];
        wire [LOW_W-1:0] first_offset = first_pos[LOW_W-1:0];
        wire [LOW_W-1:0] last_offset = last_pos[LOW_W-1:0];

        // end blocks, masked by offset
        wire one_block = ~wraps & (first_block == last_block);
        wire [BLOCK_BEATS-1:0] from_first = offsets_from(first_offset);
        wire [BLOCK_BEATS-1:0] to_last = offsets_to(last_offset);
        wire [BLOCK_BEATS-1:0] head_mask = one_block ? (from_first & to_last) : from_first;
        wire [BLOCK_BEATS-1:0] tail_mask = one_block ? (from_first & to_last) : to_last;

        // whole blocks between the end blocks
        wire [BLOCKS-1:0] above = blocks_above(first_block);
        wire [BLOCKS-1:0] below = ~blocks_from(last_block);
        wire [BLOCKS-1:0] inner = wraps ? (above | below) : (above & below);

        assign span_hit[gs] = live & ((|(word[first_block] & head_mask)) | (|(word[last_block] & tail_mask))
            | (|(block_any & inner)));
      end
    end
  endgenerate

  assign eval_hit = span_hit[F-1:0] | span_hit[2*F-1:F];

endmodule
