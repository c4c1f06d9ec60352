// Latency statistics of one direction (minimum, maximum, sum, count, histogram) and their snapshot.
// A completion presented in cycle X updates minimum, maximum, sum and count at the end of X+1 and
// its histogram bin at the end of X+2. Clear and snapshot are delayed by the same amounts, so both
// cut the input stream at one cycle for every value.
module nd_event_unit_lat (
    clk,
    dbg_rst_n,
    lat_valid,
    lat_issue,
    lat_done,
    cfg_hist_base,
    cfg_hist_shift,
    clear_e0,
    snap_e0,
    rd_bin,
    lat_busy,
    snap_min,
    snap_max,
    snap_sum,
    snap_count,
    rd_hist
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LatW = 32;
  localparam integer SumW = ND_TIME_W;
  localparam integer BinW = 4;
  localparam [LatW-1:0] LatMax = {LatW{1'b1}};
  localparam [SumW-1:0] SumMax = {SumW{1'b1}};

  input clk;
  input dbg_rst_n;
  input lat_valid;
  input [ND_TIME_W-1:0] lat_issue;
  input [ND_TIME_W-1:0] lat_done;
  input [15:0] cfg_hist_base;
  input [3:0] cfg_hist_shift;
  input clear_e0;
  input snap_e0;
  input [BinW-1:0] rd_bin;
  output lat_busy;
  output [LatW-1:0] snap_min;
  output [LatW-1:0] snap_max;
  output [SumW-1:0] snap_sum;
  output [LatW-1:0] snap_count;
  output [LatW-1:0] rd_hist;

  integer bin;

  // latency, saturated to 32 bits
  wire [ND_TIME_W-1:0] ev_lat_wide = lat_done - lat_issue;
  wire [LatW-1:0] ev_lat = (|ev_lat_wide[ND_TIME_W-1:LatW]) ? LatMax : ev_lat_wide[LatW-1:0];

  reg ev_valid_s1;
  reg [LatW-1:0] ev_lat_s1;
  reg ev_clear_e1;
  reg ev_snap_e1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_valid_s1 <= 1'b0;
      ev_lat_s1   <= {LatW{1'b0}};
      ev_clear_e1 <= 1'b0;
      ev_snap_e1  <= 1'b0;
    end else begin
      ev_valid_s1 <= lat_valid;
      ev_lat_s1   <= ev_lat;
      ev_clear_e1 <= clear_e0;
      ev_snap_e1  <= snap_e0;
    end
  end

  // minimum, maximum, sum and count
  reg  [LatW-1:0] ev_min_q;
  reg  [LatW-1:0] ev_max_q;
  reg  [SumW-1:0] ev_sum_q;
  reg  [LatW-1:0] ev_count_q;
  reg  [LatW-1:0] ev_min_snap_q;
  reg  [LatW-1:0] ev_max_snap_q;
  reg  [SumW-1:0] ev_sum_snap_q;
  reg  [LatW-1:0] ev_count_snap_q;

  wire [  SumW:0] ev_sum_add = {1'b0, ev_sum_q} + {{(SumW + 1 - LatW) {1'b0}}, ev_lat_s1};
  wire [SumW-1:0] ev_sum_next = ev_sum_add[SumW] ? SumMax : ev_sum_add[SumW-1:0];
  wire [LatW-1:0] ev_count_next = (ev_count_q == LatMax) ? LatMax : ev_count_q + 1'b1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_min_q   <= LatMax;
      ev_max_q   <= {LatW{1'b0}};
      ev_sum_q   <= {SumW{1'b0}};
      ev_count_q <= {LatW{1'b0}};
    end else if (ev_clear_e1) begin
      ev_min_q   <= LatMax;
      ev_max_q   <= {LatW{1'b0}};
      ev_sum_q   <= {SumW{1'b0}};
      ev_count_q <= {LatW{1'b0}};
    end else if (ev_valid_s1) begin
      if (ev_lat_s1 < ev_min_q) ev_min_q <= ev_lat_s1;
      if (ev_lat_s1 > ev_max_q) ev_max_q <= ev_lat_s1;
      ev_sum_q   <= ev_sum_next;
      ev_count_q <= ev_count_next;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_min_snap_q   <= LatMax;
      ev_max_snap_q   <= {LatW{1'b0}};
      ev_sum_snap_q   <= {SumW{1'b0}};
      ev_count_snap_q <= {LatW{1'b0}};
    end else if (ev_snap_e1) begin
      ev_min_snap_q   <= ev_min_q;
      ev_max_snap_q   <= ev_max_q;
      ev_sum_snap_q   <= ev_sum_q;
      ev_count_snap_q <= ev_count_q;
    end
  end

  // histogram bin, split over two stages
  reg ev_valid_s2;
  reg ev_below_s2;
  reg [LatW-1:0] ev_diff_s2;
  reg ev_clear_e2;
  reg ev_snap_e2;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_valid_s2 <= 1'b0;
      ev_below_s2 <= 1'b0;
      ev_diff_s2  <= {LatW{1'b0}};
      ev_clear_e2 <= 1'b0;
      ev_snap_e2  <= 1'b0;
    end else begin
      ev_valid_s2 <= ev_valid_s1;
      ev_below_s2 <= ev_lat_s1 < {16'd0, cfg_hist_base};
      ev_diff_s2  <= ev_lat_s1 - {16'd0, cfg_hist_base};
      ev_clear_e2 <= ev_clear_e1;
      ev_snap_e2  <= ev_snap_e1;
    end
  end

  wire [LatW-1:0] ev_diff_shifted = ev_diff_s2 >> cfg_hist_shift;
  wire [BinW-1:0] ev_bin_s2 = ev_below_s2 ? {BinW{1'b0}} :
      (|ev_diff_shifted[LatW-1:BinW]) ? {BinW{1'b1}} : ev_diff_shifted[BinW-1:0];

  reg [LatW-1:0] ev_hist_q[0:ND_HIST_BINS-1];
  reg [LatW-1:0] ev_hist_snap_q[0:ND_HIST_BINS-1];

  wire [LatW-1:0] ev_hist_bin_value = ev_hist_q[ev_bin_s2];
  wire [LatW-1:0] ev_hist_bin_next = (ev_hist_bin_value == LatMax) ? LatMax :
      ev_hist_bin_value + 1'b1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_q[bin] <= {LatW{1'b0}};
      end
    end else if (ev_clear_e2) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_q[bin] <= {LatW{1'b0}};
      end
    end else if (ev_valid_s2) begin
      ev_hist_q[ev_bin_s2] <= ev_hist_bin_next;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_snap_q[bin] <= {LatW{1'b0}};
      end
    end else if (ev_snap_e2) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_snap_q[bin] <= ev_hist_q[bin];
      end
    end
  end

  // outputs
  assign lat_busy = ev_valid_s1 | ev_valid_s2;
  assign snap_min = ev_min_snap_q;
  assign snap_max = ev_max_snap_q;
  assign snap_sum = ev_sum_snap_q;
  assign snap_count = ev_count_snap_q;
  assign rd_hist = ev_hist_snap_q[rd_bin];

endmodule
