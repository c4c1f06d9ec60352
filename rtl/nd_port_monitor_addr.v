// Address of one beat of an AXI4 burst from the command fields and the beat
// index. Bursts never cross a 4 KiB page, so only the low 12 bits move.

module nd_port_monitor_addr (
    cmd_addr,
    cmd_len,
    cmd_size,
    cmd_burst,
    beat_index,
    beat_addr
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PAGE_W = 12;

  input wire [ND_ADDR_W-1:0] cmd_addr;
  input wire [ND_LEN_W-1:0] cmd_len;
  input wire [ND_SIZE_W-1:0] cmd_size;
  input wire [ND_BURST_W-1:0] cmd_burst;
  input wire [ND_LEN_W-1:0] beat_index;
  output reg [ND_ADDR_W-1:0] beat_addr;

  wire [PAGE_W-1:0] size_mask = ~({PAGE_W{1'b1}} << cmd_size);
  wire [PAGE_W-1:0] aligned = cmd_addr[PAGE_W-1:0] & ~size_mask;
  wire [PAGE_W-1:0] step = {{(PAGE_W - ND_LEN_W) {1'b0}}, beat_index} << cmd_size;
  wire [PAGE_W-1:0] offset = aligned + step;

  // wrap window is (len + 1) beats of 2^size bytes
  wire [PAGE_W-1:0] wrap_mask = ({{(PAGE_W - ND_LEN_W) {1'b0}}, cmd_len} << cmd_size) | size_mask;

  always @* begin
    case (cmd_burst)
      ND_BURST_FIXED: beat_addr = cmd_addr;
      ND_BURST_WRAP:
      beat_addr = {
        cmd_addr[ND_ADDR_W-1:PAGE_W], (cmd_addr[PAGE_W-1:0] & ~wrap_mask) | (offset & wrap_mask)
      };
      default:
      beat_addr = (beat_index == {ND_LEN_W{1'b0}}) ? cmd_addr : {cmd_addr[ND_ADDR_W-1:PAGE_W], offset};
    endcase
  end

endmodule
