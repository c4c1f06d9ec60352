// Clock, debug reset, APB, nd_config_regs and stub targets of tb_regs and tb_tap (included in the module body)

  // Clock and reset
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  logic dbg_rst_raw_n;
  wire  dbg_rst_n;
  wire  dbg_rst_n_clk;

  nd_rst_sync u_rst_sync (
      .clk           (clk),
      .rst_n_in      (dbg_rst_raw_n),
      .rst_n_out     (dbg_rst_n),
      .rst_n_gate_out(),
      .rst_n_clk_out (dbg_rst_n_clk)
  );

  // APB
  logic psel = 0, penable = 0, pwrite = 0;
  logic [15:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [ 3:0] pstrb = 0;
  logic [ 2:0] pprot = 0;
  wire  [31:0] prdata;
  wire pready, pslverr;

  // Register bus
  wire rb_valid, rb_write, rb_secure;
  wire [15:0] rb_addr;
  wire [31:0] rb_wdata;
  wire [3:0] rb_wstrb;
  wire [NT-1:0] rb_hit_all;
  wire [NT*32-1:0] rb_rdata_all;
  wire dbg_en, sec_dbg_en, fn_rst_req;
  wire [NP-1:0] commit;

  // The including bench declares the TAP window, pin and commit_pending signals
  nd_config_regs #(
      .NUM_PORTS(NP)
  ) u_regs (
      .clk           (clk),
      .dbg_rst_n     (dbg_rst_n),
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
      .fn_rst_active (fn_rst_active),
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

  // Stub targets from STUB_BASE on
  for (genvar s = 0; s < STUBS; s++) begin : g_stub
    nd_tb_rb_stub #(
        .REGION_FIRST(STUB_FIRST[s]),
        .REGION_LAST (STUB_LAST[s])
    ) u_stub (
        .clk      (clk),
        .dbg_rst_n(dbg_rst_n),
        .rb_valid (rb_valid),
        .rb_write (rb_write),
        .rb_addr  (rb_addr),
        .rb_wdata (rb_wdata),
        .rb_wstrb (rb_wstrb),
        .rb_hit   (rb_hit_all[STUB_BASE+s]),
        .rb_rdata (rb_rdata_all[(STUB_BASE+s)*32+:32])
    );
  end

  // Run bookkeeping
  string test_name;
  int unsigned seed;
  int cycle;

  task automatic fail(string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, msg);
    $fatal(1);
  endtask
