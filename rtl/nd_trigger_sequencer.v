// Trigger sequencer of the stop network. Stages 0 to SEQ_CTRL.LAST each complete on their
// COUNT-th cycle with a line of their event mask present, fire their actions into the merge of
// that cycle and hand over to the next stage, and a stage above 0 can time out back to stage 0 or
// restart on an event of the stage before it. The merge cycle sees only flops and one AND-OR over
// the lines, because the current stage's mask, actions and qualifiers sit in flops that a stage
// mux reloads at every change.
module nd_trigger_sequencer #(
    parameter integer NUM_PORTS    = 16,
    parameter integer NUM_CLUSTERS = 4
) (
    clk,
    dbg_rst_n_clk,
    dbg_en,
    ev_seq_event,
    rc_async_rise,
    rc_stopped,
    rc_time_lead,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    seq_rb_hit,
    seq_rb_rdata,
    seq_stop,
    seq_halt,
    seq_irq,
    seq_trace,
    seq_done_set
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORT_LINES = NUM_PORTS * ND_NUM_FILTERS;
  localparam integer HALT_MAX = ND_SEQ_LINE_PIN - ND_SEQ_LINE_HALT;
  localparam integer HALT_LINES = NUM_CLUSTERS < HALT_MAX ? NUM_CLUSTERS : HALT_MAX;
  localparam integer LINE_W = PORT_LINES + HALT_LINES + 1;
  localparam integer VIEW_W = ND_SEQ_LINES;
  localparam integer EXT_W = VIEW_W - ND_SEQ_PORT_LINES;
  localparam integer STAGES = ND_SEQ_STAGES;
  localparam integer STAGE_W = ND_SEQ_STAGE_W;
  localparam integer COUNT_W = ND_SEQ_COUNT_W;
  localparam integer TIMEOUT_W = ND_SEQ_TIMEOUT_W;
  localparam integer ACT_W = ND_ACT_W;
  localparam integer LAST_LSB = ND_SEQ_CTRL_LAST_LSB;
  localparam [7:0] SEQ_REGION = ND_REGION_SEQ[15:8];
  localparam [4:0] FIELD_MASK_LO = ND_REG_SEQ_MASK_LO[4:0];
  localparam [4:0] FIELD_MASK_HI = ND_REG_SEQ_MASK_HI[4:0];
  localparam [4:0] FIELD_MASK_EXT = ND_REG_SEQ_MASK_EXT[4:0];
  localparam [4:0] FIELD_COUNT = ND_REG_SEQ_COUNT[4:0];
  localparam [4:0] FIELD_TIMEOUT = ND_REG_SEQ_TIMEOUT[4:0];
  localparam [4:0] FIELD_ACTION = ND_REG_SEQ_ACTION[4:0];
  localparam [STAGE_W-1:0] STAGE_FIRST = {STAGE_W{1'b0}};

  input clk;
  input dbg_rst_n_clk;
  input dbg_en;

  // Event lines and network state
  input [PORT_LINES-1:0] ev_seq_event;
  input [NUM_CLUSTERS:0] rc_async_rise;
  input rc_stopped;
  input [ND_TIME_W-1:0] rc_time_lead;

  // Register bus target
  input rb_valid;
  input rb_write;
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  output seq_rb_hit;
  output [ND_RB_DATA_W-1:0] seq_rb_rdata;

  // Actions into the merge
  output seq_stop;
  output seq_halt;
  output seq_irq;
  output seq_trace;
  output seq_done_set;

  // Configuration
  reg seq_en_q;
  reg [STAGE_W-1:0] seq_last_q;
  reg [STAGES*LINE_W-1:0] seq_mask_cfg_q;
  reg [STAGES*COUNT_W-1:0] seq_count_cfg_q;
  reg [STAGES*TIMEOUT_W-1:0] seq_timeout_cfg_q;
  reg [STAGES-1:0] seq_restart_cfg_q;
  reg [STAGES*ACT_W-1:0] seq_action_cfg_q;

  // Sequence state
  reg [STAGE_W-1:0] seq_stage_q;
  reg seq_done_q;
  reg [COUNT_W-1:0] seq_count_q;
  reg [TIMEOUT_W-1:0] seq_timer_q;
  reg [ND_TIME_W-1:0] seq_done_time_q;
  reg seq_arming_q;

  // Merge flops of the current stage
  reg [LINE_W-1:0] seq_cur_mask_q;
  reg [LINE_W-1:0] seq_prev_mask_q;
  reg [ACT_W-1:0] seq_cur_action_q;
  reg seq_count_last_q;
  reg seq_restart_en_q;
  reg seq_active_q;
  reg seq_stage_last_q;

  // Register bus decode
  wire seq_sel = rb_valid & (rb_addr[15:8] == SEQ_REGION);
  wire seq_write = seq_sel & rb_write;
  wire [7:0] seq_offset = rb_addr[7:0];
  wire [31:0] seq_lanes = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};
  wire [31:0] seq_wbits = rb_wdata & seq_lanes;

  wire seq_stage_area = (seq_offset[7:6] == 2'b01) | (seq_offset[7:6] == 2'b10);
  wire [STAGE_W-1:0] seq_reg_stage = {seq_offset[7], seq_offset[5]};
  wire [4:0] seq_reg_field = seq_offset[4:0];
  wire seq_ctrl_access = seq_offset == ND_REG_SEQ_CTRL[7:0];

  wire seq_en_wr = (seq_en_q & ~seq_lanes[ND_SEQ_CTRL_EN]) | seq_wbits[ND_SEQ_CTRL_EN];
  wire [STAGE_W-1:0] seq_last_wr = (seq_last_q & ~seq_lanes[LAST_LSB+:STAGE_W]) |
      seq_wbits[LAST_LSB+:STAGE_W];

  // While EN is set the stage registers and LAST are locked. A refused write changes nothing and
  // leaves the bus unanswered, which the register block reports as an error.
  wire seq_refused = seq_write & seq_en_q &
      (seq_stage_area | (seq_ctrl_access & (seq_last_wr != seq_last_q)));
  wire seq_write_ok = seq_write & ~seq_refused;
  wire seq_ctrl_write = seq_write_ok & seq_ctrl_access;
  wire seq_cfg_write = seq_write_ok & seq_stage_area;
  wire seq_arm_write = seq_ctrl_write & seq_en_wr & (~seq_en_q | seq_wbits[ND_SEQ_CTRL_ARM]);

  assign seq_rb_hit = seq_sel & ~seq_refused;

  // Addressed stage in register order
  wire [LINE_W-1:0] seq_reg_mask = seq_mask_cfg_q[seq_reg_stage*LINE_W+:LINE_W];
  reg  [VIEW_W-1:0] seq_reg_view;
  reg  [VIEW_W-1:0] seq_wr_view;
  reg  [LINE_W-1:0] seq_wr_mask;

  always @(*) begin
    seq_reg_view = {VIEW_W{1'b0}};
    seq_reg_view[PORT_LINES-1:0] = seq_reg_mask[PORT_LINES-1:0];
    seq_reg_view[ND_SEQ_LINE_HALT+:HALT_LINES] = seq_reg_mask[PORT_LINES+:HALT_LINES];
    seq_reg_view[ND_SEQ_LINE_PIN] = seq_reg_mask[LINE_W-1];

    seq_wr_view = seq_reg_view;
    case (seq_reg_field)
      FIELD_MASK_LO: seq_wr_view[31:0] = (seq_reg_view[31:0] & ~seq_lanes) | seq_wbits;
      FIELD_MASK_HI: seq_wr_view[63:32] = (seq_reg_view[63:32] & ~seq_lanes) | seq_wbits;
      FIELD_MASK_EXT:
      seq_wr_view[VIEW_W-1:ND_SEQ_PORT_LINES] =
          (seq_reg_view[VIEW_W-1:ND_SEQ_PORT_LINES] & ~seq_lanes[EXT_W-1:0]) |
          seq_wbits[EXT_W-1:0];
      default: ;
    endcase

    seq_wr_mask = {
      seq_wr_view[ND_SEQ_LINE_PIN],
      seq_wr_view[ND_SEQ_LINE_HALT+:HALT_LINES],
      seq_wr_view[PORT_LINES-1:0]
    };
  end

  // Stage registers, written only while EN is clear
  genvar stage;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [STAGE_W-1:0] STAGE_INDEX = stage;
      wire seq_stage_write = seq_cfg_write & (seq_reg_stage == STAGE_INDEX);

      always @(posedge clk) begin
        if (!dbg_rst_n_clk) begin
          seq_mask_cfg_q[stage*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          seq_count_cfg_q[stage*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          seq_timeout_cfg_q[stage*TIMEOUT_W+:TIMEOUT_W] <= {TIMEOUT_W{1'b0}};
          seq_restart_cfg_q[stage] <= 1'b0;
          seq_action_cfg_q[stage*ACT_W+:ACT_W] <= {ACT_W{1'b0}};
        end else if (seq_stage_write) begin
          case (seq_reg_field)
            FIELD_MASK_LO, FIELD_MASK_HI, FIELD_MASK_EXT:
            seq_mask_cfg_q[stage*LINE_W+:LINE_W] <= seq_wr_mask;
            FIELD_COUNT:
            seq_count_cfg_q[stage*COUNT_W+:COUNT_W] <=
                (seq_count_cfg_q[stage*COUNT_W+:COUNT_W] & ~seq_lanes[COUNT_W-1:0]) |
                seq_wbits[COUNT_W-1:0];
            FIELD_TIMEOUT:
            seq_timeout_cfg_q[stage*TIMEOUT_W+:TIMEOUT_W] <=
                (seq_timeout_cfg_q[stage*TIMEOUT_W+:TIMEOUT_W] & ~seq_lanes[TIMEOUT_W-1:0]) |
                seq_wbits[TIMEOUT_W-1:0];
            FIELD_ACTION: begin
              seq_action_cfg_q[stage*ACT_W+:ACT_W] <=
                  (seq_action_cfg_q[stage*ACT_W+:ACT_W] & ~seq_lanes[ACT_W-1:0]) |
                  seq_wbits[ACT_W-1:0];
              seq_restart_cfg_q[stage] <=
                  (seq_restart_cfg_q[stage] & ~seq_lanes[ND_SEQ_ACTION_RESTART]) |
                  seq_wbits[ND_SEQ_ACTION_RESTART];
            end
            default: ;
          endcase
        end
      end
    end
  endgenerate

  // Merge cycle
  // The register layout has four halt lines, so halt inputs above 3 are no sequencer events.
  wire [LINE_W-1:0] seq_lines = {
    rc_async_rise[NUM_CLUSTERS], rc_async_rise[HALT_LINES-1:0], ev_seq_event
  };
  wire seq_counting = seq_active_q & dbg_en;
  wire seq_timing = seq_counting & ~rc_stopped;
  wire seq_cur_hit = |(seq_lines & seq_cur_mask_q);
  wire seq_prev_hit = |(seq_lines & seq_prev_mask_q);

  // completion, then restart, then timeout, then a counted event
  wire seq_complete = seq_counting & seq_cur_hit & seq_count_last_q;
  wire seq_restart = seq_counting & seq_prev_hit & seq_restart_en_q & ~seq_complete;
  wire seq_timeout = seq_timing & (seq_timer_q == {{(TIMEOUT_W - 1) {1'b0}}, 1'b1}) &
      ~seq_complete & ~seq_restart;
  wire seq_count_event = seq_counting & seq_cur_hit & ~seq_count_last_q & ~seq_restart &
      ~seq_timeout;
  wire seq_advance = seq_complete & ~seq_stage_last_q;

  assign seq_done_set = seq_complete & seq_stage_last_q;
  assign seq_stop = seq_complete & seq_cur_action_q[ND_ACT_STOP];
  assign seq_halt = seq_complete & seq_cur_action_q[ND_ACT_HALT];
  assign seq_irq = seq_complete & seq_cur_action_q[ND_ACT_IRQ];
  assign seq_trace = seq_complete & seq_cur_action_q[ND_ACT_TRACE];

  // Candidate loads, from flops only
  wire [STAGE_W-1:0] seq_next_stage = seq_stage_q + 1'b1;
  wire [COUNT_W-1:1] seq_first_count_high = seq_count_cfg_q[COUNT_W-1:1];
  wire [COUNT_W-1:1] seq_next_count_high = seq_count_cfg_q[seq_next_stage*COUNT_W+1+:COUNT_W-1];
  wire [COUNT_W-1:0] seq_cur_count_cfg = seq_count_cfg_q[seq_stage_q*COUNT_W+:COUNT_W];
  wire [TIMEOUT_W-1:0] seq_next_timeout = seq_timeout_cfg_q[seq_next_stage*TIMEOUT_W+:TIMEOUT_W];
  wire [TIMEOUT_W-1:0] seq_cur_timeout = seq_timeout_cfg_q[seq_stage_q*TIMEOUT_W+:TIMEOUT_W];

  // A COUNT of 0 or 1 completes on the first event
  wire seq_first_single = seq_first_count_high == {(COUNT_W - 1) {1'b0}};
  wire seq_next_single = seq_next_count_high == {(COUNT_W - 1) {1'b0}};
  wire seq_cur_single = seq_cur_count_cfg[COUNT_W-1:1] == {(COUNT_W - 1) {1'b0}};
  wire [COUNT_W:0] seq_count_plus_two = {1'b0, seq_count_q} + {{(COUNT_W - 1) {1'b0}}, 2'd2};
  wire seq_count_reaches = seq_count_plus_two == {1'b0, seq_cur_count_cfg};

  // Back to stage 0 at arming, at a timeout, and in every cycle with dbg_en low while EN is set.
  // A disabled sequencer keeps its status for software, because enabling arms it anyway.
  wire seq_reload_first = seq_arming_q | (seq_en_q & ~dbg_en) | seq_timeout;

  wire seq_en_next = seq_ctrl_write ? seq_en_wr : seq_en_q;
  wire seq_done_next = ~seq_arming_q & (seq_done_q | seq_done_set);

  // Every flop here takes the debug reset at a clock edge, like the merge flops it feeds, so
  // the actions never change in mid-cycle while those flops still run at edges 0 and 1.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      seq_en_q         <= 1'b0;
      seq_last_q       <= STAGE_FIRST;
      seq_arming_q     <= 1'b0;
      seq_active_q     <= 1'b0;
      seq_done_q       <= 1'b0;
      seq_done_time_q  <= {ND_TIME_W{1'b0}};
      seq_stage_q      <= STAGE_FIRST;
      seq_count_q      <= {COUNT_W{1'b0}};
      seq_timer_q      <= {TIMEOUT_W{1'b0}};
      seq_cur_mask_q   <= {LINE_W{1'b0}};
      seq_prev_mask_q  <= {LINE_W{1'b0}};
      seq_cur_action_q <= {ACT_W{1'b0}};
      seq_count_last_q <= 1'b0;
      seq_restart_en_q <= 1'b0;
      seq_stage_last_q <= 1'b0;
    end else begin
      if (seq_ctrl_write) begin
        seq_en_q   <= seq_en_wr;
        seq_last_q <= seq_last_wr;
      end

      seq_arming_q <= seq_arm_write;
      seq_active_q <= seq_en_next & ~seq_done_next & ~seq_arm_write;
      seq_done_q   <= seq_done_next;
      if (seq_done_set) begin
        seq_done_time_q <= rc_time_lead;
      end

      if (seq_reload_first) begin
        seq_stage_q      <= STAGE_FIRST;
        seq_count_q      <= {COUNT_W{1'b0}};
        seq_timer_q      <= {TIMEOUT_W{1'b0}};
        seq_cur_mask_q   <= seq_mask_cfg_q[LINE_W-1:0];
        seq_prev_mask_q  <= {LINE_W{1'b0}};
        seq_cur_action_q <= seq_action_cfg_q[ACT_W-1:0];
        seq_count_last_q <= seq_first_single;
        seq_restart_en_q <= 1'b0;
        seq_stage_last_q <= seq_last_q == STAGE_FIRST;
      end else if (seq_advance) begin
        seq_stage_q      <= seq_next_stage;
        seq_count_q      <= {COUNT_W{1'b0}};
        seq_timer_q      <= seq_next_timeout;
        seq_cur_mask_q   <= seq_mask_cfg_q[seq_next_stage*LINE_W+:LINE_W];
        seq_prev_mask_q  <= seq_cur_mask_q;
        seq_cur_action_q <= seq_action_cfg_q[seq_next_stage*ACT_W+:ACT_W];
        seq_count_last_q <= seq_next_single;
        seq_restart_en_q <= seq_restart_cfg_q[seq_next_stage];
        seq_stage_last_q <= seq_next_stage == seq_last_q;
      end else if (seq_done_set) begin
        seq_count_q <= {COUNT_W{1'b0}};
        seq_timer_q <= {TIMEOUT_W{1'b0}};
      end else if (seq_restart) begin
        seq_count_q      <= {COUNT_W{1'b0}};
        seq_timer_q      <= seq_cur_timeout;
        seq_count_last_q <= seq_cur_single;
      end else begin
        if (seq_count_event) begin
          seq_count_q      <= seq_count_q + 1'b1;
          seq_count_last_q <= seq_count_reaches;
        end
        if (seq_timing && seq_timer_q != {TIMEOUT_W{1'b0}}) begin
          seq_timer_q <= seq_timer_q - 1'b1;
        end
      end
    end
  end

  // Read data in the request cycle
  wire [STAGE_W-1:0] seq_stage_read = seq_done_q ? seq_last_q : seq_stage_q;
  reg [31:0] seq_rdata;

  always @(*) begin
    seq_rdata = 32'd0;
    if (seq_stage_area) begin
      case (seq_reg_field)
        FIELD_MASK_LO: seq_rdata = seq_reg_view[31:0];
        FIELD_MASK_HI: seq_rdata = seq_reg_view[63:32];
        FIELD_MASK_EXT: seq_rdata[EXT_W-1:0] = seq_reg_view[VIEW_W-1:ND_SEQ_PORT_LINES];
        FIELD_COUNT: seq_rdata[COUNT_W-1:0] = seq_count_cfg_q[seq_reg_stage*COUNT_W+:COUNT_W];
        FIELD_TIMEOUT:
        seq_rdata[TIMEOUT_W-1:0] = seq_timeout_cfg_q[seq_reg_stage*TIMEOUT_W+:TIMEOUT_W];
        FIELD_ACTION: begin
          seq_rdata[ACT_W-1:0] = seq_action_cfg_q[seq_reg_stage*ACT_W+:ACT_W];
          seq_rdata[ND_SEQ_ACTION_RESTART] = seq_restart_cfg_q[seq_reg_stage];
        end
        default: ;
      endcase
    end else begin
      case (seq_offset)
        ND_REG_SEQ_CTRL[7:0]: begin
          seq_rdata[ND_SEQ_CTRL_EN] = seq_en_q;
          seq_rdata[LAST_LSB+:STAGE_W] = seq_last_q;
        end
        ND_REG_SEQ_STATUS[7:0]: begin
          seq_rdata[ND_SEQ_STATUS_STAGE_LSB+:STAGE_W] = seq_stage_read;
          seq_rdata[ND_SEQ_STATUS_DONE] = seq_done_q;
          seq_rdata[ND_SEQ_STATUS_COUNT_LSB+:COUNT_W] = seq_count_q;
        end
        ND_REG_SEQ_DONE_TIME_LO[7:0]: seq_rdata = seq_done_time_q[31:0];
        ND_REG_SEQ_DONE_TIME_HI[7:0]: seq_rdata[ND_TIME_W-33:0] = seq_done_time_q[ND_TIME_W-1:32];
        default: ;
      endcase
    end
  end

  assign seq_rb_rdata = (seq_sel & ~rb_write) ? seq_rdata : 32'd0;

endmodule
