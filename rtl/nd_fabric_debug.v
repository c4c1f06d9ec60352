// Debug and trace subsystem for the AXI4 ports of the fabric. Every port gets
// a slice with an inline shell, a monitor, an event unit and a trace encoder.
// One stop network, timestamp unit, trace funnel, trace sink, register block
// and TAP are shared by all ports.

module nd_fabric_debug #(
    parameter integer NUM_PORTS = 16,
    parameter integer NUM_OUTSTANDING = 32,
    parameter integer WAHEAD_BEATS = 256,
    parameter integer NUM_CLUSTERS = 4
) (
    clk,
    dbg_rst_n,
    fn_rst_n,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awlock,
    s_awcache,
    s_awprot,
    s_awqos,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_arlock,
    s_arcache,
    s_arprot,
    s_arqos,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_awlock,
    m_awcache,
    m_awprot,
    m_awqos,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_arlock,
    m_arcache,
    m_arprot,
    m_arqos,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    snk_awvalid,
    snk_awready,
    snk_awid,
    snk_awaddr,
    snk_awlen,
    snk_awsize,
    snk_awburst,
    snk_awcache,
    snk_awprot,
    snk_wvalid,
    snk_wready,
    snk_wdata,
    snk_wstrb,
    snk_wlast,
    snk_bvalid,
    snk_bready,
    snk_bid,
    snk_bresp,
    snk_rst_n,
    trc_clk,
    trc_clk_out,
    trc_data,
    trc_valid,
    trc_start,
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
    halt_in,
    halt_req,
    dbg_req,
    irq,
    dbgen,
    spiden,
    fn_rst_req
);

  `include "nd_defs.vh"

  input clk;
  input dbg_rst_n;
  input fn_rst_n;

  // upstream side of every port
  input [NUM_PORTS-1:0] s_awvalid;
  output [NUM_PORTS-1:0] s_awready;
  input [NUM_PORTS*ND_ID_W-1:0] s_awid;
  input [NUM_PORTS*ND_ADDR_W-1:0] s_awaddr;
  input [NUM_PORTS*ND_LEN_W-1:0] s_awlen;
  input [NUM_PORTS*ND_SIZE_W-1:0] s_awsize;
  input [NUM_PORTS*ND_BURST_W-1:0] s_awburst;
  input [NUM_PORTS-1:0] s_awlock;
  input [NUM_PORTS*ND_CACHE_W-1:0] s_awcache;
  input [NUM_PORTS*ND_PROT_W-1:0] s_awprot;
  input [NUM_PORTS*ND_QOS_W-1:0] s_awqos;
  input [NUM_PORTS-1:0] s_wvalid;
  output [NUM_PORTS-1:0] s_wready;
  input [NUM_PORTS*ND_DATA_W-1:0] s_wdata;
  input [NUM_PORTS*ND_STRB_W-1:0] s_wstrb;
  input [NUM_PORTS-1:0] s_wlast;
  output [NUM_PORTS-1:0] s_bvalid;
  input [NUM_PORTS-1:0] s_bready;
  output [NUM_PORTS*ND_ID_W-1:0] s_bid;
  output [NUM_PORTS*ND_RESP_W-1:0] s_bresp;
  input [NUM_PORTS-1:0] s_arvalid;
  output [NUM_PORTS-1:0] s_arready;
  input [NUM_PORTS*ND_ID_W-1:0] s_arid;
  input [NUM_PORTS*ND_ADDR_W-1:0] s_araddr;
  input [NUM_PORTS*ND_LEN_W-1:0] s_arlen;
  input [NUM_PORTS*ND_SIZE_W-1:0] s_arsize;
  input [NUM_PORTS*ND_BURST_W-1:0] s_arburst;
  input [NUM_PORTS-1:0] s_arlock;
  input [NUM_PORTS*ND_CACHE_W-1:0] s_arcache;
  input [NUM_PORTS*ND_PROT_W-1:0] s_arprot;
  input [NUM_PORTS*ND_QOS_W-1:0] s_arqos;
  output [NUM_PORTS-1:0] s_rvalid;
  input [NUM_PORTS-1:0] s_rready;
  output [NUM_PORTS*ND_ID_W-1:0] s_rid;
  output [NUM_PORTS*ND_DATA_W-1:0] s_rdata;
  output [NUM_PORTS*ND_RESP_W-1:0] s_rresp;
  output [NUM_PORTS-1:0] s_rlast;

  // downstream side of every port
  output [NUM_PORTS-1:0] m_awvalid;
  input [NUM_PORTS-1:0] m_awready;
  output [NUM_PORTS*ND_ID_W-1:0] m_awid;
  output [NUM_PORTS*ND_ADDR_W-1:0] m_awaddr;
  output [NUM_PORTS*ND_LEN_W-1:0] m_awlen;
  output [NUM_PORTS*ND_SIZE_W-1:0] m_awsize;
  output [NUM_PORTS*ND_BURST_W-1:0] m_awburst;
  output [NUM_PORTS-1:0] m_awlock;
  output [NUM_PORTS*ND_CACHE_W-1:0] m_awcache;
  output [NUM_PORTS*ND_PROT_W-1:0] m_awprot;
  output [NUM_PORTS*ND_QOS_W-1:0] m_awqos;
  output [NUM_PORTS-1:0] m_wvalid;
  input [NUM_PORTS-1:0] m_wready;
  output [NUM_PORTS*ND_DATA_W-1:0] m_wdata;
  output [NUM_PORTS*ND_STRB_W-1:0] m_wstrb;
  output [NUM_PORTS-1:0] m_wlast;
  input [NUM_PORTS-1:0] m_bvalid;
  output [NUM_PORTS-1:0] m_bready;
  input [NUM_PORTS*ND_ID_W-1:0] m_bid;
  input [NUM_PORTS*ND_RESP_W-1:0] m_bresp;
  output [NUM_PORTS-1:0] m_arvalid;
  input [NUM_PORTS-1:0] m_arready;
  output [NUM_PORTS*ND_ID_W-1:0] m_arid;
  output [NUM_PORTS*ND_ADDR_W-1:0] m_araddr;
  output [NUM_PORTS*ND_LEN_W-1:0] m_arlen;
  output [NUM_PORTS*ND_SIZE_W-1:0] m_arsize;
  output [NUM_PORTS*ND_BURST_W-1:0] m_arburst;
  output [NUM_PORTS-1:0] m_arlock;
  output [NUM_PORTS*ND_CACHE_W-1:0] m_arcache;
  output [NUM_PORTS*ND_PROT_W-1:0] m_arprot;
  output [NUM_PORTS*ND_QOS_W-1:0] m_arqos;
  input [NUM_PORTS-1:0] m_rvalid;
  output [NUM_PORTS-1:0] m_rready;
  input [NUM_PORTS*ND_ID_W-1:0] m_rid;
  input [NUM_PORTS*ND_DATA_W-1:0] m_rdata;
  input [NUM_PORTS*ND_RESP_W-1:0] m_rresp;
  input [NUM_PORTS-1:0] m_rlast;

  // trace sink write master
  output snk_awvalid;
  input snk_awready;
  output [ND_ID_W-1:0] snk_awid;
  output [ND_ADDR_W-1:0] snk_awaddr;
  output [ND_LEN_W-1:0] snk_awlen;
  output [ND_SIZE_W-1:0] snk_awsize;
  output [ND_BURST_W-1:0] snk_awburst;
  output [ND_CACHE_W-1:0] snk_awcache;
  output [ND_PROT_W-1:0] snk_awprot;
  output snk_wvalid;
  input snk_wready;
  output [ND_DATA_W-1:0] snk_wdata;
  output [ND_STRB_W-1:0] snk_wstrb;
  output snk_wlast;
  input snk_bvalid;
  output snk_bready;
  input [ND_ID_W-1:0] snk_bid;
  input [ND_RESP_W-1:0] snk_bresp;
  output snk_rst_n;

  // Trace port
  input trc_clk;
  output trc_clk_out;
  output [ND_TRC_PINS-1:0] trc_data;
  output trc_valid;
  output trc_start;

  // APB4
  input psel;
  input penable;
  input pwrite;
  input [ND_RB_ADDR_W-1:0] paddr;
  input [ND_RB_DATA_W-1:0] pwdata;
  input [ND_RB_STRB_W-1:0] pstrb;
  input [ND_PROT_W-1:0] pprot;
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

  // system
  input [NUM_CLUSTERS-1:0] halt_in;
  output [NUM_CLUSTERS-1:0] halt_req;
  input dbg_req;
  output irq;
  input dbgen;
  input spiden;
  output fn_rst_req;

  localparam integer NUM_TARGETS = NUM_PORTS + 3;
  localparam integer TARGET_RC = NUM_PORTS;
  localparam integer TARGET_FUNNEL = NUM_PORTS + 1;
  localparam integer TARGET_SINK = NUM_PORTS + 2;

  // reset synchronizers
  wire dbg_rst_n_sync;
  wire fn_rst_n_gate;
  wire dbg_rst_n_clk;
  wire fn_rst_n_clk;
  // nothing follows the debug reset combinationally
  /* verilator lint_off UNUSEDSIGNAL */
  wire dbg_rst_n_gate;
  // every functional-domain flop takes the clocked net or the gates
  wire fn_rst_n_sync;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // shared state
  wire dbg_en;
  wire sec_dbg_en;
  wire [ND_TIME_W-1:0] ts_global;
  wire [NUM_PORTS*ND_TIME_W-1:0] ts_port;

  // run control
  wire [NUM_PORTS-1:0] rc_stop;
  wire [NUM_PORTS-1:0] rc_continue;
  wire [NUM_PORTS-1:0] rc_step;
  wire [NUM_PORTS-1:0] rc_port_en;
  wire [NUM_PORTS-1:0] sh_stopped;
  wire [NUM_PORTS-1:0] sh_settled;
  wire [NUM_PORTS-1:0] sh_quiescent;
  wire [NUM_PORTS-1:0] sh_step_pending;
  wire [NUM_PORTS-1:0] ev_trig_stop;
  wire [NUM_PORTS-1:0] ev_trig_halt;
  wire [NUM_PORTS-1:0] ev_trig_irq;
  wire [NUM_PORTS-1:0] ev_trig_trace;
  wire [NUM_PORTS*ND_NUM_FILTERS-1:0] ev_seq_event;
  wire trace_trigger;

  // commit
  wire [NUM_PORTS-1:0] commit;
  wire [NUM_PORTS-1:0] commit_pending;

  // register bus
  wire rb_valid;
  wire rb_write;
  wire [ND_RB_ADDR_W-1:0] rb_addr;
  wire [ND_RB_DATA_W-1:0] rb_wdata;
  wire [ND_RB_STRB_W-1:0] rb_wstrb;
  wire rb_secure;
  wire [NUM_TARGETS-1:0] rb_hit_all;
  wire [NUM_TARGETS*ND_RB_DATA_W-1:0] rb_rdata_all;

  // trace path
  wire snk_sync_req;
  wire [NUM_PORTS-1:0] enc_rec_valid;
  wire [NUM_PORTS*ND_REC_BUS_W-1:0] enc_rec_data;
  wire [NUM_PORTS*2-1:0] enc_rec_nwords_m1;
  wire [NUM_PORTS-1:0] enc_rec_secure;
  wire [NUM_PORTS*ND_LOSS_INC_W-1:0] enc_loss_inc;
  wire [NUM_PORTS*ND_FIFO_FREE_W-1:0] fn_free;
  wire [NUM_PORTS*ND_LOSS_INC_W-1:0] fn_drop;
  wire [NUM_PORTS*ND_REC_TAIL_W-1:0] fn_drop_loss;
  wire fn_valid;
  wire [ND_REC_WORD_W-1:0] fn_data;
  wire fn_sop;
  wire fn_eop;
  wire fn_secure;
  // funnel idle is watched by its bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire fn_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire snk_ready;

  // TAP window
  wire tap_req_valid;
  wire tap_req_write;
  wire [ND_RB_ADDR_W-1:0] tap_req_addr;
  wire [ND_RB_DATA_W-1:0] tap_req_wdata;
  wire tap_rsp_valid;
  wire [ND_RB_DATA_W-1:0] tap_rsp_rdata;
  wire tap_rsp_err;

  nd_timestamp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_timestamp (
      .clk          (clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .ts_global    (ts_global),
      .ts_port      (ts_port)
  );

  // port slices
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam [ND_PORT_IDX_W-1:0] PORT_INDEX = p;

      nd_port_slice #(
          .NUM_OUTSTANDING(NUM_OUTSTANDING),
          .WAHEAD_BEATS   (WAHEAD_BEATS)
      ) u_slice (
          .clk              (clk),
          .dbg_rst_n        (dbg_rst_n_sync),
          .fn_rst_n_gate    (fn_rst_n_gate),
          .dbg_rst_n_clk    (dbg_rst_n_clk),
          .fn_rst_n_clk     (fn_rst_n_clk),
          .port_index       (PORT_INDEX),
          .s_awvalid        (s_awvalid[p]),
          .s_awready        (s_awready[p]),
          .s_awid           (s_awid[p*6+:6]),
          .s_awaddr         (s_awaddr[p*32+:32]),
          .s_awlen          (s_awlen[p*8+:8]),
          .s_awsize         (s_awsize[p*3+:3]),
          .s_awburst        (s_awburst[p*2+:2]),
          .s_awlock         (s_awlock[p]),
          .s_awcache        (s_awcache[p*4+:4]),
          .s_awprot         (s_awprot[p*3+:3]),
          .s_awqos          (s_awqos[p*4+:4]),
          .s_wvalid         (s_wvalid[p]),
          .s_wready         (s_wready[p]),
          .s_wdata          (s_wdata[p*64+:64]),
          .s_wstrb          (s_wstrb[p*8+:8]),
          .s_wlast          (s_wlast[p]),
          .s_bvalid         (s_bvalid[p]),
          .s_bready         (s_bready[p]),
          .s_bid            (s_bid[p*6+:6]),
          .s_bresp          (s_bresp[p*2+:2]),
          .s_arvalid        (s_arvalid[p]),
          .s_arready        (s_arready[p]),
          .s_arid           (s_arid[p*6+:6]),
          .s_araddr         (s_araddr[p*32+:32]),
          .s_arlen          (s_arlen[p*8+:8]),
          .s_arsize         (s_arsize[p*3+:3]),
          .s_arburst        (s_arburst[p*2+:2]),
          .s_arlock         (s_arlock[p]),
          .s_arcache        (s_arcache[p*4+:4]),
          .s_arprot         (s_arprot[p*3+:3]),
          .s_arqos          (s_arqos[p*4+:4]),
          .s_rvalid         (s_rvalid[p]),
          .s_rready         (s_rready[p]),
          .s_rid            (s_rid[p*6+:6]),
          .s_rdata          (s_rdata[p*64+:64]),
          .s_rresp          (s_rresp[p*2+:2]),
          .s_rlast          (s_rlast[p]),
          .m_awvalid        (m_awvalid[p]),
          .m_awready        (m_awready[p]),
          .m_awid           (m_awid[p*6+:6]),
          .m_awaddr         (m_awaddr[p*32+:32]),
          .m_awlen          (m_awlen[p*8+:8]),
          .m_awsize         (m_awsize[p*3+:3]),
          .m_awburst        (m_awburst[p*2+:2]),
          .m_awlock         (m_awlock[p]),
          .m_awcache        (m_awcache[p*4+:4]),
          .m_awprot         (m_awprot[p*3+:3]),
          .m_awqos          (m_awqos[p*4+:4]),
          .m_wvalid         (m_wvalid[p]),
          .m_wready         (m_wready[p]),
          .m_wdata          (m_wdata[p*64+:64]),
          .m_wstrb          (m_wstrb[p*8+:8]),
          .m_wlast          (m_wlast[p]),
          .m_bvalid         (m_bvalid[p]),
          .m_bready         (m_bready[p]),
          .m_bid            (m_bid[p*6+:6]),
          .m_bresp          (m_bresp[p*2+:2]),
          .m_arvalid        (m_arvalid[p]),
          .m_arready        (m_arready[p]),
          .m_arid           (m_arid[p*6+:6]),
          .m_araddr         (m_araddr[p*32+:32]),
          .m_arlen          (m_arlen[p*8+:8]),
          .m_arsize         (m_arsize[p*3+:3]),
          .m_arburst        (m_arburst[p*2+:2]),
          .m_arlock         (m_arlock[p]),
          .m_arcache        (m_arcache[p*4+:4]),
          .m_arprot         (m_arprot[p*3+:3]),
          .m_arqos          (m_arqos[p*4+:4]),
          .m_rvalid         (m_rvalid[p]),
          .m_rready         (m_rready[p]),
          .m_rid            (m_rid[p*6+:6]),
          .m_rdata          (m_rdata[p*64+:64]),
          .m_rresp          (m_rresp[p*2+:2]),
          .m_rlast          (m_rlast[p]),
          .dbg_en           (dbg_en),
          .sec_dbg_en       (sec_dbg_en),
          .ts_time          (ts_port[p*ND_TIME_W+:ND_TIME_W]),
          .rc_stop          (rc_stop[p]),
          .rc_continue      (rc_continue[p]),
          .rc_step          (rc_step[p]),
          .rc_port_en       (rc_port_en[p]),
          .sh_stopped       (sh_stopped[p]),
          .sh_settled       (sh_settled[p]),
          .sh_quiescent     (sh_quiescent[p]),
          .sh_step_pending  (sh_step_pending[p]),
          .ev_trig_stop     (ev_trig_stop[p]),
          .ev_trig_halt     (ev_trig_halt[p]),
          .ev_trig_irq      (ev_trig_irq[p]),
          .ev_trig_trace    (ev_trig_trace[p]),
          .ev_seq_event     (ev_seq_event[p*ND_NUM_FILTERS+:ND_NUM_FILTERS]),
          .commit           (commit[p]),
          .commit_pending   (commit_pending[p]),
          .rb_valid         (rb_valid),
          .rb_write         (rb_write),
          .rb_addr          (rb_addr),
          .rb_wdata         (rb_wdata),
          .rb_wstrb         (rb_wstrb),
          .rb_secure        (rb_secure),
          .ps_rb_hit        (rb_hit_all[p]),
          .ps_rb_rdata      (rb_rdata_all[p*ND_RB_DATA_W+:ND_RB_DATA_W]),
          .snk_sync_req     (snk_sync_req),
          .fn_free          (fn_free[p*ND_FIFO_FREE_W+:ND_FIFO_FREE_W]),
          .fn_drop          (fn_drop[p*ND_LOSS_INC_W+:ND_LOSS_INC_W]),
          .fn_drop_loss     (fn_drop_loss[p*ND_REC_TAIL_W+:ND_REC_TAIL_W]),
          .enc_rec_valid    (enc_rec_valid[p]),
          .enc_rec_data     (enc_rec_data[p*ND_REC_BUS_W+:ND_REC_BUS_W]),
          .enc_rec_nwords_m1(enc_rec_nwords_m1[p*2+:2]),
          .enc_rec_secure   (enc_rec_secure[p]),
          .enc_loss_inc     (enc_loss_inc[p*ND_LOSS_INC_W+:ND_LOSS_INC_W])
      );
    end
  endgenerate

  nd_stop_network #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_stop_network (
      .clk            (clk),
      .dbg_rst_n      (dbg_rst_n_sync),
      .dbg_rst_n_clk  (dbg_rst_n_clk),
      .ev_trig_stop   (ev_trig_stop),
      .ev_trig_halt   (ev_trig_halt),
      .ev_trig_irq    (ev_trig_irq),
      .ev_trig_trace  (ev_trig_trace),
      .ev_seq_event   (ev_seq_event),
      .halt_in        (halt_in),
      .dbg_req        (dbg_req),
      .dbg_en         (dbg_en),
      .ts_time        (ts_global),
      .sh_stopped     (sh_stopped),
      .sh_settled     (sh_settled),
      .sh_quiescent   (sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .rc_stop        (rc_stop),
      .rc_continue    (rc_continue),
      .rc_step        (rc_step),
      .rc_port_en     (rc_port_en),
      .halt_req       (halt_req),
      .irq            (irq),
      .trace_trigger  (trace_trigger),
      .rb_valid       (rb_valid),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_secure      (rb_secure),
      .rb_hit         (rb_hit_all[TARGET_RC]),
      .rb_rdata       (rb_rdata_all[TARGET_RC*ND_RB_DATA_W+:ND_RB_DATA_W])
  );

  nd_trace_funnel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_funnel (
      .clk              (clk),
      .dbg_rst_n        (dbg_rst_n_sync),
      .sec_dbg_en       (sec_dbg_en),
      .enc_rec_valid    (enc_rec_valid),
      .enc_rec_data     (enc_rec_data),
      .enc_rec_nwords_m1(enc_rec_nwords_m1),
      .enc_rec_secure   (enc_rec_secure),
      .enc_loss_inc     (enc_loss_inc),
      .fn_free          (fn_free),
      .fn_drop          (fn_drop),
      .fn_drop_loss     (fn_drop_loss),
      .fn_valid         (fn_valid),
      .fn_data          (fn_data),
      .fn_sop           (fn_sop),
      .fn_eop           (fn_eop),
      .fn_secure        (fn_secure),
      .snk_ready        (snk_ready),
      .fn_idle          (fn_idle),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_wstrb         (rb_wstrb),
      .rb_secure        (rb_secure),
      .rb_hit           (rb_hit_all[TARGET_FUNNEL]),
      .rb_rdata         (rb_rdata_all[TARGET_FUNNEL*ND_RB_DATA_W+:ND_RB_DATA_W])
  );

  nd_trace_sink u_sink (
      .clk          (clk),
      .dbg_rst_n    (dbg_rst_n_sync),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .fn_rst_n_clk (fn_rst_n_clk),
      .sec_dbg_en   (sec_dbg_en),
      .fn_valid     (fn_valid),
      .fn_data      (fn_data),
      .fn_sop       (fn_sop),
      .fn_eop       (fn_eop),
      .fn_secure    (fn_secure),
      .snk_ready    (snk_ready),
      .trace_trigger(trace_trigger),
      .snk_sync_req (snk_sync_req),
      .snk_awvalid  (snk_awvalid),
      .snk_awready  (snk_awready),
      .snk_awid     (snk_awid),
      .snk_awaddr   (snk_awaddr),
      .snk_awlen    (snk_awlen),
      .snk_awsize   (snk_awsize),
      .snk_awburst  (snk_awburst),
      .snk_awcache  (snk_awcache),
      .snk_awprot   (snk_awprot),
      .snk_wvalid   (snk_wvalid),
      .snk_wready   (snk_wready),
      .snk_wdata    (snk_wdata),
      .snk_wstrb    (snk_wstrb),
      .snk_wlast    (snk_wlast),
      .snk_bvalid   (snk_bvalid),
      .snk_bready   (snk_bready),
      .snk_bid      (snk_bid),
      .snk_bresp    (snk_bresp),
      .rb_valid     (rb_valid),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_secure    (rb_secure),
      .rb_hit       (rb_hit_all[TARGET_SINK]),
      .rb_rdata     (rb_rdata_all[TARGET_SINK*ND_RB_DATA_W+:ND_RB_DATA_W]),
      .trc_clk      (trc_clk),
      .trc_clk_out  (trc_clk_out),
      .trc_data     (trc_data),
      .trc_valid    (trc_valid),
      .trc_start    (trc_start)
  );

  // The memory side of the sink's port shares the writer's functional reset
  assign snk_rst_n = fn_rst_n_clk;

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
