// Event unit of one port: per-filter match counters with thresholds and trigger actions, total and
// busy cycle counts, read and write latency statistics and a CRC-32 over matched completions.
// Match counts arrive in cycle 3 of the stop pipeline and the trigger flops are set at its end.
// Wide values are read through a snapshot, and the register target answers two cycles after the
// request. Clear and snapshot act on the inputs of the cycle after the write request.
module nd_event_unit (
    clk,
    dbg_rst_n,
    port_index,
    dbg_en,
    sec_dbg_en,
    cfg_filter,
    cfg_stat_filt_en,
    cfg_stat_filt_sel,
    cfg_hist_base,
    cfg_hist_shift,
    mon_match_count,
    mon_beat,
    mon_cplw_valid,
    mon_cplw,
    mon_cplr_valid,
    mon_cplr,
    ev_trig_stop,
    ev_trig_halt,
    ev_trig_irq,
    ev_trig_trace,
    ev_seq_event,
    ev_idle,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit,
    rb_rdata
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_FILTERS = ND_NUM_FILTERS;
  localparam integer COUNT_W = 32;
  localparam integer WORD_W = 32;
  localparam integer BLOCK_W = 128;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [ND_TIME_W-1:0] TIME_MAX = {ND_TIME_W{1'b1}};

  // region and word indices
  localparam [7:0] EV_REGION_FIRST = ND_REGION_PORT[15:8] + ND_PORT_EVENT_OFFSET[15:8];
  localparam integer REGION_SHIFT = $clog2(ND_PORT_STRIDE) - 8;
  localparam [5:0] WORD_CTRL = ND_REG_EV_CTRL[7:2];
  localparam [5:0] WORD_MATCH = ND_REG_EV_MATCH[7:2];
  localparam [5:0] WORD_CYCLES_LO = ND_REG_EV_CYCLES_LO[7:2];
  localparam [5:0] WORD_CYCLES_HI = ND_REG_EV_CYCLES_HI[7:2];
  localparam [5:0] WORD_BUSY_LO = ND_REG_EV_BUSY_LO[7:2];
  localparam [5:0] WORD_BUSY_HI = ND_REG_EV_BUSY_HI[7:2];
  localparam [5:0] WORD_RLAT_MIN = ND_REG_EV_RLAT_MIN[7:2];
  localparam [5:0] WORD_RLAT_MAX = ND_REG_EV_RLAT_MAX[7:2];
  localparam [5:0] WORD_RLAT_SUM_LO = ND_REG_EV_RLAT_SUM_LO[7:2];
  localparam [5:0] WORD_RLAT_SUM_HI = ND_REG_EV_RLAT_SUM_HI[7:2];
  localparam [5:0] WORD_RLAT_COUNT = ND_REG_EV_RLAT_COUNT[7:2];
  localparam [5:0] WORD_WLAT_MIN = ND_REG_EV_WLAT_MIN[7:2];
  localparam [5:0] WORD_WLAT_MAX = ND_REG_EV_WLAT_MAX[7:2];
  localparam [5:0] WORD_WLAT_SUM_LO = ND_REG_EV_WLAT_SUM_LO[7:2];
  localparam [5:0] WORD_WLAT_SUM_HI = ND_REG_EV_WLAT_SUM_HI[7:2];
  localparam [5:0] WORD_WLAT_COUNT = ND_REG_EV_WLAT_COUNT[7:2];
  localparam [5:0] WORD_CRC = ND_REG_EV_CRC[7:2];
  localparam [5:0] WORD_TRIG_STATUS = ND_REG_EV_TRIG_STATUS[7:2];
  localparam [1:0] HIST_READ = ND_REG_EV_RHIST[7:6];
  localparam [1:0] HIST_WRITE = ND_REG_EV_WHIST[7:6];

  input clk;
  input dbg_rst_n;
  input [ND_PORT_IDX_W-1:0] port_index;
  input dbg_en;
  input sec_dbg_en;
  /* verilator lint_off UNUSEDSIGNAL */
  // only ACTION and THRESH of each filter are used here
  input [NUM_FILTERS*ND_FLT_W-1:0] cfg_filter;
  /* verilator lint_on UNUSEDSIGNAL */
  input cfg_stat_filt_en;
  input [1:0] cfg_stat_filt_sel;
  input [15:0] cfg_hist_base;
  input [3:0] cfg_hist_shift;
  input [NUM_FILTERS*3-1:0] mon_match_count;
  input mon_beat;
  input mon_cplw_valid;
  input [ND_CPL_W-1:0] mon_cplw;
  input mon_cplr_valid;
  input [ND_CPL_W-1:0] mon_cplr;
  output ev_trig_stop;
  output ev_trig_halt;
  output ev_trig_irq;
  output ev_trig_trace;
  output [NUM_FILTERS-1:0] ev_seq_event;
  output ev_idle;
  input rb_valid;
  input rb_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // word aligned, only EV_CTRL bits 1:0 are writable, and no register depends on the access
  // being secure
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  input rb_secure;
  /* verilator lint_on UNUSEDSIGNAL */
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;

  // The region compare runs against a strapped input and ends in a flop.
  wire [7:0] ev_region = EV_REGION_FIRST +
      ({{(8 - ND_PORT_IDX_W) {1'b0}}, port_index} << REGION_SHIFT);

  // register request, cycle 1
  reg ev_rb_sel_s1;
  reg ev_rb_write_s1;
  reg [5:0] ev_rb_word_s1;
  reg [1:0] ev_rb_cmd_s1;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_rb_sel_s1   <= 1'b0;
      ev_rb_write_s1 <= 1'b0;
      ev_rb_word_s1  <= 6'd0;
      ev_rb_cmd_s1   <= 2'd0;
    end else begin
      ev_rb_sel_s1   <= rb_valid & (rb_addr[15:8] == ev_region);
      ev_rb_write_s1 <= rb_write;
      ev_rb_word_s1  <= rb_addr[7:2];
      ev_rb_cmd_s1   <= rb_wdata[1:0] & {2{rb_wstrb[0]}};
    end
  end

  wire ev_ctrl_write = ev_rb_sel_s1 & ev_rb_write_s1 & (ev_rb_word_s1 == WORD_CTRL);
  wire ev_snap_e0 = ev_ctrl_write & ev_rb_cmd_s1[ND_EV_CTRL_SNAPSHOT];
  wire ev_clear_e0 = ev_ctrl_write & ev_rb_cmd_s1[ND_EV_CTRL_CLEAR];

  // match counters and triggers
  reg [COUNT_W-1:0] ev_match_q[0:NUM_FILTERS-1];
  reg [NUM_FILTERS-1:0] ev_trig_status_q;
  reg ev_trig_stop_q;
  reg ev_trig_halt_q;
  reg ev_trig_irq_q;
  reg ev_trig_trace_q;
  reg [NUM_FILTERS-1:0] ev_seq_event_q;

  reg [NUM_FILTERS-1:0] ev_fire;
  reg [NUM_FILTERS-1:0] ev_seq_hit;
  reg [NUM_FILTERS-1:0] ev_act_stop;
  reg [NUM_FILTERS-1:0] ev_act_halt;
  reg [NUM_FILTERS-1:0] ev_act_irq;
  reg [NUM_FILTERS-1:0] ev_act_trace;
  reg [COUNT_W-1:0] ev_match_next[0:NUM_FILTERS-1];
  reg [2:0] ev_add;
  reg [COUNT_W:0] ev_sum;
  reg [COUNT_W-1:0] ev_thresh;
  reg [COUNT_W:0] ev_gap;

  // A filter fires when its count is below THRESH and the gap to THRESH is at most this cycle's
  // increment. The subtraction replaces an add followed by a compare on the cycle 3 path.
  always @(*) begin : ev_fire_calc
    integer f;
    for (f = 0; f < NUM_FILTERS; f = f + 1) begin
      ev_add = dbg_en ? mon_match_count[f*3+:3] : 3'd0;
      ev_sum = {1'b0, ev_match_q[f]} + {30'd0, ev_add};
      ev_match_next[f] = ev_sum[COUNT_W] ? COUNT_MAX : ev_sum[COUNT_W-1:0];
      ev_thresh = cfg_filter[f*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W];
      ev_gap = {1'b0, ev_thresh} - {1'b0, ev_match_q[f]};
      ev_fire[f] = ~ev_gap[COUNT_W] & (ev_gap[COUNT_W-1:0] != {COUNT_W{1'b0}}) &
          (ev_gap[COUNT_W-1:3] == {(COUNT_W - 3) {1'b0}}) & (ev_gap[2:0] <= ev_add) & ~ev_clear_e0;
      ev_act_stop[f] = cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+ND_ACT_STOP];
      ev_act_halt[f] = cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+ND_ACT_HALT];
      ev_act_irq[f] = cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+ND_ACT_IRQ];
      ev_act_trace[f] = cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+ND_ACT_TRACE];
      ev_seq_hit[f] = dbg_en & cfg_filter[f*ND_FLT_W+ND_FLT_EN] & (mon_match_count[f*3+:3] != 3'd0);
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin : ev_match_regs
    integer f;
    if (!dbg_rst_n) begin
      for (f = 0; f < NUM_FILTERS; f = f + 1) begin
        ev_match_q[f] <= {COUNT_W{1'b0}};
      end
      ev_trig_status_q <= {NUM_FILTERS{1'b0}};
      ev_trig_stop_q <= 1'b0;
      ev_trig_halt_q <= 1'b0;
      ev_trig_irq_q <= 1'b0;
      ev_trig_trace_q <= 1'b0;
      ev_seq_event_q <= {NUM_FILTERS{1'b0}};
    end else begin
      for (f = 0; f < NUM_FILTERS; f = f + 1) begin
        ev_match_q[f] <= ev_clear_e0 ? {COUNT_W{1'b0}} : ev_match_next[f];
      end
      ev_trig_status_q <= ev_clear_e0 ? {NUM_FILTERS{1'b0}} : (ev_trig_status_q | ev_fire);
      ev_trig_stop_q <= |(ev_fire & ev_act_stop);
      ev_trig_halt_q <= |(ev_fire & ev_act_halt);
      ev_trig_irq_q <= |(ev_fire & ev_act_irq);
      ev_trig_trace_q <= |(ev_fire & ev_act_trace);

      // Sequencer events ignore the counter, its threshold and its action, so a saturated or
      // cleared counter never hides one.
      ev_seq_event_q <= ev_seq_hit;
    end
  end

  // total and busy cycles
  reg [ND_TIME_W-1:0] ev_cycles_q;
  reg [ND_TIME_W-1:0] ev_busy_q;
  reg [ND_TIME_W-1:0] ev_cycles_snap_q;
  reg [ND_TIME_W-1:0] ev_busy_snap_q;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_cycles_q <= {ND_TIME_W{1'b0}};
      ev_busy_q   <= {ND_TIME_W{1'b0}};
    end else if (ev_clear_e0) begin
      ev_cycles_q <= {ND_TIME_W{1'b0}};
      ev_busy_q   <= {ND_TIME_W{1'b0}};
    end else if (dbg_en) begin
      if (ev_cycles_q != TIME_MAX) ev_cycles_q <= ev_cycles_q + 1'b1;
      if (mon_beat && ev_busy_q != TIME_MAX) ev_busy_q <= ev_busy_q + 1'b1;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_cycles_snap_q <= {ND_TIME_W{1'b0}};
      ev_busy_snap_q   <= {ND_TIME_W{1'b0}};
    end else if (ev_snap_e0) begin
      ev_cycles_snap_q <= ev_cycles_q;
      ev_busy_snap_q   <= ev_busy_q;
    end
  end

  // completion qualifiers
  wire [3:0] ev_w_match = mon_cplw[ND_CPL_MATCH_LSB+:4];
  wire [3:0] ev_r_match = mon_cplr[ND_CPL_MATCH_LSB+:4];
  wire ev_w_tracked = dbg_en & mon_cplw_valid & mon_cplw[ND_CPL_TRACKED];
  wire ev_r_tracked = dbg_en & mon_cplr_valid & mon_cplr[ND_CPL_TRACKED];
  wire ev_w_stat = ev_w_tracked & (~cfg_stat_filt_en | ev_w_match[cfg_stat_filt_sel]);
  wire ev_r_stat = ev_r_tracked & (~cfg_stat_filt_en | ev_r_match[cfg_stat_filt_sel]);
  wire ev_w_crc = ev_w_tracked & (|ev_w_match);
  wire ev_r_crc = ev_r_tracked & (|ev_r_match);

  // CRC blocks: address, ID, length, attributes, match, first data beat (byte 0 first)
  wire ev_w_hidden = mon_cplw[ND_CPL_SECURE] & ~sec_dbg_en;
  wire ev_r_hidden = mon_cplr[ND_CPL_SECURE] & ~sec_dbg_en;
  wire ev_w_data_shown = mon_cplw[ND_CPL_DATA_VALID] & ~ev_w_hidden;
  wire ev_r_data_shown = mon_cplr[ND_CPL_DATA_VALID] & ~ev_r_hidden;

  wire [BLOCK_W-1:0] ev_w_block = {
    mon_cplw[ND_CPL_DATA_LSB+:ND_DATA_W] & {ND_DATA_W{ev_w_data_shown}},
    4'd0,
    ev_w_match,
    mon_cplw[ND_CPL_RESP_LSB+:ND_RESP_W],
    1'b1,
    mon_cplw[ND_CPL_BURST_LSB+:ND_BURST_W],
    mon_cplw[ND_CPL_SIZE_LSB+:ND_SIZE_W],
    mon_cplw[ND_CPL_LEN_LSB+:ND_LEN_W],
    2'd0,
    mon_cplw[ND_CPL_ID_LSB+:ND_ID_W],
    mon_cplw[ND_CPL_ADDR_LSB+:ND_ADDR_W] & {ND_ADDR_W{~ev_w_hidden}}
  };
  wire [BLOCK_W-1:0] ev_r_block = {
    mon_cplr[ND_CPL_DATA_LSB+:ND_DATA_W] & {ND_DATA_W{ev_r_data_shown}},
    4'd0,
    ev_r_match,
    mon_cplr[ND_CPL_RESP_LSB+:ND_RESP_W],
    1'b0,
    mon_cplr[ND_CPL_BURST_LSB+:ND_BURST_W],
    mon_cplr[ND_CPL_SIZE_LSB+:ND_SIZE_W],
    mon_cplr[ND_CPL_LEN_LSB+:ND_LEN_W],
    2'd0,
    mon_cplr[ND_CPL_ID_LSB+:ND_ID_W],
    mon_cplr[ND_CPL_ADDR_LSB+:ND_ADDR_W] & {ND_ADDR_W{~ev_r_hidden}}
  };

  // latency statistics and CRC
  wire ev_rlat_busy;
  wire ev_wlat_busy;
  wire ev_crc_busy;
  wire [COUNT_W-1:0] ev_rlat_min;
  wire [COUNT_W-1:0] ev_rlat_max;
  wire [ND_TIME_W-1:0] ev_rlat_sum;
  wire [COUNT_W-1:0] ev_rlat_count;
  wire [COUNT_W-1:0] ev_rlat_hist;
  wire [COUNT_W-1:0] ev_wlat_min;
  wire [COUNT_W-1:0] ev_wlat_max;
  wire [ND_TIME_W-1:0] ev_wlat_sum;
  wire [COUNT_W-1:0] ev_wlat_count;
  wire [COUNT_W-1:0] ev_wlat_hist;
  wire [WORD_W-1:0] ev_crc;

  nd_event_unit_lat u_rlat (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .lat_valid(ev_r_stat),
      .lat_issue(mon_cplr[ND_CPL_ISSUE_LSB+:ND_TIME_W]),
      .lat_done(mon_cplr[ND_CPL_DONE_LSB+:ND_TIME_W]),
      .cfg_hist_base(cfg_hist_base),
      .cfg_hist_shift(cfg_hist_shift),
      .clear_e0(ev_clear_e0),
      .snap_e0(ev_snap_e0),
      .rd_bin(ev_rb_word_s1[3:0]),
      .lat_busy(ev_rlat_busy),
      .snap_min(ev_rlat_min),
      .snap_max(ev_rlat_max),
      .snap_sum(ev_rlat_sum),
      .snap_count(ev_rlat_count),
      .rd_hist(ev_rlat_hist)
  );

  nd_event_unit_lat u_wlat (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .lat_valid(ev_w_stat),
      .lat_issue(mon_cplw[ND_CPL_ISSUE_LSB+:ND_TIME_W]),
      .lat_done(mon_cplw[ND_CPL_DONE_LSB+:ND_TIME_W]),
      .cfg_hist_base(cfg_hist_base),
      .cfg_hist_shift(cfg_hist_shift),
      .clear_e0(ev_clear_e0),
      .snap_e0(ev_snap_e0),
      .rd_bin(ev_rb_word_s1[3:0]),
      .lat_busy(ev_wlat_busy),
      .snap_min(ev_wlat_min),
      .snap_max(ev_wlat_max),
      .snap_sum(ev_wlat_sum),
      .snap_count(ev_wlat_count),
      .rd_hist(ev_wlat_hist)
  );

  nd_event_unit_crc u_crc (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .crc_w_valid(ev_w_crc),
      .crc_w_block(ev_w_block),
      .crc_r_valid(ev_r_crc),
      .crc_r_block(ev_r_block),
      .clear_e0(ev_clear_e0),
      .snap_e0(ev_snap_e0),
      .crc_busy(ev_crc_busy),
      .snap_crc(ev_crc)
  );

  // register read, response in cycle 2
  reg [WORD_W-1:0] ev_read_value;
  reg ev_rb_hit_q;
  reg [WORD_W-1:0] ev_rb_rdata_q;

  always @(*) begin
    ev_read_value = {WORD_W{1'b0}};
    if (ev_rb_word_s1[5:4] == HIST_READ) begin
      ev_read_value = ev_rlat_hist;
    end else if (ev_rb_word_s1[5:4] == HIST_WRITE) begin
      ev_read_value = ev_wlat_hist;
    end else begin
      case (ev_rb_word_s1)
        WORD_MATCH: ev_read_value = ev_match_q[0];
        WORD_MATCH + 6'd1: ev_read_value = ev_match_q[1];
        WORD_MATCH + 6'd2: ev_read_value = ev_match_q[2];
        WORD_MATCH + 6'd3: ev_read_value = ev_match_q[3];
        WORD_CYCLES_LO: ev_read_value = ev_cycles_snap_q[WORD_W-1:0];
        WORD_CYCLES_HI: ev_read_value = {16'd0, ev_cycles_snap_q[ND_TIME_W-1:WORD_W]};
        WORD_BUSY_LO: ev_read_value = ev_busy_snap_q[WORD_W-1:0];
        WORD_BUSY_HI: ev_read_value = {16'd0, ev_busy_snap_q[ND_TIME_W-1:WORD_W]};
        WORD_RLAT_MIN: ev_read_value = ev_rlat_min;
        WORD_RLAT_MAX: ev_read_value = ev_rlat_max;
        WORD_RLAT_SUM_LO: ev_read_value = ev_rlat_sum[WORD_W-1:0];
        WORD_RLAT_SUM_HI: ev_read_value = {16'd0, ev_rlat_sum[ND_TIME_W-1:WORD_W]};
        WORD_RLAT_COUNT: ev_read_value = ev_rlat_count;
        WORD_WLAT_MIN: ev_read_value = ev_wlat_min;
        WORD_WLAT_MAX: ev_read_value = ev_wlat_max;
        WORD_WLAT_SUM_LO: ev_read_value = ev_wlat_sum[WORD_W-1:0];
        WORD_WLAT_SUM_HI: ev_read_value = {16'd0, ev_wlat_sum[ND_TIME_W-1:WORD_W]};
        WORD_WLAT_COUNT: ev_read_value = ev_wlat_count;
        WORD_CRC: ev_read_value = ev_crc;
        WORD_TRIG_STATUS: ev_read_value = {{(WORD_W - NUM_FILTERS) {1'b0}}, ev_trig_status_q};
        default: ev_read_value = {WORD_W{1'b0}};
      endcase
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      ev_rb_hit_q   <= 1'b0;
      ev_rb_rdata_q <= {WORD_W{1'b0}};
    end else begin
      ev_rb_hit_q   <= ev_rb_sel_s1;
      ev_rb_rdata_q <= (ev_rb_sel_s1 & ~ev_rb_write_s1) ? ev_read_value : {WORD_W{1'b0}};
    end
  end

  // outputs
  assign ev_trig_stop = ev_trig_stop_q;
  assign ev_trig_halt = ev_trig_halt_q;
  assign ev_trig_irq = ev_trig_irq_q;
  assign ev_trig_trace = ev_trig_trace_q;
  assign ev_seq_event = ev_seq_event_q;
  assign ev_idle = ~mon_cplw_valid & ~mon_cplr_valid & ~|mon_match_count &
      ~ev_rlat_busy & ~ev_wlat_busy & ~ev_crc_busy;
  assign rb_hit = ev_rb_hit_q;
  assign rb_rdata = ev_rb_rdata_q;

endmodule
