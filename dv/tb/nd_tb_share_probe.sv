// Bench log of the words the funnel hands to the trace sink
package nd_tb_share_pkg;

  bit probe_on = 1'b0;
  logic [63:0] probe_words[$];
  bit probe_sop[$];
  int unsigned probe_cycles[$];

endpackage

module nd_tb_sink_probe (
    input logic        clk,
    input logic        fn_valid,
    input logic        fn_sop,
    input logic [63:0] fn_data,
    input logic        snk_ready
);

  always @(posedge clk) begin
    if (nd_tb_share_pkg::probe_on && fn_valid && snk_ready) begin
      nd_tb_share_pkg::probe_words.push_back(fn_data);
      nd_tb_share_pkg::probe_sop.push_back(fn_sop);
      nd_tb_share_pkg::probe_cycles.push_back(nd_tb_pkg::now());
    end
  end

endmodule

bind nd_trace_sink nd_tb_sink_probe u_share_probe (
    .clk      (clk),
    .fn_valid (fn_valid),
    .fn_sop   (fn_sop),
    .fn_data  (fn_data),
    .snk_ready(snk_ready)
);
