// Simulation model of the IHP SG13G2 2048 x 64 single-port SRAM macro.
// One access per rising A_CLK with A_MEN high: a write merges A_DIN under the
// bit mask A_BM, a read loads A_DOUT, and both together write through. A_DOUT
// holds its value in every other cycle. The BIST port is not modelled and
// must stay parked. Every pin fault prints a line starting with SRAM ERROR,
// and an unknown control or address also poisons the output and the array.
`timescale 1ns / 1ps

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [10:0] A_ADDR,
    input  [63:0] A_DIN,
    input         A_DLY,
    output [63:0] A_DOUT,
    input  [63:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [10:0] A_BIST_ADDR,
    input  [63:0] A_BIST_DIN,
    input  [63:0] A_BIST_BM
);

  localparam integer WORDS = 2048;
  localparam integer WIDTH = 64;

  reg [WIDTH-1:0] sram_mem[0:WORDS-1];
  reg [WIDTH-1:0] sram_dout_q;

  assign A_DOUT = sram_dout_q;

  wire             access = A_MEN & (A_WEN | A_REN);
  wire [WIDTH-1:0] merged = (sram_mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // The sink closes the RAM with a flop on its clocked debug reset, which is
  // unknown up to the second clock edge after power-up, so the enables are
  // checked from the third edge on.
  integer clk_edges = 0;
  always @(posedge A_CLK) clk_edges <= clk_edges + 1;

  // Pin checks
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0) begin
      $display("SRAM ERROR %m: A_BIST_EN is %b at %0t, BIST mode is not modelled", A_BIST_EN,
               $time);
    end
    if (A_DLY !== 1'b1) begin
      $display("SRAM ERROR %m: A_DLY is %b at %0t, must be tied high", A_DLY, $time);
    end
    if (clk_edges >= 2 && ^{A_MEN, A_MEN & A_WEN, A_MEN & A_REN} === 1'bx) begin
      $display("SRAM ERROR %m: unknown enable MEN=%b WEN=%b REN=%b at %0t", A_MEN, A_WEN, A_REN,
               $time);
    end else if (access && (^A_ADDR === 1'bx)) begin
      $display("SRAM ERROR %m: unknown address %b at %0t", A_ADDR, $time);
    end
  end

  // Array and output register
  always @(posedge A_CLK) begin
    if (^{A_MEN, A_MEN & A_WEN, A_MEN & A_REN} === 1'bx) begin
      sram_dout_q <= {WIDTH{1'bx}};
    end else if (access && (^A_ADDR === 1'bx)) begin
      // The word that an unknown address hits is unknown too, so the whole
      // array is poisoned on a write to avoid hiding a later read of it.
      if (A_WEN) begin
        for (integer i = 0; i < WORDS; i = i + 1) sram_mem[i] <= {WIDTH{1'bx}};
      end
      sram_dout_q <= {WIDTH{1'bx}};
    end else if (A_MEN && A_WEN) begin
      sram_mem[A_ADDR] <= merged;
      if (A_REN) sram_dout_q <= merged;
    end else if (A_MEN && A_REN) begin
      sram_dout_q <= sram_mem[A_ADDR];
    end
  end

endmodule
