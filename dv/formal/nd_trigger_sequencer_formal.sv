// Proof harness of nd_trigger_sequencer against a cycle model of its register and stage rules

module nd_trigger_sequencer_formal #(
    parameter int NUM_PORTS = 2,
    parameter int NUM_CLUSTERS = 2
) (
    input logic clk,
    input logic dbg_rst_n_clk,
    input logic dbg_en,
    input logic [NUM_PORTS*4-1:0] ev_seq_event,
    input logic [NUM_CLUSTERS:0] rc_async_rise,
    input logic rc_stopped,
    input logic [47:0] rc_time_lead,
    input logic rb_valid,
    input logic rb_write,
    input logic [15:0] rb_addr,
    input logic [31:0] rb_wdata,
    input logic [3:0] rb_wstrb
);

  `include "nd_defs.vh"

  localparam int PORT_LINES = NUM_PORTS * ND_NUM_FILTERS;
  localparam int VIEW_W = ND_SEQ_LINES;
  localparam int STAGES = ND_SEQ_STAGES;
  localparam int STAGE_W = ND_SEQ_STAGE_W;
  localparam int COUNT_W = ND_SEQ_COUNT_W;
  localparam int TIMEOUT_W = ND_SEQ_TIMEOUT_W;
  localparam int ACT_W = ND_ACT_W;

  // Proof size: COUNT below 4 and TIMEOUT below 8, so a 4-bit saturating timer is enough
  localparam int COUNT_LIMIT_W = 2;
  localparam int TIMEOUT_LIMIT_W = 3;
  localparam int TIMER_W = 4;

  // Register numbering of the lines that this block has
  localparam logic [VIEW_W-1:0] VIEW_STORED =
      (VIEW_W'(1) << ND_SEQ_LINE_PIN)
      | (((VIEW_W'(1) << NUM_CLUSTERS) - 1'b1) << ND_SEQ_LINE_HALT)
      | ((VIEW_W'(1) << PORT_LINES) - 1'b1);

  logic seq_rb_hit, seq_stop, seq_halt, seq_irq, seq_trace, seq_done_set;
  logic [31:0] seq_rb_rdata;

  nd_trigger_sequencer #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) dut (
      .clk(clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .dbg_en(dbg_en),
      .ev_seq_event(ev_seq_event),
      .rc_async_rise(rc_async_rise),
      .rc_stopped(rc_stopped),
      .rc_time_lead(rc_time_lead),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .seq_rb_hit(seq_rb_hit),
      .seq_rb_rdata(seq_rb_rdata),
      .seq_stop(seq_stop),
      .seq_halt(seq_halt),
      .seq_irq(seq_irq),
      .seq_trace(seq_trace),
      .seq_done_set(seq_done_set)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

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

  // environment
  always_comb begin
    if (init) begin
      am_reset : assume (!dbg_rst_n_clk);
    end
    am_word_address : assume (!rb_valid || rb_addr[1:0] == 2'b00);
    am_count_small :
    assume (!(bus_write && bus_stage_area && bus_field == ND_REG_SEQ_COUNT[4:0])
        || rb_wdata[COUNT_W-1:COUNT_LIMIT_W] == '0);
    am_timeout_small :
    assume (!(bus_write && bus_stage_area && bus_field == ND_REG_SEQ_TIMEOUT[4:0])
        || rb_wdata[TIMEOUT_W-1:TIMEOUT_LIMIT_W] == '0);
  end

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
  logic [TIMER_W-1:0] model_timer;
  logic [47:0] model_done_time;

  logic [VIEW_W-1:0] lines;
  logic [STAGE_W-1:0] prev_index;
  logic [COUNT_W-1:0] need;
  logic counting, timing, event_now, prev_event, reached;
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
  assign reached = COUNT_W'(model_count + 1'b1) >= need;

  // completion, restart, timeout, counted event
  assign model_complete = event_now && reached;
  assign model_restart = !model_complete && model_stage != '0 && reg_restart[model_stage]
      && prev_event;
  assign model_timeout = !model_complete && !model_restart && timing && model_stage != '0
      && reg_timeout[model_stage] != '0
      && TIMEOUT_W'(model_timer) + 1'b1 == reg_timeout[model_stage];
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
      // register writes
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
  logic [STAGE_W-1:0] design_stage;
  logic design_done;
  logic [ACT_W-1:0] design_actions;
  logic design_fires;

  assign design_stage = dut.seq_stage_q;
  assign design_done  = dut.seq_done_q;
  always_comb begin
    design_actions = '0;
    design_actions[ND_ACT_STOP] = seq_stop;
    design_actions[ND_ACT_HALT] = seq_halt;
    design_actions[ND_ACT_IRQ] = seq_irq;
    design_actions[ND_ACT_TRACE] = seq_trace;
  end
  assign design_fires = design_actions != '0 || seq_done_set;

  // Last cycle, for the checks of a stage change
  logic past_valid, past_first, past_done, past_complete, past_timeout;
  logic [STAGE_W-1:0] past_stage;
  logic design_advanced, design_returned;

  always_ff @(posedge clk) begin
    past_valid <= !init && dbg_rst_n_clk;
    past_first <= model_arm || (reg_en && !dbg_en);
    past_stage <= design_stage;
    past_done <= design_done;
    past_complete <= model_complete;
    past_timeout <= model_timeout;
  end

  assign design_advanced = past_valid
      && ({1'b0, design_stage} == {1'b0, past_stage} + 1'b1 || (design_done && !past_done));
  assign design_returned = past_valid && !past_first && design_stage == '0 && past_stage != '0;

  // Firings of the last stage since the last arming write
  logic [1:0] last_fired;

  always_ff @(posedge clk) begin
    if (!dbg_rst_n_clk || arm_write) begin
      last_fired <= '0;
    end else if (design_stage == reg_last && design_fires && last_fired != 2'd3) begin
      last_fired <= last_fired + 1'b1;
    end
  end

  // Invariants for the induction tasks. The design holds the register file and the stage state
  // of the model, and while the sequence runs also the current stage's registers and the timer
  // that remains.
`ifdef STRENGTHEN
  localparam int LINE_W = PORT_LINES + NUM_CLUSTERS + 1;

  function automatic logic [LINE_W-1:0] internal_lines(input logic [VIEW_W-1:0] view);
    return {view[ND_SEQ_LINE_PIN], view[ND_SEQ_LINE_HALT+:NUM_CLUSTERS], view[PORT_LINES-1:0]};
  endfunction

  logic running;
  logic [TIMEOUT_W-1:0] timer_left;

  assign running = reg_en && !model_arm && !model_done;
  assign timer_left = (model_stage != '0 && reg_timeout[model_stage] != '0)
      ? reg_timeout[model_stage] - TIMEOUT_W'(model_timer) : '0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage_invariant
    always_comb begin
      if (!init) begin
        as_inv_mask : assert (dut.seq_mask_cfg_q[s*LINE_W+:LINE_W] == internal_lines(reg_mask[s]));
        as_inv_count : assert (dut.seq_count_cfg_q[s*COUNT_W+:COUNT_W] == reg_count[s]);
        as_inv_timeout : assert (dut.seq_timeout_cfg_q[s*TIMEOUT_W+:TIMEOUT_W] == reg_timeout[s]);
        as_inv_action :
        assert (dut.seq_action_cfg_q[s*ACT_W+:ACT_W] == reg_action[s]
            && dut.seq_restart_cfg_q[s] == reg_restart[s]);
        as_inv_small :
        assert (reg_count[s] < (COUNT_W'(1) << COUNT_LIMIT_W)
            && reg_timeout[s] < (TIMEOUT_W'(1) << TIMEOUT_LIMIT_W));
      end
    end
  end

  always_comb begin
    if (!init) begin
      as_inv_ctrl : assert (dut.seq_en_q == reg_en && dut.seq_last_q == reg_last);
      as_inv_arm : assert (dut.seq_arming_q == model_arm);
      as_inv_state :
      assert (design_stage == model_stage && dut.seq_count_q == model_count
          && design_done == model_done);
      as_inv_active : assert (dut.seq_active_q == running);
      as_inv_done_count : assert (!model_done || model_count == '0);
      as_inv_done_time : assert (dut.seq_done_time_q == model_done_time);
      as_inv_count_range : assert (!running || model_count < need);
      as_inv_stage_range : assert (!running || model_stage <= reg_last);
      as_inv_timer_range :
      assert (!running || model_stage == '0 || reg_timeout[model_stage] == '0
          || TIMEOUT_W'(model_timer) < reg_timeout[model_stage]);
      as_inv_timer :
      assert (!(reg_en && !model_arm) || dut.seq_timer_q == (model_done ? '0 : timer_left));
      as_inv_cur :
      assert (!running || (dut.seq_cur_mask_q == internal_lines(
          reg_mask[model_stage]
      ) && dut.seq_cur_action_q == reg_action[model_stage] &&
          dut.seq_stage_last_q == (model_stage == reg_last)));
      as_inv_prev :
      assert (!running || (dut.seq_prev_mask_q == (model_stage == '0 ? '0 : internal_lines(
          reg_mask[prev_index]
      )) && dut.seq_restart_en_q == (model_stage != '0 && reg_restart[model_stage])));
      as_inv_count_last : assert (!running || dut.seq_count_last_q == reached);
    end
  end
`endif

  // 1. one stage step per cycle
`ifdef CHECK_STAGE_STEP
  always_comb begin
    if (!init) begin
      as_stage_step :
      assert (!past_valid || design_stage == past_stage
          || {1'b0, design_stage} == {1'b0, past_stage} + 1'b1 || design_stage == '0);
    end
  end
`endif

  // 2. the stage stays within LAST while the sequence runs
`ifdef CHECK_STAGE_LAST
  always_comb begin
    if (!init) begin
      as_stage_last : assert (!(reg_en && !model_arm) || design_stage <= reg_last);
    end
  end
`endif

  // 3. the last stage fires once per arming
`ifdef CHECK_LAST_ONCE
  always_comb begin
    if (!init) begin
      as_last_once : assert (3'(last_fired) + 3'(design_stage == reg_last && design_fires) <= 3'd1);
    end
  end
`endif

  // 4. completion exactly on the COUNT-th event since the stage was entered
`ifdef CHECK_COMPLETE
  always_comb begin
    if (!init) begin
      as_fire_on_count : assert (!design_fires || model_complete);
      as_advance_on_count : assert (!design_advanced || past_complete);
      as_count_completes : assert (!past_valid || !past_complete || design_advanced);
    end
  end
`endif

  // 5. timeout exactly TIMEOUT counted cycles after entry or restart
`ifdef CHECK_TIMEOUT
  always_comb begin
    if (!init) begin
      as_timeout_exact : assert (!past_valid || past_first || design_returned == past_timeout);
    end
  end
`endif

  // Actions, status and done time against the model
`ifdef CHECK_MODEL
  logic [31:0] status_word;
  always_comb begin
    status_word = '0;
    status_word[ND_SEQ_STATUS_STAGE_LSB+:STAGE_W] = model_done ? reg_last : model_stage;
    status_word[ND_SEQ_STATUS_DONE] = model_done;
    status_word[ND_SEQ_STATUS_COUNT_LSB+:COUNT_W] = model_done ? '0 : model_count;
  end

  always_comb begin
    if (!init) begin
      as_actions : assert (design_actions == model_actions);
      as_done_set : assert (seq_done_set == model_done_set);
      as_status :
      assert (!(bus_read && bus_offset == ND_REG_SEQ_STATUS[7:0]) || seq_rb_rdata == status_word);
      as_done_time_lo :
      assert (!(bus_read && bus_offset == ND_REG_SEQ_DONE_TIME_LO[7:0])
          || seq_rb_rdata == model_done_time[31:0]);
      as_done_time_hi :
      assert (!(bus_read && bus_offset == ND_REG_SEQ_DONE_TIME_HI[7:0])
          || seq_rb_rdata == 32'(model_done_time[47:32]));
    end
  end
`endif

  // Register access, refusal and read-back
`ifdef CHECK_REGS
  logic [31:0] read_word;
  logic read_modelled;
  always_comb begin
    read_word = '0;
    read_modelled = 1'b1;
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
    end else if (bus_ctrl) begin
      read_word[ND_SEQ_CTRL_EN] = reg_en;
      read_word[ND_SEQ_CTRL_LAST_LSB+:STAGE_W] = reg_last;
    end else if (bus_offset == ND_REG_SEQ_STATUS[7:0] || bus_offset == ND_REG_SEQ_DONE_TIME_LO[7:0]
        || bus_offset == ND_REG_SEQ_DONE_TIME_HI[7:0]) begin
      read_modelled = 1'b0;
    end
  end

  always_comb begin
    if (!init) begin
      as_hit : assert (seq_rb_hit == (bus_sel && !refused));
      as_read : assert (!(bus_read && read_modelled) || seq_rb_rdata == read_word);
      as_quiet_bus : assert (bus_read || seq_rb_rdata == '0);
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (!init) begin
      cv_stage0 : cover (model_complete && model_stage == 2'd0);
      cv_stage1 : cover (model_complete && model_stage == 2'd1);
      cv_stage2 : cover (model_complete && model_stage == 2'd2);
      cv_stage3 : cover (model_complete && model_stage == 2'd3);
      cv_stop : cover (seq_stop);
      cv_halt : cover (seq_halt);
      cv_irq : cover (seq_irq);
      cv_trace : cover (seq_trace);
      cv_restart : cover (model_restart && model_count != '0);
      cv_timeout : cover (model_timeout && model_stage == 2'd2 && rc_stopped == 1'b0);
      cv_refused : cover (refused && bus_ctrl);
      cv_done : cover (seq_done_set && reg_last == 2'd3);
    end
  end
`endif

endmodule
