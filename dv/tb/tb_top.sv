// Top-level testbench of nd_fabric_debug
`timescale 1ps / 1ps

module tb_top
  import nd_tb_pkg::*;
#(
    parameter int P = 16,
    parameter int OUTSTANDING = 32,
    parameter int WAHEAD = 256
);

  localparam int CLUSTERS = 4;
  localparam int CLK_HALF_PS = 5208;
  localparam int STOP_LATENCY = 6;

  localparam int CH_AW = 0;
  localparam int CH_W = 1;
  localparam int CH_B = 2;
  localparam int CH_AR = 3;
  localparam int CH_R = 4;

  // clock and cycle count
  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Trace port clock. It runs at the clk period with a fixed phase until a test changes it, so the
  // tests that never select stream mode see the same stimulus as before.
  localparam int TRC_PHASE_PS = 3100;
  logic trc_clk = 1'b0;
  int unsigned trc_period_ps = 2 * CLK_HALF_PS;
  int unsigned trc_step_every = 0;
  int unsigned trc_step_ps = 0;
  bit trc_run = 1'b1;
  longint unsigned trc_cycles = 0;

  // A stop takes effect after the low phase in progress, so the clock always stops low.
  initial begin
    #(TRC_PHASE_PS);
    forever begin
      int unsigned low;
      wait (trc_run);
      trc_clk = 1'b1;
      #(trc_period_ps / 2);
      trc_clk = 1'b0;
      trc_cycles++;
      low = trc_period_ps - trc_period_ps / 2;
      if (trc_step_every != 0 && trc_cycles % trc_step_every == 0) low += trc_step_ps;
      #(low);
    end
  end

  // pins
  logic dbg_rst_n;
  logic fn_rst_n;
  logic [CLUSTERS-1:0] halt_in;
  logic dbg_req;
  logic dbgen;
  logic spiden;
  wire [CLUSTERS-1:0] halt_req;
  wire irq;
  wire fn_rst_req;

  // Replica of the functional reset inside the block. The reset pins release at edge L+1 (fn_sync2)
  // and the shells' gates open in cycle L+2 (fn_sync3).
  logic fn_sync1;
  logic fn_sync2;
  logic fn_sync3;
  always @(posedge clk or negedge fn_rst_n) begin
    if (!fn_rst_n) begin
      fn_sync1 <= 1'b0;
      fn_sync2 <= 1'b0;
      fn_sync3 <= 1'b0;
    end else begin
      fn_sync1 <= 1'b1;
      fn_sync2 <= fn_sync1;
      fn_sync3 <= fn_sync2;
    end
  end

  // The models leave reset with the block's reset pins, so their first VALID falls in cycle L+1
  // and the shells hold it for one cycle.
  logic model_rst_n;
  logic copy_b_on;
  always @(posedge clk or negedge fn_rst_n) begin
    if (!fn_rst_n) model_rst_n <= 1'b0;
    else model_rst_n <= 1'b1;
  end

  // With model_rst_skew set the models see the functional reset one edge late and leave it with the
  // pin, so at both ends of the reset they drive VALID and READY while only the shells keep the
  // ports quiet.
  bit model_rst_skew = 1'b0;
  logic model_rst_late_n;
  always @(posedge clk or posedge fn_rst_n) begin
    if (fn_rst_n) model_rst_late_n <= 1'b1;
    else model_rst_late_n <= 1'b0;
  end
  wire models_rst_n = model_rst_skew ? model_rst_late_n : model_rst_n;
  wire model_rst_b_n = models_rst_n && copy_b_on;

  // The models are quiet in the middle of a skewed reset, so with fn_offer_on the bench raises every
  // VALID the block takes on copy A from edge 0 to edge L, and every READY up to edge L+2. VALID has
  // to fall back to the models' value before the block's reset pins release, or it would be a VALID
  // dropped without a handshake. READY may be withdrawn at any time.
  bit fn_offer_on = 1'b0;
  logic offer_valid_q = 1'b0;
  logic offer_ready_q = 1'b0;
  always @(posedge clk) begin
    offer_valid_q <= fn_offer_on && !fn_rst_n;
    offer_ready_q <= fn_offer_on && !fn_sync2;
  end
  wire [P-1:0] offer_valid = {P{offer_valid_q}};
  wire [P-1:0] offer_ready = {P{offer_ready_q}};

  // copy A's VALID and READY into the block, before the override
  wire [P-1:0] sys_s_awvalid;
  wire [P-1:0] sys_s_wvalid;
  wire [P-1:0] sys_s_bready;
  wire [P-1:0] sys_s_arvalid;
  wire [P-1:0] sys_s_rready;
  wire [P-1:0] sys_m_awready;
  wire [P-1:0] sys_m_wready;
  wire [P-1:0] sys_m_bvalid;
  wire [P-1:0] sys_m_arready;
  wire [P-1:0] sys_m_rvalid;

  // system copy A around the subsystem, copy B joined by wires
  wire [P-1:0] a_s_awvalid;
  wire [P-1:0] a_s_awready;
  wire [P*6-1:0] a_s_awid;
  wire [P*32-1:0] a_s_awaddr;
  wire [P*8-1:0] a_s_awlen;
  wire [P*3-1:0] a_s_awsize;
  wire [P*2-1:0] a_s_awburst;
  wire [P-1:0] a_s_awlock;
  wire [P*4-1:0] a_s_awcache;
  wire [P*3-1:0] a_s_awprot;
  wire [P*4-1:0] a_s_awqos;
  wire [P-1:0] a_s_wvalid;
  wire [P-1:0] a_s_wready;
  wire [P*64-1:0] a_s_wdata;
  wire [P*8-1:0] a_s_wstrb;
  wire [P-1:0] a_s_wlast;
  wire [P-1:0] a_s_bvalid;
  wire [P-1:0] a_s_bready;
  wire [P*6-1:0] a_s_bid;
  wire [P*2-1:0] a_s_bresp;
  wire [P-1:0] a_s_arvalid;
  wire [P-1:0] a_s_arready;
  wire [P*6-1:0] a_s_arid;
  wire [P*32-1:0] a_s_araddr;
  wire [P*8-1:0] a_s_arlen;
  wire [P*3-1:0] a_s_arsize;
  wire [P*2-1:0] a_s_arburst;
  wire [P-1:0] a_s_arlock;
  wire [P*4-1:0] a_s_arcache;
  wire [P*3-1:0] a_s_arprot;
  wire [P*4-1:0] a_s_arqos;
  wire [P-1:0] a_s_rvalid;
  wire [P-1:0] a_s_rready;
  wire [P*6-1:0] a_s_rid;
  wire [P*64-1:0] a_s_rdata;
  wire [P*2-1:0] a_s_rresp;
  wire [P-1:0] a_s_rlast;
  wire [P-1:0] a_m_awvalid;
  wire [P-1:0] a_m_awready;
  wire [P*6-1:0] a_m_awid;
  wire [P*32-1:0] a_m_awaddr;
  wire [P*8-1:0] a_m_awlen;
  wire [P*3-1:0] a_m_awsize;
  wire [P*2-1:0] a_m_awburst;
  wire [P-1:0] a_m_awlock;
  wire [P*4-1:0] a_m_awcache;
  wire [P*3-1:0] a_m_awprot;
  wire [P*4-1:0] a_m_awqos;
  wire [P-1:0] a_m_wvalid;
  wire [P-1:0] a_m_wready;
  wire [P*64-1:0] a_m_wdata;
  wire [P*8-1:0] a_m_wstrb;
  wire [P-1:0] a_m_wlast;
  wire [P-1:0] a_m_bvalid;
  wire [P-1:0] a_m_bready;
  wire [P*6-1:0] a_m_bid;
  wire [P*2-1:0] a_m_bresp;
  wire [P-1:0] a_m_arvalid;
  wire [P-1:0] a_m_arready;
  wire [P*6-1:0] a_m_arid;
  wire [P*32-1:0] a_m_araddr;
  wire [P*8-1:0] a_m_arlen;
  wire [P*3-1:0] a_m_arsize;
  wire [P*2-1:0] a_m_arburst;
  wire [P-1:0] a_m_arlock;
  wire [P*4-1:0] a_m_arcache;
  wire [P*3-1:0] a_m_arprot;
  wire [P*4-1:0] a_m_arqos;
  wire [P-1:0] a_m_rvalid;
  wire [P-1:0] a_m_rready;
  wire [P*6-1:0] a_m_rid;
  wire [P*64-1:0] a_m_rdata;
  wire [P*2-1:0] a_m_rresp;
  wire [P-1:0] a_m_rlast;
  wire [P-1:0] b_s_awvalid;
  wire [P-1:0] b_s_awready;
  wire [P*6-1:0] b_s_awid;
  wire [P*32-1:0] b_s_awaddr;
  wire [P*8-1:0] b_s_awlen;
  wire [P*3-1:0] b_s_awsize;
  wire [P*2-1:0] b_s_awburst;
  wire [P-1:0] b_s_awlock;
  wire [P*4-1:0] b_s_awcache;
  wire [P*3-1:0] b_s_awprot;
  wire [P*4-1:0] b_s_awqos;
  wire [P-1:0] b_s_wvalid;
  wire [P-1:0] b_s_wready;
  wire [P*64-1:0] b_s_wdata;
  wire [P*8-1:0] b_s_wstrb;
  wire [P-1:0] b_s_wlast;
  wire [P-1:0] b_s_bvalid;
  wire [P-1:0] b_s_bready;
  wire [P*6-1:0] b_s_bid;
  wire [P*2-1:0] b_s_bresp;
  wire [P-1:0] b_s_arvalid;
  wire [P-1:0] b_s_arready;
  wire [P*6-1:0] b_s_arid;
  wire [P*32-1:0] b_s_araddr;
  wire [P*8-1:0] b_s_arlen;
  wire [P*3-1:0] b_s_arsize;
  wire [P*2-1:0] b_s_arburst;
  wire [P-1:0] b_s_arlock;
  wire [P*4-1:0] b_s_arcache;
  wire [P*3-1:0] b_s_arprot;
  wire [P*4-1:0] b_s_arqos;
  wire [P-1:0] b_s_rvalid;
  wire [P-1:0] b_s_rready;
  wire [P*6-1:0] b_s_rid;
  wire [P*64-1:0] b_s_rdata;
  wire [P*2-1:0] b_s_rresp;
  wire [P-1:0] b_s_rlast;
  wire [P-1:0] b_m_awvalid;
  wire [P-1:0] b_m_awready;
  wire [P*6-1:0] b_m_awid;
  wire [P*32-1:0] b_m_awaddr;
  wire [P*8-1:0] b_m_awlen;
  wire [P*3-1:0] b_m_awsize;
  wire [P*2-1:0] b_m_awburst;
  wire [P-1:0] b_m_awlock;
  wire [P*4-1:0] b_m_awcache;
  wire [P*3-1:0] b_m_awprot;
  wire [P*4-1:0] b_m_awqos;
  wire [P-1:0] b_m_wvalid;
  wire [P-1:0] b_m_wready;
  wire [P*64-1:0] b_m_wdata;
  wire [P*8-1:0] b_m_wstrb;
  wire [P-1:0] b_m_wlast;
  wire [P-1:0] b_m_bvalid;
  wire [P-1:0] b_m_bready;
  wire [P*6-1:0] b_m_bid;
  wire [P*2-1:0] b_m_bresp;
  wire [P-1:0] b_m_arvalid;
  wire [P-1:0] b_m_arready;
  wire [P*6-1:0] b_m_arid;
  wire [P*32-1:0] b_m_araddr;
  wire [P*8-1:0] b_m_arlen;
  wire [P*3-1:0] b_m_arsize;
  wire [P*2-1:0] b_m_arburst;
  wire [P-1:0] b_m_arlock;
  wire [P*4-1:0] b_m_arcache;
  wire [P*3-1:0] b_m_arprot;
  wire [P*4-1:0] b_m_arqos;
  wire [P-1:0] b_m_rvalid;
  wire [P-1:0] b_m_rready;
  wire [P*6-1:0] b_m_rid;
  wire [P*64-1:0] b_m_rdata;
  wire [P*2-1:0] b_m_rresp;
  wire [P-1:0] b_m_rlast;
  assign a_s_awvalid = sys_s_awvalid | offer_valid;
  assign a_s_wvalid = sys_s_wvalid | offer_valid;
  assign a_s_arvalid = sys_s_arvalid | offer_valid;
  assign a_m_bvalid = sys_m_bvalid | offer_valid;
  assign a_m_rvalid = sys_m_rvalid | offer_valid;
  assign a_s_bready = sys_s_bready | offer_ready;
  assign a_s_rready = sys_s_rready | offer_ready;
  assign a_m_awready = sys_m_awready | offer_ready;
  assign a_m_wready = sys_m_wready | offer_ready;
  assign a_m_arready = sys_m_arready | offer_ready;

  // The wire copy closes its channels through cycle L+1 of a functional reset, as the shells do,
  // so that both copies' models see their first handshake in the same cycle.
  wire [P-1:0] b_open = {P{fn_sync3}};

  assign b_m_awvalid = b_s_awvalid & b_open;
  assign b_s_awready = b_m_awready & b_open;
  assign b_m_awid = b_s_awid;
  assign b_m_awaddr = b_s_awaddr;
  assign b_m_awlen = b_s_awlen;
  assign b_m_awsize = b_s_awsize;
  assign b_m_awburst = b_s_awburst;
  assign b_m_awlock = b_s_awlock;
  assign b_m_awcache = b_s_awcache;
  assign b_m_awprot = b_s_awprot;
  assign b_m_awqos = b_s_awqos;
  assign b_m_wvalid = b_s_wvalid & b_open;
  assign b_s_wready = b_m_wready & b_open;
  assign b_m_wdata = b_s_wdata;
  assign b_m_wstrb = b_s_wstrb;
  assign b_m_wlast = b_s_wlast;
  assign b_s_bvalid = b_m_bvalid & b_open;
  assign b_m_bready = b_s_bready & b_open;
  assign b_s_bid = b_m_bid;
  assign b_s_bresp = b_m_bresp;
  assign b_m_arvalid = b_s_arvalid & b_open;
  assign b_s_arready = b_m_arready & b_open;
  assign b_m_arid = b_s_arid;
  assign b_m_araddr = b_s_araddr;
  assign b_m_arlen = b_s_arlen;
  assign b_m_arsize = b_s_arsize;
  assign b_m_arburst = b_s_arburst;
  assign b_m_arlock = b_s_arlock;
  assign b_m_arcache = b_s_arcache;
  assign b_m_arprot = b_s_arprot;
  assign b_m_arqos = b_s_arqos;
  assign b_s_rvalid = b_m_rvalid & b_open;
  assign b_m_rready = b_s_rready & b_open;
  assign b_s_rid = b_m_rid;
  assign b_s_rdata = b_m_rdata;
  assign b_s_rresp = b_m_rresp;
  assign b_s_rlast = b_m_rlast;
  nd_tb_system #(
      .P(P),
      .COPY(0)
  ) u_sys_a (
      .clk(clk),
      .rst_n(models_rst_n),
      .s_awvalid(sys_s_awvalid),
      .s_awready(a_s_awready),
      .s_awid(a_s_awid),
      .s_awaddr(a_s_awaddr),
      .s_awlen(a_s_awlen),
      .s_awsize(a_s_awsize),
      .s_awburst(a_s_awburst),
      .s_awlock(a_s_awlock),
      .s_awcache(a_s_awcache),
      .s_awprot(a_s_awprot),
      .s_awqos(a_s_awqos),
      .s_wvalid(sys_s_wvalid),
      .s_wready(a_s_wready),
      .s_wdata(a_s_wdata),
      .s_wstrb(a_s_wstrb),
      .s_wlast(a_s_wlast),
      .s_bvalid(a_s_bvalid),
      .s_bready(sys_s_bready),
      .s_bid(a_s_bid),
      .s_bresp(a_s_bresp),
      .s_arvalid(sys_s_arvalid),
      .s_arready(a_s_arready),
      .s_arid(a_s_arid),
      .s_araddr(a_s_araddr),
      .s_arlen(a_s_arlen),
      .s_arsize(a_s_arsize),
      .s_arburst(a_s_arburst),
      .s_arlock(a_s_arlock),
      .s_arcache(a_s_arcache),
      .s_arprot(a_s_arprot),
      .s_arqos(a_s_arqos),
      .s_rvalid(a_s_rvalid),
      .s_rready(sys_s_rready),
      .s_rid(a_s_rid),
      .s_rdata(a_s_rdata),
      .s_rresp(a_s_rresp),
      .s_rlast(a_s_rlast),
      .m_awvalid(a_m_awvalid),
      .m_awready(sys_m_awready),
      .m_awid(a_m_awid),
      .m_awaddr(a_m_awaddr),
      .m_awlen(a_m_awlen),
      .m_awsize(a_m_awsize),
      .m_awburst(a_m_awburst),
      .m_awlock(a_m_awlock),
      .m_awcache(a_m_awcache),
      .m_awprot(a_m_awprot),
      .m_awqos(a_m_awqos),
      .m_wvalid(a_m_wvalid),
      .m_wready(sys_m_wready),
      .m_wdata(a_m_wdata),
      .m_wstrb(a_m_wstrb),
      .m_wlast(a_m_wlast),
      .m_bvalid(sys_m_bvalid),
      .m_bready(a_m_bready),
      .m_bid(a_m_bid),
      .m_bresp(a_m_bresp),
      .m_arvalid(a_m_arvalid),
      .m_arready(sys_m_arready),
      .m_arid(a_m_arid),
      .m_araddr(a_m_araddr),
      .m_arlen(a_m_arlen),
      .m_arsize(a_m_arsize),
      .m_arburst(a_m_arburst),
      .m_arlock(a_m_arlock),
      .m_arcache(a_m_arcache),
      .m_arprot(a_m_arprot),
      .m_arqos(a_m_arqos),
      .m_rvalid(sys_m_rvalid),
      .m_rready(a_m_rready),
      .m_rid(a_m_rid),
      .m_rdata(a_m_rdata),
      .m_rresp(a_m_rresp),
      .m_rlast(a_m_rlast)
  );

  nd_tb_system #(
      .P(P),
      .COPY(1)
  ) u_sys_b (
      .clk(clk),
      .rst_n(model_rst_b_n),
      .s_awvalid(b_s_awvalid),
      .s_awready(b_s_awready),
      .s_awid(b_s_awid),
      .s_awaddr(b_s_awaddr),
      .s_awlen(b_s_awlen),
      .s_awsize(b_s_awsize),
      .s_awburst(b_s_awburst),
      .s_awlock(b_s_awlock),
      .s_awcache(b_s_awcache),
      .s_awprot(b_s_awprot),
      .s_awqos(b_s_awqos),
      .s_wvalid(b_s_wvalid),
      .s_wready(b_s_wready),
      .s_wdata(b_s_wdata),
      .s_wstrb(b_s_wstrb),
      .s_wlast(b_s_wlast),
      .s_bvalid(b_s_bvalid),
      .s_bready(b_s_bready),
      .s_bid(b_s_bid),
      .s_bresp(b_s_bresp),
      .s_arvalid(b_s_arvalid),
      .s_arready(b_s_arready),
      .s_arid(b_s_arid),
      .s_araddr(b_s_araddr),
      .s_arlen(b_s_arlen),
      .s_arsize(b_s_arsize),
      .s_arburst(b_s_arburst),
      .s_arlock(b_s_arlock),
      .s_arcache(b_s_arcache),
      .s_arprot(b_s_arprot),
      .s_arqos(b_s_arqos),
      .s_rvalid(b_s_rvalid),
      .s_rready(b_s_rready),
      .s_rid(b_s_rid),
      .s_rdata(b_s_rdata),
      .s_rresp(b_s_rresp),
      .s_rlast(b_s_rlast),
      .m_awvalid(b_m_awvalid),
      .m_awready(b_m_awready),
      .m_awid(b_m_awid),
      .m_awaddr(b_m_awaddr),
      .m_awlen(b_m_awlen),
      .m_awsize(b_m_awsize),
      .m_awburst(b_m_awburst),
      .m_awlock(b_m_awlock),
      .m_awcache(b_m_awcache),
      .m_awprot(b_m_awprot),
      .m_awqos(b_m_awqos),
      .m_wvalid(b_m_wvalid),
      .m_wready(b_m_wready),
      .m_wdata(b_m_wdata),
      .m_wstrb(b_m_wstrb),
      .m_wlast(b_m_wlast),
      .m_bvalid(b_m_bvalid),
      .m_bready(b_m_bready),
      .m_bid(b_m_bid),
      .m_bresp(b_m_bresp),
      .m_arvalid(b_m_arvalid),
      .m_arready(b_m_arready),
      .m_arid(b_m_arid),
      .m_araddr(b_m_araddr),
      .m_arlen(b_m_arlen),
      .m_arsize(b_m_arsize),
      .m_arburst(b_m_arburst),
      .m_arlock(b_m_arlock),
      .m_arcache(b_m_arcache),
      .m_arprot(b_m_arprot),
      .m_arqos(b_m_arqos),
      .m_rvalid(b_m_rvalid),
      .m_rready(b_m_rready),
      .m_rid(b_m_rid),
      .m_rdata(b_m_rdata),
      .m_rresp(b_m_rresp),
      .m_rlast(b_m_rlast)
  );

  // trace sink memory port
  wire snk_awvalid;
  wire snk_awready;
  wire [5:0] snk_awid;
  wire [31:0] snk_awaddr;
  wire [7:0] snk_awlen;
  wire [2:0] snk_awsize;
  wire [1:0] snk_awburst;
  wire [3:0] snk_awcache;
  wire [2:0] snk_awprot;
  wire snk_wvalid;
  wire snk_wready;
  wire [63:0] snk_wdata;
  wire [7:0] snk_wstrb;
  wire snk_wlast;
  wire snk_bvalid;
  wire snk_bready;
  wire [5:0] snk_bid;
  wire [1:0] snk_bresp;
  wire snk_rst_n;

  // the memory side takes the reset the block gives it
  nd_tb_ddr_port u_ddr_port (
      .clk(clk),
      .rst_n(snk_rst_n),
      .awvalid(snk_awvalid),
      .awready(snk_awready),
      .awid(snk_awid),
      .awaddr(snk_awaddr),
      .awlen(snk_awlen),
      .awsize(snk_awsize),
      .awburst(snk_awburst),
      .wvalid(snk_wvalid),
      .wready(snk_wready),
      .wdata(snk_wdata),
      .wstrb(snk_wstrb),
      .wlast(snk_wlast),
      .bvalid(snk_bvalid),
      .bready(snk_bready),
      .bid(snk_bid),
      .bresp(snk_bresp)
  );

  nd_snk_port_checker u_snk_port_checker (
      .clk(clk),
      .mem_rst_n(snk_rst_n),
      .snk_awvalid(snk_awvalid),
      .snk_awready(snk_awready),
      .snk_awid(snk_awid),
      .snk_awaddr(snk_awaddr),
      .snk_awlen(snk_awlen),
      .snk_awsize(snk_awsize),
      .snk_awburst(snk_awburst),
      .snk_awcache(snk_awcache),
      .snk_awprot(snk_awprot),
      .snk_wvalid(snk_wvalid),
      .snk_wready(snk_wready),
      .snk_wdata(snk_wdata),
      .snk_wstrb(snk_wstrb),
      .snk_wlast(snk_wlast),
      .snk_bvalid(snk_bvalid),
      .snk_bready(snk_bready)
  );

  always @(u_snk_port_checker.faults) begin
    if (u_snk_port_checker.faults != 0) fail({"sink memory port: ", u_snk_port_checker.fault_text});
  end

  // trace port
  wire trc_clk_out;
  wire [15:0] trc_data;
  wire trc_valid;
  wire trc_start;

  // APB and TAP
  wire psel;
  wire penable;
  wire pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire tck;
  wire trst_n;
  wire tms;
  wire tdi;
  wire tdo;
  wire tdo_en;

  nd_apb_master u_apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  nd_jtag_driver u_jtag (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en)
  );

  // a netlist has its sizes built in
`ifdef ND_GATES
  nd_fabric_debug u_dut (
`else
  nd_fabric_debug #(
      .NUM_PORTS(P),
      .NUM_OUTSTANDING(OUTSTANDING),
      .WAHEAD_BEATS(WAHEAD),
      .NUM_CLUSTERS(CLUSTERS)
  ) u_dut (
`endif
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .fn_rst_n(fn_rst_n),
      .s_awvalid(a_s_awvalid),
      .s_awready(a_s_awready),
      .s_awid(a_s_awid),
      .s_awaddr(a_s_awaddr),
      .s_awlen(a_s_awlen),
      .s_awsize(a_s_awsize),
      .s_awburst(a_s_awburst),
      .s_awlock(a_s_awlock),
      .s_awcache(a_s_awcache),
      .s_awprot(a_s_awprot),
      .s_awqos(a_s_awqos),
      .s_wvalid(a_s_wvalid),
      .s_wready(a_s_wready),
      .s_wdata(a_s_wdata),
      .s_wstrb(a_s_wstrb),
      .s_wlast(a_s_wlast),
      .s_bvalid(a_s_bvalid),
      .s_bready(a_s_bready),
      .s_bid(a_s_bid),
      .s_bresp(a_s_bresp),
      .s_arvalid(a_s_arvalid),
      .s_arready(a_s_arready),
      .s_arid(a_s_arid),
      .s_araddr(a_s_araddr),
      .s_arlen(a_s_arlen),
      .s_arsize(a_s_arsize),
      .s_arburst(a_s_arburst),
      .s_arlock(a_s_arlock),
      .s_arcache(a_s_arcache),
      .s_arprot(a_s_arprot),
      .s_arqos(a_s_arqos),
      .s_rvalid(a_s_rvalid),
      .s_rready(a_s_rready),
      .s_rid(a_s_rid),
      .s_rdata(a_s_rdata),
      .s_rresp(a_s_rresp),
      .s_rlast(a_s_rlast),
      .m_awvalid(a_m_awvalid),
      .m_awready(a_m_awready),
      .m_awid(a_m_awid),
      .m_awaddr(a_m_awaddr),
      .m_awlen(a_m_awlen),
      .m_awsize(a_m_awsize),
      .m_awburst(a_m_awburst),
      .m_awlock(a_m_awlock),
      .m_awcache(a_m_awcache),
      .m_awprot(a_m_awprot),
      .m_awqos(a_m_awqos),
      .m_wvalid(a_m_wvalid),
      .m_wready(a_m_wready),
      .m_wdata(a_m_wdata),
      .m_wstrb(a_m_wstrb),
      .m_wlast(a_m_wlast),
      .m_bvalid(a_m_bvalid),
      .m_bready(a_m_bready),
      .m_bid(a_m_bid),
      .m_bresp(a_m_bresp),
      .m_arvalid(a_m_arvalid),
      .m_arready(a_m_arready),
      .m_arid(a_m_arid),
      .m_araddr(a_m_araddr),
      .m_arlen(a_m_arlen),
      .m_arsize(a_m_arsize),
      .m_arburst(a_m_arburst),
      .m_arlock(a_m_arlock),
      .m_arcache(a_m_arcache),
      .m_arprot(a_m_arprot),
      .m_arqos(a_m_arqos),
      .m_rvalid(a_m_rvalid),
      .m_rready(a_m_rready),
      .m_rid(a_m_rid),
      .m_rdata(a_m_rdata),
      .m_rresp(a_m_rresp),
      .m_rlast(a_m_rlast),
      .snk_awvalid(snk_awvalid),
      .snk_awready(snk_awready),
      .snk_awid(snk_awid),
      .snk_awaddr(snk_awaddr),
      .snk_awlen(snk_awlen),
      .snk_awsize(snk_awsize),
      .snk_awburst(snk_awburst),
      .snk_awcache(snk_awcache),
      .snk_awprot(snk_awprot),
      .snk_wvalid(snk_wvalid),
      .snk_wready(snk_wready),
      .snk_wdata(snk_wdata),
      .snk_wstrb(snk_wstrb),
      .snk_wlast(snk_wlast),
      .snk_bvalid(snk_bvalid),
      .snk_bready(snk_bready),
      .snk_bid(snk_bid),
      .snk_bresp(snk_bresp),
      .snk_rst_n(snk_rst_n),
      .trc_clk(trc_clk),
      .trc_clk_out(trc_clk_out),
      .trc_data(trc_data),
      .trc_valid(trc_valid),
      .trc_start(trc_start),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .halt_in(halt_in),
      .halt_req(halt_req),
      .dbg_req(dbg_req),
      .irq(irq),
      .dbgen(dbgen),
      .spiden(spiden),
      .fn_rst_req(fn_rst_req)
  );

