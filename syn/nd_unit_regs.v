// Config registers and TAP as one unit for synthesis and layout, with the
// reset synchronizers of the top level in front of them.
module nd_unit_regs #(
    parameter integer NUM_PORTS = 16
) (
    clk,
    dbg_rst_n,
    fn_rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    dbgen,
    spiden,
    dbg_en,
    sec_dbg_en,
    fn_rst_req,
    commit,
    commit_pending,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit_all,
    rb_rdata_all
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TARGETS = NUM_PORTS + 3;

  input clk;
  input dbg_rst_n;
  input fn_rst_n;

  // APB4
  input psel;
  input penable;
  input pwrite;
  input [ND_RB_ADDR_W-1:0] paddr;
  input [ND_RB_DATA_W-1:0] pwdata;
  input [ND_RB_STRB_W-1:0] pstrb;
  input [2:0] pprot;
  output [ND_RB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // JTAG
  input tck;
  input trst_n;
  input tms;
  input tdi;
  output tdo;
  output tdo_en;

  // authentication and reset request
  input dbgen;
  input spiden;
  output dbg_en;
  output sec_dbg_en;
  output fn_rst_req;

  // commit
  output [NUM_PORTS-1:0] commit;
  input [NUM_PORTS-1:0] commit_pending;

  // register bus
  output rb_valid;
  output rb_write;
  output [ND_RB_ADDR_W-1:0] rb_addr;
  output [ND_RB_DATA_W-1:0] rb_wdata;
  output [ND_RB_STRB_W-1:0] rb_wstrb;
  output rb_secure;
  input [NUM_TARGETS-1:0] rb_hit_all;
  input [NUM_TARGETS*ND_RB_DATA_W-1:0] rb_rdata_all;

  wire dbg_rst_n_sync;
  wire fn_rst_n_clk;
  wire dbg_rst_n_clk;
  /* verilator lint_off UNUSEDSIGNAL */
  wire dbg_rst_n_gate;
  wire fn_rst_n_sync;
  wire fn_rst_n_gate;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tap_req_valid;
  wire tap_req_write;
  wire [ND_RB_ADDR_W-1:0] tap_req_addr;
  wire [ND_RB_DATA_W-1:0] tap_req_wdata;
  wire tap_rsp_valid;
  wire [ND_RB_DATA_W-1:0] tap_rsp_rdata;
  wire tap_rsp_err;

  nd_rst_sync u_dbg_rst_sync (
      .clk           (clk),
      .rst_n_in      (dbg_rst_n),
      .rst_n_out     (dbg_rst_n_sync),
      .rst_n_gate_out(dbg_rst_n_gate),
      .rst_n_clk_out (dbg_rst_n_clk)
  );

  nd_rst_sync u_fn_rst_sync (
      .clk           (clk),
      .rst_n_in      (fn_rst_n),
      .rst_n_out     (fn_rst_n_sync),
      .rst_n_gate_out(fn_rst_n_gate),
      .rst_n_clk_out (fn_rst_n_clk)
  );

  nd_config_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_TARGETS(NUM_TARGETS)
  ) u_config_regs (
      .clk           (clk),
      .dbg_rst_n     (dbg_rst_n_sync),
      .dbg_rst_n_clk (dbg_rst_n_clk),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .tap_req_valid (tap_req_valid),
      .tap_req_write (tap_req_write),
      .tap_req_addr  (tap_req_addr),
      .tap_req_wdata (tap_req_wdata),
      .tap_rsp_valid (tap_rsp_valid),
      .tap_rsp_rdata (tap_rsp_rdata),
      .tap_rsp_err   (tap_rsp_err),
      .dbgen         (dbgen),
      .spiden        (spiden),
      .fn_rst_active (~fn_rst_n_clk),
      .dbg_en        (dbg_en),
      .sec_dbg_en    (sec_dbg_en),
      .fn_rst_req    (fn_rst_req),
      .commit        (commit),
      .commit_pending(commit_pending),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_wstrb      (rb_wstrb),
      .rb_secure     (rb_secure),
      .rb_hit_all    (rb_hit_all),
      .rb_rdata_all  (rb_rdata_all)
  );

  nd_tap u_tap (
      .tck          (tck),
      .trst_n       (trst_n),
      .tms          (tms),
      .tdi          (tdi),
      .tdo          (tdo),
      .tdo_en       (tdo_en),
      .clk          (clk),
      .dbg_rst_n    (dbg_rst_n_sync),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .tap_req_valid(tap_req_valid),
      .tap_req_write(tap_req_write),
      .tap_req_addr (tap_req_addr),
      .tap_req_wdata(tap_req_wdata),
      .tap_rsp_valid(tap_rsp_valid),
      .tap_rsp_rdata(tap_rsp_rdata),
      .tap_rsp_err  (tap_rsp_err)
  );

endmodule
