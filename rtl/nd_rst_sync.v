// Reset synchronizer, asynchronous assertion and two-flop release.
module nd_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;

  reg rst_meta_q;
  // The shell and the sink's AXI writer sample the debug reset at a clock
  // edge on purpose, so this net feeds both asynchronous and synchronous uses.
  /* verilator lint_off SYNCASYNCNET */
  reg rst_out_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_n_out = rst_out_q;

endmodule
