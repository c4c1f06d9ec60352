// CRC-32 signature (zlib polynomial, reflected, inverted) over 16-byte transaction blocks, up
// to two blocks per cycle with the write block first. Stage 1 turns each block into a data term
// through a constant XOR matrix and joins the terms, stage 2 advances the state by 16 or 32
// bytes and adds the term. The matrices come from a constant function that runs the bit-serial
// CRC on symbolic inputs.
module nd_event_unit_crc (
    clk,
    dbg_rst_n,
    crc_w_valid,
    crc_w_block,
    crc_r_valid,
    crc_r_block,
    clear_e0,
    snap_e0,
    crc_busy,
    snap_crc
);
  localparam integer CRC_W = 32;
  localparam integer BLOCK_W = 128;
  localparam integer COL_W = CRC_W + 2 * BLOCK_W;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [CRC_W-1:0] CRC_INIT = {CRC_W{1'b1}};

  input clk;
  input dbg_rst_n;
  input crc_w_valid;
  input [BLOCK_W-1:0] crc_w_block;
  input crc_r_valid;
  input [BLOCK_W-1:0] crc_r_block;
  input clear_e0;
  input snap_e0;
  output crc_busy;
  output [CRC_W-1:0] snap_crc;

  // Row i of the result is the mask of inputs that feed state bit i after nbits message bits:
  // bits [31:0] select old state bits, bits [32+j] select message bit j (bit 0 of byte 0 first).
  function [CRC_W*COL_W-1:0] crc_matrix;
    input integer nbits;
    reg [CRC_W*COL_W-1:0] rows;
    reg [CRC_W*COL_W-1:0] poly_rows;
    reg [COL_W-1:0] feedback;
    integer k;
    integer j;
    begin
      rows = {CRC_W{{COL_W{1'b0}}}};
      poly_rows = {CRC_W{{COL_W{1'b0}}}};
      for (k = 0; k < CRC_W; k = k + 1) begin
        rows[k*COL_W+k] = 1'b1;
        if (CRC_POLY[k]) poly_rows[k*COL_W+:COL_W] = {COL_W{1'b1}};
      end
      for (j = 0; j < nbits; j = j + 1) begin
        feedback = rows[COL_W-1:0];
        feedback[CRC_W+j] = ~feedback[CRC_W+j];
        rows = (rows >> COL_W) ^ ({CRC_W{feedback}} & poly_rows);
      end
      crc_matrix = rows;
    end
  endfunction

  localparam [CRC_W*COL_W-1:0] CRC_ONE = crc_matrix(BLOCK_W);
  localparam [CRC_W*COL_W-1:0] CRC_TWO = crc_matrix(2 * BLOCK_W);

  // stage 1: input blocks
  reg crc_w_valid_s1;
  reg crc_r_valid_s1;
  reg [BLOCK_W-1:0] crc_w_block_s1;
  reg [BLOCK_W-1:0] crc_r_block_s1;
  reg crc_clear_e1;
  reg crc_snap_e1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_w_valid_s1 <= 1'b0;
      crc_r_valid_s1 <= 1'b0;
      crc_w_block_s1 <= {BLOCK_W{1'b0}};
      crc_r_block_s1 <= {BLOCK_W{1'b0}};
      crc_clear_e1 <= 1'b0;
      crc_snap_e1 <= 1'b0;
    end else begin
      crc_w_valid_s1 <= crc_w_valid;
      crc_r_valid_s1 <= crc_r_valid;
      crc_w_block_s1 <= crc_w_valid ? crc_w_block : {BLOCK_W{1'b0}};
      crc_r_block_s1 <= crc_r_valid ? crc_r_block : {BLOCK_W{1'b0}};
      crc_clear_e1 <= clear_e0;
      crc_snap_e1 <= snap_e0;
    end
  end

  // Data terms from a zero state. Two blocks share the one-block matrix,
  // because the write term advanced by 16 bytes and added to the read term
  // equals the two-block term, and an invalid block is zero.
  wire [CRC_W-1:0] crc_w_term_s1;
  wire [CRC_W-1:0] crc_r_term_s1;
  wire [CRC_W-1:0] crc_w_term_moved_s1;

  genvar row;
  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : gen_term
      assign crc_w_term_s1[row] = ^(CRC_ONE[row*COL_W+CRC_W+:BLOCK_W] & crc_w_block_s1);
      assign crc_r_term_s1[row] = ^(CRC_ONE[row*COL_W+CRC_W+:BLOCK_W] & crc_r_block_s1);
      assign crc_w_term_moved_s1[row] = ^(CRC_ONE[row*COL_W+:CRC_W] & crc_w_term_s1);
    end
  endgenerate

  wire crc_both_s1 = crc_w_valid_s1 & crc_r_valid_s1;
  wire [CRC_W-1:0] crc_w_part_s1 = crc_both_s1 ? crc_w_term_moved_s1 : crc_w_term_s1;
  wire [CRC_W-1:0] crc_term_s1 = crc_w_part_s1 ^ crc_r_term_s1;

  // stage 2: term and length
  reg [CRC_W-1:0] crc_term_s2;
  reg crc_one_s2;
  reg crc_two_s2;
  reg crc_clear_e2;
  reg crc_snap_e2;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_term_s2  <= {CRC_W{1'b0}};
      crc_one_s2   <= 1'b0;
      crc_two_s2   <= 1'b0;
      crc_clear_e2 <= 1'b0;
      crc_snap_e2  <= 1'b0;
    end else begin
      crc_term_s2  <= crc_term_s1;
      crc_one_s2   <= crc_w_valid_s1 ^ crc_r_valid_s1;
      crc_two_s2   <= crc_both_s1;
      crc_clear_e2 <= crc_clear_e1;
      crc_snap_e2  <= crc_snap_e1;
    end
  end

  // state advance by 16 or 32 bytes
  reg  [CRC_W-1:0] crc_state_q;
  reg  [CRC_W-1:0] crc_snap_q;
  wire [CRC_W-1:0] crc_state_one;
  wire [CRC_W-1:0] crc_state_two;

  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : gen_state
      assign crc_state_one[row] = ^(CRC_ONE[row*COL_W+:CRC_W] & crc_state_q);
      assign crc_state_two[row] = ^(CRC_TWO[row*COL_W+:CRC_W] & crc_state_q);
    end
  endgenerate

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_state_q <= CRC_INIT;
    end else if (crc_clear_e2) begin
      crc_state_q <= CRC_INIT;
    end else if (crc_two_s2) begin
      crc_state_q <= crc_state_two ^ crc_term_s2;
    end else if (crc_one_s2) begin
      crc_state_q <= crc_state_one ^ crc_term_s2;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_snap_q <= {CRC_W{1'b0}};
    end else if (crc_snap_e2) begin
      crc_snap_q <= ~crc_state_q;
    end
  end

  assign crc_busy = crc_w_valid_s1 | crc_r_valid_s1 | crc_one_s2 | crc_two_s2;
  assign snap_crc = crc_snap_q;

endmodule
