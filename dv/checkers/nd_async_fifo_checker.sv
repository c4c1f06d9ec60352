// Occupancy, Gray code and order assertions of the dual-clock FIFO
module nd_async_fifo_checker #(
    parameter integer WIDTH   = 65,
    parameter integer DEPTH_W = 2
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic wr_valid,
    input logic wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic rd_valid,
    input logic rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [DEPTH_W:0] wr_bin,
    input logic [DEPTH_W:0] wr_gray,
    input logic [DEPTH_W:0] wr_rd_gray,
    input logic [DEPTH_W:0] rd_bin,
    input logic [DEPTH_W:0] rd_gray,
    input logic [DEPTH_W:0] rd_wr_gray
);

  localparam int DEPTH = 1 << DEPTH_W;
  localparam int PTR_W = DEPTH_W + 1;

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    for (int i = 0; i < PTR_W; i++) gray_to_bin[i] = ^(gray >> i);
  endfunction

  logic push, pop;
  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Words between the two pointers, and as each side sees it through its
  // synchronizer. Both views must be on the safe side of the truth.
  logic [PTR_W-1:0] occupancy, wr_view, rd_view;
  assign occupancy = wr_bin - rd_bin;
  assign wr_view   = wr_bin - gray_to_bin(wr_rd_gray);
  assign rd_view   = gray_to_bin(rd_wr_gray) - rd_bin;

  // write side
  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_gray == (wr_bin ^ (wr_bin >> 1)));

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  a_push_not_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) push |-> occupancy < PTR_W'(DEPTH));

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    occupancy <= PTR_W'(DEPTH) && wr_view >= occupancy && wr_view <= PTR_W'(DEPTH));

  // read side
  a_rd_gray_code :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_gray == (rd_bin ^ (rd_bin >> 1)));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  a_pop_not_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) pop |-> occupancy != '0);

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    occupancy <= PTR_W'(DEPTH) && rd_view <= occupancy);

  // Order without a scoreboard
  // Every push stores its sequence number and word in a shadow slot at the
  // write index. The head must carry the number of pops so far, so a word
  // that is lost, repeated or reordered fails here.
  logic [31:0] wr_seq, rd_seq;
  logic [31:0] seq_shadow[DEPTH];
  logic [WIDTH-1:0] data_shadow[DEPTH];

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_seq <= '0;
    else if (push) wr_seq <= wr_seq + 1'b1;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && push) begin
      seq_shadow[wr_bin[DEPTH_W-1:0]]  <= wr_seq;
      data_shadow[wr_bin[DEPTH_W-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_seq <= '0;
    else if (pop) rd_seq <= rd_seq + 1'b1;
  end

  a_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid |-> seq_shadow[rd_bin[DEPTH_W-1:0]] == rd_seq &&
      data_shadow[rd_bin[DEPTH_W-1:0]] == rd_data);

  // cover points
  c_full_refused :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_valid && !wr_ready);

  c_full :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) occupancy == PTR_W'(DEPTH));

  c_pop_last :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n) pop && occupancy == PTR_W'(1));

  c_push_in_read_reset :
  cover property (@(posedge wr_clk) disable iff (!wr_rst_n) push && !rd_rst_n);

  c_reset_with_words :
  cover property (@(posedge wr_clk) !wr_rst_n && $past(wr_rst_n) && $past(occupancy) != '0);

endmodule

bind nd_async_fifo nd_async_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH_W(DEPTH_W)
) u_async_fifo_checker (
    .wr_clk    (wr_clk),
    .wr_rst_n  (wr_rst_n),
    .wr_valid  (wr_valid),
    .wr_ready  (wr_ready),
    .wr_data   (wr_data),
    .rd_clk    (rd_clk),
    .rd_rst_n  (rd_rst_n),
    .rd_valid  (rd_valid),
    .rd_ready  (rd_ready),
    .rd_data   (rd_data),
    .wr_bin    (wr_bin_q),
    .wr_gray   (wr_gray_q),
    .wr_rd_gray(wr_rd_gray),
    .rd_bin    (rd_bin_q),
    .rd_gray   (rd_gray_q),
    .rd_wr_gray(rd_wr_gray)
);
