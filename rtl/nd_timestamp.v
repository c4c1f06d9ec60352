// Global time base. A free-running 48-bit counter runs one cycle ahead and is
// copied into one flop per port and one for ts_global, so every copy shows the
// same value in every cycle. Only the debug reset clears it, and it keeps
// counting through a functional reset. The monitors sample the copies outside
// the debug reset, so the counter takes the clocked reset net and every bit
// changes only just after a clock edge.
module nd_timestamp #(
    parameter integer NUM_PORTS = 16
) (
    clk,
    dbg_rst_n_clk,
    ts_global,
    ts_port
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n_clk;
  output [ND_TIME_W-1:0] ts_global;
  output [NUM_PORTS*ND_TIME_W-1:0] ts_port;

  // The counter leads the delivered time by the single fan-out stage.
  localparam [ND_TIME_W-1:0] TS_LEAD = {{(ND_TIME_W - 1) {1'b0}}, 1'b1};

  reg [ND_TIME_W-1:0] ts_count_q;
  reg [ND_TIME_W-1:0] ts_global_q;

  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      ts_count_q  <= TS_LEAD;
      ts_global_q <= {ND_TIME_W{1'b0}};
    end else begin
      ts_count_q  <= ts_count_q + 1'b1;
      ts_global_q <= ts_count_q;
    end
  end

  assign ts_global = ts_global_q;

  // Per-port copies, kept apart so synthesis does not merge them
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      (* keep = "true" *) reg [ND_TIME_W-1:0] ts_port_q;

      always @(posedge clk or negedge dbg_rst_n_clk) begin
        if (!dbg_rst_n_clk) begin
          ts_port_q <= {ND_TIME_W{1'b0}};
        end else begin
          ts_port_q <= ts_count_q;
        end
      end

      assign ts_port[port*ND_TIME_W+:ND_TIME_W] = ts_port_q;
    end
  endgenerate

endmodule
