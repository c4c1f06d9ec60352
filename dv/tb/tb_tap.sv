// Bench for nd_tap with nd_config_regs, a JTAG driver at up to 24 MHz TCK and APB traffic
`timescale 1ns / 1ps

module tb_tap;

  `include "nd_defs.vh"

  localparam int NP = 1;
  localparam int NT = NP + 3;
  localparam logic [31:0] IDCODE_EXPECT = 32'h14E4_4001;
  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_ACCESS = 4'b1000;
  localparam logic [3:0] IR_BYPASS = 4'b1111;
  // Run-Test/Idle cycles between window scans at 24 MHz TCK
  int RTI_CYCLES = 5;
  localparam int WATCHDOG_NS = 3_000_000;

  // Port block 0, run control, funnel and sink are all stubs
  localparam int STUBS = NT;
  localparam int STUB_BASE = 0;
  localparam logic [7:0] STUB_FIRST[STUBS] = '{8'h10, 8'h01, 8'h02, 8'h04};
  localparam logic [7:0] STUB_LAST[STUBS] = '{8'h10, 8'h01, 8'h03, 8'h04};

  // JTAG pins
  logic tck = 1'b0, trst_n, tms = 1'b1, tdi = 1'b0;
  wire tdo, tdo_en;

  // Window requests from the TAP, pins tied
  wire tap_req_valid, tap_req_write;
  wire [15:0] tap_req_addr;
  wire [31:0] tap_req_wdata;
  wire tap_rsp_valid, tap_rsp_err;
  wire [31:0] tap_rsp_rdata;
  wire dbgen = 1'b1;
  wire spiden = 1'b1;
  wire fn_rst_active = 1'b0;
  wire [NP-1:0] commit_pending = '0;

  `include "nd_tb_regs_setup.sv"

  nd_tap u_tap (
      .tck          (tck),
      .trst_n       (trst_n),
      .tms          (tms),
      .tdi          (tdi),
      .tdo          (tdo),
      .tdo_en       (tdo_en),
      .clk          (clk),
      .dbg_rst_n    (dbg_rst_n),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .tap_req_valid(tap_req_valid),
      .tap_req_write(tap_req_write),
      .tap_req_addr (tap_req_addr),
      .tap_req_wdata(tap_req_wdata),
      .tap_rsp_valid(tap_rsp_valid),
      .tap_rsp_rdata(tap_rsp_rdata),
      .tap_rsp_err  (tap_rsp_err)
  );

  // Clock-side counts
  int clk_requests;
  int clk_responses;
  int bus_writes[int];
  int open_under_trst;
  bit last_req_valid;

  always @(posedge clk) begin
    cycle++;
    if ($realtime > WATCHDOG_NS) fail("watchdog");
    if (tap_req_valid && !last_req_valid) clk_requests++;
    last_req_valid = tap_req_valid;
    if (tap_req_valid && tap_rsp_valid) clk_responses++;
    if (rb_valid && rb_write) bus_writes[rb_addr] = bus_writes.exists(rb_addr) ? bus_writes[rb_addr] + 1 : 1;
    if (!trst_n && dbg_rst_n && tap_issued != clk_responses) open_under_trst++;
  end

  // ---------------------------------------------------------------------
  // JTAG driver. TMS and TDI change while TCK is low, TDO is sampled before the rising edge.
  real tck_half;
  bit  in_update;  // parked in Update-DR, the next edge decides where to go

  task automatic jtag_bit(bit tms_value, bit tdi_value, output bit tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_half * 1ns);
    tdo_value = tdo;
    tck = 1'b1;
    #(tck_half * 1ns);
    tck = 1'b0;
  endtask

  task automatic jtag_tms(bit tms_value);
    bit unused;
    jtag_bit(tms_value, 1'b0, unused);
  endtask

  task automatic tms_reset();
    repeat (5) jtag_tms(1);
    jtag_tms(0);
    in_update = 0;
  endtask

  task automatic scan_ir(bit [3:0] code, output bit [3:0] captured);
    if (in_update) jtag_tms(0);
    in_update = 0;
    jtag_tms(1);
    jtag_tms(1);
    jtag_tms(0);
    jtag_tms(0);
    for (int i = 0; i < 4; i++) begin
      bit out;
      jtag_bit(i == 3, code[i], out);
      captured[i] = out;
    end
    jtag_tms(1);
    jtag_tms(0);
  endtask

  // DR scan from Run-Test/Idle or Update-DR, ending with rti_after cycles in Run-Test/Idle
  task automatic scan_dr(bit [63:0] data_in, int len, int rti_after, output bit [63:0] data_out);
    data_out = '0;
    jtag_tms(1);
    jtag_tms(0);
    jtag_tms(0);
    for (int i = 0; i < len; i++) begin
      bit out;
      jtag_bit(i == len - 1, data_in[i], out);
      data_out[i] = out;
    end
    jtag_tms(1);
    if (rti_after == 0) begin
      in_update = 1;
    end else begin
      repeat (rti_after) jtag_tms(0);
      in_update = 0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Window model
  bit [31:0] mem            [int];
  bit        m_ctrl_dbg;
  bit        m_ctrl_fn;
  bit        issued_pending;
  bit [31:0] issued_rdata;
  bit        issued_err;
  int        tap_issued;
  int        busy_seen;

  function automatic void model_reset();
    mem.delete();
    m_ctrl_dbg = 0;
    m_ctrl_fn = 0;
    issued_pending = 0;
    issued_err = 1;
    issued_rdata = 0;
  endfunction

  function automatic bit mapped(bit [15:0] a);
    return a[15:8] == 8'h00 || a[15:8] == 8'h01 || a[15:8] == 8'h02 || a[15:8] == 8'h03 ||
        a[15:8] == 8'h04 || a[15:8] == 8'h10;
  endfunction

  function automatic void model_access(bit write, bit [15:0] a, bit [31:0] wd);
    a[1:0] = 0;
    issued_err = !mapped(a);
    issued_rdata = 0;
    if (a[15:8] == 8'h00) begin
      if (write && a == ND_REG_DBG_CTRL) begin
        m_ctrl_dbg = wd[0];
        m_ctrl_fn  = wd[2];
      end
      if (!write) begin
        case (a)
          ND_REG_ID: issued_rdata = ND_ID_VALUE;
          ND_REG_PARAMS: issued_rdata = 32'h0030_4401;
          ND_REG_DBG_CTRL: issued_rdata = {29'd0, m_ctrl_fn, 1'b0, m_ctrl_dbg};
          default: issued_rdata = 0;
        endcase
      end
    end else if (mapped(a)) begin
      if (write) mem[a] = wd;
      else issued_rdata = mem.exists(a) ? mem[a] : 0;
    end
  endfunction

  // One window scan: checks the captured status against the model and
  // issues the request in the model when the scan was accepted.
  task automatic window_scan(bit go, bit write, bit [15:0] addr, bit [31:0] wdata, int rti_after,
                             output bit busy, output bit err, output bit [31:0] rdata);
    bit [63:0] out;
    bit [63:0] in_bits = {14'd0, wdata, addr, write, go};
    scan_dr(in_bits, 50, rti_after, out);
    busy  = out[0];
    err   = out[1];
    rdata = out[49:18];
    if (out[17:2] !== 0) fail("window status bits 17:2 not zero");
    if (busy) begin
      busy_seen++;
      if (rdata !== 0) fail("busy scan shows data");
    end else begin
      if (err !== issued_err) fail($sformatf("window error %b expected %b", err, issued_err));
      if (rdata !== issued_rdata)
        fail($sformatf("window data %h expected %h", rdata, issued_rdata));
      if (go) begin
        model_access(write, addr, wdata);
        tap_issued++;
      end
    end
  endtask

  task automatic window_write(bit [15:0] addr, bit [31:0] data, int rti = RTI_CYCLES);
    bit busy, err;
    bit [31:0] rdata;
    window_scan(1, 1, addr, data, rti, busy, err, rdata);
    if (busy) fail("scan after the stated Run-Test/Idle count reported busy");
  endtask

  task automatic window_read(bit [15:0] addr, int rti = RTI_CYCLES);
    bit busy, err;
    bit [31:0] rdata;
    window_scan(1, 0, addr, 0, rti, busy, err, rdata);
    if (busy) fail("scan after the stated Run-Test/Idle count reported busy");
  endtask

  task automatic window_collect(int rti = RTI_CYCLES);
    bit busy, err;
    bit [31:0] rdata;
    window_scan(0, 0, 0, 0, rti, busy, err, rdata);
    if (busy) fail("scan after the stated Run-Test/Idle count reported busy");
  endtask

  // ---------------------------------------------------------------------
  // APB background traffic on its own addresses, checked by its own model
  bit apb_run;
  bit [31:0] apb_mem[int];

  task automatic apb_traffic();
    while (apb_run) begin
      bit write = $urandom_range(0, 1);
      bit [15:0] a = 16'h0400 + 16'($urandom_range(0, 15) * 4);
      bit [31:0] d = $urandom;
      @(posedge clk);
      #1ps;
      if (!dbg_rst_n) continue;
      psel = 1;
      penable = 0;
      pwrite = write;
      paddr = a;
      pwdata = d;
      pstrb = write ? 4'hF : 4'h0;
      pprot = 3'b000;
      @(posedge clk);
      #1ps;
      penable = 1;
      do @(posedge clk); while (!pready);
      if (!write && !pslverr) begin
        bit [31:0] expect_value = apb_mem.exists(a) ? apb_mem[a] : 0;
        if (prdata !== expect_value)
          fail($sformatf("APB read %h = %h expected %h", a, prdata, expect_value));
      end
      if (write) apb_mem[a] = d;
      #1ps;
      psel = 0;
      penable = 0;
      // Mostly back to back so the TAP meets a busy bus
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  task automatic random_gap();
    // TCK may stop between scans, which moves its phase against clk
    if ($urandom_range(0, 3) == 0) #($urandom_range(1, 50000) * 1ps);
  endtask

  task automatic test_idcode();
    bit [63:0] out;
    bit [ 3:0] captured;
    scan_dr(64'hDEAD_BEEF_0123_4567, 33, 1, out);
    if (out[31:0] !== IDCODE_EXPECT) fail($sformatf("IDCODE after TRST %h", out[31:0]));
    if (out[32] !== 1'b1) fail("IDCODE register longer than 32 bits or not shifting TDI");
    scan_ir(IR_BYPASS, captured);
    if (captured !== 4'b0001) fail($sformatf("IR capture %b", captured));
    tms_reset();
    scan_dr(64'h0, 32, 1, out);
    if (out[31:0] !== IDCODE_EXPECT) fail("IDCODE after Test-Logic-Reset by TMS");
    scan_ir(IR_IDCODE, captured);
    scan_dr(64'h0, 32, 1, out);
    if (out[31:0] !== IDCODE_EXPECT) fail("IDCODE instruction");
  endtask

  task automatic test_bypass();
    bit [63:0] out;
    bit [63:0] pattern = {$urandom, $urandom};
    bit [3:0] captured;
    bit [3:0] codes[3] = '{IR_BYPASS, 4'b0000, 4'b0101};
    foreach (codes[i]) begin
      scan_ir(codes[i], captured);
      scan_dr(pattern, 40, 1, out);
      if (out[0] !== 1'b0) fail("bypass capture not zero");
      if (out[39:1] !== pattern[38:0]) fail($sformatf("bypass with IR %b shifted wrong", codes[i]));
    end
  endtask

  task automatic test_window(int count);
    bit [3:0] captured;
    scan_ir(IR_ACCESS, captured);
    apb_run = 1;
    fork
      apb_traffic();
      begin
        for (int i = 0; i < count; i++) begin
          bit [15:0] a;
          case ($urandom_range(
              0, 5
          ))
            0: a = ND_REG_ID;
            1: a = ND_REG_DBG_CTRL;
            2: a = 16'h0800;
            3: a = 16'h0100 + 16'($urandom_range(0, 7) * 4);
            default: a = 16'h1000 + 16'($urandom_range(0, 7) * 4);
          endcase
          if ($urandom_range(0, 1)) window_write(a, $urandom);
          else window_read(a);
          random_gap();
        end
        window_collect();
        apb_run = 0;
      end
    join
    if (busy_seen != 0) fail("busy seen");
  endtask

  task automatic test_busy();
    bit [3:0] captured;
    bit busy, err;
    bit [31:0] rdata;
    scan_ir(IR_ACCESS, captured);
    for (int i = 0; i < 20; i++) begin
      window_write(16'h1000, 32'h1111_0000 + i, 0);
      // Scan at once through Select-DR: must find the access still open
      window_scan(1, 1, 16'h1000, 32'hBAD0_0000 + i, RTI_CYCLES, busy, err, rdata);
      if (!busy) fail("back-to-back scan did not report busy");
      // The refused write left no trace
      window_read(16'h1000);
      window_collect();
      random_gap();
    end
  endtask

  task automatic test_trst_phantom();
    bit [3:0] captured;
    for (int round = 0; round < 6; round++) begin
      int count = 2 * $urandom_range(0, 3) + 1;
      scan_ir(IR_ACCESS, captured);
      for (int i = 0; i < count; i++) window_write(16'h0100 + 16'(i * 4), $urandom);
      window_collect();
      if (clk_requests != tap_issued)
        fail($sformatf("%0d requests on clk side for %0d scans", clk_requests, tap_issued));
      // TAP reset alone, then a scan from the first TCK cycle after release
      if (round % 2 == 0) begin
        #(tck_half * 1ns);
        trst_n = 0;
        #(($urandom_range(1, 100)) * 1ns);
        trst_n = 1;
      end else begin
        repeat (5) jtag_tms(1);
      end
      in_update = 0;
      jtag_tms(0);
      scan_ir(IR_ACCESS, captured);
      window_read(16'h0100);
      window_collect();
      repeat (20) @(posedge clk);
      if (clk_requests != tap_issued)
        fail($sformatf("phantom request: %0d on clk side for %0d scans", clk_requests, tap_issued));
    end
  endtask

  task automatic test_trst_in_flight();
    bit [3:0] captured;
    bit busy, err;
    bit [31:0] rdata;
    int open_before;
    for (int round = 0; round < 8; round++) begin
      bit [15:0] a = 16'h1000 + 16'(round * 4);
      bit [31:0] d = $urandom;
      scan_ir(IR_ACCESS, captured);
      window_collect();
      clk_requests = 0;
      clk_responses = 0;
      tap_issued = 0;
      open_before = open_under_trst;

      // Write, one TCK edge in Run-Test/Idle so the request toggles
      window_write(a, d, 1);
      if (round % 2 == 1) begin
        while (!tap_req_valid && clk_responses == 0) @(posedge clk);
        repeat ($urandom_range(0, 2)) @(posedge clk);
      end else begin
        #(($urandom_range(0, 20)) * 1ns);
      end
      if (clk_responses != 0) fail("write answered before the TAP reset, the case was missed");

      // Long resets let the answer arrive while the TAP is still held
      trst_n = 0;
      #(($urandom_range(15, 250)) * 1ns);
      trst_n = 1;
      if (open_under_trst == open_before) fail("no clk edge saw the access open under trst_n");

      // Scan again at once, the reset selected IDCODE
      in_update = 0;
      jtag_tms(0);
      scan_ir(IR_ACCESS, captured);
      window_scan(1, 0, a, 0, RTI_CYCLES, busy, err, rdata);
      if (busy) fail("first scan after the TAP reset reported busy");
      window_collect();
      repeat (20) @(posedge clk);
      if (clk_requests != 2 || tap_issued != 2)
        fail($sformatf("%0d requests on clk side for %0d scans, expected 2", clk_requests,
                       tap_issued));
      if (!bus_writes.exists(a) || bus_writes[a] != 1)
        fail($sformatf("register %h written %0d times, expected once", a,
                       bus_writes.exists(a) ? bus_writes[a] : 0));
      random_gap();
    end
  endtask

  task automatic test_dbg_reset();
    bit [3:0] captured;
    bit busy, err;
    bit [31:0] rdata;
    scan_ir(IR_ACCESS, captured);
    for (int round = 0; round < 12; round++) begin
      window_write(16'h0100, 32'h5A5A_0000 + round);
      window_collect();
      // Debug reset at a random point around the update of the next access
      fork
        begin
          bit [63:0] out;
          scan_dr({14'd0, 32'hC0DE_0000 + round, 16'h0104, 1'b1, 1'b1}, 50, 0, out);
          jtag_tms(0);
          in_update = 0;
        end
        begin
          #(($urandom_range(2000, 2500)) * 1ns);
          dbg_rst_raw_n = 0;
        end
      join
      repeat ($urandom_range(1, 10)) @(posedge clk);
      // A scan inside the reset reports an error and issues nothing
      if (round % 3 == 0) begin
        bit [63:0] out;
        clk_requests = 0;
        scan_dr({14'd0, 32'hFFFF_FFFF, 16'h0108, 1'b1, 1'b1}, 50, RTI_CYCLES, out);
        if (out[1] !== 1'b1 || out[0] !== 1'b0) fail("scan during debug reset not error");
        if (clk_requests != 0) fail("request issued during debug reset");
      end
      #(($urandom_range(0, 50)) * 1ns);
      dbg_rst_raw_n = 1;
      model_reset();
      // Clocks run on, the tck side leaves reset after two TCK edges.
      repeat (4) jtag_tms(0);
      clk_requests = 0;
      tap_issued   = 0;
      // First scan after the reset reports the lost access as an error
      window_scan(1, 0, 16'h0104, 0, RTI_CYCLES, busy, err, rdata);
      if (busy) fail("busy after debug reset");
      if (!err) fail("access lost to the debug reset not reported");
      window_collect();
      if (clk_requests != tap_issued) fail("requests after debug reset");
    end
  endtask

  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "idcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("rti=%d", RTI_CYCLES));
    process::self().srandom(seed);
    void'($urandom(seed));
    // 24 MHz or a little slower, with a random phase
    tck_half = 41.667 / 2.0 * (1.0 + $urandom_range(0, 300) / 100000.0);
    model_reset();
    dbg_rst_raw_n = 0;
    trst_n = 0;
    #($urandom_range(0, 41667) * 1ps);
    repeat (4) @(posedge clk);
    dbg_rst_raw_n = 1;
    #(($urandom_range(0, 40)) * 1ns);
    trst_n = 1;
    jtag_tms(1);
    jtag_tms(0);
    repeat (3) jtag_tms(0);
    case (test_name)
      "idcode": test_idcode();
      "bypass": test_bypass();
      "window": test_window(250);
      "busy": test_busy();
      "trst_phantom": test_trst_phantom();
      "trst_in_flight": test_trst_in_flight();
      "dbg_reset": test_dbg_reset();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(posedge clk);
    if (clk_requests != tap_issued)
      fail($sformatf("%0d requests on clk side for %0d accepted scans", clk_requests, tap_issued));
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
