// Stage, timer and register rules of nd_trigger_sequencer against a cycle model
module nd_trigger_sequencer_checker #(
    parameter integer NUM_PORTS    = 16,
    parameter integer NUM_CLUSTERS = 4,
    parameter integer LINE_W       = NUM_PORTS * 4 + NUM_CLUSTERS + 1
) (
    input logic                   clk,
    input logic                   dbg_rst_n_clk,
    input logic                   dbg_en,
    input logic [NUM_PORTS*4-1:0] ev_seq_event,
    input logic [ NUM_CLUSTERS:0] rc_async_rise,
    input logic                   rc_stopped,
    input logic [           47:0] rc_time_lead,
    input logic                   rb_valid,
    input logic                   rb_write,
    input logic [           15:0] rb_addr,
    input logic [           31:0] rb_wdata,
    input logic [            3:0] rb_wstrb,
    input logic                   seq_rb_hit,
    input logic [           31:0] seq_rb_rdata,
    input logic                   seq_stop,
    input logic                   seq_halt,
    input logic                   seq_irq,
    input logic                   seq_trace,
    input logic                   seq_done_set,
    input logic                   seq_en,
    input logic [            1:0] seq_last,
    input logic [            1:0] seq_stage,
    input logic                   seq_done,
    input logic [           15:0] seq_count,
    input logic                   seq_arming,
    input logic [           47:0] seq_done_time,
    input logic [   4*LINE_W-1:0] seq_mask_cfg,
    input logic [           63:0] seq_count_cfg,
    input logic [          127:0] seq_timeout_cfg,
    input logic [            3:0] seq_restart_cfg,
    input logic [           15:0] seq_action_cfg,
    input logic                   seq_complete,
    input logic                   seq_restart,
    input logic                   seq_timeout,
    input logic                   seq_refused
);

  `include "nd_defs.vh"

  localparam int PORT_LINES = NUM_PORTS * ND_NUM_FILTERS;
  localparam int VIEW_W = ND_SEQ_LINES;
  localparam int STAGES = ND_SEQ_STAGES;
  localparam int STAGE_W = ND_SEQ_STAGE_W;
  localparam int COUNT_W = ND_SEQ_COUNT_W;
  localparam int TIMEOUT_W = ND_SEQ_TIMEOUT_W;
  localparam int ACT_W = ND_ACT_W;

  // Register numbering of the lines that this block has
  localparam logic [VIEW_W-1:0] VIEW_STORED =
      (VIEW_W'(1) << ND_SEQ_LINE_PIN)
      | (((VIEW_W'(1) << NUM_CLUSTERS) - 1'b1) << ND_SEQ_LINE_HALT)
      | ((VIEW_W'(1) << PORT_LINES) - 1'b1);

  // Checking starts after the first debug reset edge, which clears the design and the model
  logic synced = 1'b0;
  always @(posedge clk) if (!dbg_rst_n_clk) synced <= 1'b1;

  // Register bus decode
  logic bus_sel, bus_write, bus_read, bus_ctrl, bus_stage_area;
  logic [7:0] bus_offset;
  logic [STAGE_W-1:0] bus_stage;
  logic [4:0] bus_field;
  logic [31:0] bus_lanes, bus_bits;

  assign bus_sel = rb_valid && rb_addr[15:8] == ND_REGION_SEQ[15:8];
  assign bus_write = bus_sel && rb_write;
  assign bus_read = bus_sel && !rb_write;
  assign bus_offset = rb_addr[7:0];
  assign bus_ctrl = bus_offset == ND_REG_SEQ_CTRL[7:0];
  assign bus_stage_area = bus_offset >= ND_REG_SEQ_STAGE_BASE[7:0]
      && bus_offset < ND_REG_SEQ_STAGE_BASE[7:0] + 8'(STAGES) * ND_REG_SEQ_STAGE_STRIDE[7:0];
  assign bus_stage = STAGE_W'((bus_offset - ND_REG_SEQ_STAGE_BASE[7:0]) >> 5);
  assign bus_field = bus_offset[4:0];
  assign bus_lanes = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};
  assign bus_bits = rb_wdata & bus_lanes;

  function automatic logic [31:0] merged(input logic [31:0] value);
    return (value & ~bus_lanes) | bus_bits;
  endfunction

  // Register file as software sees it
  logic reg_en;
  logic [STAGE_W-1:0] reg_last;
  logic [VIEW_W-1:0] reg_mask[STAGES];
  logic [COUNT_W-1:0] reg_count[STAGES];
  logic [TIMEOUT_W-1:0] reg_timeout[STAGES];
  logic [STAGES-1:0] reg_restart;
  logic [ACT_W-1:0] reg_action[STAGES];

  logic [31:0] ctrl_after, ext_after, action_word, action_after;
  logic refused, accepted, arm_write;

  assign ctrl_after = merged({22'd0, reg_last, 7'd0, reg_en});
  assign action_word = 32'(reg_action[bus_stage])
      | (32'(reg_restart[bus_stage]) << ND_SEQ_ACTION_RESTART);
  assign ext_after = merged(32'(reg_mask[bus_stage][VIEW_W-1:64]));
  assign action_after = merged(action_word);
  assign refused = bus_write && reg_en
      && (bus_stage_area || (bus_ctrl && ctrl_after[ND_SEQ_CTRL_LAST_LSB+:STAGE_W] != reg_last));
  assign accepted = bus_write && !refused;
  assign arm_write = accepted && bus_ctrl && ctrl_after[ND_SEQ_CTRL_EN]
      && (!reg_en || bus_bits[ND_SEQ_CTRL_ARM]);

  // Sequence state
  logic model_arm, model_done;
  logic [STAGE_W-1:0] model_stage;
  logic [COUNT_W-1:0] model_count;
  logic [TIMEOUT_W-1:0] model_timer;
  logic [47:0] model_done_time;

  logic [VIEW_W-1:0] lines;
  logic [STAGE_W-1:0] prev_index;
  logic [COUNT_W-1:0] need;
  logic counting, timing, event_now, prev_event, reached, restart_due, timeout_due;
  logic model_complete, model_restart, model_timeout, model_counted, model_done_set;
  logic [ACT_W-1:0] model_actions;

  always_comb begin
    lines = '0;
    lines[PORT_LINES-1:0] = ev_seq_event;
    lines[ND_SEQ_LINE_HALT+:NUM_CLUSTERS] = rc_async_rise[NUM_CLUSTERS-1:0];
    lines[ND_SEQ_LINE_PIN] = rc_async_rise[NUM_CLUSTERS];
  end

  assign prev_index = model_stage - 1'b1;
  assign need = (reg_count[model_stage] == '0) ? COUNT_W'(1) : reg_count[model_stage];
  assign counting = reg_en && dbg_en && !model_done && !model_arm;
  assign timing = counting && !rc_stopped;
  assign event_now = counting && |(lines & reg_mask[model_stage]);
  assign prev_event = counting && |(lines & reg_mask[prev_index]);
  assign reached = {1'b0, model_count} + 1'b1 >= {1'b0, need};
  assign restart_due = model_stage != '0 && reg_restart[model_stage] && prev_event;
  assign timeout_due = timing && model_stage != '0 && reg_timeout[model_stage] != '0
      && model_timer + 1'b1 == reg_timeout[model_stage];

  // completion, restart, timeout, counted event
  assign model_complete = event_now && reached;
  assign model_restart = !model_complete && restart_due;
  assign model_timeout = !model_complete && !model_restart && timeout_due;
  assign model_counted = event_now && !model_complete && !model_restart && !model_timeout;
  assign model_done_set = model_complete && model_stage == reg_last;
  assign model_actions = model_complete ? reg_action[model_stage] : '0;

  always_ff @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      reg_en <= 1'b0;
      reg_last <= '0;
      reg_restart <= '0;
      for (int s = 0; s < STAGES; s++) begin
        reg_mask[s] <= '0;
        reg_count[s] <= '0;
        reg_timeout[s] <= '0;
        reg_action[s] <= '0;
      end
      model_arm <= 1'b0;
      model_done <= 1'b0;
      model_stage <= '0;
      model_count <= '0;
      model_timer <= '0;
      model_done_time <= '0;
    end else begin
      if (accepted && bus_ctrl) begin
        reg_en   <= ctrl_after[ND_SEQ_CTRL_EN];
        reg_last <= ctrl_after[ND_SEQ_CTRL_LAST_LSB+:STAGE_W];
      end
      if (accepted && bus_stage_area) begin
        case (bus_field)
          ND_REG_SEQ_MASK_LO[4:0]:
          reg_mask[bus_stage][31:0] <= merged(reg_mask[bus_stage][31:0]) & VIEW_STORED[31:0];
          ND_REG_SEQ_MASK_HI[4:0]:
          reg_mask[bus_stage][63:32] <= merged(reg_mask[bus_stage][63:32]) & VIEW_STORED[63:32];
          ND_REG_SEQ_MASK_EXT[4:0]:
          reg_mask[bus_stage][VIEW_W-1:64] <= ext_after[VIEW_W-65:0] & VIEW_STORED[VIEW_W-1:64];
          ND_REG_SEQ_COUNT[4:0]:
          reg_count[bus_stage] <= COUNT_W'(merged(32'(reg_count[bus_stage])));
          ND_REG_SEQ_TIMEOUT[4:0]: reg_timeout[bus_stage] <= merged(reg_timeout[bus_stage]);
          ND_REG_SEQ_ACTION[4:0]: begin
            reg_action[bus_stage]  <= action_after[ACT_W-1:0];
            reg_restart[bus_stage] <= action_after[ND_SEQ_ACTION_RESTART];
          end
          default: ;
        endcase
      end
      model_arm <= arm_write;

      // stage, count and timer
      if (model_arm || (reg_en && !dbg_en) || model_timeout) begin
        model_stage <= '0;
        model_count <= '0;
        model_timer <= '0;
      end else if (model_complete) begin
        if (!model_done_set) model_stage <= model_stage + 1'b1;
        model_count <= '0;
        model_timer <= '0;
      end else if (model_restart) begin
        model_count <= '0;
        model_timer <= '0;
      end else begin
        if (model_counted) model_count <= model_count + 1'b1;
        if (timing && model_timer != '1) model_timer <= model_timer + 1'b1;
      end

      if (model_arm) begin
        model_done <= 1'b0;
      end else if (model_done_set) begin
        model_done <= 1'b1;
      end
      if (model_done_set) model_done_time <= rc_time_lead;
    end
  end

  // What the design shows
  logic [ACT_W-1:0] design_actions;
  logic design_fires, idle;

  always_comb begin
    design_actions = '0;
    design_actions[ND_ACT_STOP] = seq_stop;
    design_actions[ND_ACT_HALT] = seq_halt;
    design_actions[ND_ACT_IRQ] = seq_irq;
    design_actions[ND_ACT_TRACE] = seq_trace;
  end
  assign design_fires = design_actions != '0 || seq_done_set;
  assign idle = !reg_en || !dbg_en || model_arm;

  // Stage changes seen across the last edge
  logic past_valid, past_first, past_done, past_complete, past_restart, past_timeout;
  logic past_quiet, past_refused;
  logic [STAGE_W-1:0] past_stage;
  logic [COUNT_W-1:0] past_count;
  logic advanced, returned;

  always_ff @(posedge clk) begin
    past_valid <= synced && dbg_rst_n_clk;
    past_first <= model_arm || (reg_en && !dbg_en);
    past_stage <= seq_stage;
    past_count <= seq_count;
    past_done <= seq_done;
    past_complete <= model_complete;
    past_restart <= model_restart;
    past_timeout <= model_timeout;
    past_quiet <= idle;
    past_refused <= refused;
  end

  assign advanced = past_valid
      && ({1'b0, seq_stage} == {1'b0, past_stage} + 1'b1 || (seq_done && !past_done));
  assign returned = past_valid && !past_first && seq_stage == '0 && past_stage != '0;

  // Firings of the last stage since the last arming write
  logic [1:0] last_fired;
  logic last_fires;

  assign last_fires = seq_stage == reg_last && design_fires;

  always_ff @(posedge clk) begin
    if (!dbg_rst_n_clk || arm_write) begin
      last_fired <= '0;
    end else if (last_fires && last_fired != 2'd3) begin
      last_fired <= last_fired + 1'b1;
    end
  end

  // One stage step per cycle, never past LAST while the sequence runs
  a_stage_step :
  assert property (@(posedge clk) disable iff (!synced)
                   past_valid |-> seq_stage == past_stage || seq_stage == '0 ||
                   {1'b0, seq_stage} == {1'b0, past_stage} + 1'b1);

  a_stage_within_last :
  assert property (@(posedge clk) disable iff (!synced)
                   reg_en && !model_arm |-> seq_stage <= reg_last);

  // The last stage fires once per arming
  a_last_once :
  assert property (@(posedge clk) disable iff (!synced) last_fires |-> last_fired == 2'd0);

  // Completion exactly on the COUNT-th event of the current mask since entry
  a_fire_on_count :
  assert property (@(posedge clk) disable iff (!synced) design_fires |-> model_complete);

  a_advance_on_count :
  assert property (@(posedge clk) disable iff (!synced) advanced |-> past_complete);

  a_count_completes :
  assert property (@(posedge clk) disable iff (!synced) past_valid && past_complete |-> advanced);

  // Back to stage 0 exactly TIMEOUT counted cycles after entry or restart
  a_timeout_exact :
  assert property (@(posedge clk) disable iff (!synced)
                   past_valid && !past_first |-> returned == past_timeout);

  // Completion beats restart, restart beats timeout
  a_complete_beats_restart :
  assert property (@(posedge clk) disable iff (!synced)
                   model_complete && restart_due |-> seq_complete && !seq_restart);

  a_complete_beats_timeout :
  assert property (@(posedge clk) disable iff (!synced)
                   model_complete && timeout_due |-> seq_complete && !seq_timeout);

  a_restart_beats_timeout :
  assert property (@(posedge clk) disable iff (!synced)
                   model_restart && timeout_due |-> seq_restart && !seq_timeout);

  a_restart_reenters :
  assert property (@(posedge clk) disable iff (!synced)
                   past_valid && past_restart |-> seq_stage == past_stage && seq_count == '0);

  // Nothing fires or counts while disabled or arming
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!synced) idle |-> !design_fires);

  a_no_count_when_idle :
  assert property (@(posedge clk) disable iff (!synced)
                   past_valid && past_quiet |-> !advanced &&
                   (seq_count == past_count || seq_count == '0));

  // Status, actions and done time agree with the model
  a_actions :
  assert property (@(posedge clk) disable iff (!synced) design_actions == model_actions);

  a_done_set :
  assert property (@(posedge clk) disable iff (!synced) seq_done_set == model_done_set);

  a_done :
  assert property (@(posedge clk) disable iff (!synced) seq_done == model_done);

  a_stage_count :
  assert property (@(posedge clk) disable iff (!synced)
                   !model_done |-> seq_stage == model_stage && seq_count == model_count);

  a_done_count :
  assert property (@(posedge clk) disable iff (!synced) model_done |-> seq_count == '0);

  a_done_time :
  assert property (@(posedge clk) disable iff (!synced) seq_done_time == model_done_time);

  // A refused write is not answered and changes nothing
  logic [4*LINE_W+214:0] registers;

  assign registers = {
    seq_en, seq_last, seq_mask_cfg, seq_count_cfg, seq_timeout_cfg, seq_restart_cfg, seq_action_cfg
  };

  a_refused_no_hit :
  assert property (@(posedge clk) disable iff (!synced) seq_rb_hit == (bus_sel && !refused));

  a_refused_keeps_registers :
  assert property (@(posedge clk) disable iff (!synced)
                   past_valid && past_refused |-> !seq_arming && $stable(
      registers
  ));

  // Read-back of the register file
  logic [31:0] read_word;
  always_comb begin
    read_word = '0;
    if (bus_stage_area) begin
      case (bus_field)
        ND_REG_SEQ_MASK_LO[4:0]: read_word = reg_mask[bus_stage][31:0];
        ND_REG_SEQ_MASK_HI[4:0]: read_word = reg_mask[bus_stage][63:32];
        ND_REG_SEQ_MASK_EXT[4:0]: read_word = 32'(reg_mask[bus_stage][VIEW_W-1:64]);
        ND_REG_SEQ_COUNT[4:0]: read_word = 32'(reg_count[bus_stage]);
        ND_REG_SEQ_TIMEOUT[4:0]: read_word = reg_timeout[bus_stage];
        ND_REG_SEQ_ACTION[4:0]: read_word = action_word;
        default: ;
      endcase
    end else begin
      case (bus_offset)
        ND_REG_SEQ_CTRL[7:0]: begin
          read_word[ND_SEQ_CTRL_EN] = reg_en;
          read_word[ND_SEQ_CTRL_LAST_LSB+:STAGE_W] = reg_last;
        end
        ND_REG_SEQ_STATUS[7:0]: begin
          read_word[ND_SEQ_STATUS_STAGE_LSB+:STAGE_W] = model_done ? reg_last : model_stage;
          read_word[ND_SEQ_STATUS_DONE] = model_done;
          read_word[ND_SEQ_STATUS_COUNT_LSB+:COUNT_W] = model_done ? '0 : model_count;
        end
        ND_REG_SEQ_DONE_TIME_LO[7:0]: read_word = model_done_time[31:0];
        ND_REG_SEQ_DONE_TIME_HI[7:0]: read_word = 32'(model_done_time[47:32]);
        default: ;
      endcase
    end
  end

  a_read_back :
  assert property (@(posedge clk) disable iff (!synced) bus_read |-> seq_rb_rdata == read_word);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!synced) !bus_read |-> seq_rb_rdata == '0);

  // cover points
  c_stage0_complete :
  cover property (@(posedge clk) disable iff (!synced) seq_complete && seq_stage == 2'd0);

  c_stage1_complete :
  cover property (@(posedge clk) disable iff (!synced) seq_complete && seq_stage == 2'd1);

  c_stage2_complete :
  cover property (@(posedge clk) disable iff (!synced) seq_complete && seq_stage == 2'd2);

  c_stage3_complete :
  cover property (@(posedge clk) disable iff (!synced) seq_complete && seq_stage == 2'd3);

  c_action_stop :
  cover property (@(posedge clk) disable iff (!synced) seq_stop);

  c_action_halt :
  cover property (@(posedge clk) disable iff (!synced) seq_halt);

  c_action_irq :
  cover property (@(posedge clk) disable iff (!synced) seq_irq);

  c_action_trace :
  cover property (@(posedge clk) disable iff (!synced) seq_trace);

  c_restart :
  cover property (@(posedge clk) disable iff (!synced) seq_restart);

  c_timeout :
  cover property (@(posedge clk) disable iff (!synced) seq_timeout);

  c_refused_write :
  cover property (@(posedge clk) disable iff (!synced) seq_refused);

  c_done_irq :
  cover property (@(posedge clk) disable iff (!synced) seq_done_set);

endmodule

bind nd_trigger_sequencer nd_trigger_sequencer_checker #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_trigger_sequencer_checker (
    .clk            (clk),
    .dbg_rst_n_clk  (dbg_rst_n_clk),
    .dbg_en         (dbg_en),
    .ev_seq_event   (ev_seq_event),
    .rc_async_rise  (rc_async_rise),
    .rc_stopped     (rc_stopped),
    .rc_time_lead   (rc_time_lead),
    .rb_valid       (rb_valid),
    .rb_write       (rb_write),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .rb_wstrb       (rb_wstrb),
    .seq_rb_hit     (seq_rb_hit),
    .seq_rb_rdata   (seq_rb_rdata),
    .seq_stop       (seq_stop),
    .seq_halt       (seq_halt),
    .seq_irq        (seq_irq),
    .seq_trace      (seq_trace),
    .seq_done_set   (seq_done_set),
    .seq_en         (seq_en_q),
    .seq_last       (seq_last_q),
    .seq_stage      (seq_stage_q),
    .seq_done       (seq_done_q),
    .seq_count      (seq_count_q),
    .seq_arming     (seq_arming_q),
    .seq_done_time  (seq_done_time_q),
    .seq_mask_cfg   (seq_mask_cfg_q),
    .seq_count_cfg  (seq_count_cfg_q),
    .seq_timeout_cfg(seq_timeout_cfg_q),
    .seq_restart_cfg(seq_restart_cfg_q),
    .seq_action_cfg (seq_action_cfg_q),
    .seq_complete   (seq_complete),
    .seq_restart    (seq_restart),
    .seq_timeout    (seq_timeout),
    .seq_refused    (seq_refused)
);
