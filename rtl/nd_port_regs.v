// Per-port configuration registers. Filters, thresholds, actions, PORT_TRACE
// and PORT_HIST are written to a shadow copy and reach the port only through a
// commit, which copies the whole shadow set to the active set in the first
// cycle in which the commit is pending and the monitor, event unit and encoder
// are all idle. PORT_RC applies at once.
module nd_port_regs (
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    port_index,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit,
    rb_rdata,
    commit,
    mon_idle,
    ev_idle,
    enc_idle,
    sh_stopped,
    sh_settled,
    sh_quiescent,
    sh_step_pending,
    sh_wait,
    mon_untracked_count,
    cfg_gran,
    cfg_filter,
    cfg_trace_data,
    cfg_stat_filt_en,
    cfg_stat_filt_sel,
    cfg_hist_base,
    cfg_hist_shift,
    commit_pending,
    dbg_en,
    sec_dbg_en,
    sh_held,
    up_aw,
    up_w,
    up_ar,
    ni_change,
    ni_captured,
    ni_w_nonsecure,
    ni_capture,
    ni_index,
    ni_list_id
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n;
  input dbg_rst_n_clk;
  input [ND_PORT_IDX_W-1:0] port_index;

  // Register bus target
  input rb_valid;
  input rb_write;
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // every port register is open to non-secure access
  input rb_secure;
  /* verilator lint_on UNUSEDSIGNAL */
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;

  // Commit and idle
  input commit;
  input mon_idle;
  input ev_idle;
  input enc_idle;

  // Status
  input sh_stopped;
  input sh_settled;
  input sh_quiescent;
  input sh_step_pending;
  input [ND_SH_WAIT_W-1:0] sh_wait;
  input [31:0] mon_untracked_count;

  // Configuration
  output [ND_GRAN_W-1:0] cfg_gran;
  output [ND_NUM_FILTERS*ND_FLT_W-1:0] cfg_filter;
  output cfg_trace_data;
  output cfg_stat_filt_en;
  output [1:0] cfg_stat_filt_sel;
  output [15:0] cfg_hist_base;
  output [3:0] cfg_hist_shift;
  output commit_pending;

  // Network interface read-out
  input dbg_en;
  input sec_dbg_en;
  input [2:0] sh_held;
  input [ND_NI_CMD_W-1:0] up_aw;
  input [ND_NI_WBEAT_W-1:0] up_w;
  input [ND_NI_CMD_W-1:0] up_ar;
  input [31:0] ni_change;
  input [ND_NI_CAP_W-1:0] ni_captured;
  input ni_w_nonsecure;
  output ni_capture;
  output [5:0] ni_index;
  output [ND_ID_W-1:0] ni_list_id;

  localparam integer NUM_FILTERS = ND_NUM_FILTERS;
  localparam integer REGION_SHIFT = $clog2(ND_PORT_STRIDE) - 8;
  localparam integer LANES = ND_RB_STRB_W;

  // Writable bits
  localparam [31:0] PR_FLT_CTRL_MASK = 32'h3F3F_777F;
  localparam [31:0] PR_FLT_ACTION_MASK = 32'h0000_000F;
  localparam [31:0] PR_TRACE_MASK = 32'h0000_00FF;
  localparam [31:0] PR_HIST_MASK = 32'h000F_FFFF;
  localparam [7:0] PR_FLT_LAST = ND_REG_FLT_ACTION[7:0];

  integer lane;

  // Decode
  wire [7:0] pr_region = ND_REGION_PORT[15:8] +
      ({{(8 - ND_PORT_IDX_W) {1'b0}}, port_index} << REGION_SHIFT);
  wire pr_sel = rb_valid & (rb_addr[15:8] == pr_region);
  wire pr_write = pr_sel & rb_write;
  wire [7:0] pr_offset = rb_addr[7:0];

  // Port registers
  reg [ND_GRAN_W-1:0] pr_gran_q;
  reg [31:0] pr_trace_sh_q;
  reg [31:0] pr_hist_sh_q;

  // Every shell samples GRAN, so it takes the clocked reset net and changes
  // only just after clock edges.
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      pr_gran_q <= {ND_GRAN_W{1'b0}};
    end else if (pr_write && pr_offset == ND_REG_PORT_RC[7:0] && rb_wstrb[0]) begin
      pr_gran_q <= rb_wdata[ND_GRAN_W-1:0];
    end
  end

  // Each byte lane is a flop enable, so no bit needs a merge mux. A bit that
  // is not writable is written with zero and stays at its reset value.
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      pr_trace_sh_q <= 32'd0;
      pr_hist_sh_q  <= 32'd0;
    end else if (pr_write) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (rb_wstrb[lane]) begin
          case (pr_offset)
            ND_REG_PORT_TRACE[7:0]:
            pr_trace_sh_q[lane*8+:8] <= rb_wdata[lane*8+:8] & PR_TRACE_MASK[lane*8+:8];
            ND_REG_PORT_HIST[7:0]:
            pr_hist_sh_q[lane*8+:8] <= rb_wdata[lane*8+:8] & PR_HIST_MASK[lane*8+:8];
            default: ;
          endcase
        end
      end
    end
  end

  // Filter shadows
  wire [31:0] pr_ctrl_wdata = rb_wdata & PR_FLT_CTRL_MASK;
  wire [31:0] pr_action_wdata = rb_wdata & PR_FLT_ACTION_MASK;
  wire [NUM_FILTERS-1:0] pr_in_filter;
  wire [NUM_FILTERS*32-1:0] pr_flt_rdata;
  wire [NUM_FILTERS*ND_FLT_W-1:0] pr_flt_bundle;

  genvar filter;
  generate
    for (filter = 0; filter < NUM_FILTERS; filter = filter + 1) begin : g_filter
      localparam [7:0] FLT_FIRST = ND_REG_FLT_BASE[7:0] + filter * ND_REG_FLT_STRIDE[7:0];

      reg [31:0] ctrl_q;
      reg [31:0] addr_lo_q;
      reg [31:0] addr_hi_q;
      reg [31:0] data_lo_q;
      reg [31:0] data_hi_q;
      reg [31:0] mask_lo_q;
      reg [31:0] mask_hi_q;
      reg [31:0] thresh_q;
      reg [31:0] action_q;
      integer flt_lane;

      wire [7:0] reg_offset = pr_offset - FLT_FIRST;
      wire in_filter = (pr_offset >= FLT_FIRST) && (reg_offset <= PR_FLT_LAST);

      always @(posedge clk or negedge dbg_rst_n) begin
        if (!dbg_rst_n) begin
          ctrl_q    <= 32'd0;
          addr_lo_q <= 32'd0;
          addr_hi_q <= 32'd0;
          data_lo_q <= 32'd0;
          data_hi_q <= 32'd0;
          mask_lo_q <= 32'd0;
          mask_hi_q <= 32'd0;
          thresh_q  <= 32'd0;
          action_q  <= 32'd0;
        end else if (pr_write && in_filter) begin
          for (flt_lane = 0; flt_lane < LANES; flt_lane = flt_lane + 1) begin
            if (rb_wstrb[flt_lane]) begin
              case (reg_offset)
                ND_REG_FLT_CTRL[7:0]: ctrl_q[flt_lane*8+:8] <= pr_ctrl_wdata[flt_lane*8+:8];
                ND_REG_FLT_ADDR_LO[7:0]: addr_lo_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_ADDR_HI[7:0]: addr_hi_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_DATA_LO[7:0]: data_lo_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_DATA_HI[7:0]: data_hi_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_MASK_LO[7:0]: mask_lo_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_MASK_HI[7:0]: mask_hi_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_THRESH[7:0]: thresh_q[flt_lane*8+:8] <= rb_wdata[flt_lane*8+:8];
                ND_REG_FLT_ACTION[7:0]: action_q[flt_lane*8+:8] <= pr_action_wdata[flt_lane*8+:8];
                default: ;
              endcase
            end
          end
        end
      end

      // read word, selected in cycle 1
      reg [ 3:0] word_s1;
      reg [31:0] read_value;

      always @(posedge clk or negedge dbg_rst_n) begin
        if (!dbg_rst_n) word_s1 <= 4'd0;
        else if (pr_sel) word_s1 <= reg_offset[5:2];
      end

      always @(*) begin
        case (word_s1)
          ND_REG_FLT_CTRL[5:2]: read_value = ctrl_q;
          ND_REG_FLT_ADDR_LO[5:2]: read_value = addr_lo_q;
          ND_REG_FLT_ADDR_HI[5:2]: read_value = addr_hi_q;
          ND_REG_FLT_DATA_LO[5:2]: read_value = data_lo_q;
          ND_REG_FLT_DATA_HI[5:2]: read_value = data_hi_q;
          ND_REG_FLT_MASK_LO[5:2]: read_value = mask_lo_q;
          ND_REG_FLT_MASK_HI[5:2]: read_value = mask_hi_q;
          ND_REG_FLT_THRESH[5:2]: read_value = thresh_q;
          ND_REG_FLT_ACTION[5:2]: read_value = action_q;
          default: read_value = 32'd0;
        endcase
      end

      assign pr_in_filter[filter] = in_filter;
      assign pr_flt_rdata[filter*32+:32] = read_value;

      // Shadow bundle in the cfg_filter layout
      wire [ND_FLT_W-1:0] bundle;
      assign bundle[ND_FLT_EN]                        = ctrl_q[0];
      assign bundle[ND_FLT_ADDR_EN]                   = ctrl_q[1];
      assign bundle[ND_FLT_DATA_EN]                   = ctrl_q[2];
      assign bundle[ND_FLT_ID_EN]                     = ctrl_q[3];
      assign bundle[ND_FLT_DIR_EN]                    = ctrl_q[4];
      assign bundle[ND_FLT_PROT_EN]                   = ctrl_q[5];
      assign bundle[ND_FLT_DIR]                       = ctrl_q[6];
      assign bundle[ND_FLT_PROT_VAL_LSB+:ND_PROT_W]   = ctrl_q[10:8];
      assign bundle[ND_FLT_PROT_MASK_LSB+:ND_PROT_W]  = ctrl_q[14:12];
      assign bundle[ND_FLT_ID_VAL_LSB+:ND_ID_W]       = ctrl_q[21:16];
      assign bundle[ND_FLT_ID_MASK_LSB+:ND_ID_W]      = ctrl_q[29:24];
      assign bundle[ND_FLT_ADDR_LO_LSB+:ND_ADDR_W]    = addr_lo_q;
      assign bundle[ND_FLT_ADDR_HI_LSB+:ND_ADDR_W]    = addr_hi_q;
      assign bundle[ND_FLT_DATA_VAL_LSB+:ND_DATA_W]   = {data_hi_q, data_lo_q};
      assign bundle[ND_FLT_DATA_MASK_LSB+:ND_DATA_W]  = {mask_hi_q, mask_lo_q};
      assign bundle[ND_FLT_ACTION_LSB+:ND_ACT_W]      = action_q[ND_ACT_W-1:0];
      assign bundle[ND_FLT_THRESH_LSB+:ND_THRESH_W]   = thresh_q;
      assign bundle[ND_FLT_TRACE_EN]                  = pr_trace_sh_q[filter];
      assign pr_flt_bundle[filter*ND_FLT_W+:ND_FLT_W] = bundle;
    end
  endgenerate

  // Commit
  reg                                pr_pending_q;
  reg  [ND_NUM_FILTERS*ND_FLT_W-1:0] pr_act_filter_q;
  reg                                pr_act_trace_data_q;
  reg                                pr_act_stat_en_q;
  reg  [                        1:0] pr_act_stat_sel_q;
  reg  [                       15:0] pr_act_hist_base_q;
  reg  [                        3:0] pr_act_hist_shift_q;

  wire                               pr_copy = pr_pending_q & mon_idle & ev_idle & enc_idle;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      pr_pending_q        <= 1'b0;
      pr_act_filter_q     <= {ND_NUM_FILTERS * ND_FLT_W{1'b0}};
      pr_act_trace_data_q <= 1'b0;
      pr_act_stat_en_q    <= 1'b0;
      pr_act_stat_sel_q   <= 2'd0;
      pr_act_hist_base_q  <= 16'd0;
      pr_act_hist_shift_q <= 4'd0;
    end else begin
      // A commit arriving in a copy cycle stays pending for one more copy.
      pr_pending_q <= commit | (pr_pending_q & ~pr_copy);
      if (pr_copy) begin
        pr_act_filter_q     <= pr_flt_bundle;
        pr_act_trace_data_q <= pr_trace_sh_q[4];
        pr_act_stat_en_q    <= pr_trace_sh_q[5];
        pr_act_stat_sel_q   <= pr_trace_sh_q[7:6];
        pr_act_hist_base_q  <= pr_hist_sh_q[15:0];
        pr_act_hist_shift_q <= pr_hist_sh_q[19:16];
      end
    end
  end

  assign cfg_gran          = pr_gran_q;
  assign cfg_filter        = pr_act_filter_q;
  assign cfg_trace_data    = pr_act_trace_data_q;
  assign cfg_stat_filt_en  = pr_act_stat_en_q;
  assign cfg_stat_filt_sel = pr_act_stat_sel_q;
  assign cfg_hist_base     = pr_act_hist_base_q;
  assign cfg_hist_shift    = pr_act_hist_shift_q;
  assign commit_pending    = pr_pending_q;

  // Network interface read-out
  wire pr_ni_low = (pr_offset >= ND_REG_NI_INDEX[7:0]) && (pr_offset <= ND_REG_NI_SUM_HEADS[7:0]);
  wire pr_ni_high = (pr_offset == ND_REG_NI_AW_CTRL[7:0]) || (pr_offset == ND_REG_NI_AW_ADDR[7:0])
      || (pr_offset == ND_REG_NI_AR_CTRL[7:0]) || (pr_offset == ND_REG_NI_AR_ADDR[7:0])
      || (pr_offset == ND_REG_NI_W_CTRL[7:0]) || (pr_offset == ND_REG_NI_W_DATA_LO[7:0])
      || (pr_offset == ND_REG_NI_W_DATA_HI[7:0]);
  wire pr_ni_open = sh_stopped & dbg_en;
  wire pr_ni_refuse = pr_sel & (pr_ni_low | pr_ni_high) & ~pr_ni_open;
  wire pr_ni_index_write = pr_write & pr_ni_open & (pr_offset == ND_REG_NI_INDEX[7:0]);

  reg [5:0] pr_ni_entry_q;
  reg [ND_ID_W-1:0] pr_ni_list_q;
  reg pr_ni_capture_q;
  reg [31:0] pr_ni_aw_ctrl_q;
  reg [31:0] pr_ni_aw_addr_q;
  reg [31:0] pr_ni_ar_ctrl_q;
  reg [31:0] pr_ni_ar_addr_q;
  reg [15:0] pr_ni_w_ctrl_q;
  reg [63:0] pr_ni_w_data_q;

  // command fields in the NI_*_CTRL layout
  function [31:0] ni_command;
    input held;
    input wait_bit;
    // the address has a register of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input [ND_NI_CMD_W-1:0] command;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      ni_command = 32'd0;
      ni_command[ND_NI_VALID] = held;
      ni_command[ND_NI_WAIT] = wait_bit;
      if (held) begin
        ni_command[ND_NI_PROT_LSB+:ND_PROT_W] = command[ND_NI_CMD_PROT_LSB+:ND_PROT_W];
        ni_command[ND_NI_BURST_LSB+:ND_BURST_W] = command[ND_NI_CMD_BURST_LSB+:ND_BURST_W];
        ni_command[ND_NI_SIZE_LSB+:ND_SIZE_W] = command[ND_NI_CMD_SIZE_LSB+:ND_SIZE_W];
        ni_command[ND_NI_ID_LSB+:ND_ID_W] = command[ND_NI_CMD_ID_LSB+:ND_ID_W];
        ni_command[ND_NI_LEN_LSB+:ND_LEN_W] = command[ND_NI_CMD_LEN_LSB+:ND_LEN_W];
      end
    end
  endfunction

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      pr_ni_entry_q <= 6'd0;
      pr_ni_list_q <= {ND_ID_W{1'b0}};
      pr_ni_capture_q <= 1'b0;
    end else begin
      pr_ni_capture_q <= pr_ni_index_write;
      if (pr_ni_index_write && rb_wstrb[0]) pr_ni_entry_q <= rb_wdata[5:0];
      if (pr_ni_index_write && rb_wstrb[1]) pr_ni_list_q <= rb_wdata[ND_NI_LIST_LSB+:ND_ID_W];
    end
  end

  // withheld requests, taken with the monitor's capture
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      pr_ni_aw_ctrl_q <= 32'd0;
      pr_ni_aw_addr_q <= 32'd0;
      pr_ni_ar_ctrl_q <= 32'd0;
      pr_ni_ar_addr_q <= 32'd0;
      pr_ni_w_ctrl_q  <= 16'd0;
      pr_ni_w_data_q  <= 64'd0;
    end else if (pr_ni_capture_q) begin
      pr_ni_aw_ctrl_q <= ni_command(sh_held[0], sh_wait[ND_SH_WAIT_AW], up_aw);
      pr_ni_aw_addr_q <= sh_held[0] ? up_aw[ND_NI_CMD_ADDR_LSB+:ND_ADDR_W] : 32'd0;
      pr_ni_ar_ctrl_q <= ni_command(sh_held[2], sh_wait[ND_SH_WAIT_AR], up_ar);
      pr_ni_ar_addr_q <= sh_held[2] ? up_ar[ND_NI_CMD_ADDR_LSB+:ND_ADDR_W] : 32'd0;
      pr_ni_w_ctrl_q  <= {sh_held[1] ? up_w[ND_NI_WBEAT_STRB_LSB+:ND_STRB_W] : 8'd0, 5'd0,
                          sh_held[1] & up_w[ND_NI_WBEAT_LAST], sh_wait[ND_SH_WAIT_W_PEND], sh_held[1]};
      pr_ni_w_data_q  <= sh_held[1] ? up_w[ND_DATA_W-1:0] : 64'd0;
    end
  end

  assign ni_capture = pr_ni_capture_q;
  assign ni_index   = pr_ni_entry_q;
  assign ni_list_id = pr_ni_list_q;

  // Read path, offset in cycle 1, data in cycle 2. The filter is found in the
  // request cycle, so cycle 1 only has two levels of word select.
  reg pr_hit_s1_q;
  reg pr_read_s1_q;
  reg pr_sec_s1_q;
  reg [7:0] pr_offset_s1_q;
  reg pr_flt_hit_s1_q;
  reg [1:0] pr_flt_index_s1_q;
  reg pr_hit_s2_q;
  reg [31:0] pr_rdata_s2_q;
  reg [31:0] pr_rdata_s1;
  reg [1:0] pr_flt_index;

  wire [31:0] pr_status_value = {
    16'd0,
    enc_idle,
    ev_idle,
    mon_idle,
    pr_pending_q,
    2'd0,
    sh_wait,
    sh_step_pending,
    sh_quiescent,
    sh_settled,
    sh_stopped
  };

  integer read_filter;

  function [31:0] pr_ni_word;
    input integer word;
    begin
      pr_ni_word = ni_captured[word*32+:32];
    end
  endfunction

  // The monitor takes its half of the W owner test at the same edge, so the
  // flag is formed here from both captures.
  wire pr_ni_w_nonsecure = pr_ni_w_ctrl_q[ND_NI_VALID] & ni_w_nonsecure;

  // secure fields, judged with sec_dbg_en of the request cycle
  wire pr_ni_entry_secret = ~pr_sec_s1_q & ~ni_captured[ND_NI_WORD_CTRL*32+ND_NI_PROT_LSB+ND_PROT_NONSECURE_BIT];
  wire pr_ni_aw_secret = ~pr_sec_s1_q & ~pr_ni_aw_ctrl_q[ND_NI_PROT_LSB+ND_PROT_NONSECURE_BIT];
  wire pr_ni_ar_secret = ~pr_sec_s1_q & ~pr_ni_ar_ctrl_q[ND_NI_PROT_LSB+ND_PROT_NONSECURE_BIT];
  wire pr_ni_w_secret = ~pr_sec_s1_q & ~pr_ni_w_nonsecure;

  always @(*) begin
    pr_flt_index = 2'd0;
    for (read_filter = 0; read_filter < NUM_FILTERS; read_filter = read_filter + 1) begin
      if (pr_in_filter[read_filter]) pr_flt_index = read_filter[1:0];
    end
  end

  always @(*) begin
    pr_rdata_s1 = 32'd0;
    if (pr_flt_hit_s1_q) begin
      pr_rdata_s1 = pr_flt_rdata[pr_flt_index_s1_q*32+:32];
    end else begin
      case (pr_offset_s1_q)
        ND_REG_PORT_RC[7:0]: pr_rdata_s1[ND_GRAN_W-1:0] = pr_gran_q;
        ND_REG_PORT_STATUS[7:0]: pr_rdata_s1 = pr_status_value;
        ND_REG_PORT_TRACE[7:0]: pr_rdata_s1 = pr_trace_sh_q;
        ND_REG_PORT_HIST[7:0]: pr_rdata_s1 = pr_hist_sh_q;
        ND_REG_PORT_UNTRACKED[7:0]: pr_rdata_s1 = mon_untracked_count;
        ND_REG_NI_INDEX[7:0]: begin
          pr_rdata_s1[5:0] = pr_ni_entry_q;
          pr_rdata_s1[ND_NI_LIST_LSB+:ND_ID_W] = pr_ni_list_q;
        end
        ND_REG_NI_CHANGE[7:0]: pr_rdata_s1 = ni_change;
        ND_REG_NI_CAP_CHANGE[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_CHANGE);
        ND_REG_NI_ENT_CTRL[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_CTRL);
        ND_REG_NI_ENT_ADDR[7:0]: pr_rdata_s1 = pr_ni_entry_secret ? 32'd0 : pr_ni_word(ND_NI_WORD_ADDR);
        ND_REG_NI_ENT_ISSUE_LO[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_ISSUE_LO);
        ND_REG_NI_ENT_ISSUE_HI[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_ISSUE_HI);
        ND_REG_NI_ENT_LINKS[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_LINKS);
        ND_REG_NI_SUM_OPEN[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_OPEN);
        ND_REG_NI_SUM_UNTR[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_UNTR);
        ND_REG_NI_SUM_HEADS[7:0]: pr_rdata_s1 = pr_ni_word(ND_NI_WORD_HEADS);
        ND_REG_NI_AW_CTRL[7:0]: pr_rdata_s1 = pr_ni_aw_ctrl_q;
        ND_REG_NI_AW_ADDR[7:0]: pr_rdata_s1 = pr_ni_aw_secret ? 32'd0 : pr_ni_aw_addr_q;
        ND_REG_NI_AR_CTRL[7:0]: pr_rdata_s1 = pr_ni_ar_ctrl_q;
        ND_REG_NI_AR_ADDR[7:0]: pr_rdata_s1 = pr_ni_ar_secret ? 32'd0 : pr_ni_ar_addr_q;
        ND_REG_NI_W_CTRL[7:0]: begin
          pr_rdata_s1[7:0] = pr_ni_w_ctrl_q[7:0];
          pr_rdata_s1[ND_NI_W_NONSECURE] = pr_ni_w_nonsecure;
          pr_rdata_s1[ND_NI_W_STRB_LSB+:ND_STRB_W] = pr_ni_w_secret ? 8'd0 : pr_ni_w_ctrl_q[15:8];
        end
        ND_REG_NI_W_DATA_LO[7:0]: pr_rdata_s1 = pr_ni_w_secret ? 32'd0 : pr_ni_w_data_q[31:0];
        ND_REG_NI_W_DATA_HI[7:0]: pr_rdata_s1 = pr_ni_w_secret ? 32'd0 : pr_ni_w_data_q[63:32];
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      pr_hit_s1_q       <= 1'b0;
      pr_read_s1_q      <= 1'b0;
      pr_sec_s1_q       <= 1'b0;
      pr_offset_s1_q    <= 8'd0;
      pr_flt_hit_s1_q   <= 1'b0;
      pr_flt_index_s1_q <= 2'd0;
      pr_hit_s2_q       <= 1'b0;
      pr_rdata_s2_q     <= 32'd0;
    end else begin
      pr_hit_s1_q       <= pr_sel & ~pr_ni_refuse;
      pr_read_s1_q      <= pr_sel & ~rb_write & ~pr_ni_refuse;
      pr_sec_s1_q       <= sec_dbg_en;
      pr_offset_s1_q    <= pr_sel ? pr_offset : 8'd0;
      pr_flt_hit_s1_q   <= pr_sel & (|pr_in_filter);
      pr_flt_index_s1_q <= pr_flt_index;
      pr_hit_s2_q       <= pr_hit_s1_q;
      pr_rdata_s2_q     <= pr_read_s1_q ? pr_rdata_s1 : 32'd0;
    end
  end

  assign rb_hit   = pr_hit_s2_q;
  assign rb_rdata = pr_rdata_s2_q;

endmodule
