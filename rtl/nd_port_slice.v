// One monitored AXI4 port: shell inline, monitor, event unit, trace encoder
// and the port's own registers. Payload runs straight from the upstream side
// to the downstream side, and the shell only gates VALID and READY.

module nd_port_slice #(
    parameter integer NUM_OUTSTANDING = 32,
    parameter integer WAHEAD_BEATS = 256
) (
    clk,
    dbg_rst_n,
    fn_rst_n_gate,
    dbg_rst_n_clk,
    fn_rst_n_clk,
    port_index,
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
    dbg_en,
    sec_dbg_en,
    ts_time,
    rc_stop,
    rc_continue,
    rc_step,
    rc_port_en,
    sh_stopped,
    sh_settled,
    sh_quiescent,
    sh_step_pending,
    ev_trig_stop,
    ev_trig_halt,
    ev_trig_irq,
    ev_trig_trace,
    ev_seq_event,
    commit,
    commit_pending,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    ps_rb_hit,
    ps_rb_rdata,
    snk_sync_req,
    fn_free,
    fn_drop,
    fn_drop_loss,
    enc_rec_valid,
    enc_rec_data,
    enc_rec_nwords_m1,
    enc_rec_secure,
    enc_loss_inc
);

  `include "nd_defs.vh"

  input clk;
  input dbg_rst_n;
  input fn_rst_n_gate;
  input dbg_rst_n_clk;
  input fn_rst_n_clk;
  input [ND_PORT_IDX_W-1:0] port_index;

  // upstream side
  input s_awvalid;
  output s_awready;
  input [ND_ID_W-1:0] s_awid;
  input [ND_ADDR_W-1:0] s_awaddr;
  input [ND_LEN_W-1:0] s_awlen;
  input [ND_SIZE_W-1:0] s_awsize;
  input [ND_BURST_W-1:0] s_awburst;
  input s_awlock;
  input [ND_CACHE_W-1:0] s_awcache;
  input [ND_PROT_W-1:0] s_awprot;
  input [ND_QOS_W-1:0] s_awqos;
  input s_wvalid;
  output s_wready;
  input [ND_DATA_W-1:0] s_wdata;
  input [ND_STRB_W-1:0] s_wstrb;
  input s_wlast;
  output s_bvalid;
  input s_bready;
  output [ND_ID_W-1:0] s_bid;
  output [ND_RESP_W-1:0] s_bresp;
  input s_arvalid;
  output s_arready;
  input [ND_ID_W-1:0] s_arid;
  input [ND_ADDR_W-1:0] s_araddr;
  input [ND_LEN_W-1:0] s_arlen;
  input [ND_SIZE_W-1:0] s_arsize;
  input [ND_BURST_W-1:0] s_arburst;
  input s_arlock;
  input [ND_CACHE_W-1:0] s_arcache;
  input [ND_PROT_W-1:0] s_arprot;
  input [ND_QOS_W-1:0] s_arqos;
  output s_rvalid;
  input s_rready;
  output [ND_ID_W-1:0] s_rid;
  output [ND_DATA_W-1:0] s_rdata;
  output [ND_RESP_W-1:0] s_rresp;
  output s_rlast;

  // downstream side
  output m_awvalid;
  input m_awready;
  output [ND_ID_W-1:0] m_awid;
  output [ND_ADDR_W-1:0] m_awaddr;
  output [ND_LEN_W-1:0] m_awlen;
  output [ND_SIZE_W-1:0] m_awsize;
  output [ND_BURST_W-1:0] m_awburst;
  output m_awlock;
  output [ND_CACHE_W-1:0] m_awcache;
  output [ND_PROT_W-1:0] m_awprot;
  output [ND_QOS_W-1:0] m_awqos;
  output m_wvalid;
  input m_wready;
  output [ND_DATA_W-1:0] m_wdata;
  output [ND_STRB_W-1:0] m_wstrb;
  output m_wlast;
  input m_bvalid;
  output m_bready;
  input [ND_ID_W-1:0] m_bid;
  input [ND_RESP_W-1:0] m_bresp;
  output m_arvalid;
  input m_arready;
  output [ND_ID_W-1:0] m_arid;
  output [ND_ADDR_W-1:0] m_araddr;
  output [ND_LEN_W-1:0] m_arlen;
  output [ND_SIZE_W-1:0] m_arsize;
  output [ND_BURST_W-1:0] m_arburst;
  output m_arlock;
  output [ND_CACHE_W-1:0] m_arcache;
  output [ND_PROT_W-1:0] m_arprot;
  output [ND_QOS_W-1:0] m_arqos;
  input m_rvalid;
  output m_rready;
  input [ND_ID_W-1:0] m_rid;
  input [ND_DATA_W-1:0] m_rdata;
  input [ND_RESP_W-1:0] m_rresp;
  input m_rlast;

  // shared debug state
  input dbg_en;
  input sec_dbg_en;
  input [ND_TIME_W-1:0] ts_time;

  // run control
  input rc_stop;
  input rc_continue;
  input rc_step;
  input rc_port_en;
  output sh_stopped;
  output sh_settled;
  output sh_quiescent;
  output sh_step_pending;

  // triggers
  output ev_trig_stop;
  output ev_trig_halt;
  output ev_trig_irq;
  output ev_trig_trace;
  output [ND_NUM_FILTERS-1:0] ev_seq_event;

  // commit
  input commit;
  output commit_pending;

  // register bus
  input rb_valid;
  input rb_write;
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  input rb_secure;
  output ps_rb_hit;
  output [ND_RB_DATA_W-1:0] ps_rb_rdata;

  // trace path
  input snk_sync_req;
  input [ND_FIFO_FREE_W-1:0] fn_free;
  input [ND_LOSS_INC_W-1:0] fn_drop;
  input [ND_REC_TAIL_W-1:0] fn_drop_loss;
  output enc_rec_valid;
  output [ND_REC_BUS_W-1:0] enc_rec_data;
  output [1:0] enc_rec_nwords_m1;
  output enc_rec_secure;
  output [ND_LOSS_INC_W-1:0] enc_loss_inc;

  // A target port can hold every transaction of every initiator.
  localparam integer SH_MAX_OPEN = ND_NUM_INITIATORS * NUM_OUTSTANDING;

  wire [ND_SH_WAIT_W-1:0] sh_wait;
  wire [1:0] cfg_gran;
  wire [ND_NUM_FILTERS*ND_FLT_W-1:0] cfg_filter;
  wire cfg_trace_data;
  wire cfg_stat_filt_en;
  wire [1:0] cfg_stat_filt_sel;
  wire [15:0] cfg_hist_base;
  wire [3:0] cfg_hist_shift;

  wire [ND_NUM_FILTERS*3-1:0] mon_match_count;
  wire mon_beat;
  wire mon_cplw_valid;
  wire [ND_CPL_W-1:0] mon_cplw;
  wire mon_cplr_valid;
  wire [ND_CPL_W-1:0] mon_cplr;
  wire [1:0] mon_untracked_lost;
  wire mon_fnrst_lost_valid;
  wire [6:0] mon_fnrst_lost_count;
  wire [31:0] mon_untracked_count;
  wire mon_idle;
  wire ev_idle;
  wire enc_idle;

  wire pr_rb_hit;

  // network interface read-out
  wire [2:0] sh_held;
  wire ni_capture;
  wire [5:0] ni_index;
  wire [ND_ID_W-1:0] ni_list_id;
  wire [31:0] ni_change;
  wire [ND_NI_CAP_W-1:0] ni_captured;
  wire ni_w_nonsecure;
  wire [31:0] pr_rb_rdata;
  wire ev_rb_hit;
  wire [31:0] ev_rb_rdata;

  // payload straight through
  assign m_awid = s_awid;
  assign m_awaddr = s_awaddr;
  assign m_awlen = s_awlen;
  assign m_awsize = s_awsize;
  assign m_awburst = s_awburst;
  assign m_awlock = s_awlock;
  assign m_awcache = s_awcache;
  assign m_awprot = s_awprot;
  assign m_awqos = s_awqos;
  assign m_wdata = s_wdata;
  assign m_wstrb = s_wstrb;
  assign m_wlast = s_wlast;
  assign s_bid = m_bid;
  assign s_bresp = m_bresp;
  assign m_arid = s_arid;
  assign m_araddr = s_araddr;
  assign m_arlen = s_arlen;
  assign m_arsize = s_arsize;
  assign m_arburst = s_arburst;
  assign m_arlock = s_arlock;
  assign m_arcache = s_arcache;
  assign m_arprot = s_arprot;
  assign m_arqos = s_arqos;
  assign s_rid = m_rid;
  assign s_rdata = m_rdata;
  assign s_rresp = m_rresp;
  assign s_rlast = m_rlast;

  nd_shell #(
      .MAX_OPEN(SH_MAX_OPEN)
  ) u_shell (
      .clk            (clk),
      .fn_rst_n_gate  (fn_rst_n_gate),
      .fn_rst_n_clk   (fn_rst_n_clk),
      .dbg_rst_n_clk  (dbg_rst_n_clk),
      .s_awvalid      (s_awvalid),
      .s_awready      (s_awready),
      .s_wvalid       (s_wvalid),
      .s_wready       (s_wready),
      .s_wlast        (s_wlast),
      .s_bvalid       (s_bvalid),
      .s_bready       (s_bready),
      .s_arvalid      (s_arvalid),
      .s_arready      (s_arready),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .m_awvalid      (m_awvalid),
      .m_awready      (m_awready),
      .m_wvalid       (m_wvalid),
      .m_wready       (m_wready),
      .m_bvalid       (m_bvalid),
      .m_bready       (m_bready),
      .m_arvalid      (m_arvalid),
      .m_arready      (m_arready),
      .m_rvalid       (m_rvalid),
      .m_rready       (m_rready),
      .m_rlast        (m_rlast),
      .dbg_en         (dbg_en),
      .cfg_stop_en    (rc_port_en),
      .cfg_gran       (cfg_gran),
      .rc_stop        (rc_stop),
      .rc_continue    (rc_continue),
      .rc_step        (rc_step),
      .sh_stopped     (sh_stopped),
      .sh_settled     (sh_settled),
      .sh_quiescent   (sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .sh_wait        (sh_wait),
      .sh_held        (sh_held)
  );

  // the monitor watches the downstream side, after the shell
  nd_port_monitor #(
      .NUM_OUTSTANDING(NUM_OUTSTANDING),
      .WAHEAD_BEATS   (WAHEAD_BEATS)
  ) u_monitor (
      .clk                 (clk),
      .dbg_rst_n           (dbg_rst_n),
      .dbg_rst_n_clk       (dbg_rst_n_clk),
      .fn_rst_n_clk        (fn_rst_n_clk),
      .aw_valid            (m_awvalid),
      .aw_ready            (m_awready),
      .aw_id               (s_awid),
      .aw_addr             (s_awaddr),
      .aw_len              (s_awlen),
      .aw_size             (s_awsize),
      .aw_burst            (s_awburst),
      .aw_prot             (s_awprot),
      .w_valid             (m_wvalid),
      .w_ready             (m_wready),
      .w_data              (s_wdata),
      .w_last              (s_wlast),
      .b_valid             (m_bvalid),
      .b_ready             (m_bready),
      .b_id                (m_bid),
      .b_resp              (m_bresp),
      .ar_valid            (m_arvalid),
      .ar_ready            (m_arready),
      .ar_id               (s_arid),
      .ar_addr             (s_araddr),
      .ar_len              (s_arlen),
      .ar_size             (s_arsize),
      .ar_burst            (s_arburst),
      .ar_prot             (s_arprot),
      .r_valid             (m_rvalid),
      .r_ready             (m_rready),
      .r_id                (m_rid),
      .r_data              (m_rdata),
      .r_resp              (m_rresp),
      .r_last              (m_rlast),
      .ts_time             (ts_time),
      .dbg_en              (dbg_en),
      .sec_dbg_en          (sec_dbg_en),
      .cfg_filter          (cfg_filter),
      .mon_match_count     (mon_match_count),
      .mon_beat            (mon_beat),
      .mon_cplw_valid      (mon_cplw_valid),
      .mon_cplw            (mon_cplw),
      .mon_cplr_valid      (mon_cplr_valid),
      .mon_cplr            (mon_cplr),
      .mon_untracked_lost  (mon_untracked_lost),
      .mon_fnrst_lost_valid(mon_fnrst_lost_valid),
      .mon_fnrst_lost_count(mon_fnrst_lost_count),
      .mon_untracked_count (mon_untracked_count),
      .mon_idle            (mon_idle),
      .ni_capture          (ni_capture),
      .ni_index            (ni_index),
      .ni_list_id          (ni_list_id),
      .ni_change           (ni_change),
      .ni_captured         (ni_captured),
      .ni_w_nonsecure      (ni_w_nonsecure)
  );

  nd_event_unit u_event (
      .clk              (clk),
      .dbg_rst_n        (dbg_rst_n),
      .port_index       (port_index),
      .dbg_en           (dbg_en),
      .sec_dbg_en       (sec_dbg_en),
      .cfg_filter       (cfg_filter),
      .cfg_stat_filt_en (cfg_stat_filt_en),
      .cfg_stat_filt_sel(cfg_stat_filt_sel),
      .cfg_hist_base    (cfg_hist_base),
      .cfg_hist_shift   (cfg_hist_shift),
      .mon_match_count  (mon_match_count),
      .mon_beat         (mon_beat),
      .mon_cplw_valid   (mon_cplw_valid),
      .mon_cplw         (mon_cplw),
      .mon_cplr_valid   (mon_cplr_valid),
      .mon_cplr         (mon_cplr),
      .ev_trig_stop     (ev_trig_stop),
      .ev_trig_halt     (ev_trig_halt),
      .ev_trig_irq      (ev_trig_irq),
      .ev_trig_trace    (ev_trig_trace),
      .ev_seq_event     (ev_seq_event),
      .ev_idle          (ev_idle),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_wstrb         (rb_wstrb),
      .rb_secure        (rb_secure),
      .rb_hit           (ev_rb_hit),
      .rb_rdata         (ev_rb_rdata)
  );

  nd_trace_encoder u_encoder (
      .clk                 (clk),
      .dbg_rst_n           (dbg_rst_n),
      .fn_rst_n_clk        (fn_rst_n_clk),
      .port_index          (port_index),
      .dbg_en              (dbg_en),
      .sec_dbg_en          (sec_dbg_en),
      .cfg_filter          (cfg_filter),
      .cfg_trace_data      (cfg_trace_data),
      .mon_cplw_valid      (mon_cplw_valid),
      .mon_cplw            (mon_cplw),
      .mon_cplr_valid      (mon_cplr_valid),
      .mon_cplr            (mon_cplr),
      .mon_untracked_lost  (mon_untracked_lost),
      .mon_fnrst_lost_valid(mon_fnrst_lost_valid),
      .mon_fnrst_lost_count(mon_fnrst_lost_count),
      .ts_time             (ts_time),
      .snk_sync_req        (snk_sync_req),
      .fn_free             (fn_free),
      .fn_drop             (fn_drop),
      .fn_drop_loss        (fn_drop_loss),
      .enc_rec_valid       (enc_rec_valid),
      .enc_rec_data        (enc_rec_data),
      .enc_rec_nwords_m1   (enc_rec_nwords_m1),
      .enc_rec_secure      (enc_rec_secure),
      .enc_loss_inc        (enc_loss_inc),
      .enc_idle            (enc_idle)
  );

  nd_port_regs u_regs (
      .clk                (clk),
      .dbg_rst_n          (dbg_rst_n),
      .dbg_rst_n_clk      (dbg_rst_n_clk),
      .port_index         (port_index),
      .rb_valid           (rb_valid),
      .rb_write           (rb_write),
      .rb_addr            (rb_addr),
      .rb_wdata           (rb_wdata),
      .rb_wstrb           (rb_wstrb),
      .rb_secure          (rb_secure),
      .rb_hit             (pr_rb_hit),
      .rb_rdata           (pr_rb_rdata),
      .commit             (commit),
      .mon_idle           (mon_idle),
      .ev_idle            (ev_idle),
      .enc_idle           (enc_idle),
      .sh_stopped         (sh_stopped),
      .sh_settled         (sh_settled),
      .sh_quiescent       (sh_quiescent),
      .sh_step_pending    (sh_step_pending),
      .sh_wait            (sh_wait),
      .mon_untracked_count(mon_untracked_count),
      .cfg_gran           (cfg_gran),
      .cfg_filter         (cfg_filter),
      .cfg_trace_data     (cfg_trace_data),
      .cfg_stat_filt_en   (cfg_stat_filt_en),
      .cfg_stat_filt_sel  (cfg_stat_filt_sel),
      .cfg_hist_base      (cfg_hist_base),
      .cfg_hist_shift     (cfg_hist_shift),
      .commit_pending     (commit_pending),
      .dbg_en             (dbg_en),
      .sec_dbg_en         (sec_dbg_en),
      .sh_held            (sh_held),
      .up_aw              ({s_awprot, s_awburst, s_awsize, s_awlen, s_awaddr, s_awid}),
      .up_w               ({s_wlast, s_wstrb, s_wdata}),
      .up_ar              ({s_arprot, s_arburst, s_arsize, s_arlen, s_araddr, s_arid}),
      .ni_change          (ni_change),
      .ni_captured        (ni_captured),
      .ni_w_nonsecure     (ni_w_nonsecure),
      .ni_capture         (ni_capture),
      .ni_index           (ni_index),
      .ni_list_id         (ni_list_id)
  );

  // both targets answer zero when not addressed
  assign ps_rb_hit   = pr_rb_hit | ev_rb_hit;
  assign ps_rb_rdata = pr_rb_rdata | ev_rb_rdata;

endmodule
