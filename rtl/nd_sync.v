// Flop chain for level signals crossing into clk, two stages or more.
module nd_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    clk,
    rst_n,
    d,
    q
);

  input clk;
  input rst_n;
  input [WIDTH-1:0] d;
  output [WIDTH-1:0] q;

  reg [STAGES*WIDTH-1:0] sync_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {STAGES * WIDTH{1'b0}};
    end else begin
      sync_chain_q <= {sync_chain_q[(STAGES-1)*WIDTH-1:0], d};
    end
  end

  assign q = sync_chain_q[STAGES*WIDTH-1-:WIDTH];

endmodule
