// APB4 and register bus protocol of nd_config_regs
module nd_regs_checker (
    input        clk,
    input        dbg_rst_n,
    input        dbg_rst_n_clk,
    input        psel,
    input        penable,
    input        pwrite,
    input [15:0] paddr,
    input [31:0] pwdata,
    input [ 3:0] pstrb,
    input [ 2:0] pprot,
    input        pready,
    input        pslverr,
    input        tap_req_valid,
    input        tap_rsp_valid,
    input        tap_rsp_err,
    input [31:0] tap_rsp_rdata,
    input        rb_valid,
    input        dbg_en,
    input        sec_dbg_en,
    input        fn_rst_req,
    input        apb_active,
    input        tap_active,
    input        apb_wait,
    input        tap_wait,
    input        commit_waiting
);

  // Slave side
  a_no_ready_in_reset :
  assert property (@(posedge clk) !dbg_rst_n |-> !pready);

  // The TAP response flop runs on at edges 0 and 1, and its error and data are cleared
  a_tap_error_in_reset :
  assert property (@(posedge clk) !dbg_rst_n && tap_rsp_valid |-> tap_rsp_err && tap_rsp_rdata == '0);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) pslverr |-> pready);

  a_ready_in_transfer :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) pready |-> psel && penable && apb_active);

  a_ready_single :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) pready |=> !pready);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $rose(apb_active) |-> ##3 pready);

  // Master side, checked so that a bench bug cannot pass as a slave bug
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) psel && !penable |=> psel && penable);

  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!dbg_rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ));

  // Register bus, one access in flight
  a_bus_one_access :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) rb_valid |=> !rb_valid [* 3]);

  // TAP window
  a_tap_response_requested :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) tap_rsp_valid |-> tap_req_valid && tap_active);

  a_tap_fixed_latency :
  assert property (@(posedge clk) disable iff (!dbg_rst_n) $rose(tap_active) |-> ##3 tap_rsp_valid);

  // Request side cleared just after edge 1 of a debug reset, FN_RST_REQ at edge 2
  logic armed = 1'b0;
  always @(posedge clk) if (dbg_rst_n) armed <= 1'b1;

  a_request_side_in_reset :
  assert property (@(posedge clk) armed && (!dbg_rst_n_clk || $past(!dbg_rst_n_clk)) |->
                   !rb_valid && !dbg_en && !sec_dbg_en);

  a_fn_rst_req_in_reset :
  assert property (@(posedge clk) armed && $past(!dbg_rst_n_clk) |-> !fn_rst_req);

  // cover points
  c_apb_tap_same_cycle :
  cover property (@(posedge clk) disable iff (!dbg_rst_n) apb_wait && tap_wait);

  // still pending two cycles on, so the copy waited for idle
  c_commit_waits_idle :
  cover property (@(posedge clk) disable iff (!dbg_rst_n)
                  commit_waiting ##1 commit_waiting ##1 commit_waiting);

endmodule

bind nd_config_regs nd_regs_checker u_regs_checker (
    .clk          (clk),
    .dbg_rst_n    (dbg_rst_n),
    .dbg_rst_n_clk(dbg_rst_n_clk),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .pready       (pready),
    .pslverr      (pslverr),
    .tap_req_valid(tap_req_valid),
    .tap_rsp_valid(tap_rsp_valid),
    .tap_rsp_err  (tap_rsp_err),
    .tap_rsp_rdata(tap_rsp_rdata),
    .rb_valid     (rb_valid),
    .dbg_en       (dbg_en),
    .sec_dbg_en   (sec_dbg_en),
    .fn_rst_req   (fn_rst_req),
    .apb_active   (cfg_apb_active_q),
    .tap_active   (cfg_tap_active_q),
    .apb_wait     (cfg_apb_wait),
    .tap_wait     (cfg_tap_wait),
    .commit_waiting(|(commit_pending & ~commit))
);
