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

  localparam integer LAT_W = 32;
  localparam integer SUM_W = ND_TIME_W;
  localparam integer BIN_W = 4;
  localparam [LAT_W-1:0] LAT_MAX = {LAT_W{1'b1}};
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};

  input clk;
  input dbg_rst_n;
  input lat_valid;
  input [ND_TIME_W-1:0] lat_issue;
  input [ND_TIME_W-1:0] lat_done;
  input [15:0] cfg_hist_base;
  input [3:0] cfg_hist_shift;
  input clear_e0;
  input snap_e0;
  input [BIN_W-1:0] rd_bin;
  output lat_busy;
  output [LAT_W-1:0] snap_min;
  output [LAT_W-1:0] snap_max;
  output [SUM_W-1:0] snap_sum;
  output [LAT_W-1:0] snap_count;
  output [LAT_W-1:0] rd_hist;

  // latency, saturated to 32 bits
  wire [ND_TIME_W-1:0] ev_lat_wide = lat_done - lat_issue;
  wire [LAT_W-1:0] ev_lat = (|ev_lat_wide[ND_TIME_W-1:LAT_W]) ? LAT_MAX : ev_lat_wide[LAT_W-1:0];

  reg ev_valid_s1;
  reg [LAT_W-1:0] ev_lat_s1;
  reg ev_clear_e1;
  reg ev_snap_e1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_valid_s1 <= 1'b0;
      ev_lat_s1   <= {LAT_W{1'b0}};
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
  reg  [LAT_W-1:0] ev_min_q;
  reg  [LAT_W-1:0] ev_max_q;
  reg  [SUM_W-1:0] ev_sum_q;
  reg  [LAT_W-1:0] ev_count_q;
  reg  [LAT_W-1:0] ev_min_snap_q;
  reg  [LAT_W-1:0] ev_max_snap_q;
  reg  [SUM_W-1:0] ev_sum_snap_q;
  reg  [LAT_W-1:0] ev_count_snap_q;

  wire [  SUM_W:0] ev_sum_add = {1'b0, ev_sum_q} + {{(SUM_W + 1 - LAT_W) {1'b0}}, ev_lat_s1};
  wire [SUM_W-1:0] ev_sum_next = ev_sum_add[SUM_W] ? SUM_MAX : ev_sum_add[SUM_W-1:0];
  wire [LAT_W-1:0] ev_count_next = (ev_count_q == LAT_MAX) ? LAT_MAX : ev_count_q + 1'b1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_min_q   <= LAT_MAX;
      ev_max_q   <= {LAT_W{1'b0}};
      ev_sum_q   <= {SUM_W{1'b0}};
      ev_count_q <= {LAT_W{1'b0}};
    end else if (ev_clear_e1) begin
      ev_min_q   <= LAT_MAX;
      ev_max_q   <= {LAT_W{1'b0}};
      ev_sum_q   <= {SUM_W{1'b0}};
      ev_count_q <= {LAT_W{1'b0}};
    end else if (ev_valid_s1) begin
      if (ev_lat_s1 < ev_min_q) ev_min_q <= ev_lat_s1;
      if (ev_lat_s1 > ev_max_q) ev_max_q <= ev_lat_s1;
      ev_sum_q   <= ev_sum_next;
      ev_count_q <= ev_count_next;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_min_snap_q   <= LAT_MAX;
      ev_max_snap_q   <= {LAT_W{1'b0}};
      ev_sum_snap_q   <= {SUM_W{1'b0}};
      ev_count_snap_q <= {LAT_W{1'b0}};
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
  reg [LAT_W-1:0] ev_diff_s2;
  reg ev_clear_e2;
  reg ev_snap_e2;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_valid_s2 <= 1'b0;
      ev_below_s2 <= 1'b0;
      ev_diff_s2  <= {LAT_W{1'b0}};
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

  wire [LAT_W-1:0] ev_diff_shifted = ev_diff_s2 >> cfg_hist_shift;
  wire [BIN_W-1:0] ev_bin_s2 = ev_below_s2 ? {BIN_W{1'b0}} :
      (|ev_diff_shifted[LAT_W-1:BIN_W]) ? {BIN_W{1'b1}} : ev_diff_shifted[BIN_W-1:0];

  reg [LAT_W-1:0] ev_hist_q[0:ND_HIST_BINS-1];
  reg [LAT_W-1:0] ev_hist_snap_q[0:ND_HIST_BINS-1];

  wire [LAT_W-1:0] ev_hist_bin_value = ev_hist_q[ev_bin_s2];
  wire [LAT_W-1:0] ev_hist_bin_next = (ev_hist_bin_value == LAT_MAX) ? LAT_MAX :
      ev_hist_bin_value + 1'b1;

  // Clear and count share one data word for every bin, so a bin costs only
  // its enable.
  wire [LAT_W-1:0] ev_hist_d = ev_clear_e2 ? {LAT_W{1'b0}} : ev_hist_bin_next;

  always @(posedge clk or negedge dbg_rst_n) begin : ev_hist_regs
    integer bin;
    if (!dbg_rst_n) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_q[bin] <= {LAT_W{1'b0}};
      end
    end else begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        if (ev_clear_e2 || (ev_valid_s2 && ev_bin_s2 == bin[BIN_W-1:0])) begin
          ev_hist_q[bin] <= ev_hist_d;
        end
      end
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin : ev_hist_snap_regs
    integer bin;
    if (!dbg_rst_n) begin
      for (bin = 0; bin < ND_HIST_BINS; bin = bin + 1) begin
        ev_hist_snap_q[bin] <= {LAT_W{1'b0}};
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
