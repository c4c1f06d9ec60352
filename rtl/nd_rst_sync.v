// Reset synchronizer, asynchronous assertion and two-flop release.
module nd_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  reg rst_meta_q;
  reg rst_out_q;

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
