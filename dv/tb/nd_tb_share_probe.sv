// Bench log of the words the funnel hands to the trace sink, and a watch on the funnel FIFOs
package nd_tb_share_pkg;

  bit probe_on = 1'b0;
  logic [63:0] probe_words[$];
  bit probe_sop[$];
  int unsigned probe_cycles[$];

  // funnel FIFO watch
  bit free_watch = 1'b0;
  int unsigned free_cycles = 0;
  int unsigned free_empty[nd_tb_pkg::NUM_PORTS];
  int unsigned free_first_empty[nd_tb_pkg::NUM_PORTS];
  int unsigned free_most[nd_tb_pkg::NUM_PORTS];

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

// We take a source's FIFO as empty when its fn_free reads ND_FIFO_WORDS, which is the
// condition the encoder uses for a standalone loss record.
module nd_tb_free_probe #(
    parameter int PORTS = 16,
    parameter int WORDS = 16,
    parameter int FREE_W = 5
) (
    input logic                    clk,
    input logic [PORTS*FREE_W-1:0] fn_free
);

  always @(posedge clk) begin
    if (nd_tb_share_pkg::free_watch) begin
      nd_tb_share_pkg::free_cycles++;
      for (int p = 0; p < PORTS; p++) begin
        int unsigned words_free;
        words_free = 32'(fn_free[p*FREE_W+:FREE_W]);
        if (words_free > nd_tb_share_pkg::free_most[p]) nd_tb_share_pkg::free_most[p] = words_free;
        if (words_free == WORDS) begin
          if (nd_tb_share_pkg::free_empty[p] == 0) nd_tb_share_pkg::free_first_empty[p] = nd_tb_pkg::now();
          nd_tb_share_pkg::free_empty[p]++;
        end
      end
    end
  end

endmodule

bind nd_trace_funnel nd_tb_free_probe #(
    .PORTS (NUM_PORTS),
    .WORDS (ND_FIFO_WORDS),
    .FREE_W(ND_FIFO_FREE_W)
) u_free_probe (
    .clk    (clk),
    .fn_free(fn_free)
);
