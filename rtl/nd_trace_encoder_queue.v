// Completion queue of the trace encoder: four entries, up to two writes per cycle (write
// completion first) and one read. A completion that finds no room is counted on the newest entry
// that precedes it, so its loss is reported in completion order when that entry leaves.
module nd_trace_encoder_queue #(
    parameter ENTRY_W = 8
) (
    clk,
    dbg_rst_n,
    flush,
    in_w_valid,
    in_w_entry,
    in_r_valid,
    in_r_entry,
    pop,
    head_valid,
    head_entry,
    head_lost,
    flush_lost,
    queue_empty
);
  localparam integer DEPTH = 4;
  localparam integer INDEX_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer MARK_W = 2;

  input clk;
  input dbg_rst_n;
  input flush;
  input in_w_valid;
  input [ENTRY_W-1:0] in_w_entry;
  input in_r_valid;
  input [ENTRY_W-1:0] in_r_entry;
  input pop;
  output head_valid;
  output [ENTRY_W-1:0] head_entry;
  output [MARK_W-1:0] head_lost;
  output [4:0] flush_lost;
  output queue_empty;

  reg [MARK_W-1:0] enc_mark_q[0:DEPTH-1];
  reg [INDEX_W-1:0] enc_rd_q;
  reg [INDEX_W-1:0] enc_wr_q;
  reg [COUNT_W-1:0] enc_count_q;

  // room after this cycle's read
  wire enc_pop = pop & (enc_count_q != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] enc_kept = enc_count_q - {{(COUNT_W - 1) {1'b0}}, enc_pop};
  wire [COUNT_W-1:0] enc_room = DEPTH[COUNT_W-1:0] - enc_kept;
  wire enc_take_w = in_w_valid & (enc_room != {COUNT_W{1'b0}});
  wire enc_take_r = in_r_valid & (enc_room > {{(COUNT_W - 1) {1'b0}}, enc_take_w});
  wire [MARK_W-1:0] enc_drops = {1'b0, in_w_valid & ~enc_take_w} + {1'b0, in_r_valid & ~enc_take_r};
  wire [COUNT_W-1:0] enc_takes = {{(COUNT_W - 1) {1'b0}}, enc_take_w} +
      {{(COUNT_W - 1) {1'b0}}, enc_take_r};
  wire [INDEX_W-1:0] enc_r_slot = enc_wr_q + {{(INDEX_W - 1) {1'b0}}, enc_take_w};
  wire [INDEX_W-1:0] enc_tail_slot = enc_wr_q + enc_takes[INDEX_W-1:0] - 1'b1;

  // lost completions of a flush: every entry plus the losses counted on it
  reg [4:0] enc_flush_lost;
  always @(*) begin : enc_flush_sum
    integer i;
    enc_flush_lost = {2'd0, enc_count_q};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (i[COUNT_W-1:0] < enc_count_q) begin
        enc_flush_lost = enc_flush_lost + {3'd0, enc_mark_q[enc_rd_q+i[INDEX_W-1:0]]};
      end
    end
  end

  // Each slot takes either completion through one mux, instead of two write
  // ports on an array.
  wire [DEPTH-1:0] enc_fill_w = {{(DEPTH - 1) {1'b0}}, enc_take_w} << enc_wr_q;
  wire [DEPTH-1:0] enc_fill_r = {{(DEPTH - 1) {1'b0}}, enc_take_r} << enc_r_slot;
  wire [DEPTH*ENTRY_W-1:0] enc_entries;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      reg [ENTRY_W-1:0] entry_q;

      always @(posedge clk) begin
        if (enc_fill_w[slot] | enc_fill_r[slot]) begin
          entry_q <= enc_fill_r[slot] ? in_r_entry : in_w_entry;
        end
      end

      assign enc_entries[slot*ENTRY_W+:ENTRY_W] = entry_q;
    end
  endgenerate

  always @(posedge clk or negedge dbg_rst_n) begin : enc_ptr_regs
    integer i;
    if (!dbg_rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        enc_mark_q[i] <= {MARK_W{1'b0}};
      end
      enc_rd_q <= {INDEX_W{1'b0}};
      enc_wr_q <= {INDEX_W{1'b0}};
      enc_count_q <= {COUNT_W{1'b0}};
    end else if (flush) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        enc_mark_q[i] <= {MARK_W{1'b0}};
      end
      enc_rd_q <= {INDEX_W{1'b0}};
      enc_wr_q <= {INDEX_W{1'b0}};
      enc_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (enc_take_w) enc_mark_q[enc_wr_q] <= {MARK_W{1'b0}};
      if (enc_take_r) enc_mark_q[enc_r_slot] <= {MARK_W{1'b0}};
      if (enc_drops != {MARK_W{1'b0}}) begin
        if (enc_takes != {COUNT_W{1'b0}}) enc_mark_q[enc_tail_slot] <= enc_drops;
        else enc_mark_q[enc_tail_slot] <= enc_mark_q[enc_tail_slot] + enc_drops;
      end
      enc_rd_q <= enc_rd_q + {{(INDEX_W - 1) {1'b0}}, enc_pop};
      enc_wr_q <= enc_wr_q + enc_takes[INDEX_W-1:0];
      enc_count_q <= enc_kept + enc_takes;
    end
  end

  assign head_valid  = (enc_count_q != {COUNT_W{1'b0}});
  assign head_entry  = enc_entries[enc_rd_q*ENTRY_W+:ENTRY_W];
  assign head_lost   = enc_mark_q[enc_rd_q];
  assign flush_lost  = enc_flush_lost;
  assign queue_empty = (enc_count_q == {COUNT_W{1'b0}});

endmodule
