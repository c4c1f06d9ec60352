// Reset from unknown state of the netlist, with every control output checked after it
`timescale 1ns / 1ps

// P must be the netlist's port count, which the runner takes from syn/units.sh.
module tb_xreset #(
    parameter integer P = 16
);

  localparam integer CLUSTERS = 4;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;

  reg clk = 1'b0;
  reg tck = 1'b0;
  always #5.208 clk = ~clk;
  always #20.833 tck = ~tck;

  // idle inputs
  reg dbg_rst_n = 1'b0;
  reg fn_rst_n = 1'b0;
  reg trst_n = 1'b0;

  wire [P-1:0] s_awready;
  wire [P-1:0] s_wready;
  wire [P-1:0] s_bvalid;
  wire [P*6-1:0] s_bid;
  wire [P*2-1:0] s_bresp;
  wire [P-1:0] s_arready;
  wire [P-1:0] s_rvalid;
  wire [P*6-1:0] s_rid;
  wire [P*64-1:0] s_rdata;
  wire [P*2-1:0] s_rresp;
  wire [P-1:0] s_rlast;
  wire [P-1:0] m_awvalid;
  wire [P*6-1:0] m_awid;
  wire [P*32-1:0] m_awaddr;
  wire [P*8-1:0] m_awlen;
  wire [P*3-1:0] m_awsize;
  wire [P*2-1:0] m_awburst;
  wire [P-1:0] m_awlock;
  wire [P*4-1:0] m_awcache;
  wire [P*3-1:0] m_awprot;
  wire [P*4-1:0] m_awqos;
  wire [P-1:0] m_wvalid;
  wire [P*64-1:0] m_wdata;
  wire [P*8-1:0] m_wstrb;
  wire [P-1:0] m_wlast;
  wire [P-1:0] m_bready;
  wire [P-1:0] m_arvalid;
  wire [P*6-1:0] m_arid;
  wire [P*32-1:0] m_araddr;
  wire [P*8-1:0] m_arlen;
  wire [P*3-1:0] m_arsize;
  wire [P*2-1:0] m_arburst;
  wire [P-1:0] m_arlock;
  wire [P*4-1:0] m_arcache;
  wire [P*3-1:0] m_arprot;
  wire [P*4-1:0] m_arqos;
  wire [P-1:0] m_rready;
  wire snk_awvalid;
  wire [5:0] snk_awid;
  wire [31:0] snk_awaddr;
  wire [7:0] snk_awlen;
  wire [2:0] snk_awsize;
  wire [1:0] snk_awburst;
  wire [3:0] snk_awcache;
  wire [2:0] snk_awprot;
  wire snk_wvalid;
  wire [63:0] snk_wdata;
  wire [7:0] snk_wstrb;
  wire snk_wlast;
  wire snk_bready;
  wire snk_rst_n;
  wire trc_clk_out;
  wire [15:0] trc_data;
  wire trc_valid;
  wire trc_start;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire tdo;
  wire tdo_en;
  wire [CLUSTERS-1:0] halt_req;
  wire irq;
  wire fn_rst_req;

  nd_fabric_debug u_dut (
      .clk        (clk),
      .dbg_rst_n  (dbg_rst_n),
      .fn_rst_n   (fn_rst_n),
      .s_awvalid  ({P{1'b0}}),
      .s_awready  (s_awready),
      .s_awid     ({P * 6{1'b0}}),
      .s_awaddr   ({P * 32{1'b0}}),
      .s_awlen    ({P * 8{1'b0}}),
      .s_awsize   ({P * 3{1'b0}}),
      .s_awburst  ({P * 2{1'b0}}),
      .s_awlock   ({P{1'b0}}),
      .s_awcache  ({P * 4{1'b0}}),
      .s_awprot   ({P * 3{1'b0}}),
      .s_awqos    ({P * 4{1'b0}}),
      .s_wvalid   ({P{1'b0}}),
      .s_wready   (s_wready),
      .s_wdata    ({P * 64{1'b0}}),
      .s_wstrb    ({P * 8{1'b0}}),
      .s_wlast    ({P{1'b0}}),
      .s_bvalid   (s_bvalid),
      .s_bready   ({P{1'b1}}),
      .s_bid      (s_bid),
      .s_bresp    (s_bresp),
      .s_arvalid  ({P{1'b0}}),
      .s_arready  (s_arready),
      .s_arid     ({P * 6{1'b0}}),
      .s_araddr   ({P * 32{1'b0}}),
      .s_arlen    ({P * 8{1'b0}}),
      .s_arsize   ({P * 3{1'b0}}),
      .s_arburst  ({P * 2{1'b0}}),
      .s_arlock   ({P{1'b0}}),
      .s_arcache  ({P * 4{1'b0}}),
      .s_arprot   ({P * 3{1'b0}}),
      .s_arqos    ({P * 4{1'b0}}),
      .s_rvalid   (s_rvalid),
      .s_rready   ({P{1'b1}}),
      .s_rid      (s_rid),
      .s_rdata    (s_rdata),
      .s_rresp    (s_rresp),
      .s_rlast    (s_rlast),
      .m_awvalid  (m_awvalid),
      .m_awready  ({P{1'b1}}),
      .m_awid     (m_awid),
      .m_awaddr   (m_awaddr),
      .m_awlen    (m_awlen),
      .m_awsize   (m_awsize),
      .m_awburst  (m_awburst),
      .m_awlock   (m_awlock),
      .m_awcache  (m_awcache),
      .m_awprot   (m_awprot),
      .m_awqos    (m_awqos),
      .m_wvalid   (m_wvalid),
      .m_wready   ({P{1'b1}}),
      .m_wdata    (m_wdata),
      .m_wstrb    (m_wstrb),
      .m_wlast    (m_wlast),
      .m_bvalid   ({P{1'b0}}),
      .m_bready   (m_bready),
      .m_bid      ({P * 6{1'b0}}),
      .m_bresp    ({P * 2{1'b0}}),
      .m_arvalid  (m_arvalid),
      .m_arready  ({P{1'b1}}),
      .m_arid     (m_arid),
      .m_araddr   (m_araddr),
      .m_arlen    (m_arlen),
      .m_arsize   (m_arsize),
      .m_arburst  (m_arburst),
      .m_arlock   (m_arlock),
      .m_arcache  (m_arcache),
      .m_arprot   (m_arprot),
      .m_arqos    (m_arqos),
      .m_rvalid   ({P{1'b0}}),
      .m_rready   (m_rready),
      .m_rid      ({P * 6{1'b0}}),
      .m_rdata    ({P * 64{1'b0}}),
      .m_rresp    ({P * 2{1'b0}}),
      .m_rlast    ({P{1'b0}}),
      .snk_awvalid(snk_awvalid),
      .snk_awready(1'b1),
      .snk_awid   (snk_awid),
      .snk_awaddr (snk_awaddr),
      .snk_awlen  (snk_awlen),
      .snk_awsize (snk_awsize),
      .snk_awburst(snk_awburst),
      .snk_awcache(snk_awcache),
      .snk_awprot (snk_awprot),
      .snk_wvalid (snk_wvalid),
      .snk_wready (1'b1),
      .snk_wdata  (snk_wdata),
      .snk_wstrb  (snk_wstrb),
      .snk_wlast  (snk_wlast),
      .snk_bvalid (1'b0),
      .snk_bready (snk_bready),
      .snk_bid    (6'd0),
      .snk_bresp  (2'd0),
      .snk_rst_n  (snk_rst_n),
      .trc_clk    (clk),
      .trc_clk_out(trc_clk_out),
      .trc_data   (trc_data),
      .trc_valid  (trc_valid),
      .trc_start  (trc_start),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (16'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (1'b1),
      .tdi        (1'b0),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .halt_in    ({CLUSTERS{1'b0}}),
      .halt_req   (halt_req),
      .dbg_req    (1'b0),
      .irq        (irq),
      .dbgen      (1'b1),
      .spiden     (1'b0),
      .fn_rst_req (fn_rst_req)
  );

  // control outputs
  integer unknown_cycles = 0;
  integer checked_cycles = 0;
  reg checking = 1'b0;

  task show;
    input [8*12-1:0] name;
    input [15:0] value;
    input integer width;
    integer i;
    begin
      $write("  %0s = ", name);
      for (i = width - 1; i >= 0; i = i - 1) $write("%b", value[i]);
      $write("%0s\n", (^(value & ((16'd1 << width) - 1)) === 1'bx) ? "  UNKNOWN" : "");
    end
  endtask

  wire [P*10-1:0] port_controls = {
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready
  };
  wire [CLUSTERS+8:0] top_controls = {
    snk_awvalid, snk_wvalid, snk_bready, snk_rst_n, pready, halt_req, irq, fn_rst_req, tdo_en, pslverr
  };

  // The trace pins may stay unknown until trc_clk has run three edges in the
  // port reset, so they are checked from the release on.
  wire [1:0] trace_controls = {trc_valid, trc_start};

  always @(posedge clk) begin
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      if (^{port_controls, top_controls, trace_controls & {2{dbg_rst_n}}} === 1'bx) begin
        if (unknown_cycles == 0) $display("XRESET first unknown control output at %0t", $time);
        unknown_cycles = unknown_cycles + 1;
      end
    end
  end

  // The check starts inside reset, because the resets are asynchronous and
  // the outputs must be known before the synchronizers release the block.
  initial begin
    repeat (RESET_CYCLES / 2) @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES / 2) @(negedge clk);
    dbg_rst_n = 1'b1;
    fn_rst_n = 1'b1;
    trst_n = 1'b1;

    repeat (CHECK_CYCLES) @(negedge clk);
    checking = 1'b0;

    $display("XRESET outputs %0d cycles after reset release:", CHECK_CYCLES);
    show("s_awready", s_awready, P);
    show("s_wready", s_wready, P);
    show("s_bvalid", s_bvalid, P);
    show("s_arready", s_arready, P);
    show("s_rvalid", s_rvalid, P);
    show("m_awvalid", m_awvalid, P);
    show("m_wvalid", m_wvalid, P);
    show("m_bready", m_bready, P);
    show("m_arvalid", m_arvalid, P);
    show("m_rready", m_rready, P);
    show("snk_awvalid", snk_awvalid, 1);
    show("snk_wvalid", snk_wvalid, 1);
    show("snk_bready", snk_bready, 1);
    show("snk_rst_n", snk_rst_n, 1);
    show("pready", pready, 1);
    show("pslverr", pslverr, 1);
    show("halt_req", halt_req, CLUSTERS);
    show("irq", irq, 1);
    show("fn_rst_req", fn_rst_req, 1);
    show("tdo_en", tdo_en, 1);
    show("trc_valid", trc_valid, 1);
    show("trc_start", trc_start, 1);

    if (checked_cycles != CHECK_CYCLES + RESET_CYCLES / 2) begin
      $display("XRESET FAIL checked %0d cycles, expected %0d", checked_cycles,
               CHECK_CYCLES + RESET_CYCLES / 2);
    end else if (unknown_cycles != 0) begin
      $display("XRESET FAIL %0d of %0d cycles had an unknown control output", unknown_cycles,
               checked_cycles);
    end else begin
      $display("XRESET PASS %0d cycles with every control output known", checked_cycles);
    end
    $finish;
  end

endmodule
