// Which beats of a burst have their address inside one filter's address range.
// The answer is a beat index interval, or two for a WRAP burst whose window
// wraps through the range. Beat addresses rise within a page, so the first and
// last beat in range come from one subtract and shift each.

module nd_port_monitor_range (
    cmd_addr,
    cmd_len,
    cmd_size,
    cmd_burst,
    range_lo,
    range_hi,
    range_any,
    first_valid,
    first_lo,
    first_hi,
    second_valid,
    second_lo,
    second_hi
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PAGE_W = 12;
  localparam integer PAGE_HI_W = ND_ADDR_W - PAGE_W;
  // one spare bit so the rounded-up subtract cannot overflow
  localparam integer OFF_W = PAGE_W + 1;

  input wire [ND_ADDR_W-1:0] cmd_addr;
  input wire [ND_LEN_W-1:0] cmd_len;
  input wire [ND_SIZE_W-1:0] cmd_size;
  input wire [ND_BURST_W-1:0] cmd_burst;
  input wire [ND_ADDR_W-1:0] range_lo;
  input wire [ND_ADDR_W-1:0] range_hi;
  output reg range_any;
  output reg first_valid;
  output reg [ND_LEN_W-1:0] first_lo;
  output reg [ND_LEN_W-1:0] first_hi;
  output reg second_valid;
  output reg [ND_LEN_W-1:0] second_lo;
  output reg [ND_LEN_W-1:0] second_hi;

  // range clipped to the burst's page
  wire [PAGE_HI_W-1:0] page = cmd_addr[ND_ADDR_W-1:PAGE_W];
  wire [PAGE_HI_W-1:0] lo_page = range_lo[ND_ADDR_W-1:PAGE_W];
  wire [PAGE_HI_W-1:0] hi_page = range_hi[ND_ADDR_W-1:PAGE_W];
  wire page_miss = (lo_page > page) | (hi_page < page);
  wire [OFF_W-1:0] lo_off = (lo_page < page) ? {OFF_W{1'b0}} : {1'b0, range_lo[PAGE_W-1:0]};
  wire [OFF_W-1:0] hi_off = (hi_page > page) ? {1'b0, {PAGE_W{1'b1}}} : {1'b0, range_hi[PAGE_W-1:0]};

  // window of beats: aligned start for INCR, wrap boundary for WRAP
  wire is_wrap = (cmd_burst == ND_BURST_WRAP);
  wire is_fixed = (cmd_burst == ND_BURST_FIXED);
  wire [OFF_W-1:0] start = {1'b0, cmd_addr[PAGE_W-1:0]};
  wire [OFF_W-1:0] size_mask = ~({OFF_W{1'b1}} << cmd_size);
  wire [OFF_W-1:0] wrap_mask = ({{(OFF_W - ND_LEN_W) {1'b0}}, cmd_len} << cmd_size) | size_mask;
  wire [OFF_W-1:0] base = is_wrap ? (start & ~wrap_mask) : (start & ~size_mask);
  wire [OFF_W-1:0] first_addr = is_wrap ? base : start;
  // the start lies less than one wrap window above the base
  wire [ND_LEN_W-1:0] start_delta = start[ND_LEN_W-1:0] - base[ND_LEN_W-1:0];
  wire [ND_LEN_W-1:0] wrap_start = start_delta >> cmd_size;

  // first and last window slot in range
  wire [OFF_W-1:0] lo_round = (lo_off - base + size_mask) >> cmd_size;
  wire [OFF_W-1:0] slot_lo = (first_addr >= lo_off) ? {OFF_W{1'b0}} : lo_round;
  wire [OFF_W-1:0] hi_floor = (hi_off - base) >> cmd_size;
  wire [OFF_W-1:0] len_ext = {{(OFF_W - ND_LEN_W) {1'b0}}, cmd_len};
  wire [OFF_W-1:0] slot_hi = (hi_floor > len_ext) ? len_ext : hi_floor;
  wire slots_any = ~page_miss & (hi_off >= first_addr) & (slot_lo <= slot_hi);
  wire [ND_LEN_W-1:0] lo_short = slot_lo[ND_LEN_W-1:0];
  wire [ND_LEN_W-1:0] hi_short = slot_hi[ND_LEN_W-1:0];

  // WRAP: slots from the start slot up come first, the lower slots follow
  wire [ND_LEN_W-1:0] upper_lo = (lo_short > wrap_start) ? lo_short : wrap_start;
  wire [ND_LEN_W-1:0] lower_hi = (hi_short < wrap_start) ? hi_short : wrap_start - 1'b1;
  wire [ND_LEN_W-1:0] wrap_shift = cmd_len + 1'b1 - wrap_start;

  // slot_lo can exceed the burst only when slots_any is low
  wire fixed_any = ~page_miss & (start >= lo_off) & (start <= hi_off);

  always @* begin
    range_any = slots_any;
    first_valid = slots_any;
    first_lo = lo_short;
    first_hi = hi_short;
    second_valid = 1'b0;
    second_lo = {ND_LEN_W{1'b0}};
    second_hi = {ND_LEN_W{1'b0}};
    if (is_fixed) begin
      range_any = fixed_any;
      first_valid = fixed_any;
      first_lo = {ND_LEN_W{1'b0}};
      first_hi = cmd_len;
    end else if (is_wrap) begin
      first_valid = slots_any & (hi_short >= wrap_start);
      first_lo = upper_lo - wrap_start;
      first_hi = hi_short - wrap_start;
      second_valid = slots_any & (lo_short < wrap_start);
      second_lo = lo_short + wrap_shift;
      second_hi = lower_hi + wrap_shift;
    end
  end

endmodule
