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
    fn_rst_n,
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
    early_idle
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

  input wire clk;
  input wire fn_rst_n;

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
  output reg [F-1:0] eval_hit;

  output wire early_idle;

  integer i;
  integer f;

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
  always @(posedge clk or negedge fn_rst_n) begin
    if (!fn_rst_n) begin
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
  always @(posedge clk) begin
    if (match_valid) begin
      for (f = 0; f < F; f = f + 1) begin
        match_q[f][match_pos] <= match_bits[f];
      end
    end
  end

  // Positions at or above a bound, built one address bit at a time so the
  // decoder costs about two gates per position instead of a compare each.
  function [WAHEAD_BEATS-1:0] at_or_above;
    input [POS_W-1:0] bound;
    integer level;
    integer k;
    reg [WAHEAD_BEATS-1:0] below;
    begin
      at_or_above = {WAHEAD_BEATS{1'b0}};
      at_or_above[0] = 1'b1;
      for (level = 0; level < POS_W; level = level + 1) begin
        below = at_or_above;
        for (k = 0; k < (2 << level); k = k + 1) begin
          if (k < (1 << level)) at_or_above[k] = ~bound[level] & below[k];
          else at_or_above[k] = ~bound[level] | below[k-(1<<level)];
        end
      end
    end
  endfunction

  // positions in the circular interval [lo, hi]
  function [WAHEAD_BEATS-1:0] ring_window;
    input [POS_W-1:0] lo;
    input [POS_W-1:0] hi;
    reg [WAHEAD_BEATS-1:0] from_lo;
    reg [WAHEAD_BEATS-1:0] above_hi;
    begin
      from_lo  = at_or_above(lo);
      above_hi = at_or_above(hi + 1'b1);
      // hi at the top position leaves nothing above it
      if (hi == {POS_W{1'b1}}) above_hi = {WAHEAD_BEATS{1'b0}};
      if (lo <= hi) ring_window = from_lo & ~above_hi;
      else ring_window = from_lo | ~above_hi;
    end
  endfunction

  // AW summary: beat intervals become position intervals in the ring
  wire [CNT_W-1:0] last_beat = eval_count - 1'b1;
  // last early beat, one bit wider than a beat index for the clamp
  wire [ND_LEN_W:0] last_index;

  generate
    if (CNT_W > ND_LEN_W) begin : g_last_full
      assign last_index = last_beat;
    end else begin : g_last_short
      assign last_index = {{(ND_LEN_W + 1 - CNT_W) {1'b0}}, last_beat};
    end
  endgenerate

  reg [ND_LEN_W-1:0] lo_beat;
  reg [ND_LEN_W-1:0] hi_beat;
  reg [WAHEAD_BEATS-1:0] window;

  always @* begin
    for (f = 0; f < F; f = f + 1) begin
      window  = {WAHEAD_BEATS{1'b0}};

      // first interval
      lo_beat = eval_first_lo[f*ND_LEN_W+:ND_LEN_W];
      hi_beat = eval_first_hi[f*ND_LEN_W+:ND_LEN_W];
      if ({1'b0, hi_beat} > last_index) hi_beat = last_index[ND_LEN_W-1:0];
      if (eval_first_valid[f] && (lo_beat <= hi_beat)) begin
        window = ring_window(eval_start + lo_beat[POS_W-1:0], eval_start + hi_beat[POS_W-1:0]);
      end

      // second interval, WRAP only
      lo_beat = eval_second_lo[f*ND_LEN_W+:ND_LEN_W];
      hi_beat = eval_second_hi[f*ND_LEN_W+:ND_LEN_W];
      if ({1'b0, hi_beat} > last_index) hi_beat = last_index[ND_LEN_W-1:0];
      if (eval_second_valid[f] && (lo_beat <= hi_beat)) begin
        window = window |
            ring_window(eval_start + lo_beat[POS_W-1:0], eval_start + hi_beat[POS_W-1:0]);
      end

      eval_hit[f] = |(window & match_q[f]);
    end
  end

endmodule