`include "nd_tb_checks.sv"
`include "nd_tb_tests.sv"
`include "nd_tb_tests_corner.sv"
`include "nd_tb_tests_share.sv"
`include "nd_tb_tests_reset.sv"
`include "nd_tb_tests_cut.sv"
`include "nd_tb_tests_sinkport.sv"
`include "nd_tb_tests_dbgopen.sv"
`include "nd_tb_tests_stream.sv"
`include "nd_tb_tests_stream_reset.sv"
`include "nd_tb_tests_loss.sv"
`include "nd_tb_ni.sv"
`include "nd_tb_tests_ni.sv"
`include "nd_tb_tests_step.sv"

  // capture device on the trace port, logging to trc_words.log beside the other logs
  wire [31:0] capture_cycle = cyc + 1;

  nd_tb_capture u_capture (
      .trc_clk_out(trc_clk_out),
      .trc_data(trc_data),
      .trc_valid(trc_valid),
      .trc_start(trc_start),
      .active(checks_on),
      .cycle(capture_cycle)
  );

  initial begin
    string dir;
    if (!$value$plusargs("logdir=%s", dir)) dir = ".";
    u_capture.log_to({dir, "/trc_words.log"});
  end

  always @(u_capture.faults) begin
    if (u_capture.faults != 0) fail({"trace port: ", u_capture.fault_text});
  end

  // trace port clock from the tests

  task automatic trc_clock(input int unsigned period_ps, input int unsigned step_every, input int unsigned step_ps);
    trc_period_ps = period_ps;
    trc_step_every = step_every;
    trc_step_ps = step_ps;
  endtask

  task automatic trc_clock_stop();
    trc_run = 1'b0;
  endtask

  task automatic trc_clock_start();
    trc_run = 1'b1;
  endtask

  // Stops the clock with the given number of transfers of a word on the pins, within a number of
  // edges. The capture samples at the same falling edge, so we look one step later.
  task automatic trc_clock_stop_in_word(input int unsigned transfers, input int unsigned limit);
    for (int unsigned k = 0; k < limit; k++) begin
      @(negedge trc_clk);
      #1;
      if (u_capture.transfers == transfers) begin
        trc_run = 1'b0;
        return;
      end
    end
    fail($sformatf("no word with %0d transfers on the pins within %0d trc_clk edges", transfers, limit));
  endtask

endmodule
