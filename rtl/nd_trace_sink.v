// Trace sink. The framer takes one word per cycle from the funnel and queues
// words and pad runs for the writer, which fills the 4,096-word buffer RAM. In
// buffer mode that RAM is the trace buffer. In memory mode it stages the ring
// and the AXI writer frees words only on their B response, and in stream mode
// it stages the words that the trace port reads out in order onto its pins.
module nd_trace_sink (
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    fn_rst_n_clk,
    sec_dbg_en,
    fn_valid,
    fn_data,
    fn_sop,
    fn_eop,
    fn_secure,
    snk_ready,
    trace_trigger,
    snk_sync_req,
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
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit,
    rb_rdata,
    trc_clk,
    trc_clk_out,
    trc_data,
    trc_valid,
    trc_start
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n;
  input dbg_rst_n_clk;
  input fn_rst_n_clk;
  input sec_dbg_en;
  input fn_valid;
  input [ND_REC_WORD_W-1:0] fn_data;
  input fn_sop;
  input fn_eop;
  input fn_secure;
  output snk_ready;
  input trace_trigger;
  output snk_sync_req;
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
  input rb_valid;
  input rb_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // word-aligned byte address
  input [ND_RB_ADDR_W-1:0] rb_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  input rb_secure;
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;
  input trc_clk;
  output trc_clk_out;
  output [ND_TRC_PINS-1:0] trc_data;
  output trc_valid;
  output trc_start;

  localparam integer IDX_W = 22;
  localparam integer OFF_W = 24;
  localparam integer WMASK_W = OFF_W - 3;
  localparam integer BURSTS_W = 9;
  localparam integer PAD_W = 4;
  localparam integer CNT_W = 32;
  localparam integer SIZE_W = 5;
  localparam integer BEAT_W = $clog2(ND_SINK_BURST_BEATS);
  localparam integer BASE_LOW_W = 12;
  localparam [SIZE_W-1:0] RING_SIZE_MIN = 5'd12;
  localparam [SIZE_W-1:0] RING_SIZE_MAX = 5'd24;
  localparam [CNT_W-1:0] POST_TRIG_RESET = 32'd2048;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam integer BUF_WMASK_N = ND_BUF_WORDS - 1;
  localparam [WMASK_W-1:0] BUF_WMASK = BUF_WMASK_N[WMASK_W-1:0];
  localparam [ND_BUF_ADDR_W-1:0] BUF_LAST = BUF_WMASK_N[ND_BUF_ADDR_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [IDX_W-1:0] BURST_WORDS = ND_SINK_BURST_BEATS[IDX_W-1:0];
  localparam [ND_TRC_WIDTH_W-1:0] PORT_WIDTH_MAX = 3'd4;

  // Control and status bits
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_MODE = 1;
  localparam integer CTRL_STOP = 2;
  localparam integer CTRL_CLEAR = 3;
  localparam integer CTRL_FLUSH = 4;
  localparam integer CTRL_STREAM = 5;
  localparam integer ST_FULL = 0;
  localparam integer ST_TRIGGERED = 1;
  localparam integer ST_FROZEN = 2;
  localparam integer ST_ERROR = 3;
  localparam integer ST_WRAPPED = 4;
  localparam integer ST_SECURE = 5;
  localparam integer ST_LOCKED = 6;
  localparam integer ST_IDLE = 7;

  // Register offsets as word indices inside the region
  localparam [5:0] IDX_CTRL = ND_REG_SNK_CTRL[7:2];
  localparam [5:0] IDX_STATUS = ND_REG_SNK_STATUS[7:2];
  localparam [5:0] IDX_POST_TRIG = ND_REG_SNK_POST_TRIG[7:2];
  localparam [5:0] IDX_WRPTR = ND_REG_SNK_WRPTR[7:2];
  localparam [5:0] IDX_RING_BASE = ND_REG_SNK_RING_BASE[7:2];
  localparam [5:0] IDX_RING_SIZE = ND_REG_SNK_RING_SIZE[7:2];
  localparam [5:0] IDX_RING_RDPTR = ND_REG_SNK_RING_RDPTR[7:2];
  localparam [5:0] IDX_SHARE = ND_REG_SNK_SHARE[7:2];
  localparam [5:0] IDX_ERR_ADDR = ND_REG_SNK_ERR_ADDR[7:2];
  localparam [5:0] IDX_BUF_ADDR = ND_REG_SNK_BUF_ADDR[7:2];
  localparam [5:0] IDX_BUF_DATA_LO = ND_REG_SNK_BUF_DATA_LO[7:2];
  localparam [5:0] IDX_BUF_DATA_HI = ND_REG_SNK_BUF_DATA_HI[7:2];
  localparam [5:0] IDX_WORDS = ND_REG_SNK_WORDS[7:2];
  localparam [5:0] IDX_PORT_WIDTH = ND_REG_SNK_PORT_WIDTH[7:2];
  localparam [5:0] IDX_PORT_HELD = ND_REG_SNK_PORT_HELD[7:2];
  localparam [5:0] IDX_PORT_LOST = ND_REG_SNK_PORT_LOST[7:2];

  // Programmed registers
  reg snk_enable_q;
  reg [1:0] snk_mode_q;
  reg snk_stop_q;
  reg [CNT_W-1:0] snk_post_trig_q;
  reg [ND_ADDR_W-1:BASE_LOW_W] snk_ring_base_q;
  reg [SIZE_W-1:0] snk_ring_size_q;
  reg [OFF_W-1:0] snk_rdptr_q;
  reg [ND_SINK_SHARE_W-1:0] snk_share_q;
  reg [ND_BUF_ADDR_W-1:0] snk_buf_addr_q;
  reg [ND_TRC_WIDTH_W-1:0] snk_port_width_q;

  // Copies in use
  reg act_mem_q;
  reg act_stream_q;
  reg act_stop_q;
  reg [ND_ADDR_W-1:0] act_base_q;
  reg [WMASK_W-1:0] act_wmask_q;
  reg [ND_TRC_WIDTH_W-1:0] act_width_q;

  // Status
  reg st_error_q;
  reg st_wrapped_q;
  reg st_secure_q;
  reg st_locked_q;
  reg [ND_ADDR_W-1:0] snk_err_addr_q;
  reg [CNT_W-1:0] snk_words_q;

  // Writer
  reg [IDX_W-1:0] wr_idx_q;
  reg [IDX_W-1:0] ack_idx_q;
  reg [PAD_W-1:0] wr_pad_done_q;
  reg ram_wrapped_q;
  reg sync_req_q;

  // Register bus
  reg rb_req_s1;
  reg rb_write_s1;
  reg rb_secure_s1;
  reg [5:0] rb_index_s1;
  reg [ND_RB_DATA_W-1:0] rb_wdata_s1;
  reg [ND_RB_STRB_W-1:0] rb_wstrb_s1;
  reg rb_buf_lo_s1;
  reg rb_buf_written_s1;
  reg rb_hit_s2;
  reg [ND_RB_DATA_W-1:0] rb_rdata_s2;
  reg [ND_RB_DATA_W-1:0] buf_hi_q;

  wire ax_b_ok;
  wire ax_b_err;
  wire ax_idle;
  wire ax_ring_wait;
  wire fetch_req;
  wire [ND_BUF_ADDR_W-1:0] fetch_idx;
  wire fetch_gnt;
  wire [ND_DATA_W-1:0] fetch_rdata;
  wire que_valid;
  wire [ND_REC_WORD_W-1:0] que_data;
  wire [PAD_W-1:0] que_pads;
  wire que_word;
  wire que_sec;
  wire flush_req;
  wire st_trig;
  wire st_frozen;
  wire st_full;
  wire prt_fetch_req;
  wire prt_idle;
  wire [CNT_W-1:0] prt_held;
  wire [CNT_W-1:0] prt_lost;

  // Register decode
  wire rb_region = rb_addr[ND_RB_ADDR_W-1:8] == ND_REGION_SINK[ND_RB_ADDR_W-1:8];
  wire rb_wr_s1 = rb_req_s1 & rb_write_s1;
  wire rb_rd_s1 = rb_req_s1 & ~rb_write_s1;
  wire buf_open = ~st_locked_q | rb_secure;
  wire buf_open_s1 = ~st_locked_q | rb_secure_s1;
  wire rb_buf_lo = rb_valid & rb_region & ~rb_write & (rb_addr[7:2] == IDX_BUF_DATA_LO) & buf_open;
  wire rb_buf_hi_s1 = rb_rd_s1 & (rb_index_s1 == IDX_BUF_DATA_HI) & buf_open_s1;
  wire ctrl_write = rb_wr_s1 & (rb_index_s1 == IDX_CTRL) & rb_wstrb_s1[0];
  wire ctrl_stream = rb_wdata_s1[CTRL_STREAM];
  wire ctrl_mem = rb_wdata_s1[CTRL_MODE] & ~ctrl_stream;
  wire act_buffer = ~act_mem_q & ~act_stream_q;

  // Ring geometry
  wire [ND_BUF_ADDR_W-1:0] ack_ram_idx = ack_idx_q[ND_BUF_ADDR_W-1:0];
  wire [OFF_W-1:0] ring_mask = {act_wmask_q, 3'b111};
  wire [OFF_W-1:0] ack_off = {ack_idx_q[WMASK_W-1:0], 3'b000} & ring_mask;
  wire [WMASK_W-1:0] quarter_mask = act_wmask_q >> 2;
  wire [IDX_W-1:0] staged = wr_idx_q - ack_idx_q;
  wire [BURSTS_W-1:0] stg_bursts = staged[BEAT_W+:BURSTS_W];
  wire stage_room = staged < ND_BUF_WORDS[IDX_W-1:0];
  wire stg_empty = staged == {IDX_W{1'b0}};
  wire stg_avail = act_stream_q & ~stg_empty;

  // Writer
  wire head_is_pad = wr_pad_done_q != que_pads;
  wire wr_req = que_valid & (act_buffer | stage_room);
  wire wr_bank = wr_idx_q[0];
  wire [ND_REC_WORD_W-1:0] wr_data = head_is_pad ? {ND_REC_WORD_W{1'b0}} : que_data;

  // RAM ports: register reads, beat fetches, port fetches, then writes
  wire buf_bank = snk_buf_addr_q[0];
  wire fetch_bank = fetch_idx[0];
  wire prt_bank = ack_ram_idx[0];
  wire [1:0] bank_rb = {rb_buf_lo & buf_bank, rb_buf_lo & ~buf_bank};
  wire [1:0] bank_fetch = {fetch_req & fetch_bank, fetch_req & ~fetch_bank} & ~bank_rb;
  wire [1:0] bank_prt = {prt_fetch_req & prt_bank, prt_fetch_req & ~prt_bank} & ~bank_rb &
       ~bank_fetch;
  wire [1:0] bank_wr = {wr_req & wr_bank, wr_req & ~wr_bank} & ~bank_rb & ~bank_fetch & ~bank_prt;
  wire wr_go = |bank_wr;
  wire wr_pop = wr_go & (head_is_pad ? (~que_word & (wr_pad_done_q + 1'b1 == que_pads)) : 1'b1);
  wire wr_sec = wr_go & ~head_is_pad & que_sec;
  wire prt_fetch_gnt = |bank_prt;
  assign fetch_gnt = |bank_fetch;

  // A word counts as written once the write index has passed its RAM slot
  // since the clear. The decision is taken in the cycle the read has the RAM.
  wire buf_written = ram_wrapped_q | (snk_buf_addr_q < wr_idx_q[ND_BUF_ADDR_W-1:0]);

  wire [ND_DATA_W-1:0] ram_rdata[0:1];
  reg bank_rb_hi_q;
  reg fetch_bank_q;
  reg ram_open_q;

  // The RAM closes just after edge 1 of a debug reset and opens just after
  // edge L+3, so its enable and address change only just after clock edges and
  // a beat fetched at edge 1 or earlier is the stored word. A fetch still
  // takes its turn while the RAM is closed and loads the held output, which
  // only goes out with WSTRB zero. After power-up this flop, the queue, the
  // register stage and the AXI writer are unknown until the clocked nets act,
  // so at edges 0 and 1 the RAM can take an unknown access on each bank. That
  // does no harm because its contents are undefined after power-up anyway, and
  // the RAM is closed from edge 2, where those flops are cleared.
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      ram_open_q <= 1'b0;
    end else begin
      ram_open_q <= 1'b1;
    end
  end

  wire [1:0] ram_rb = bank_rb & {2{ram_open_q}};
  wire [1:0] ram_fetch = bank_fetch & {2{ram_open_q}};
  wire [1:0] ram_prt = bank_prt & {2{ram_open_q}};
  wire [1:0] ram_wr = bank_wr & {2{ram_open_q}};

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire [ND_RAM_ADDR_W-1:0] bank_addr = bank_rb[gb] ? snk_buf_addr_q[ND_BUF_ADDR_W-1:1] :
           bank_fetch[gb] ? fetch_idx[ND_BUF_ADDR_W-1:1] :
           bank_prt[gb] ? ack_ram_idx[ND_BUF_ADDR_W-1:1] : wr_idx_q[ND_BUF_ADDR_W-1:1];

      nd_ram_sp #(
          .WORDS (ND_RAM_WORDS),
          .WIDTH (ND_REC_WORD_W),
          .ADDR_W(ND_RAM_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_rb[gb] | ram_fetch[gb] | ram_prt[gb] | ram_wr[gb]),
          .we   (ram_wr[gb]),
          .addr (bank_addr),
          .wdata(wr_data),
          .rdata(ram_rdata[gb])
      );
    end
  endgenerate

  // The writer loads fetched beats with strobes until it samples the debug
  // reset two edges late, so the bank of a beat read just before that reset
  // must not be cleared under it. The select belongs to the functional domain.
  always @(posedge clk) begin
    if (!fn_rst_n_clk) begin
      fetch_bank_q <= 1'b0;
    end else begin
      fetch_bank_q <= fetch_bank;
    end
  end

  assign fetch_rdata = ram_rdata[fetch_bank_q];
  wire [ND_DATA_W-1:0] buf_rdata = (bank_rb_hi_q ? ram_rdata[1] : ram_rdata[0]) &
       {ND_DATA_W{rb_buf_written_s1}};

  // Idle and clear. In stream mode a CLEAR needs only ENABLE low, so software
  // can leave the mode while trc_clk is stopped.
  wire snk_idle = ~que_valid & ~flush_req & ax_idle &
       (act_stream_q ? (stg_empty & prt_idle) : (~act_mem_q | st_error_q | stg_empty));
  wire snk_clear = ctrl_write & rb_wdata_s1[CTRL_CLEAR] & ~snk_enable_q & (snk_idle | act_stream_q);

  nd_trace_sink_framer u_framer (
      .clk          (clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .fn_valid     (fn_valid),
      .fn_data      (fn_data),
      .fn_sop       (fn_sop),
      .fn_eop       (fn_eop),
      .fn_secure    (fn_secure),
      .snk_ready    (snk_ready),
      .trace_trigger(trace_trigger),
      .cfg_enable   (snk_enable_q),
      .cfg_mem_mode (act_mem_q),
      .cfg_stream   (act_stream_q),
      .cfg_buf_stop (act_buffer & act_stop_q),
      .cfg_post_trig(snk_post_trig_q),
      .stg_error    (st_error_q),
      .snk_clear    (snk_clear),
      .flush_write  (ctrl_write & rb_wdata_s1[CTRL_FLUSH]),
      .que_pop      (wr_pop),
      .que_valid    (que_valid),
      .que_data     (que_data),
      .que_pads     (que_pads),
      .que_word     (que_word),
      .que_sec      (que_sec),
      .frm_flush_req(flush_req),
      .frm_trig     (st_trig),
      .frm_frozen   (st_frozen),
      .frm_full     (st_full)
  );

  // The AXI writer runs on through a debug reset and samples most of the
  // state below, so that state takes the reset at a clock edge through
  // dbg_rst_n_clk. Cleared asynchronously, the ring, the staging counts or
  // the bank select could change just before an edge the writer samples.

  // Writer and acknowledged data
  wire wr_wrap = wr_go & ((wr_idx_q[WMASK_W-1:0] & act_wmask_q) == act_wmask_q);
  wire wr_quarter = wr_go & ((wr_idx_q[WMASK_W-1:0] & quarter_mask) == {WMASK_W{1'b0}});
  wire ram_wrap = wr_go & (wr_idx_q[ND_BUF_ADDR_W-1:0] == BUF_LAST);
  wire [CNT_W-1:0] words_inc = act_mem_q ? (ax_b_ok ? {{(CNT_W - IDX_W) {1'b0}}, BURST_WORDS} :
       {CNT_W{1'b0}}) : {{(CNT_W - 1) {1'b0}}, act_stream_q ? prt_fetch_gnt : wr_go};
  wire [CNT_W:0] words_sum = {1'b0, snk_words_q} + {1'b0, words_inc};
  wire sec_held_nxt = st_secure_q | wr_sec;

  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      wr_idx_q <= {IDX_W{1'b0}};
      ack_idx_q <= {IDX_W{1'b0}};
      wr_pad_done_q <= {PAD_W{1'b0}};
      ram_wrapped_q <= 1'b0;
      sync_req_q <= 1'b0;
      st_wrapped_q <= 1'b0;
      st_secure_q <= 1'b0;
      st_locked_q <= 1'b0;
      st_error_q <= 1'b0;
      snk_err_addr_q <= {ND_ADDR_W{1'b0}};
      snk_words_q <= {CNT_W{1'b0}};
    end else if (snk_clear) begin
      wr_idx_q <= {IDX_W{1'b0}};
      ack_idx_q <= {IDX_W{1'b0}};
      wr_pad_done_q <= {PAD_W{1'b0}};
      ram_wrapped_q <= 1'b0;
      sync_req_q <= 1'b0;
      st_wrapped_q <= 1'b0;
      st_secure_q <= 1'b0;
      st_locked_q <= 1'b0;
      st_error_q <= 1'b0;
      snk_err_addr_q <= {ND_ADDR_W{1'b0}};
      snk_words_q <= {CNT_W{1'b0}};
    end else begin
      if (wr_go) begin
        wr_idx_q <= wr_idx_q + IDX_ONE;
      end
      if (wr_pop) begin
        wr_pad_done_q <= {PAD_W{1'b0}};
      end else if (wr_go) begin
        wr_pad_done_q <= wr_pad_done_q + 1'b1;
      end
      if (ram_wrap) begin
        ram_wrapped_q <= 1'b1;
      end
      sync_req_q <= wr_quarter;
      if (wr_wrap) begin
        st_wrapped_q <= 1'b1;
      end
      st_secure_q <= sec_held_nxt;
      if (sec_held_nxt && !sec_dbg_en) begin
        st_locked_q <= 1'b1;
      end
      snk_words_q <= words_sum[CNT_W] ? CNT_MAX : words_sum[CNT_W-1:0];

      // Buffer mode keeps nothing staged
      if (act_buffer) begin
        ack_idx_q <= wr_go ? wr_idx_q + IDX_ONE : wr_idx_q;
      end else if (act_stream_q) begin
        if (prt_fetch_gnt) begin
          ack_idx_q <= ack_idx_q + IDX_ONE;
        end
      end else if (ax_b_ok && !st_error_q) begin
        ack_idx_q <= ack_idx_q + BURST_WORDS;
      end
      if (ax_b_err && !st_error_q) begin
        st_error_q <= 1'b1;
        snk_err_addr_q <= act_base_q | {{(ND_ADDR_W - OFF_W) {1'b0}}, ack_off};
      end
    end
  end

  assign snk_sync_req = sync_req_q;

  // Programmed registers and copies in use
  wire [SIZE_W-1:0] size_write = (rb_wdata_s1[SIZE_W-1:0] < RING_SIZE_MIN) ? RING_SIZE_MIN :
       ((rb_wdata_s1[SIZE_W-1:0] > RING_SIZE_MAX) ? RING_SIZE_MAX : rb_wdata_s1[SIZE_W-1:0]);
  wire [WMASK_W-1:0] ring_wmask = ~({WMASK_W{1'b1}} << (snk_ring_size_q - 5'd3));
  wire [ND_ADDR_W-1:0] ring_base_full = {snk_ring_base_q, {BASE_LOW_W{1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  // bytes a narrow register does not have
  wire [ND_RB_DATA_W-1:0] base_merged = merge(ring_base_full, rb_wdata_s1, rb_wstrb_s1);
  wire [ND_RB_DATA_W-1:0] rdptr_merged = merge({8'd0, snk_rdptr_q}, rb_wdata_s1, rb_wstrb_s1);
  wire [ND_RB_DATA_W-1:0] share_merged = merge({21'd0, snk_share_q}, rb_wdata_s1, rb_wstrb_s1);
  wire [ND_RB_DATA_W-1:0] buf_addr_merged = merge(
      {20'd0, snk_buf_addr_q}, rb_wdata_s1, rb_wstrb_s1
  );
  wire [ND_TRC_WIDTH_W-1:0] width_write = (rb_wdata_s1[ND_TRC_WIDTH_W-1:0] > PORT_WIDTH_MAX) ?
       PORT_WIDTH_MAX : rb_wdata_s1[ND_TRC_WIDTH_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      snk_enable_q <= 1'b0;
      snk_mode_q <= 2'd0;
      snk_stop_q <= 1'b0;
      snk_post_trig_q <= POST_TRIG_RESET;
      snk_ring_base_q <= {(ND_ADDR_W - BASE_LOW_W) {1'b0}};
      snk_ring_size_q <= RING_SIZE_MIN;
      snk_rdptr_q <= {OFF_W{1'b0}};
      snk_share_q <= ND_SINK_SHARE_DEFAULT;
      snk_buf_addr_q <= {ND_BUF_ADDR_W{1'b0}};
      snk_port_width_q <= ND_TRC_WIDTH_DEFAULT;
      act_mem_q <= 1'b0;
      act_stream_q <= 1'b0;
      act_stop_q <= 1'b0;
      act_base_q <= {ND_ADDR_W{1'b0}};
      act_wmask_q <= BUF_WMASK;
      act_width_q <= ND_TRC_WIDTH_DEFAULT;
    end else begin
      if (ctrl_write) begin
        snk_enable_q <= rb_wdata_s1[CTRL_ENABLE];
        snk_mode_q   <= {ctrl_stream, rb_wdata_s1[CTRL_MODE]};
        snk_stop_q   <= rb_wdata_s1[CTRL_STOP];
      end
      if (rb_wr_s1) begin
        case (rb_index_s1)
          IDX_POST_TRIG: snk_post_trig_q <= merge(snk_post_trig_q, rb_wdata_s1, rb_wstrb_s1);
          IDX_RING_BASE: snk_ring_base_q <= base_merged[ND_ADDR_W-1:BASE_LOW_W];
          IDX_RING_SIZE: begin
            if (rb_wstrb_s1[0]) begin
              snk_ring_size_q <= size_write;
            end
          end
          IDX_RING_RDPTR: snk_rdptr_q <= rdptr_merged[OFF_W-1:0];
          IDX_SHARE: snk_share_q <= share_merged[ND_SINK_SHARE_W-1:0];
          IDX_BUF_ADDR: snk_buf_addr_q <= buf_addr_merged[ND_BUF_ADDR_W-1:0];
          IDX_PORT_WIDTH: begin
            if (rb_wstrb_s1[0]) begin
              snk_port_width_q <= width_write;
            end
          end
          default: ;
        endcase
      end else if (rb_buf_hi_s1) begin
        snk_buf_addr_q <= snk_buf_addr_q + 1'b1;
      end
      // Geometry and mode are taken into use by a clear
      if (snk_clear) begin
        act_mem_q <= ctrl_mem;
        act_stream_q <= ctrl_stream;
        act_stop_q <= rb_wdata_s1[CTRL_STOP];
        act_base_q <= ring_base_full & ~{{(ND_ADDR_W - OFF_W) {1'b0}}, ring_wmask, 3'b111};
        act_wmask_q <= ctrl_mem ? ring_wmask : BUF_WMASK;
        act_width_q <= snk_port_width_q;
      end
    end
  end

  function [ND_RB_DATA_W-1:0] merge;
    input [ND_RB_DATA_W-1:0] old_value;
    input [ND_RB_DATA_W-1:0] new_value;
    input [ND_RB_STRB_W-1:0] strobe;
    integer lane;
    begin
      merge = old_value;
      for (lane = 0; lane < ND_RB_STRB_W; lane = lane + 1) begin
        merge[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
      end
    end
  endfunction

  // Register read
  wire [7:0] status_bits;
  assign status_bits[ST_FULL] = st_full | ax_ring_wait | (act_stream_q & ~stage_room);
  assign status_bits[ST_TRIGGERED] = st_trig;
  assign status_bits[ST_FROZEN] = st_frozen;
  assign status_bits[ST_ERROR] = st_error_q;
  assign status_bits[ST_WRAPPED] = st_wrapped_q;
  assign status_bits[ST_SECURE] = st_secure_q;
  assign status_bits[ST_LOCKED] = st_locked_q;
  assign status_bits[ST_IDLE] = snk_idle;

  reg [ND_RB_DATA_W-1:0] rb_read_data;
  always @(*) begin
    case (rb_index_s1)
      IDX_CTRL: begin
        rb_read_data = {26'd0, snk_mode_q[1], 2'd0, snk_stop_q, snk_mode_q[0], snk_enable_q};
      end
      IDX_STATUS: rb_read_data = {24'd0, status_bits};
      IDX_POST_TRIG: rb_read_data = snk_post_trig_q;
      IDX_WRPTR: begin
        rb_read_data = act_mem_q ? {8'd0, ack_off} : {20'd0, wr_idx_q[ND_BUF_ADDR_W-1:0]};
      end
      IDX_RING_BASE: rb_read_data = ring_base_full;
      IDX_RING_SIZE: rb_read_data = {27'd0, snk_ring_size_q};
      IDX_RING_RDPTR: rb_read_data = {8'd0, snk_rdptr_q};
      IDX_SHARE: rb_read_data = {21'd0, snk_share_q};
      IDX_ERR_ADDR: rb_read_data = snk_err_addr_q;
      IDX_BUF_ADDR: rb_read_data = {20'd0, snk_buf_addr_q};
      IDX_BUF_DATA_HI: rb_read_data = buf_open_s1 ? buf_hi_q : {ND_RB_DATA_W{1'b0}};
      IDX_WORDS: rb_read_data = snk_words_q;
      IDX_PORT_WIDTH: rb_read_data = {29'd0, snk_port_width_q};
      IDX_PORT_HELD: rb_read_data = prt_held;
      IDX_PORT_LOST: rb_read_data = prt_lost;
      default: rb_read_data = {ND_RB_DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      rb_req_s1 <= 1'b0;
      rb_write_s1 <= 1'b0;
      rb_secure_s1 <= 1'b0;
      rb_index_s1 <= 6'd0;
      rb_wdata_s1 <= {ND_RB_DATA_W{1'b0}};
      rb_wstrb_s1 <= {ND_RB_STRB_W{1'b0}};
      rb_buf_lo_s1 <= 1'b0;
      rb_buf_written_s1 <= 1'b0;
    end else begin
      rb_req_s1 <= rb_valid & rb_region;
      rb_write_s1 <= rb_write;
      rb_secure_s1 <= rb_secure;
      rb_index_s1 <= rb_addr[7:2];
      rb_wdata_s1 <= rb_wdata;
      rb_wstrb_s1 <= rb_wstrb;
      rb_buf_lo_s1 <= rb_buf_lo;
      rb_buf_written_s1 <= buf_written;
    end
  end

  // Answers go low at the fall, as every other target's do
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rb_hit_s2 <= 1'b0;
      rb_rdata_s2 <= {ND_RB_DATA_W{1'b0}};
      buf_hi_q <= {ND_RB_DATA_W{1'b0}};
      bank_rb_hi_q <= 1'b0;
    end else begin
      bank_rb_hi_q <= bank_rb[1];
      rb_hit_s2 <= rb_req_s1;
      if (rb_buf_lo_s1) begin
        rb_rdata_s2 <= buf_rdata[ND_RB_DATA_W-1:0];
        buf_hi_q <= buf_rdata[ND_DATA_W-1:ND_RB_DATA_W];
      end else begin
        rb_rdata_s2 <= rb_rd_s1 ? rb_read_data : {ND_RB_DATA_W{1'b0}};
      end
      // A clear also drops the latched half, so no word from before it can be read after it
      if (snk_clear) begin
        buf_hi_q <= {ND_RB_DATA_W{1'b0}};
      end
    end
  end

  assign rb_hit   = rb_hit_s2;
  assign rb_rdata = rb_rdata_s2;

  nd_trace_sink_axi u_axi (
      .clk          (clk),
      .fn_rst_n_clk (fn_rst_n_clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .cfg_mem_mode (act_mem_q),
      .cfg_stop     (act_stop_q),
      .cfg_ring_base(act_base_q),
      .cfg_ring_mask(ring_mask),
      .cfg_rdptr    (snk_rdptr_q),
      .cfg_share    (snk_share_q),
      .stg_ack_off  (ack_off),
      .stg_ack_idx  (ack_ram_idx),
      .stg_bursts   (stg_bursts),
      .stg_error    (st_error_q),
      .fetch_req    (fetch_req),
      .fetch_idx    (fetch_idx),
      .fetch_gnt    (fetch_gnt),
      .fetch_rdata  (fetch_rdata),
      .ax_b_ok      (ax_b_ok),
      .ax_b_err     (ax_b_err),
      .ax_idle      (ax_idle),
      .ax_ring_wait (ax_ring_wait),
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
      .snk_bresp    (snk_bresp)
  );

  nd_trace_port u_port (
      .clk           (clk),
      .dbg_rst_n_clk (dbg_rst_n_clk),
      .prt_clear     (snk_clear),
      .cfg_stream    (act_stream_q),
      .cfg_width     (act_width_q),
      .sec_dbg_en    (sec_dbg_en),
      .stg_avail     (stg_avail),
      .stg_idx       (ack_ram_idx),
      .prt_fetch_req (prt_fetch_req),
      .prt_fetch_gnt (prt_fetch_gnt),
      .ram_rdata_even(ram_rdata[0]),
      .ram_rdata_odd (ram_rdata[1]),
      .prt_idle      (prt_idle),
      .prt_held      (prt_held),
      .prt_lost      (prt_lost),
      .trc_clk       (trc_clk),
      .trc_clk_out   (trc_clk_out),
      .trc_data      (trc_data),
      .trc_valid     (trc_valid),
      .trc_start     (trc_start)
  );

endmodule
