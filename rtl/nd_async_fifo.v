// Dual-clock FIFO with flop storage and Gray-coded pointers. Each side keeps a binary pointer for
// addressing and a registered Gray copy one bit wider than the index, and the Gray copy crosses
// to the other side through a two-stage nd_sync. The write side is full when the synchronized
// read pointer is exactly one lap behind, and the read side is empty when the synchronized write
// pointer equals its own, so both flags are pessimistic and never let a word be lost or read twice.
module nd_async_fifo #(
    parameter integer WIDTH   = 65,
    parameter integer DEPTH_W = 2
) (
    wr_clk,
    wr_rst_n,
    wr_valid,
    wr_ready,
    wr_data,
    rd_clk,
    rd_rst_n,
    rd_valid,
    rd_ready,
    rd_data
);
  localparam integer DEPTH = 1 << DEPTH_W;
  localparam integer PTR_W = DEPTH_W + 1;

  // Gray pointers one lap apart differ in exactly their two top bits
  localparam integer GRAY_LAP = 3 << (PTR_W - 2);

  input wr_clk;
  input wr_rst_n;
  input wr_valid;
  output wr_ready;
  input [WIDTH-1:0] wr_data;
  input rd_clk;
  input rd_rst_n;
  output rd_valid;
  input rd_ready;
  output [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_bin_q;
  reg [PTR_W-1:0] wr_gray_q;
  reg [PTR_W-1:0] rd_bin_q;
  reg [PTR_W-1:0] rd_gray_q;
  wire [PTR_W-1:0] wr_rd_gray;
  wire [PTR_W-1:0] rd_wr_gray;

  // write side
  wire wr_full = ((wr_gray_q ^ wr_rd_gray) == GRAY_LAP[PTR_W-1:0]);
  wire wr_push = wr_valid & ~wr_full;
  wire [PTR_W-1:0] wr_bin_next = wr_bin_q + {{(PTR_W - 1) {1'b0}}, wr_push};

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= {PTR_W{1'b0}};
      wr_gray_q <= {PTR_W{1'b0}};
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      fifo_mem[wr_bin_q[DEPTH_W-1:0]] <= wr_data;
    end
  end

  nd_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (wr_rd_gray)
  );

  assign wr_ready = ~wr_full;

  // read side
  wire rd_empty = (rd_gray_q == rd_wr_gray);
  wire rd_pop = rd_ready & ~rd_empty;
  wire [PTR_W-1:0] rd_bin_next = rd_bin_q + {{(PTR_W - 1) {1'b0}}, rd_pop};

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= {PTR_W{1'b0}};
      rd_gray_q <= {PTR_W{1'b0}};
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  nd_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (rd_wr_gray)
  );

  // The head entry is read straight from the storage flops. A slot is
  // written only while the read side cannot see it as filled, so the
  // word is stable for as long as rd_valid is high.
  assign rd_valid = ~rd_empty;
  assign rd_data  = fifo_mem[rd_bin_q[DEPTH_W-1:0]];

endmodule
