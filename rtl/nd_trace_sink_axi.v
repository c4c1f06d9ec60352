// AXI4 write master of the trace sink. Bursts are counted relative to the
// oldest unacknowledged one, whose words stay in the buffer RAM until its B
// response, so after a functional reset, which the memory side shares through
// snk_rst_n, we simply start again from there. During a debug reset the
// bursts already raised are finished with WSTRB zero and their responses only
// lower the stale count. Every port output is a flop or a constant.
module nd_trace_sink_axi (
    clk,
    fn_rst_n_clk,
    dbg_rst_n_clk,
    cfg_mem_mode,
    cfg_stop,
    cfg_ring_base,
    cfg_ring_mask,
    cfg_rdptr,
    cfg_share,
    stg_ack_off,
    stg_ack_idx,
    stg_bursts,
    stg_error,
    fetch_req,
    fetch_idx,
    fetch_gnt,
    fetch_rdata,
    ax_b_ok,
    ax_b_err,
    ax_idle,
    ax_ring_wait,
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
    snk_bresp
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OFF_W = 24;
  localparam integer BURSTS_W = 9;
  localparam integer OUTST_W = 3;
  localparam integer BEAT_W = $clog2(ND_SINK_BURST_BEATS);
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QPTR_W = 2;
  localparam integer QCNT_W = 3;
  localparam [OUTST_W-1:0] MAX_OUTSTANDING = 4;
  localparam integer BURST_BYTES_N = ND_SINK_BURST_BEATS * (ND_DATA_W / 8);
  localparam integer BEAT_LAST_N = ND_SINK_BURST_BEATS - 1;
  localparam [OFF_W-1:0] BURST_BYTES = BURST_BYTES_N[OFF_W-1:0];
  localparam [BEAT_W-1:0] BEAT_LAST = BEAT_LAST_N[BEAT_W-1:0];
  localparam [ND_CACHE_W-1:0] AW_CACHE = 4'b0010;
  localparam [ND_PROT_W-1:0] AW_PROT = 3'b010;
  localparam [ND_SIZE_W-1:0] AW_SIZE = 3'd3;
  localparam [ND_LEN_W-1:0] AW_LEN = BEAT_LAST_N[ND_LEN_W-1:0];

  input clk;
  input fn_rst_n_clk;
  input dbg_rst_n_clk;
  input cfg_mem_mode;
  input cfg_stop;
  input [ND_ADDR_W-1:0] cfg_ring_base;
  input [OFF_W-1:0] cfg_ring_mask;
  input [OFF_W-1:0] cfg_rdptr;
  input [ND_SINK_SHARE_W-1:0] cfg_share;
  input [OFF_W-1:0] stg_ack_off;
  input [ND_BUF_ADDR_W-1:0] stg_ack_idx;
  input [BURSTS_W-1:0] stg_bursts;
  input stg_error;
  output fetch_req;
  output [ND_BUF_ADDR_W-1:0] fetch_idx;
  input fetch_gnt;
  input [ND_DATA_W-1:0] fetch_rdata;
  output ax_b_ok;
  output ax_b_err;
  output ax_idle;
  output ax_ring_wait;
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
  /* verilator lint_off UNUSEDSIGNAL */
  // every burst uses ID 0, and only the error bit of the response matters
  (* maybe_unused *) input [ND_ID_W-1:0] snk_bid;
  input [ND_RESP_W-1:0] snk_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  reg ax_awvalid_q;
  reg [ND_ADDR_W-1:0] ax_awaddr_q;
  reg [OUTST_W-1:0] ax_ahead_q;
  reg [OUTST_W-1:0] ax_stale_q;
  reg [OUTST_W+BEAT_W-1:0] ax_fetch_pos_q;
  reg ax_fetch_pend_q;
  reg [ND_DATA_W-1:0] ax_queue_data[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] ax_queue_last;
  reg [QPTR_W-1:0] ax_queue_wptr_q;
  reg [QPTR_W-1:0] ax_queue_rptr_q;
  reg [QCNT_W-1:0] ax_queue_count_q;
  reg ax_wvalid_q;
  reg [ND_DATA_W-1:0] ax_wdata_q;
  reg [ND_STRB_W-1:0] ax_wstrb_q;
  reg ax_wlast_q;
  reg ax_b_take_q;
  reg ax_b_resp_q;
  reg ax_port_awvalid_q;
  reg ax_port_wvalid_q;
  reg ax_port_bready_q;

  // The writer clears at edge 2 of a functional reset, through fn_rst_n_clk,
  // because the debug-domain pointers sample its flags and requests. At edges
  // 0 and 1 it runs on and takes the same handshakes as the memory side,
  // which leaves them with its own reset on snk_rst_n just after edge 1. The
  // port's VALIDs and BREADY leave with it (see the port flops below).

  // BVALID can fall at any time when the memory side enters reset, so one
  // flop takes the handshake and every response count follows that flop.
  wire b_handshake = snk_bvalid & snk_bready;

  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      ax_b_take_q <= 1'b0;
      ax_b_resp_q <= 1'b0;
    end else begin
      ax_b_take_q <= b_handshake;
      ax_b_resp_q <= snk_bresp[1];
    end
  end

  wire b_done = ax_b_take_q;
  wire b_fresh = b_done & (ax_stale_q == {OUTST_W{1'b0}});

  // Next burst, and room for it when the read pointer must be respected
  wire [OFF_W-1:0] issue_ahead = {{(OFF_W - OUTST_W - 7) {1'b0}}, ax_ahead_q, 7'd0};
  wire [OFF_W-1:0] issue_off = (stg_ack_off + issue_ahead) & cfg_ring_mask;
  wire [OFF_W-1:0] rd_dist = (cfg_rdptr - issue_off) & cfg_ring_mask;
  wire ring_room = ~cfg_stop | (rd_dist == {OFF_W{1'b0}}) | (rd_dist > BURST_BYTES);
  wire burst_staged = stg_bursts > {{(BURSTS_W - OUTST_W) {1'b0}}, ax_ahead_q};
  wire issue_ready = cfg_mem_mode & dbg_rst_n_clk & ~stg_error & (ax_stale_q == {OUTST_W{1'b0}}) &
       (ax_ahead_q < MAX_OUTSTANDING) & burst_staged;
  wire aw_issue = ~ax_awvalid_q & issue_ready & ring_room;

  wire [OUTST_W-1:0] ahead_nxt = ax_ahead_q + {{(OUTST_W - 1) {1'b0}}, aw_issue} -
       {{(OUTST_W - 1) {1'b0}}, b_done};

  // Address channel
  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      ax_awvalid_q <= 1'b0;
      ax_awaddr_q  <= {ND_ADDR_W{1'b0}};
      ax_ahead_q   <= {OUTST_W{1'b0}};
      ax_stale_q   <= {OUTST_W{1'b0}};
    end else begin
      ax_ahead_q <= ahead_nxt;
      if (aw_issue) begin
        ax_awvalid_q <= 1'b1;
        ax_awaddr_q  <= cfg_ring_base | {{(ND_ADDR_W - OFF_W) {1'b0}}, issue_off};
      end else if (snk_awready) begin
        ax_awvalid_q <= 1'b0;
      end
      // Bursts raised before or during a debug reset no longer belong to the buffer
      if (!dbg_rst_n_clk) begin
        ax_stale_q <= ahead_nxt;
      end else if (b_done && (ax_stale_q != {OUTST_W{1'b0}})) begin
        ax_stale_q <= ax_stale_q - 1'b1;
      end
    end
  end

  // Beat fetch from the buffer RAM

  // The grant depends on the register bus, whose flops clear asynchronously
  // with the debug reset. Only ax_fetch_pend_q samples it, and the fetch
  // position follows that flop a cycle later, so a grant that changes just
  // before an edge cannot leave the beat and burst counts apart.
  localparam [OUTST_W+BEAT_W-1:0] POS_BURST = ND_SINK_BURST_BEATS[OUTST_W+BEAT_W-1:0];
  wire [OUTST_W+BEAT_W-1:0] fetch_pos = ax_fetch_pos_q +
       {{(OUTST_W + BEAT_W - 1) {1'b0}}, ax_fetch_pend_q};
  wire [OUTST_W-1:0] fetch_burst = fetch_pos[BEAT_W+:OUTST_W];
  wire fetch_last = ax_fetch_pos_q[BEAT_W-1:0] == BEAT_LAST;
  wire [QCNT_W-1:0] queue_claim = ax_queue_count_q + {{(QCNT_W - 1) {1'b0}}, ax_fetch_pend_q};
  assign fetch_req = (fetch_burst < ax_ahead_q) & (queue_claim < QUEUE_DEPTH[QCNT_W-1:0]);
  assign fetch_idx = stg_ack_idx + {{(ND_BUF_ADDR_W - OUTST_W - BEAT_W) {1'b0}}, fetch_pos};
  wire fetch_go = fetch_req & fetch_gnt;

  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      ax_fetch_pos_q  <= {(OUTST_W + BEAT_W) {1'b0}};
      ax_fetch_pend_q <= 1'b0;
    end else begin
      ax_fetch_pos_q  <= fetch_pos - (b_done ? POS_BURST : {(OUTST_W + BEAT_W) {1'b0}});
      ax_fetch_pend_q <= fetch_go;
    end
  end

  // Beat queue and the regulated W register
  wire reg_allow;
  wire queue_nonempty = ax_queue_count_q != {QCNT_W{1'b0}};
  wire w_load = (~ax_wvalid_q | snk_wready) & queue_nonempty & reg_allow;
  wire w_valid_nxt = w_load | (ax_wvalid_q & ~snk_wready);
  wire w_real = dbg_rst_n_clk & (ax_stale_q == {OUTST_W{1'b0}});

  always @(posedge clk) begin
    if (ax_fetch_pend_q) begin
      ax_queue_data[ax_queue_wptr_q] <= fetch_rdata;
      ax_queue_last[ax_queue_wptr_q] <= fetch_last;
    end
  end

  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      ax_queue_wptr_q <= {QPTR_W{1'b0}};
      ax_queue_rptr_q <= {QPTR_W{1'b0}};
      ax_queue_count_q <= {QCNT_W{1'b0}};
      ax_wvalid_q <= 1'b0;
      ax_wdata_q <= {ND_DATA_W{1'b0}};
      ax_wstrb_q <= {ND_STRB_W{1'b0}};
      ax_wlast_q <= 1'b0;
    end else begin
      if (ax_fetch_pend_q) begin
        ax_queue_wptr_q <= ax_queue_wptr_q + 1'b1;
      end
      if (w_load) begin
        ax_queue_rptr_q <= ax_queue_rptr_q + 1'b1;
      end
      ax_queue_count_q <= ax_queue_count_q + {{(QCNT_W - 1) {1'b0}}, ax_fetch_pend_q} -
          {{(QCNT_W - 1) {1'b0}}, w_load};
      if (w_load) begin
        ax_wvalid_q <= 1'b1;
        ax_wdata_q  <= ax_queue_data[ax_queue_rptr_q];
        ax_wlast_q  <= ax_queue_last[ax_queue_rptr_q];
        ax_wstrb_q  <= w_real ? {ND_STRB_W{1'b1}} : {ND_STRB_W{1'b0}};
      end else if (snk_wready) begin
        ax_wvalid_q <= 1'b0;
      end
    end
  end

  // Port flops of AWVALID, WVALID and BREADY. The VALIDs copy the writer's
  // own VALID flops, and all three take fn_rst_n_clk (snk_rst_n outside) on
  // their reset pins, so the port goes quiet just after edge 1 together with
  // the memory side, while the writer flops that the debug domain samples run
  // to edge 2. The clear is kept in D too, so a release close to edge L+2
  // still loads what the writer flops load there.
  wire aw_valid_nxt = aw_issue | (ax_awvalid_q & ~snk_awready);

  always @(posedge clk or negedge fn_rst_n_clk) begin
    if (!fn_rst_n_clk) begin
      ax_port_awvalid_q <= 1'b0;
      ax_port_wvalid_q  <= 1'b0;
      ax_port_bready_q  <= 1'b0;
    end else begin
      ax_port_awvalid_q <= fn_rst_n_clk & aw_valid_nxt;
      ax_port_wvalid_q  <= fn_rst_n_clk & w_valid_nxt;
      ax_port_bready_q  <= fn_rst_n_clk;
    end
  end

  nd_trace_sink_regulator u_regulator (
      .clk           (clk),
      .fn_rst_n_clk  (fn_rst_n_clk),
      .reg_share     (cfg_share),
      .reg_take      (w_load),
      .reg_valid_next(w_valid_nxt),
      .reg_allow     (reg_allow)
  );

  assign ax_b_ok = b_fresh & ~ax_b_resp_q;
  assign ax_b_err = b_fresh & ax_b_resp_q;
  assign ax_idle = (ax_ahead_q == {OUTST_W{1'b0}}) & ~ax_wvalid_q & ~queue_nonempty &
       ~ax_fetch_pend_q;
  assign ax_ring_wait = ~ax_awvalid_q & issue_ready & ~ring_room;

  assign snk_awvalid = ax_port_awvalid_q;
  assign snk_awid = {ND_ID_W{1'b0}};
  assign snk_awaddr = ax_awaddr_q;
  assign snk_awlen = AW_LEN;
  assign snk_awsize = AW_SIZE;
  assign snk_awburst = ND_BURST_INCR;
  assign snk_awcache = AW_CACHE;
  assign snk_awprot = AW_PROT;
  assign snk_wvalid = ax_port_wvalid_q;
  assign snk_wdata = ax_wdata_q;
  assign snk_wstrb = ax_wstrb_q;
  assign snk_wlast = ax_wlast_q;
  assign snk_bready = ax_port_bready_q;

endmodule
