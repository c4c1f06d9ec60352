// Debug reset nets for the unit benches: nd_rst_sync plus a bench copy of its clocked net
module nd_tb_dbg_reset (
    input        clk,
    input        rst_n_in,
    input        late,
    output       rst_n,
    output logic rst_n_clk      = 1'b0,
    output logic rst_n_clk_next = 1'b0,
    output logic mismatch       = 1'b0
);

  wire sync_clk;
  logic first = 1'b0;
  logic late_taken = 1'b0;
  logic late_low = 1'b0;
  int edges = 0;

  nd_rst_sync u_sync (
      .clk           (clk),
      .rst_n_in      (rst_n_in),
      .rst_n_out     (rst_n),
      .rst_n_gate_out(),
      .rst_n_clk_out (sync_clk)
  );

  always @(posedge clk or negedge rst_n_in)
    if (!rst_n_in) first <= 1'b0;
    else first <= 1'b1;

  // With late high at edge 0 the first clocked flop keeps its old value, as
  // it can in silicon when the input falls within a setup time of that edge.
  // Every clocked effect of the reset then comes one edge later.
  always @(posedge clk) begin
    rst_n_clk_next <= late ? rst_n_clk_next : first;
    rst_n_clk <= rst_n_clk_next;
  end

  // The copy must match nd_rst_sync except from a late fall until both nets are high again
  // after the copy has been low.
  always @(posedge clk) begin
    edges <= edges + 1;
    if (late && !first) begin
      late_taken <= 1'b1;
      late_low   <= 1'b0;
    end else if (late_taken && !rst_n_clk) begin
      late_low <= 1'b1;
    end else if (late_low && rst_n_clk && sync_clk) begin
      late_taken <= 1'b0;
      late_low   <= 1'b0;
    end
    if (edges > 4 && !late_taken && rst_n_clk !== sync_clk) mismatch <= 1'b1;
  end

endmodule
