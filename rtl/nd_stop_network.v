// Stop and trigger network. Every source is merged into one global stop,
// continue and step decision in the merge stage (the cycle after the trigger
// flops), registered, and fanned out through one flop per shell, so every
// enabled shell acts in the same cycle. Stop beats continue, and continue beats
// step. The trigger sequencer inside drives its stage actions into the same
// merge. With dbg_en low no pulse, halt request or interrupt leaves the network
// and the stopped state is cleared.
module nd_stop_network #(
    parameter integer NUM_PORTS    = 16,
    parameter integer NUM_CLUSTERS = 4
) (
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    ev_trig_stop,
    ev_trig_halt,
    ev_trig_irq,
    ev_trig_trace,
    ev_seq_event,
    halt_in,
    dbg_req,
    dbg_en,
    ts_time,
    sh_stopped,
    sh_settled,
    sh_quiescent,
    sh_step_pending,
    rc_stop,
    rc_continue,
    rc_step,
    rc_port_en,
    halt_req,
    irq,
    trace_trigger,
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

  input clk;
  input dbg_rst_n;
  input dbg_rst_n_clk;

  // Sources
  input [NUM_PORTS-1:0] ev_trig_stop;
  input [NUM_PORTS-1:0] ev_trig_halt;
  input [NUM_PORTS-1:0] ev_trig_irq;
  input [NUM_PORTS-1:0] ev_trig_trace;
  input [NUM_PORTS*ND_NUM_FILTERS-1:0] ev_seq_event;
  input [NUM_CLUSTERS-1:0] halt_in;
  input dbg_req;
  input dbg_en;
  input [ND_TIME_W-1:0] ts_time;

  // Shell status
  input [NUM_PORTS-1:0] sh_stopped;
  input [NUM_PORTS-1:0] sh_settled;
  input [NUM_PORTS-1:0] sh_quiescent;
  input [NUM_PORTS-1:0] sh_step_pending;

  // Run control
  output [NUM_PORTS-1:0] rc_stop;
  output [NUM_PORTS-1:0] rc_continue;
  output [NUM_PORTS-1:0] rc_step;
  output [NUM_PORTS-1:0] rc_port_en;
  output [NUM_CLUSTERS-1:0] halt_req;
  output irq;
  output trace_trigger;

  // Register bus target
  input rb_valid;
  input rb_write;
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // run control is open to non-secure access
  input rb_secure;
  /* verilator lint_on UNUSEDSIGNAL */
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;

  localparam integer SRC_EN_W = NUM_CLUSTERS + 2;
  localparam integer STOP_SRC_W = ND_STOP_SRC_W;
  localparam integer IRQ_W = ND_RC_IRQ_W;
  localparam integer HALT_TRIG_LSB = 8;
  localparam [7:0] RC_REGION = ND_REGION_RC[15:8];
  localparam [ND_TIME_W-1:0] RC_STOP_TIME_LEAD = 2;

  // Registers
  reg [NUM_PORTS-1:0] rc_port_en_q;
  reg [NUM_PORTS-1:0] rc_step_mask_q;
  reg [SRC_EN_W-1:0] rc_src_en_q;
  reg [NUM_CLUSTERS-1:0] rc_halt_on_stop_q;
  reg [NUM_CLUSTERS-1:0] rc_halt_on_trig_q;
  reg [IRQ_W-1:0] rc_irq_en_q;
  reg [IRQ_W-1:0] rc_irq_status_q;
  reg rc_trace_fired_q;
  reg rc_stopped_q;
  reg [STOP_SRC_W-1:0] rc_stop_src_q;
  reg [ND_TIME_W-1:0] rc_stop_time_q;
  reg [ND_TIME_W-33:0] rc_time_hi_hold_q;
  reg rc_cmd_stop_q;
  reg rc_cmd_continue_q;
  reg rc_cmd_step_q;

  // Asynchronous sources, synchronized then edge detected
  wire [NUM_CLUSTERS:0] rc_async_sync;
  reg [NUM_CLUSTERS:0] rc_async_prev_q;

  nd_sync #(
      .WIDTH (NUM_CLUSTERS + 1),
      .STAGES(2)
  ) u_async_sync (
      .clk  (clk),
      .rst_n(dbg_rst_n),
      .d    ({dbg_req, halt_in}),
      .q    (rc_async_sync)
  );

  wire [NUM_CLUSTERS:0] rc_async_rise = rc_async_sync & ~rc_async_prev_q;
  wire [NUM_CLUSTERS-1:0] rc_halt_rise =
      rc_async_rise[NUM_CLUSTERS-1:0] & rc_src_en_q[NUM_CLUSTERS:1];
  wire rc_pin_rise = rc_async_rise[NUM_CLUSTERS] & rc_src_en_q[NUM_CLUSTERS+1];

  // Trigger sequencer, on the same merge cycle as the filter triggers
  wire [ND_TIME_W-1:0] rc_time_lead = ts_time + RC_STOP_TIME_LEAD;
  wire seq_rb_hit;
  wire [ND_RB_DATA_W-1:0] seq_rb_rdata;
  wire seq_stop;
  wire seq_halt;
  wire seq_irq;
  wire seq_trace;
  wire seq_done_set;

  nd_trigger_sequencer #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_trigger_sequencer (
      .clk          (clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .dbg_en       (dbg_en),
      .ev_seq_event (ev_seq_event),
      .rc_async_rise(rc_async_rise),
      .rc_stopped   (rc_stopped_q),
      .rc_time_lead (rc_time_lead),
      .rb_valid     (rb_valid),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .seq_rb_hit   (seq_rb_hit),
      .seq_rb_rdata (seq_rb_rdata),
      .seq_stop     (seq_stop),
      .seq_halt     (seq_halt),
      .seq_irq      (seq_irq),
      .seq_trace    (seq_trace),
      .seq_done_set (seq_done_set)
  );

  // Merge stage
  wire rc_trig_en = dbg_en & rc_src_en_q[0];
  wire [NUM_PORTS-1:0] rc_trig_stop = ev_trig_stop & {NUM_PORTS{rc_trig_en}};

  wire rc_merge_stop = dbg_en &
      (|rc_trig_stop | |rc_halt_rise | rc_pin_rise | rc_cmd_stop_q | seq_stop);
  wire rc_merge_continue = dbg_en & rc_cmd_continue_q & ~rc_merge_stop;
  wire rc_merge_step = dbg_en & rc_cmd_step_q & ~rc_cmd_continue_q & ~rc_merge_stop;
  wire rc_merge_halt = (rc_trig_en & |ev_trig_halt) | seq_halt;
  wire rc_merge_irq = (rc_trig_en & |ev_trig_irq) | seq_irq;
  wire rc_merge_trace = (rc_trig_en & |ev_trig_trace) | seq_trace;

  reg [STOP_SRC_W-1:0] rc_merge_src;

  always @(*) begin
    rc_merge_src = {STOP_SRC_W{1'b0}};
    rc_merge_src[NUM_PORTS-1:0] = rc_trig_stop;
    rc_merge_src[ND_STOP_SRC_HALT_LSB+:NUM_CLUSTERS] = rc_halt_rise;
    rc_merge_src[ND_STOP_SRC_PIN] = rc_pin_rise;
    rc_merge_src[ND_STOP_SRC_CMD] = rc_cmd_stop_q;
    rc_merge_src[ND_STOP_SRC_SEQ] = seq_stop;
  end

  reg  rc_stop_g_q;
  reg  rc_continue_g_q;
  reg  rc_step_g_q;
  reg  rc_halt_g_q;
  reg  rc_trace_q;

  wire rc_first_stop = rc_merge_stop & ~rc_stopped_q;

  // These take the debug reset at a clock edge, because sixteen fan-out flops sample the merged
  // commands and several sink flops sample the trace pulse. Each of them is then the only flop
  // that samples its sources while the fall of the debug reset clears them.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      rc_stop_g_q     <= 1'b0;
      rc_continue_g_q <= 1'b0;
      rc_step_g_q     <= 1'b0;
      rc_halt_g_q     <= 1'b0;
      rc_trace_q      <= 1'b0;
    end else begin
      rc_stop_g_q     <= rc_merge_stop;
      rc_continue_g_q <= rc_merge_continue;
      rc_step_g_q     <= rc_merge_step;
      rc_halt_g_q     <= rc_merge_halt;
      rc_trace_q      <= rc_merge_trace;
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rc_async_prev_q <= {(NUM_CLUSTERS + 1) {1'b0}};
      rc_stopped_q    <= 1'b0;
      rc_stop_src_q   <= {STOP_SRC_W{1'b0}};
      rc_stop_time_q  <= {ND_TIME_W{1'b0}};
    end else begin
      rc_async_prev_q <= rc_async_sync;

      if (!dbg_en) begin
        rc_stopped_q <= 1'b0;
      end else if (rc_merge_stop) begin
        rc_stopped_q <= 1'b1;
      end else if (rc_merge_continue) begin
        rc_stopped_q <= 1'b0;
      end

      // The shells block two cycles after the merge, and that is the stop time.
      if (rc_first_stop) begin
        rc_stop_src_q  <= rc_merge_src;
        rc_stop_time_q <= rc_time_lead;
      end
    end
  end

  // Fan-out stage, one flop per shell
  reg [NUM_PORTS-1:0] rc_stop_q;
  reg [NUM_PORTS-1:0] rc_continue_q;
  reg [NUM_PORTS-1:0] rc_step_q;
  reg rc_fan_en_q;
  reg [NUM_CLUSTERS-1:0] rc_halt_req_q;
  reg rc_irq_q;

  // The shells use these pulses combinationally in the cycle they arrive, so
  // they take the debug reset at a clock edge to avoid a mid-cycle change.
  // dbg_en is sampled for them by rc_fan_en_q alone and ANDed after the flops,
  // so at the fall of the debug reset every shell gets the pulse or none does.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      rc_stop_q     <= {NUM_PORTS{1'b0}};
      rc_continue_q <= {NUM_PORTS{1'b0}};
      rc_step_q     <= {NUM_PORTS{1'b0}};
      rc_fan_en_q   <= 1'b0;
    end else begin
      rc_stop_q     <= {NUM_PORTS{rc_stop_g_q}} & rc_port_en_q;
      rc_continue_q <= {NUM_PORTS{rc_continue_g_q}} & rc_port_en_q;
      rc_step_q     <= {NUM_PORTS{rc_step_g_q}} & rc_port_en_q & rc_step_mask_q;
      rc_fan_en_q   <= dbg_en;
    end
  end

  // halt_req and irq leave the block, so they and every flop they load from
  // change only at clock edges: cleared at edge 2, never just after a fall.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      rc_halt_req_q <= {NUM_CLUSTERS{1'b0}};
      rc_irq_q      <= 1'b0;
    end else begin
      if (!dbg_en) begin
        rc_halt_req_q <= {NUM_CLUSTERS{1'b0}};
      end else begin
        rc_halt_req_q <= (rc_halt_req_q & ~{NUM_CLUSTERS{rc_continue_g_q}}) |
            ({NUM_CLUSTERS{rc_stop_g_q}} & rc_halt_on_stop_q) |
            ({NUM_CLUSTERS{rc_halt_g_q}} & rc_halt_on_trig_q);
      end
      rc_irq_q <= dbg_en & |(rc_irq_status_q & rc_irq_en_q);
    end
  end

  assign rc_stop       = rc_stop_q & {NUM_PORTS{rc_fan_en_q}};
  assign rc_continue   = rc_continue_q & {NUM_PORTS{rc_fan_en_q}};
  assign rc_step       = rc_step_q & {NUM_PORTS{rc_fan_en_q}};
  assign rc_port_en    = rc_port_en_q;
  assign halt_req      = rc_halt_req_q;
  assign irq           = rc_irq_q;
  assign trace_trigger = rc_trace_q;

  // Register writes
  wire rc_sel = rb_valid & (rb_addr[15:8] == RC_REGION);
  wire rc_write = rc_sel & rb_write;
  wire [7:0] rc_offset = rb_addr[7:0];
  wire [31:0] rc_lanes = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};
  wire [31:0] rc_wbits = rb_wdata & rc_lanes;

  wire rc_cmd_write = rc_write && rc_offset == ND_REG_RC_CMD[7:0];
  wire rc_irq_clear = rc_write && rc_offset == ND_REG_RC_IRQ_STATUS[7:0];
  wire rc_status_clear = rc_write && rc_offset == ND_REG_RC_STATUS[7:0];
  wire rc_time_lo_read = rc_sel && !rb_write && rc_offset == ND_REG_TIME_LO[7:0];

  // Masks, halt and interrupt control, sampled by the shells, the fan-out
  // flops and the output flops, so they take the debug reset at a clock edge
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      rc_port_en_q      <= {NUM_PORTS{1'b1}};
      rc_step_mask_q    <= {NUM_PORTS{1'b1}};
      rc_halt_on_stop_q <= {NUM_CLUSTERS{1'b0}};
      rc_halt_on_trig_q <= {NUM_CLUSTERS{1'b1}};
      rc_irq_en_q       <= {IRQ_W{1'b0}};
      rc_irq_status_q   <= {IRQ_W{1'b0}};
    end else begin
      if (rc_write) begin
        case (rc_offset)
          ND_REG_RC_PORT_EN[7:0]:
          rc_port_en_q <= (rc_port_en_q & ~rc_lanes[NUM_PORTS-1:0]) | rc_wbits[NUM_PORTS-1:0];
          ND_REG_RC_STEP_MASK[7:0]:
          rc_step_mask_q <= (rc_step_mask_q & ~rc_lanes[NUM_PORTS-1:0]) | rc_wbits[NUM_PORTS-1:0];
          ND_REG_RC_HALT_CTRL[7:0]: begin
            rc_halt_on_stop_q <= (rc_halt_on_stop_q & ~rc_lanes[NUM_CLUSTERS-1:0]) |
                rc_wbits[NUM_CLUSTERS-1:0];
            rc_halt_on_trig_q <= (rc_halt_on_trig_q & ~rc_lanes[HALT_TRIG_LSB+:NUM_CLUSTERS]) |
                rc_wbits[HALT_TRIG_LSB+:NUM_CLUSTERS];
          end
          ND_REG_RC_IRQ_EN[7:0]:
          rc_irq_en_q <= (rc_irq_en_q & ~rc_lanes[IRQ_W-1:0]) | rc_wbits[IRQ_W-1:0];
          default: ;
        endcase
      end

      // Sticky status, a new event wins over a clear in the same cycle. The
      // status flop is the only one that samples the merged sources.
      rc_irq_status_q[ND_RC_IRQ_TRIG] <= rc_merge_irq |
          (rc_irq_status_q[ND_RC_IRQ_TRIG] & ~(rc_irq_clear & rc_wbits[ND_RC_IRQ_TRIG]));
      rc_irq_status_q[ND_RC_IRQ_STOP] <= rc_first_stop |
          (rc_irq_status_q[ND_RC_IRQ_STOP] & ~(rc_irq_clear & rc_wbits[ND_RC_IRQ_STOP]));
      rc_irq_status_q[ND_RC_IRQ_SEQ_DONE] <= seq_done_set |
          (rc_irq_status_q[ND_RC_IRQ_SEQ_DONE] & ~(rc_irq_clear & rc_wbits[ND_RC_IRQ_SEQ_DONE]));
    end
  end

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rc_src_en_q       <= {SRC_EN_W{1'b1}};
      rc_trace_fired_q  <= 1'b0;
      rc_time_hi_hold_q <= {(ND_TIME_W - 32) {1'b0}};
      rc_cmd_stop_q     <= 1'b0;
      rc_cmd_continue_q <= 1'b0;
      rc_cmd_step_q     <= 1'b0;
    end else begin
      if (rc_write && rc_offset == ND_REG_RC_SRC_EN[7:0]) begin
        rc_src_en_q <= (rc_src_en_q & ~rc_lanes[SRC_EN_W-1:0]) | rc_wbits[SRC_EN_W-1:0];
      end

      // Commands, one-cycle pulses into the merge stage
      rc_cmd_stop_q     <= rc_cmd_write & rc_wbits[ND_RC_CMD_STOP];
      rc_cmd_continue_q <= rc_cmd_write & rc_wbits[ND_RC_CMD_CONTINUE];
      rc_cmd_step_q     <= rc_cmd_write & rc_wbits[ND_RC_CMD_STEP];

      // Sticky status
      rc_trace_fired_q  <= rc_merge_trace | (rc_trace_fired_q & ~(rc_status_clear & rc_wbits[4]));

      if (rc_time_lo_read) begin
        rc_time_hi_hold_q <= ts_time[ND_TIME_W-1:32];
      end
    end
  end

  // Read path for both regions, data in cycle 1, again in cycle 2
  wire rc_all_stopped = &(sh_stopped | ~rc_port_en_q);
  wire rc_all_settled = &(sh_settled | ~rc_port_en_q);
  reg [31:0] rc_rdata;

  always @(*) begin
    rc_rdata = 32'd0;
    case (rc_offset)
      ND_REG_RC_PORT_EN[7:0]: rc_rdata[NUM_PORTS-1:0] = rc_port_en_q;
      ND_REG_RC_STEP_MASK[7:0]: rc_rdata[NUM_PORTS-1:0] = rc_step_mask_q;
      ND_REG_RC_SRC_EN[7:0]: rc_rdata[SRC_EN_W-1:0] = rc_src_en_q;
      ND_REG_RC_HALT_CTRL[7:0]: begin
        rc_rdata[NUM_CLUSTERS-1:0] = rc_halt_on_stop_q;
        rc_rdata[HALT_TRIG_LSB+:NUM_CLUSTERS] = rc_halt_on_trig_q;
      end
      ND_REG_RC_STATUS[7:0]:
      rc_rdata[4:0] = {rc_trace_fired_q, rc_irq_q, rc_all_settled, rc_all_stopped, rc_stopped_q};
      ND_REG_RC_STOP_SRC[7:0]: rc_rdata[STOP_SRC_W-1:0] = rc_stop_src_q;
      ND_REG_RC_STOP_TIME_LO[7:0]: rc_rdata = rc_stop_time_q[31:0];
      ND_REG_RC_STOP_TIME_HI[7:0]: rc_rdata[ND_TIME_W-33:0] = rc_stop_time_q[ND_TIME_W-1:32];
      ND_REG_RC_STOPPED[7:0]: rc_rdata[NUM_PORTS-1:0] = sh_stopped;
      ND_REG_RC_SETTLED[7:0]: rc_rdata[NUM_PORTS-1:0] = sh_settled;
      ND_REG_RC_STEP_PENDING[7:0]: rc_rdata[NUM_PORTS-1:0] = sh_step_pending;
      ND_REG_RC_QUIESCENT[7:0]: rc_rdata[NUM_PORTS-1:0] = sh_quiescent;
      ND_REG_RC_IRQ_STATUS[7:0]: rc_rdata[IRQ_W-1:0] = rc_irq_status_q;
      ND_REG_RC_IRQ_EN[7:0]: rc_rdata[IRQ_W-1:0] = rc_irq_en_q;
      ND_REG_TIME_LO[7:0]: rc_rdata = ts_time[31:0];
      ND_REG_TIME_HI[7:0]: rc_rdata[ND_TIME_W-33:0] = rc_time_hi_hold_q;
      default: ;
    endcase
  end

  reg rc_hit_s1_q;
  reg rc_hit_s2_q;
  reg [31:0] rc_rdata_s1_q;
  reg [31:0] rc_rdata_s2_q;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      rc_hit_s1_q   <= 1'b0;
      rc_hit_s2_q   <= 1'b0;
      rc_rdata_s1_q <= 32'd0;
      rc_rdata_s2_q <= 32'd0;
    end else begin
      rc_hit_s1_q   <= rc_sel | seq_rb_hit;
      rc_rdata_s1_q <= ((rc_sel && !rb_write) ? rc_rdata : 32'd0) | seq_rb_rdata;
      rc_hit_s2_q   <= rc_hit_s1_q;
      rc_rdata_s2_q <= rc_rdata_s1_q;
    end
  end

  assign rb_hit   = rc_hit_s2_q;
  assign rb_rdata = rc_rdata_s2_q;

endmodule
