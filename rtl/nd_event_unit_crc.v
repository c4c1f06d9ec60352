// CRC-32 signature (zlib polynomial, reflected, inverted) over 16-byte transaction blocks, up to two
// blocks per cycle with the write block first. Stage 1 folds the blocks into one data term through
// a constant XOR matrix, stage 2 advances the state by 16 or 32 bytes and adds the term. The
// matrices come from a constant function that runs the bit-serial CRC on symbolic inputs.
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
  localparam integer CrcW = 32;
  localparam integer BlockW = 128;
  localparam integer ColW = CrcW + 2 * BlockW;
  localparam [CrcW-1:0] CrcPoly = 32'hEDB8_8320;
  localparam [CrcW-1:0] CrcInit = {CrcW{1'b1}};

  input clk;
  input dbg_rst_n;
  input crc_w_valid;
  input [BlockW-1:0] crc_w_block;
  input crc_r_valid;
  input [BlockW-1:0] crc_r_block;
  input clear_e0;
  input snap_e0;
  output crc_busy;
  output [CrcW-1:0] snap_crc;

  // Row i of the result is the mask of inputs that feed state bit i after nbits message bits:
  // bits [31:0] select old state bits, bits [32+j] select message bit j (bit 0 of byte 0 first).
  function [CrcW*ColW-1:0] crc_matrix;
    input integer nbits;
    reg [CrcW*ColW-1:0] rows;
    reg [CrcW*ColW-1:0] poly_rows;
    reg [ColW-1:0] feedback;
    integer k;
    integer j;
    begin
      rows = {CrcW{{ColW{1'b0}}}};
      poly_rows = {CrcW{{ColW{1'b0}}}};
      for (k = 0; k < CrcW; k = k + 1) begin
        rows[k*ColW+k] = 1'b1;
        if (CrcPoly[k]) poly_rows[k*ColW+:ColW] = {ColW{1'b1}};
      end
      for (j = 0; j < nbits; j = j + 1) begin
        feedback = rows[ColW-1:0];
        feedback[CrcW+j] = ~feedback[CrcW+j];
        rows = (rows >> ColW) ^ ({CrcW{feedback}} & poly_rows);
      end
      crc_matrix = rows;
    end
  endfunction

  localparam [CrcW*ColW-1:0] CrcOne = crc_matrix(BlockW);
  localparam [CrcW*ColW-1:0] CrcTwo = crc_matrix(2 * BlockW);

  // stage 1: input blocks
  reg crc_w_valid_s1;
  reg crc_r_valid_s1;
  reg [BlockW-1:0] crc_w_block_s1;
  reg [BlockW-1:0] crc_r_block_s1;
  reg crc_clear_e1;
  reg crc_snap_e1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_w_valid_s1 <= 1'b0;
      crc_r_valid_s1 <= 1'b0;
      crc_w_block_s1 <= {BlockW{1'b0}};
      crc_r_block_s1 <= {BlockW{1'b0}};
      crc_clear_e1 <= 1'b0;
      crc_snap_e1 <= 1'b0;
    end else begin
      crc_w_valid_s1 <= crc_w_valid;
      crc_r_valid_s1 <= crc_r_valid;
      crc_w_block_s1 <= crc_w_valid ? crc_w_block : {BlockW{1'b0}};
      crc_r_block_s1 <= crc_r_valid ? crc_r_block : {BlockW{1'b0}};
      crc_clear_e1 <= clear_e0;
      crc_snap_e1 <= snap_e0;
    end
  end

  // data terms, zero initial state
  wire [BlockW-1:0] crc_single_block_s1 = crc_w_valid_s1 ? crc_w_block_s1 : crc_r_block_s1;
  wire [2*BlockW-1:0] crc_double_block_s1 = {crc_r_block_s1, crc_w_block_s1};
  wire [CrcW-1:0] crc_single_term_s1;
  wire [CrcW-1:0] crc_double_term_s1;

  genvar row;
  generate
    for (row = 0; row < CrcW; row = row + 1) begin : gen_term
      assign crc_single_term_s1[row] = ^(CrcOne[row*ColW+CrcW+:BlockW] & crc_single_block_s1);
      assign crc_double_term_s1[row] = ^(CrcTwo[row*ColW+CrcW+:2*BlockW] & crc_double_block_s1);
    end
  endgenerate

  // stage 2: term and length
  reg [CrcW-1:0] crc_term_s2;
  reg crc_one_s2;
  reg crc_two_s2;
  reg crc_clear_e2;
  reg crc_snap_e2;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_term_s2  <= {CrcW{1'b0}};
      crc_one_s2   <= 1'b0;
      crc_two_s2   <= 1'b0;
      crc_clear_e2 <= 1'b0;
      crc_snap_e2  <= 1'b0;
    end else begin
      crc_term_s2  <= (crc_w_valid_s1 & crc_r_valid_s1) ? crc_double_term_s1 : crc_single_term_s1;
      crc_one_s2   <= crc_w_valid_s1 ^ crc_r_valid_s1;
      crc_two_s2   <= crc_w_valid_s1 & crc_r_valid_s1;
      crc_clear_e2 <= crc_clear_e1;
      crc_snap_e2  <= crc_snap_e1;
    end
  end

  // state advance by 16 or 32 bytes
  reg  [CrcW-1:0] crc_state_q;
  reg  [CrcW-1:0] crc_snap_q;
  wire [CrcW-1:0] crc_state_one;
  wire [CrcW-1:0] crc_state_two;

  generate
    for (row = 0; row < CrcW; row = row + 1) begin : gen_state
      assign crc_state_one[row] = ^(CrcOne[row*ColW+:CrcW] & crc_state_q);
      assign crc_state_two[row] = ^(CrcTwo[row*ColW+:CrcW] & crc_state_q);
    end
  endgenerate

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_state_q <= CrcInit;
    end else if (crc_clear_e2) begin
      crc_state_q <= CrcInit;
    end else if (crc_two_s2) begin
      crc_state_q <= crc_state_two ^ crc_term_s2;
    end else if (crc_one_s2) begin
      crc_state_q <= crc_state_one ^ crc_term_s2;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      crc_snap_q <= {CrcW{1'b0}};
    end else if (crc_snap_e2) begin
      crc_snap_q <= ~crc_state_q;
    end
  end

  assign crc_busy = crc_w_valid_s1 | crc_r_valid_s1 | crc_one_s2 | crc_two_s2;
  assign snap_crc = crc_snap_q;

endmodule
