// Proof harness of nd_async_fifo with two free clocks

module nd_async_fifo_formal (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic wr_valid,
    input logic [3:0] wr_data,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic rd_ready,
    input logic [`FIFO_DEPTH_W+1:0] track_pick
);

  localparam int WIDTH = 4;
  localparam int DEPTH_W = `FIFO_DEPTH_W;
  localparam int DEPTH = 1 << DEPTH_W;
  localparam int PTR_W = DEPTH_W + 1;

  // Push and pop counts run modulo four times the depth, so a word that
  // came out twice or never shows up as a count out of step.
  localparam int COUNT_W = DEPTH_W + 2;

  logic wr_ready, rd_valid;
  logic [WIDTH-1:0] rd_data;

  nd_async_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH_W(DEPTH_W)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  logic push, pop;
  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Resets
  // The first step is in reset. The read side may stay in reset after the
  // write side leaves it, as the port's reset synchronizer holds it, but it
  // may enter reset only with the write side, or before it has run a cycle
  // since the write side left.
  logic reset_seen = 1'b0;
  logic rd_fresh;

  // read_slang takes an asynchronous set only with an else branch
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  always_ff @(posedge rd_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) rd_fresh <= 1'b1;
    else if (rd_rst_n) rd_fresh <= 1'b0;
  end

  always_comb begin
    am_reset_first : assume (reset_seen || !wr_rst_n);
    am_read_with_write : assume (wr_rst_n || !rd_rst_n);
    am_read_alone : assume (rd_rst_n || !wr_rst_n || rd_fresh);
  end

  // Push and pop counts, tracked word
  // The word pushed when the push count equals track_index is copied, and
  // the head must equal the copy whenever the pop count reaches the same
  // value. The index starts at any value and is taken again from a free
  // input at write clock edges during the write reset, so the proof covers
  // every position. Each side toggles its own flag at the tracked push or
  // pop, so the word is inside while the two flags differ.
  logic [COUNT_W-1:0] wr_count, rd_count, track_index, occupancy;
  logic track_pushed, track_popped, track_inside;
  logic [WIDTH-1:0] track_data;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_count <= '0;
      track_pushed <= 1'b0;
    end else if (push) begin
      wr_count <= wr_count + 1'b1;
      if (wr_count == track_index) track_pushed <= !track_pushed;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) track_index <= track_pick;
    if (push && wr_count == track_index) track_data <= wr_data;
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_count <= '0;
      track_popped <= 1'b0;
    end else if (pop) begin
      rd_count <= rd_count + 1'b1;
      if (rd_count == track_index) track_popped <= !track_popped;
    end
  end

  assign occupancy = wr_count - rd_count;
  assign track_inside = track_pushed != track_popped;

  // Gray pointers before the last edge of their own clock
  logic [PTR_W-1:0] wr_gray_last, rd_gray_last;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_gray_last <= '0;
    else wr_gray_last <= dut.wr_gray_q;
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_gray_last <= '0;
    else rd_gray_last <= dut.rd_gray_q;
  end

`ifndef COVER
  always_comb begin
    if (reset_seen) begin
      as_push_room : assert (!push || occupancy < COUNT_W'(DEPTH));
      as_pop_word : assert (!rd_valid || occupancy != '0);
      as_occupancy : assert (occupancy <= COUNT_W'(DEPTH));
      as_order_written : assert (!rd_valid || rd_count != track_index || track_inside);
      as_order_data : assert (!rd_valid || rd_count != track_index || rd_data == track_data);
      as_wr_gray_step : assert ($countones(dut.wr_gray_q ^ wr_gray_last) <= 1);
      as_rd_gray_step : assert ($countones(dut.rd_gray_q ^ rd_gray_last) <= 1);
    end
  end
`else
  always_comb begin
    if (reset_seen) begin
      cv_full_refused : cover (wr_valid && !wr_ready && occupancy == COUNT_W'(DEPTH));
      cv_tracked_second_lap :
      cover (pop && rd_count == track_index && track_index == COUNT_W'(DEPTH));
      cv_push_in_read_reset : cover (push && !rd_rst_n && occupancy == COUNT_W'(DEPTH - 1));
      cv_drained : cover (!rd_valid && rd_count == COUNT_W'(DEPTH + 1));
    end
  end
`endif

`ifdef STRENGTHEN
  // Invariants that make the properties above inductive
  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    for (int i = 0; i < PTR_W; i++) gray_to_bin[i] = ^(gray >> i);
  endfunction

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [PTR_W-1:0] wr_bin, rd_bin, rd_seen_1, rd_seen_2, wr_seen_1, wr_seen_2;
  logic [COUNT_W-1:0] track_ahead;
  logic [  WIDTH-1:0] track_slot;

  assign wr_bin = dut.wr_bin_q;
  assign rd_bin = dut.rd_bin_q;

  // Write pointer as the read side has sampled it, oldest in stage 2, and
  // the read pointer as the write side has sampled it
  assign rd_seen_1 = gray_to_bin(dut.u_wr_ptr_sync.sync_chain_q[PTR_W-1:0]);
  assign rd_seen_2 = gray_to_bin(dut.u_wr_ptr_sync.sync_chain_q[2*PTR_W-1:PTR_W]);
  assign wr_seen_1 = gray_to_bin(dut.u_rd_ptr_sync.sync_chain_q[PTR_W-1:0]);
  assign wr_seen_2 = gray_to_bin(dut.u_rd_ptr_sync.sync_chain_q[2*PTR_W-1:PTR_W]);

  assign track_ahead = track_index - rd_count;
  assign track_slot = dut.fifo_mem[track_index[DEPTH_W-1:0]];

  always_comb begin
    if (reset_seen) begin
      as_wr_count : assert (wr_count[PTR_W-1:0] == wr_bin);
      as_rd_count : assert (rd_count[PTR_W-1:0] == rd_bin);
      as_wr_gray : assert (dut.wr_gray_q == bin_to_gray(wr_bin));
      as_rd_gray : assert (dut.rd_gray_q == bin_to_gray(rd_bin));
      as_wr_gray_last :
      assert (wr_gray_last == bin_to_gray(wr_bin) || wr_gray_last == bin_to_gray(wr_bin - 1'b1));
      as_rd_gray_last :
      assert (rd_gray_last == bin_to_gray(rd_bin) || rd_gray_last == bin_to_gray(rd_bin - 1'b1));
      as_rd_seen_2 : assert (rd_seen_2 - rd_bin <= rd_seen_1 - rd_bin);
      as_rd_seen_1 : assert (rd_seen_1 - rd_bin <= wr_bin - rd_bin);
      as_wr_seen_2 : assert (wr_bin - wr_seen_2 <= PTR_W'(DEPTH));
      as_wr_seen_1 : assert (wr_bin - wr_seen_1 <= wr_bin - wr_seen_2);
      as_wr_seen_0 : assert (wr_bin - rd_bin <= wr_bin - wr_seen_1);
      as_track_window : assert (track_inside == (track_ahead < occupancy));
      as_track_slot : assert (!track_inside || track_slot == track_data);
      as_fresh :
      assert (!rd_fresh || (rd_count == '0 && !track_popped && rd_gray_last == '0 &&
          dut.u_wr_ptr_sync.sync_chain_q == '0 && dut.u_rd_ptr_sync.sync_chain_q == '0));
    end
  end
`endif

endmodule
