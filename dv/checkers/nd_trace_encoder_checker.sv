// Assertions on nd_trace_encoder, bound into every instance
module nd_trace_encoder_checker (
    input logic clk,
    input logic dbg_rst_n,
    input logic [3:0] port_index,
    input logic sec_dbg_en,
    input logic [4:0] fn_free,
    input logic [28:0] fn_drop_loss,
    input logic enc_rec_valid,
    input logic [255:0] enc_rec_data,
    input logic [1:0] enc_rec_nwords_m1,
    input logic enc_rec_secure,
    input logic enc_idle,
    input logic queue_drops,
    input logic queue_takes,
    input logic need_full,
    input logic [28:0] loss_count,
    input logic push_full,
    input logic sync_q,
    input logic sync_req,
    input logic first_q
);
  localparam logic [4:0] FifoWords = 5'd16;
  localparam logic [4:0] QuietHold = 5'd16;

  logic [63:0] header;
  logic [ 3:0] rtype;
  assign header = enc_rec_data[63:0];
  assign rtype  = header[3:0];

  // Every traced completion outside a flush is taken or dropped by the queue, and one entry leaves
  // per cycle, so after this quiet time the queue is empty. Completions that arrive during a
  // functional-reset flush are not seen here, which only makes the check weaker.
  logic [4:0] quiet_cycles;
  always_ff @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) quiet_cycles <= 5'd0;
    else if (queue_takes || queue_drops) quiet_cycles <= 5'd0;
    else if (quiet_cycles != QuietHold) quiet_cycles <= quiet_cycles + 5'd1;
  end

  // header agrees with the port signals
  a_nwords :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid |-> header[9:8] == enc_rec_nwords_m1 && header[7:4] == port_index &&
      header[10] == enc_rec_secure);
  a_type :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid |-> rtype == 4'd1 || rtype == 4'd2 || rtype == 4'd3);
  a_loss_shape :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype == 4'd3 |-> enc_rec_nwords_m1 == 2'd1 && header[63:35] != 0 &&
      header[34:10] == 0);
  a_tail_words_zero :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid |-> (enc_rec_data >> (64 * (int'(enc_rec_nwords_m1) + 1))) == 256'd0);

  // a record fits the space seen when it was built, after the one before it
  a_fits :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid |-> int'(enc_rec_nwords_m1) + 1 +
      ($past(
      enc_rec_valid
  ) ? int'($past(
      enc_rec_nwords_m1
  )) + 1 : 0) <= int'($past(
      fn_free
  )));

  // secure content only while secure debug was enabled at build
  a_secure :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && enc_rec_secure |-> $past(
      sec_dbg_en
  ));

  // a compact record never follows a loss that no full record has carried yet
  a_compact_after_loss :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype == 4'd1 |-> !$past(
      need_full
  ) && $past(
      loss_count
  ) == 0);

  // queue losses always sit behind an entry taken in the same cycle
  a_queue_marker :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) queue_drops |-> queue_takes);

  a_idle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) enc_idle |-> !enc_rec_valid);

  // a count the funnel gives back is registered, pending two cycles later (saturated at most),
  // and the next record is full
  a_drop_loss_pending :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      fn_drop_loss != 0 |=> ##1 loss_count >= $past(
      fn_drop_loss, 2
  ) && need_full);

  // standalone loss record only from an idle source
  a_loss_idle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype == 4'd3 |-> $past(
      fn_free
  ) == FifoWords && !$past(
      enc_rec_valid
  ) && $past(
      quiet_cycles
  ) == QuietHold);

  // cover points
  c_full_with_loss :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype == 4'd2 && header[63:35] != 0);

  c_loss_record :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) enc_rec_valid && rtype == 4'd3);

  // quiet time over while the FIFO still drained
  c_loss_after_drain :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype == 4'd3 && $past(
      quiet_cycles, 2
  ) == QuietHold && ($past(
      fn_free, 2
  ) != FifoWords || $past(
      enc_rec_valid, 2
  )));

  // sync is the reason, not a first record or a loss
  c_sync_full :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      push_full && (sync_q || sync_req) && !first_q && !need_full);

  c_drop_loss :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) fn_drop_loss != 0);

  c_redacted :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
      enc_rec_valid && rtype != 4'd3 && header[13]);

endmodule

bind nd_trace_encoder nd_trace_encoder_checker u_trace_encoder_checker (
    .clk(clk),
    .dbg_rst_n(dbg_rst_n),
    .port_index(port_index),
    .sec_dbg_en(sec_dbg_en),
    .fn_free(fn_free),
    .fn_drop_loss(fn_drop_loss),
    .enc_rec_valid(enc_rec_valid),
    .enc_rec_data(enc_rec_data),
    .enc_rec_nwords_m1(enc_rec_nwords_m1),
    .enc_rec_secure(enc_rec_secure),
    .enc_idle(enc_idle),
    .queue_drops(u_queue.enc_drops != 2'd0),
    .queue_takes(u_queue.enc_takes != 3'd0),
    .need_full(enc_need_full_q),
    .loss_count(enc_loss_q),
    .push_full(enc_push_full),
    .sync_q(enc_sync_q),
    .sync_req(snk_sync_req),
    .first_q(enc_first_q)
);
