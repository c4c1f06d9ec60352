// Clock crossing of nd_tap
module nd_tap_checker (
    input        tck,
    input        clk,
    input        dbg_rst_n,
    input        dbg_rst_n_clk,
    input        tck_dbg_rst_n,
    input        tck_busy,
    input        tck_req_toggle,
    input [48:0] tck_req_payload,
    input        clk_req_toggle,
    input        clk_ack_toggle,
    input        tap_req_valid,
    input [48:0] tap_req_payload,
    input        tap_rsp_valid,
    input        trst_n,
    input        busy_capture
);

  // tck side, nothing moves while an access is open
  a_tck_hold_while_busy :
  assert property (@(posedge tck) disable iff (!tck_dbg_rst_n) tck_busy |=> $stable(
      tck_req_toggle
  ) && $stable(
      tck_req_payload
  ));

  // clk side, one request per toggle, held until answered
  a_clk_start_on_toggle :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $rose(
      tap_req_valid
  ) |-> $past(
      clk_req_toggle != clk_ack_toggle
  ));

  a_clk_hold_request :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
                   tap_req_valid && !tap_rsp_valid |=> tap_req_valid && $stable(
      tap_req_payload
  ));

  a_clk_drop_after_response :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
                   tap_req_valid && tap_rsp_valid |=> !tap_req_valid && $changed(
      clk_ack_toggle
  ));

  a_clk_ack_only_on_response :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $changed(
      clk_ack_toggle
  ) |-> $past(
      tap_req_valid && tap_rsp_valid
  ));

  // The request payload seen on the clk side is the one the tck side holds
  a_clk_payload_matches :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $rose(
      tap_req_valid
  ) |-> tap_req_payload == $past(
      tck_req_payload
  ));

  // clk side cleared just after edge 1 of a debug reset
  logic armed = 1'b0;
  always @(posedge clk) if (dbg_rst_n) armed <= 1'b1;

  a_clk_side_in_reset :
  assert property (@(posedge clk) armed && (!dbg_rst_n_clk || $past(!dbg_rst_n_clk)) |->
                   !tap_req_valid && !clk_ack_toggle);

  // cover points, tck-side state sampled on clk
  c_busy_scan :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) busy_capture);

  c_trst_access_in_flight :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) !trst_n && tck_busy);

endmodule

bind nd_tap nd_tap_checker u_tap_checker (
    .tck            (tck),
    .clk            (clk),
    .dbg_rst_n      (dbg_rst_n),
    .dbg_rst_n_clk  (dbg_rst_n_clk),
    .tck_dbg_rst_n  (tck_dbg_rst_n),
    .tck_busy       (tck_busy),
    .tck_req_toggle (tck_req_toggle_q),
    .tck_req_payload({tck_req_write_q, tck_req_addr_q, tck_req_wdata_q}),
    .clk_req_toggle (clk_req_toggle),
    .clk_ack_toggle (clk_ack_toggle_q),
    .tap_req_valid  (tap_req_valid),
    .tap_req_payload({tap_req_write, tap_req_addr, tap_req_wdata}),
    .tap_rsp_valid  (tap_rsp_valid),
    .trst_n         (trst_n),
    .busy_capture   ((tap_state_q == ST_CAPTURE_DR) && tap_sel_access && tck_busy)
);
