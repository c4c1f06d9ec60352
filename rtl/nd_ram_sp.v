// Single-port RAM wrapper, behavioural model or IHP SG13G2 SRAM macro.
module nd_ram_sp #(
    parameter integer WORDS  = 2048,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 11
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  input clk;
  input en;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

`ifdef ND_SG13G2_MACRO

  // Only the 2048 x 64 macro is wired up. A_DLY high selects the default
  // read timing, and the BIST port is parked.
  RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (en),
      .A_WEN      (en & we),
      .A_REN      (en & ~we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({WIDTH{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({ADDR_W{1'b0}}),
      .A_BIST_DIN ({WIDTH{1'b0}}),
      .A_BIST_BM  ({WIDTH{1'b0}})
  );

`else

  reg [WIDTH-1:0] ram_mem[0:WORDS-1];
  reg [WIDTH-1:0] ram_rdata_q;

  // Read data changes only after a read, and holds otherwise
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_mem[addr] <= wdata;
      end else begin
        ram_rdata_q <= ram_mem[addr];
      end
    end
  end

  assign rdata = ram_rdata_q;

`endif

endmodule
