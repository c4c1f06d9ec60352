// NoC, initiators and targets on 16 ports, of which the first P are brought out to the block
module nd_tb_system
  import nd_tb_pkg::*;
#(
    parameter int P = 16,
    parameter int COPY = 0
) (
    input wire clk,
    input wire rst_n,
    output wire [P-1:0] s_awvalid,
    input  wire [P-1:0] s_awready,
    output wire [P*6-1:0] s_awid,
    output wire [P*32-1:0] s_awaddr,
    output wire [P*8-1:0] s_awlen,
    output wire [P*3-1:0] s_awsize,
    output wire [P*2-1:0] s_awburst,
    output wire [P-1:0] s_awlock,
    output wire [P*4-1:0] s_awcache,
    output wire [P*3-1:0] s_awprot,
    output wire [P*4-1:0] s_awqos,
    output wire [P-1:0] s_wvalid,
    input  wire [P-1:0] s_wready,
    output wire [P*64-1:0] s_wdata,
    output wire [P*8-1:0] s_wstrb,
    output wire [P-1:0] s_wlast,
    input  wire [P-1:0] s_bvalid,
    output wire [P-1:0] s_bready,
    input  wire [P*6-1:0] s_bid,
    input  wire [P*2-1:0] s_bresp,
    output wire [P-1:0] s_arvalid,
    input  wire [P-1:0] s_arready,
    output wire [P*6-1:0] s_arid,
    output wire [P*32-1:0] s_araddr,
    output wire [P*8-1:0] s_arlen,
    output wire [P*3-1:0] s_arsize,
    output wire [P*2-1:0] s_arburst,
    output wire [P-1:0] s_arlock,
    output wire [P*4-1:0] s_arcache,
    output wire [P*3-1:0] s_arprot,
    output wire [P*4-1:0] s_arqos,
    input  wire [P-1:0] s_rvalid,
    output wire [P-1:0] s_rready,
    input  wire [P*6-1:0] s_rid,
    input  wire [P*64-1:0] s_rdata,
    input  wire [P*2-1:0] s_rresp,
    input  wire [P-1:0] s_rlast,
    input  wire [P-1:0] m_awvalid,
    output wire [P-1:0] m_awready,
    input  wire [P*6-1:0] m_awid,
    input  wire [P*32-1:0] m_awaddr,
    input  wire [P*8-1:0] m_awlen,
    input  wire [P*3-1:0] m_awsize,
    input  wire [P*2-1:0] m_awburst,
    input  wire [P-1:0] m_awlock,
    input  wire [P*4-1:0] m_awcache,
    input  wire [P*3-1:0] m_awprot,
    input  wire [P*4-1:0] m_awqos,
    input  wire [P-1:0] m_wvalid,
    output wire [P-1:0] m_wready,
    input  wire [P*64-1:0] m_wdata,
    input  wire [P*8-1:0] m_wstrb,
    input  wire [P-1:0] m_wlast,
    output wire [P-1:0] m_bvalid,
    input  wire [P-1:0] m_bready,
    output wire [P*6-1:0] m_bid,
    output wire [P*2-1:0] m_bresp,
    input  wire [P-1:0] m_arvalid,
    output wire [P-1:0] m_arready,
    input  wire [P*6-1:0] m_arid,
    input  wire [P*32-1:0] m_araddr,
    input  wire [P*8-1:0] m_arlen,
    input  wire [P*3-1:0] m_arsize,
    input  wire [P*2-1:0] m_arburst,
    input  wire [P-1:0] m_arlock,
    input  wire [P*4-1:0] m_arcache,
    input  wire [P*3-1:0] m_arprot,
    input  wire [P*4-1:0] m_arqos,
    output wire [P-1:0] m_rvalid,
    input  wire [P-1:0] m_rready,
    output wire [P*6-1:0] m_rid,
    output wire [P*64-1:0] m_rdata,
    output wire [P*2-1:0] m_rresp,
    output wire [P-1:0] m_rlast
);

  // The system always has 16 ports. Ports from P up bypass the block and are joined here.
  localparam int SP = 16;

  wire [SP-1:0] sys_s_awvalid;
  wire [SP-1:0] sys_s_awready;
  wire [SP*6-1:0] sys_s_awid;
  wire [SP*32-1:0] sys_s_awaddr;
  wire [SP*8-1:0] sys_s_awlen;
  wire [SP*3-1:0] sys_s_awsize;
  wire [SP*2-1:0] sys_s_awburst;
  wire [SP-1:0] sys_s_awlock;
  wire [SP*4-1:0] sys_s_awcache;
  wire [SP*3-1:0] sys_s_awprot;
  wire [SP*4-1:0] sys_s_awqos;
  wire [SP-1:0] sys_s_wvalid;
  wire [SP-1:0] sys_s_wready;
  wire [SP*64-1:0] sys_s_wdata;
  wire [SP*8-1:0] sys_s_wstrb;
  wire [SP-1:0] sys_s_wlast;
  wire [SP-1:0] sys_s_bvalid;
  wire [SP-1:0] sys_s_bready;
  wire [SP*6-1:0] sys_s_bid;
  wire [SP*2-1:0] sys_s_bresp;
  wire [SP-1:0] sys_s_arvalid;
  wire [SP-1:0] sys_s_arready;
  wire [SP*6-1:0] sys_s_arid;
  wire [SP*32-1:0] sys_s_araddr;
  wire [SP*8-1:0] sys_s_arlen;
  wire [SP*3-1:0] sys_s_arsize;
  wire [SP*2-1:0] sys_s_arburst;
  wire [SP-1:0] sys_s_arlock;
  wire [SP*4-1:0] sys_s_arcache;
  wire [SP*3-1:0] sys_s_arprot;
  wire [SP*4-1:0] sys_s_arqos;
  wire [SP-1:0] sys_s_rvalid;
  wire [SP-1:0] sys_s_rready;
  wire [SP*6-1:0] sys_s_rid;
  wire [SP*64-1:0] sys_s_rdata;
  wire [SP*2-1:0] sys_s_rresp;
  wire [SP-1:0] sys_s_rlast;
  wire [SP-1:0] sys_m_awvalid;
  wire [SP-1:0] sys_m_awready;
  wire [SP*6-1:0] sys_m_awid;
  wire [SP*32-1:0] sys_m_awaddr;
  wire [SP*8-1:0] sys_m_awlen;
  wire [SP*3-1:0] sys_m_awsize;
  wire [SP*2-1:0] sys_m_awburst;
  wire [SP-1:0] sys_m_awlock;
  wire [SP*4-1:0] sys_m_awcache;
  wire [SP*3-1:0] sys_m_awprot;
  wire [SP*4-1:0] sys_m_awqos;
  wire [SP-1:0] sys_m_wvalid;
  wire [SP-1:0] sys_m_wready;
  wire [SP*64-1:0] sys_m_wdata;
  wire [SP*8-1:0] sys_m_wstrb;
  wire [SP-1:0] sys_m_wlast;
  wire [SP-1:0] sys_m_bvalid;
  wire [SP-1:0] sys_m_bready;
  wire [SP*6-1:0] sys_m_bid;
  wire [SP*2-1:0] sys_m_bresp;
  wire [SP-1:0] sys_m_arvalid;
  wire [SP-1:0] sys_m_arready;
  wire [SP*6-1:0] sys_m_arid;
  wire [SP*32-1:0] sys_m_araddr;
  wire [SP*8-1:0] sys_m_arlen;
  wire [SP*3-1:0] sys_m_arsize;
  wire [SP*2-1:0] sys_m_arburst;
  wire [SP-1:0] sys_m_arlock;
  wire [SP*4-1:0] sys_m_arcache;
  wire [SP*3-1:0] sys_m_arprot;
  wire [SP*4-1:0] sys_m_arqos;
  wire [SP-1:0] sys_m_rvalid;
  wire [SP-1:0] sys_m_rready;
  wire [SP*6-1:0] sys_m_rid;
  wire [SP*64-1:0] sys_m_rdata;
  wire [SP*2-1:0] sys_m_rresp;
  wire [SP-1:0] sys_m_rlast;

  assign s_awvalid = sys_s_awvalid[P-1:0];
  assign sys_s_awready[P-1:0] = s_awready;
  assign s_awid = sys_s_awid[P*6-1:0];
  assign s_awaddr = sys_s_awaddr[P*32-1:0];
  assign s_awlen = sys_s_awlen[P*8-1:0];
  assign s_awsize = sys_s_awsize[P*3-1:0];
  assign s_awburst = sys_s_awburst[P*2-1:0];
  assign s_awlock = sys_s_awlock[P-1:0];
  assign s_awcache = sys_s_awcache[P*4-1:0];
  assign s_awprot = sys_s_awprot[P*3-1:0];
  assign s_awqos = sys_s_awqos[P*4-1:0];
  assign s_wvalid = sys_s_wvalid[P-1:0];
  assign sys_s_wready[P-1:0] = s_wready;
  assign s_wdata = sys_s_wdata[P*64-1:0];
  assign s_wstrb = sys_s_wstrb[P*8-1:0];
  assign s_wlast = sys_s_wlast[P-1:0];
  assign sys_s_bvalid[P-1:0] = s_bvalid;
  assign s_bready = sys_s_bready[P-1:0];
  assign sys_s_bid[P*6-1:0] = s_bid;
  assign sys_s_bresp[P*2-1:0] = s_bresp;
  assign s_arvalid = sys_s_arvalid[P-1:0];
  assign sys_s_arready[P-1:0] = s_arready;
  assign s_arid = sys_s_arid[P*6-1:0];
  assign s_araddr = sys_s_araddr[P*32-1:0];
  assign s_arlen = sys_s_arlen[P*8-1:0];
  assign s_arsize = sys_s_arsize[P*3-1:0];
  assign s_arburst = sys_s_arburst[P*2-1:0];
  assign s_arlock = sys_s_arlock[P-1:0];
  assign s_arcache = sys_s_arcache[P*4-1:0];
  assign s_arprot = sys_s_arprot[P*3-1:0];
  assign s_arqos = sys_s_arqos[P*4-1:0];
  assign sys_s_rvalid[P-1:0] = s_rvalid;
  assign s_rready = sys_s_rready[P-1:0];
  assign sys_s_rid[P*6-1:0] = s_rid;
  assign sys_s_rdata[P*64-1:0] = s_rdata;
  assign sys_s_rresp[P*2-1:0] = s_rresp;
  assign sys_s_rlast[P-1:0] = s_rlast;
  assign sys_m_awvalid[P-1:0] = m_awvalid;
  assign m_awready = sys_m_awready[P-1:0];
  assign sys_m_awid[P*6-1:0] = m_awid;
  assign sys_m_awaddr[P*32-1:0] = m_awaddr;
  assign sys_m_awlen[P*8-1:0] = m_awlen;
  assign sys_m_awsize[P*3-1:0] = m_awsize;
  assign sys_m_awburst[P*2-1:0] = m_awburst;
  assign sys_m_awlock[P-1:0] = m_awlock;
  assign sys_m_awcache[P*4-1:0] = m_awcache;
  assign sys_m_awprot[P*3-1:0] = m_awprot;
  assign sys_m_awqos[P*4-1:0] = m_awqos;
  assign sys_m_wvalid[P-1:0] = m_wvalid;
  assign m_wready = sys_m_wready[P-1:0];
  assign sys_m_wdata[P*64-1:0] = m_wdata;
  assign sys_m_wstrb[P*8-1:0] = m_wstrb;
  assign sys_m_wlast[P-1:0] = m_wlast;
  assign m_bvalid = sys_m_bvalid[P-1:0];
  assign sys_m_bready[P-1:0] = m_bready;
  assign m_bid = sys_m_bid[P*6-1:0];
  assign m_bresp = sys_m_bresp[P*2-1:0];
  assign sys_m_arvalid[P-1:0] = m_arvalid;
  assign m_arready = sys_m_arready[P-1:0];
  assign sys_m_arid[P*6-1:0] = m_arid;
  assign sys_m_araddr[P*32-1:0] = m_araddr;
  assign sys_m_arlen[P*8-1:0] = m_arlen;
  assign sys_m_arsize[P*3-1:0] = m_arsize;
  assign sys_m_arburst[P*2-1:0] = m_arburst;
  assign sys_m_arlock[P-1:0] = m_arlock;
  assign sys_m_arcache[P*4-1:0] = m_arcache;
  assign sys_m_arprot[P*3-1:0] = m_arprot;
  assign sys_m_arqos[P*4-1:0] = m_arqos;
  assign m_rvalid = sys_m_rvalid[P-1:0];
  assign sys_m_rready[P-1:0] = m_rready;
  assign m_rid = sys_m_rid[P*6-1:0];
  assign m_rdata = sys_m_rdata[P*64-1:0];
  assign m_rresp = sys_m_rresp[P*2-1:0];
  assign m_rlast = sys_m_rlast[P-1:0];

  if (P < SP) begin : g_bypass
    assign sys_s_awready[SP-1:P] = sys_m_awready[SP-1:P];
    assign sys_s_wready[SP-1:P] = sys_m_wready[SP-1:P];
    assign sys_s_bvalid[SP-1:P] = sys_m_bvalid[SP-1:P];
    assign sys_s_bid[SP*6-1:P*6] = sys_m_bid[SP*6-1:P*6];
    assign sys_s_bresp[SP*2-1:P*2] = sys_m_bresp[SP*2-1:P*2];
    assign sys_s_arready[SP-1:P] = sys_m_arready[SP-1:P];
    assign sys_s_rvalid[SP-1:P] = sys_m_rvalid[SP-1:P];
    assign sys_s_rid[SP*6-1:P*6] = sys_m_rid[SP*6-1:P*6];
    assign sys_s_rdata[SP*64-1:P*64] = sys_m_rdata[SP*64-1:P*64];
    assign sys_s_rresp[SP*2-1:P*2] = sys_m_rresp[SP*2-1:P*2];
    assign sys_s_rlast[SP-1:P] = sys_m_rlast[SP-1:P];
    assign sys_m_awvalid[SP-1:P] = sys_s_awvalid[SP-1:P];
    assign sys_m_awid[SP*6-1:P*6] = sys_s_awid[SP*6-1:P*6];
    assign sys_m_awaddr[SP*32-1:P*32] = sys_s_awaddr[SP*32-1:P*32];
    assign sys_m_awlen[SP*8-1:P*8] = sys_s_awlen[SP*8-1:P*8];
    assign sys_m_awsize[SP*3-1:P*3] = sys_s_awsize[SP*3-1:P*3];
    assign sys_m_awburst[SP*2-1:P*2] = sys_s_awburst[SP*2-1:P*2];
    assign sys_m_awlock[SP-1:P] = sys_s_awlock[SP-1:P];
    assign sys_m_awcache[SP*4-1:P*4] = sys_s_awcache[SP*4-1:P*4];
    assign sys_m_awprot[SP*3-1:P*3] = sys_s_awprot[SP*3-1:P*3];
    assign sys_m_awqos[SP*4-1:P*4] = sys_s_awqos[SP*4-1:P*4];
    assign sys_m_wvalid[SP-1:P] = sys_s_wvalid[SP-1:P];
    assign sys_m_wdata[SP*64-1:P*64] = sys_s_wdata[SP*64-1:P*64];
    assign sys_m_wstrb[SP*8-1:P*8] = sys_s_wstrb[SP*8-1:P*8];
    assign sys_m_wlast[SP-1:P] = sys_s_wlast[SP-1:P];
    assign sys_m_bready[SP-1:P] = sys_s_bready[SP-1:P];
    assign sys_m_arvalid[SP-1:P] = sys_s_arvalid[SP-1:P];
    assign sys_m_arid[SP*6-1:P*6] = sys_s_arid[SP*6-1:P*6];
    assign sys_m_araddr[SP*32-1:P*32] = sys_s_araddr[SP*32-1:P*32];
    assign sys_m_arlen[SP*8-1:P*8] = sys_s_arlen[SP*8-1:P*8];
    assign sys_m_arsize[SP*3-1:P*3] = sys_s_arsize[SP*3-1:P*3];
    assign sys_m_arburst[SP*2-1:P*2] = sys_s_arburst[SP*2-1:P*2];
    assign sys_m_arlock[SP-1:P] = sys_s_arlock[SP-1:P];
    assign sys_m_arcache[SP*4-1:P*4] = sys_s_arcache[SP*4-1:P*4];
    assign sys_m_arprot[SP*3-1:P*3] = sys_s_arprot[SP*3-1:P*3];
    assign sys_m_arqos[SP*4-1:P*4] = sys_s_arqos[SP*4-1:P*4];
    assign sys_m_rready[SP-1:P] = sys_s_rready[SP-1:P];
  end

  for (genvar I = 0; I < 8; I++) begin : g_init
    nd_axi_master #(
        .INDEX(I),
        .COPY(COPY)
    ) u_master (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(sys_s_awvalid[I]),
        .awready(sys_s_awready[I]),
        .awid(sys_s_awid[I*6+:6]),
        .awaddr(sys_s_awaddr[I*32+:32]),
        .awlen(sys_s_awlen[I*8+:8]),
        .awsize(sys_s_awsize[I*3+:3]),
        .awburst(sys_s_awburst[I*2+:2]),
        .awlock(sys_s_awlock[I]),
        .awcache(sys_s_awcache[I*4+:4]),
        .awprot(sys_s_awprot[I*3+:3]),
        .awqos(sys_s_awqos[I*4+:4]),
        .wvalid(sys_s_wvalid[I]),
        .wready(sys_s_wready[I]),
        .wdata(sys_s_wdata[I*64+:64]),
        .wstrb(sys_s_wstrb[I*8+:8]),
        .wlast(sys_s_wlast[I]),
        .bvalid(sys_s_bvalid[I]),
        .bready(sys_s_bready[I]),
        .bid(sys_s_bid[I*6+:6]),
        .bresp(sys_s_bresp[I*2+:2]),
        .arvalid(sys_s_arvalid[I]),
        .arready(sys_s_arready[I]),
        .arid(sys_s_arid[I*6+:6]),
        .araddr(sys_s_araddr[I*32+:32]),
        .arlen(sys_s_arlen[I*8+:8]),
        .arsize(sys_s_arsize[I*3+:3]),
        .arburst(sys_s_arburst[I*2+:2]),
        .arlock(sys_s_arlock[I]),
        .arcache(sys_s_arcache[I*4+:4]),
        .arprot(sys_s_arprot[I*3+:3]),
        .arqos(sys_s_arqos[I*4+:4]),
        .rvalid(sys_s_rvalid[I]),
        .rready(sys_s_rready[I]),
        .rid(sys_s_rid[I*6+:6]),
        .rdata(sys_s_rdata[I*64+:64]),
        .rresp(sys_s_rresp[I*2+:2]),
        .rlast(sys_s_rlast[I])
    );
  end

  nd_noc_model #(
      .N(8),
      .COPY(COPY)
  ) u_noc (
      .clk(clk),
      .rst_n(rst_n),
      .i_awvalid(sys_m_awvalid[7:0]),
      .i_awready(sys_m_awready[7:0]),
      .i_awid(sys_m_awid[8*6-1:0]),
      .i_awaddr(sys_m_awaddr[8*32-1:0]),
      .i_awlen(sys_m_awlen[8*8-1:0]),
      .i_awsize(sys_m_awsize[8*3-1:0]),
      .i_awburst(sys_m_awburst[8*2-1:0]),
      .i_awlock(sys_m_awlock[7:0]),
      .i_awcache(sys_m_awcache[8*4-1:0]),
      .i_awprot(sys_m_awprot[8*3-1:0]),
      .i_awqos(sys_m_awqos[8*4-1:0]),
      .i_wvalid(sys_m_wvalid[7:0]),
      .i_wready(sys_m_wready[7:0]),
      .i_wdata(sys_m_wdata[8*64-1:0]),
      .i_wstrb(sys_m_wstrb[8*8-1:0]),
      .i_wlast(sys_m_wlast[7:0]),
      .i_bvalid(sys_m_bvalid[7:0]),
      .i_bready(sys_m_bready[7:0]),
      .i_bid(sys_m_bid[8*6-1:0]),
      .i_bresp(sys_m_bresp[8*2-1:0]),
      .i_arvalid(sys_m_arvalid[7:0]),
      .i_arready(sys_m_arready[7:0]),
      .i_arid(sys_m_arid[8*6-1:0]),
      .i_araddr(sys_m_araddr[8*32-1:0]),
      .i_arlen(sys_m_arlen[8*8-1:0]),
      .i_arsize(sys_m_arsize[8*3-1:0]),
      .i_arburst(sys_m_arburst[8*2-1:0]),
      .i_arlock(sys_m_arlock[7:0]),
      .i_arcache(sys_m_arcache[8*4-1:0]),
      .i_arprot(sys_m_arprot[8*3-1:0]),
      .i_arqos(sys_m_arqos[8*4-1:0]),
      .i_rvalid(sys_m_rvalid[7:0]),
      .i_rready(sys_m_rready[7:0]),
      .i_rid(sys_m_rid[8*6-1:0]),
      .i_rdata(sys_m_rdata[8*64-1:0]),
      .i_rresp(sys_m_rresp[8*2-1:0]),
      .i_rlast(sys_m_rlast[7:0]),
      .t_awvalid(sys_s_awvalid[15:8]),
      .t_awready(sys_s_awready[15:8]),
      .t_awid(sys_s_awid[16*6-1:8*6]),
      .t_awaddr(sys_s_awaddr[16*32-1:8*32]),
      .t_awlen(sys_s_awlen[16*8-1:8*8]),
      .t_awsize(sys_s_awsize[16*3-1:8*3]),
      .t_awburst(sys_s_awburst[16*2-1:8*2]),
      .t_awlock(sys_s_awlock[15:8]),
      .t_awcache(sys_s_awcache[16*4-1:8*4]),
      .t_awprot(sys_s_awprot[16*3-1:8*3]),
      .t_awqos(sys_s_awqos[16*4-1:8*4]),
      .t_wvalid(sys_s_wvalid[15:8]),
      .t_wready(sys_s_wready[15:8]),
      .t_wdata(sys_s_wdata[16*64-1:8*64]),
      .t_wstrb(sys_s_wstrb[16*8-1:8*8]),
      .t_wlast(sys_s_wlast[15:8]),
      .t_bvalid(sys_s_bvalid[15:8]),
      .t_bready(sys_s_bready[15:8]),
      .t_bid(sys_s_bid[16*6-1:8*6]),
      .t_bresp(sys_s_bresp[16*2-1:8*2]),
      .t_arvalid(sys_s_arvalid[15:8]),
      .t_arready(sys_s_arready[15:8]),
      .t_arid(sys_s_arid[16*6-1:8*6]),
      .t_araddr(sys_s_araddr[16*32-1:8*32]),
      .t_arlen(sys_s_arlen[16*8-1:8*8]),
      .t_arsize(sys_s_arsize[16*3-1:8*3]),
      .t_arburst(sys_s_arburst[16*2-1:8*2]),
      .t_arlock(sys_s_arlock[15:8]),
      .t_arcache(sys_s_arcache[16*4-1:8*4]),
      .t_arprot(sys_s_arprot[16*3-1:8*3]),
      .t_arqos(sys_s_arqos[16*4-1:8*4]),
      .t_rvalid(sys_s_rvalid[15:8]),
      .t_rready(sys_s_rready[15:8]),
      .t_rid(sys_s_rid[16*6-1:8*6]),
      .t_rdata(sys_s_rdata[16*64-1:8*64]),
      .t_rresp(sys_s_rresp[16*2-1:8*2]),
      .t_rlast(sys_s_rlast[15:8])
  );

  for (genvar I = 0; I < 8; I++) begin : g_tgt
    nd_axi_slave #(
        .INDEX(I),
        .COPY(COPY)
    ) u_slave (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(sys_m_awvalid[8+I]),
        .awready(sys_m_awready[8+I]),
        .awid(sys_m_awid[(8+I)*6+:6]),
        .awaddr(sys_m_awaddr[(8+I)*32+:32]),
        .awlen(sys_m_awlen[(8+I)*8+:8]),
        .awsize(sys_m_awsize[(8+I)*3+:3]),
        .awburst(sys_m_awburst[(8+I)*2+:2]),
        .awlock(sys_m_awlock[8+I]),
        .awcache(sys_m_awcache[(8+I)*4+:4]),
        .awprot(sys_m_awprot[(8+I)*3+:3]),
        .awqos(sys_m_awqos[(8+I)*4+:4]),
        .wvalid(sys_m_wvalid[8+I]),
        .wready(sys_m_wready[8+I]),
        .wdata(sys_m_wdata[(8+I)*64+:64]),
        .wstrb(sys_m_wstrb[(8+I)*8+:8]),
        .wlast(sys_m_wlast[8+I]),
        .bvalid(sys_m_bvalid[8+I]),
        .bready(sys_m_bready[8+I]),
        .bid(sys_m_bid[(8+I)*6+:6]),
        .bresp(sys_m_bresp[(8+I)*2+:2]),
        .arvalid(sys_m_arvalid[8+I]),
        .arready(sys_m_arready[8+I]),
        .arid(sys_m_arid[(8+I)*6+:6]),
        .araddr(sys_m_araddr[(8+I)*32+:32]),
        .arlen(sys_m_arlen[(8+I)*8+:8]),
        .arsize(sys_m_arsize[(8+I)*3+:3]),
        .arburst(sys_m_arburst[(8+I)*2+:2]),
        .arlock(sys_m_arlock[8+I]),
        .arcache(sys_m_arcache[(8+I)*4+:4]),
        .arprot(sys_m_arprot[(8+I)*3+:3]),
        .arqos(sys_m_arqos[(8+I)*4+:4]),
        .rvalid(sys_m_rvalid[8+I]),
        .rready(sys_m_rready[8+I]),
        .rid(sys_m_rid[(8+I)*6+:6]),
        .rdata(sys_m_rdata[(8+I)*64+:64]),
        .rresp(sys_m_rresp[(8+I)*2+:2]),
        .rlast(sys_m_rlast[8+I])
    );
  end

endmodule
