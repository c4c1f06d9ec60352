// Reset synchronizer with separate nets for reset pins, gates and clocked logic
module nd_rst_sync (
    clk,
    rst_n_in,
    rst_n_out,
    rst_n_gate_out,
    rst_n_clk_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;
  output rst_n_gate_out;
  output rst_n_clk_out;

  // The pin flop is sampled only by the gate flop, which is in the same
  // asynchronous reset, and the clocked net changes only just after clock
  // edges, so both may drive reset pins and data inputs.
  reg rst_meta_q;
  /* verilator lint_off SYNCASYNCNET */
  reg rst_out_q;
  reg rst_clk_q;
  /* verilator lint_on SYNCASYNCNET */
  reg rst_gate_q;
  reg rst_clk_meta_q;

  // Asynchronous assertion. The pin net is released at the second edge and
  // the gate one edge later, with the clocked net. The gate flop loads from
  // the pin flop rather than from the first stage, so synthesis cannot merge
  // the two and the gates keep a net of their own.
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
      rst_gate_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
      rst_gate_q <= rst_out_q;
    end
  end

  // The first stage falls at any time during assertion, so it is sampled
  // through two flops without reset before clocked logic sees it.
  always @(posedge clk) begin
    rst_clk_meta_q <= rst_meta_q;
    rst_clk_q      <= rst_clk_meta_q;
  end

  assign rst_n_out      = rst_out_q;
  assign rst_n_gate_out = rst_gate_q;
  assign rst_n_clk_out  = rst_clk_q;

endmodule
