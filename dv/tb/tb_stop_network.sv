// Bench for nd_stop_network with a cycle model of the merge and fan-out rules
`timescale 1ns / 1ps

module tb_stop_network;

  `include "nd_defs.vh"

  localparam int NP = 16;
  localparam int NC = 4;
  localparam int WATCHDOG = 100000;
  localparam real PERIOD = 10.416;

  // Number of the last rising edge, free of process order at the edge
  function automatic int edge_now();
    return int'($floor(($realtime - 5.208) / PERIOD + 0.01));
  endfunction

  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  logic dbg_rst_raw_n;
  logic dbg_rst_late = 1'b0;
  wire dbg_rst_n, dbg_rst_n_clk, dbg_rst_n_clk_next, dbg_rst_mismatch;
  logic [NP-1:0] ev_trig_stop, ev_trig_halt, ev_trig_irq, ev_trig_trace;
  logic [NP*4-1:0] ev_seq_event = '0;
  logic [NC-1:0] halt_in;
  logic dbg_req;
  logic dbg_en;
  logic [ND_TIME_W-1:0] ts_time;
  logic [NP-1:0] sh_stopped, sh_settled, sh_quiescent, sh_step_pending;
  wire [NP-1:0] rc_stop, rc_continue, rc_step, rc_port_en;
  wire [NC-1:0] halt_req;
  wire irq, trace_trigger;
  logic rb_valid, rb_write;
  logic [15:0] rb_addr;
  logic [31:0] rb_wdata;
  logic [3:0] rb_wstrb;
  wire rb_hit;
  wire [31:0] rb_rdata;

  nd_tb_dbg_reset u_dbg_reset (
      .clk           (clk),
      .rst_n_in      (dbg_rst_raw_n),
      .late          (dbg_rst_late),
      .rst_n         (dbg_rst_n),
      .rst_n_clk     (dbg_rst_n_clk),
      .rst_n_clk_next(dbg_rst_n_clk_next),
      .mismatch      (dbg_rst_mismatch)
  );

  nd_stop_network #(
      .NUM_PORTS   (NP),
      .NUM_CLUSTERS(NC)
  ) u_dut (
      .clk            (clk),
      .dbg_rst_n      (dbg_rst_n),
      .dbg_rst_n_clk  (dbg_rst_n_clk),
      .ev_trig_stop   (ev_trig_stop),
      .ev_trig_halt   (ev_trig_halt),
      .ev_trig_irq    (ev_trig_irq),
      .ev_trig_trace  (ev_trig_trace),
      .ev_seq_event   (ev_seq_event),
      .halt_in        (halt_in),
      .dbg_req        (dbg_req),
      .dbg_en         (dbg_en),
      .ts_time        (ts_time),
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
      .rb_secure      (1'b0),
      .rb_hit         (rb_hit),
      .rb_rdata       (rb_rdata)
  );

`include "nd_tb_stop_common.svh"

  int stops_seen, continues_seen, steps_seen, halts_seen, traces_seen;

  // ---------------------------------------------------------------------
  // Model. Index k is the cycle that ends at rising edge k.
  bit [NP-1:0] m_port_en, m_step_mask;
  bit [NC+1:0] m_src_en;
  bit [NC-1:0] m_halt_on_stop, m_halt_on_trig, m_halt_req;
  bit [ND_RC_IRQ_W-1:0] m_irq_en, m_irq_status;
  bit m_trace_fired, m_stopped;
  bit [ND_STOP_SRC_W-1:0] m_stop_src;
  bit [47:0] m_stop_time;
  bit [15:0] m_time_hi;
  bit m_irq;

  // Decisions of each merge cycle
  bit d_stop[int], d_cont[int], d_step[int], d_halt[int], d_trace[int];
  bit [NP-1:0] e_port_en[int], e_step_mask[int];
  bit e_dbg_en[int];
  bit record_time_at[int];

  // Commands written in cycle k reach the merge in cycle k+1
  bit c_stop[int], c_cont[int], c_step[int];

  // Synchronized view of the asynchronous pins
  bit [NC:0] pin_sampled[int];

  // Sequencer registers as the bus writes them
  localparam int NS = ND_SEQ_STAGES;
  bit m_seq_en;
  bit [ND_SEQ_STAGE_W-1:0] m_seq_last;
  bit [ND_SEQ_LINES-1:0] m_seq_mask[NS];
  bit [ND_SEQ_COUNT_W-1:0] m_seq_count[NS];
  bit [ND_SEQ_TIMEOUT_W-1:0] m_seq_timeout[NS];
  bit [ND_ACT_W-1:0] m_seq_action[NS];
  bit m_seq_restart[NS];

  // Sequencer state
  bit [ND_SEQ_STAGE_W-1:0] m_seq_stage;
  bit [ND_SEQ_COUNT_W-1:0] m_seq_events;
  bit [ND_SEQ_TIMEOUT_W-1:0] m_seq_timer;
  bit m_seq_done;
  bit [ND_TIME_W-1:0] m_seq_done_time;
  int seq_arm_cycle = -1;

  // Time of each cycle, and the sequencer cases reached
  bit [ND_TIME_W-1:0] time_of[int];
  int seq_completes, seq_dones, seq_restarts, seq_timeouts, seq_refused, seq_arms;
  int seq_frozen_cycles, seq_stops, seq_halt_events, seq_pin_events;

  typedef struct {
    bit write;
    bit [15:0] addr;
    bit [31:0] rdata;
    bit hit;
  } read_t;
  read_t read_q[$];

  // Answer to the bus access of this cycle
  function automatic void queue_answer(bit write, bit [31:0] rdata, bit hit);
    read_t r;
    r.write = write;
    r.addr  = rb_addr;
    r.rdata = rdata;
    r.hit   = hit;
    read_q.push_back(r);
  endfunction

  // State on the reset pin net, cleared at the fall
  function automatic void model_reset();
    m_src_en = '1;
    m_trace_fired = 0;
    m_stopped = 0;
    m_stop_src = '0;
    m_stop_time = '0;
    m_time_hi = '0;
  endfunction

  // State that runs on at edges 0 and 1 and is cleared at edge 2
  function automatic void model_clear();
    m_port_en = '1;
    m_step_mask = '1;
    m_halt_on_stop = '0;
    m_halt_on_trig = '1;
    m_irq_en = '0;
    m_irq_status = '0;
    m_halt_req = '0;
    m_irq = 0;
    model_seq_clear();
  endfunction

  function automatic bit [31:0] model_read(bit [15:0] a, int k);
    case (a)
      ND_REG_RC_PORT_EN: return 32'(m_port_en);
      ND_REG_RC_STEP_MASK: return 32'(m_step_mask);
      ND_REG_RC_SRC_EN: return 32'(m_src_en);
      ND_REG_RC_HALT_CTRL: return {20'd0, m_halt_on_trig, 4'd0, m_halt_on_stop};
      ND_REG_RC_STATUS:
      return {
        27'd0,
        m_trace_fired,
        m_irq,
        &(sh_settled | ~m_port_en),
        &(sh_stopped | ~m_port_en),
        m_stopped
      };
      ND_REG_RC_STOP_SRC: return 32'(m_stop_src);
      ND_REG_RC_STOP_TIME_LO: return m_stop_time[31:0];
      ND_REG_RC_STOP_TIME_HI: return 32'(m_stop_time[47:32]);
      ND_REG_RC_STOPPED: return 32'(sh_stopped);
      ND_REG_RC_SETTLED: return 32'(sh_settled);
      ND_REG_RC_STEP_PENDING: return 32'(sh_step_pending);
      ND_REG_RC_QUIESCENT: return 32'(sh_quiescent);
      ND_REG_RC_IRQ_STATUS: return 32'(m_irq_status);
      ND_REG_RC_IRQ_EN: return 32'(m_irq_en);
      ND_REG_TIME_LO: return ts_time[31:0];
      ND_REG_TIME_HI: return 32'(m_time_hi);
      default: return 0;
    endcase
  endfunction

  function automatic void model_seq_clear();
    m_seq_en = 0;
    m_seq_last = '0;
    for (int s = 0; s < NS; s++) begin
      m_seq_mask[s] = '0;
      m_seq_count[s] = '0;
      m_seq_timeout[s] = '0;
      m_seq_action[s] = '0;
      m_seq_restart[s] = 0;
    end
    m_seq_stage = '0;
    m_seq_events = '0;
    m_seq_timer = '0;
    m_seq_done = 0;
    m_seq_done_time = '0;
    seq_arm_cycle = -1;
  endfunction

  function automatic bit seq_stage_offset(bit [15:0] a);
    return a >= ND_REG_SEQ_STAGE_BASE && a < ND_REG_SEQ_STAGE_BASE + NS * ND_REG_SEQ_STAGE_STRIDE;
  endfunction

  function automatic bit [31:0] model_seq_read(bit [15:0] a);
    if (seq_stage_offset(a)) begin
      int s = (a - ND_REG_SEQ_STAGE_BASE) / ND_REG_SEQ_STAGE_STRIDE;
      case (16'((a - ND_REG_SEQ_STAGE_BASE) % ND_REG_SEQ_STAGE_STRIDE))
        ND_REG_SEQ_MASK_LO: return m_seq_mask[s][31:0];
        ND_REG_SEQ_MASK_HI: return m_seq_mask[s][63:32];
        ND_REG_SEQ_MASK_EXT: return 32'(m_seq_mask[s][ND_SEQ_LINES-1:ND_SEQ_PORT_LINES]);
        ND_REG_SEQ_COUNT: return 32'(m_seq_count[s]);
        ND_REG_SEQ_TIMEOUT: return m_seq_timeout[s];
        ND_REG_SEQ_ACTION:
        return 32'(m_seq_action[s]) | (32'(m_seq_restart[s]) << ND_SEQ_ACTION_RESTART);
        default: return 0;
      endcase
    end
    case (a)
      ND_REG_SEQ_CTRL: return (32'(m_seq_last) << ND_SEQ_CTRL_LAST_LSB) | 32'(m_seq_en);
      ND_REG_SEQ_STATUS:
      // Once done, STAGE reads LAST and COUNT reads 0
      return m_seq_done ? (32'(m_seq_last) | (32'd1 << ND_SEQ_STATUS_DONE)) :
          ((32'(m_seq_events) << ND_SEQ_STATUS_COUNT_LSB) | 32'(m_seq_stage));
      ND_REG_SEQ_DONE_TIME_LO: return m_seq_done_time[31:0];
      ND_REG_SEQ_DONE_TIME_HI: return 32'(m_seq_done_time[47:32]);
      default: return 0;
    endcase
  endfunction

  // Register write of cycle k, answered with a hit unless refused
  function automatic bit model_seq_write(int k, bit [15:0] a, bit [31:0] lanes, bit [31:0] wbits);
    if (a == ND_REG_SEQ_CTRL) begin
      bit [ND_SEQ_STAGE_W-1:0] last = (m_seq_last & ~lanes[ND_SEQ_CTRL_LAST_LSB+:ND_SEQ_STAGE_W]) |
          wbits[ND_SEQ_CTRL_LAST_LSB+:ND_SEQ_STAGE_W];
      bit en = (m_seq_en & ~lanes[ND_SEQ_CTRL_EN]) | wbits[ND_SEQ_CTRL_EN];
      bit arm = wbits[ND_SEQ_CTRL_ARM];
      if (m_seq_en && last != m_seq_last) begin
        seq_refused++;
        return 0;
      end
      if (en && (!m_seq_en || arm)) seq_arm_cycle = k + 1;
      m_seq_en = en;
      m_seq_last = last;
      return 1;
    end
    if (!seq_stage_offset(a)) return 1;
    if (m_seq_en) begin
      seq_refused++;
      return 0;
    end
    begin
      int s = (a - ND_REG_SEQ_STAGE_BASE) / ND_REG_SEQ_STAGE_STRIDE;
      case (16'((a - ND_REG_SEQ_STAGE_BASE) % ND_REG_SEQ_STAGE_STRIDE))
        ND_REG_SEQ_MASK_LO: m_seq_mask[s][31:0] = (m_seq_mask[s][31:0] & ~lanes) | wbits;
        ND_REG_SEQ_MASK_HI: m_seq_mask[s][63:32] = (m_seq_mask[s][63:32] & ~lanes) | wbits;
        ND_REG_SEQ_MASK_EXT:
        m_seq_mask[s][ND_SEQ_LINES-1:ND_SEQ_PORT_LINES] =
            (m_seq_mask[s][ND_SEQ_LINES-1:ND_SEQ_PORT_LINES] & ~lanes[4:0]) | wbits[4:0];
        ND_REG_SEQ_COUNT: m_seq_count[s] = (m_seq_count[s] & ~lanes[15:0]) | wbits[15:0];
        ND_REG_SEQ_TIMEOUT: m_seq_timeout[s] = (m_seq_timeout[s] & ~lanes) | wbits;
        ND_REG_SEQ_ACTION: begin
          m_seq_action[s] = (m_seq_action[s] & ~lanes[ND_ACT_W-1:0]) | wbits[ND_ACT_W-1:0];
          m_seq_restart[s] = (m_seq_restart[s] & ~lanes[ND_SEQ_ACTION_RESTART]) |
              wbits[ND_SEQ_ACTION_RESTART];
        end
        default: ;
      endcase
    end
    return 1;
  endfunction

  // One cycle of the sequencer. Returns the actions it drives into this merge cycle.
  bit seq_done_now;

  function automatic bit [ND_ACT_W-1:0] model_seq_cycle(int k, bit [ND_SEQ_LINES-1:0] lines,
                                                        bit stopped);
    bit [ND_ACT_W-1:0] actions = '0;
    bit arming = k == seq_arm_cycle;
    seq_done_now = 0;
    if (m_seq_en && dbg_en && !m_seq_done && !arming) begin
      int s = m_seq_stage;
      int need = m_seq_count[s] == 0 ? 1 : m_seq_count[s];
      bit event_now = |(lines & m_seq_mask[s]);
      bit restart_now = s != 0 && m_seq_restart[s] && |(lines & m_seq_mask[s-1]);
      bit timeout_now = s != 0 && m_seq_timeout[s] != 0 && !stopped &&
          33'(m_seq_timer) + 1 == 33'(m_seq_timeout[s]);
      if (stopped && s != 0 && m_seq_timeout[s] != 0) seq_frozen_cycles++;
      if (|(lines[ND_SEQ_LINE_HALT+:NC] & m_seq_mask[s][ND_SEQ_LINE_HALT+:NC])) seq_halt_events++;
      if (lines[ND_SEQ_LINE_PIN] && m_seq_mask[s][ND_SEQ_LINE_PIN]) seq_pin_events++;
      if (event_now && int'(m_seq_events) + 1 >= need) begin
        seq_completes++;
        actions = m_seq_action[s];
        if (s == m_seq_last) begin
          m_seq_done = 1;
          m_seq_done_time = ts_time + 2;
          seq_done_now = 1;
          seq_dones++;
        end else begin
          m_seq_stage = m_seq_stage + 1;
        end
        m_seq_events = '0;
        m_seq_timer = '0;
      end else if (restart_now) begin
        seq_restarts++;
        m_seq_events = '0;
        m_seq_timer = '0;
      end else if (timeout_now) begin
        seq_timeouts++;
        m_seq_stage = '0;
        m_seq_events = '0;
        m_seq_timer = '0;
      end else begin
        if (event_now) m_seq_events = m_seq_events + 1;
        if (!stopped) m_seq_timer = m_seq_timer + 1;
      end
    end
    if (arming) begin
      seq_arms++;
      m_seq_done = 0;
    end
    // dbg_en low sends an enabled sequencer back to stage 0 and leaves a disabled one alone
    if (arming || (!dbg_en && m_seq_en)) begin
      m_seq_stage = '0;
      m_seq_events = '0;
      m_seq_timer = '0;
    end
    return actions;
  endfunction

  bit [NP-1:0] exp_stop, exp_cont, exp_step;
  bit [NP-1:0] seen_stop[int];
  bit exp_trace;
  bit fan_loads[int];
  int edges_low;
  int pulses_in_reset, halts_in_reset, irqs_in_reset;

  always @(posedge clk) begin
    bit [NP-1:0] trig_stop;
    bit [NC-1:0] halt_rise;
    bit [ND_SEQ_LINES-1:0] lines;
    bit [ND_ACT_W-1:0] seq_act;
    bit pin_rise, stop, cont, step, trig_en, first_stop, clk_before, stopped_before;
    int k;

    cycle++;
    k = cycle;
    clk_before = dbg_rst_n_clk;
    if ($test$plusargs("trace"))
      $display(
          "c%0d rst=%b/%b trig=%h rbv=%b a=%h w=%b stop=%h pen=%h mpen=%h den=%b halt=%h irq=%b seq=%b/%0d/%0d/%0d/%b lines=%h pins=%b",
          cycle,
          dbg_rst_n,
          dbg_rst_n_clk,
          ev_trig_stop,
          rb_valid,
          rb_addr,
          rb_write,
          rc_stop,
          rc_port_en,
          m_port_en,
          dbg_en,
          halt_req,
          irq,
          m_seq_en,
          m_seq_stage,
          m_seq_events,
          m_seq_timer,
          m_seq_done,
          ev_seq_event,
          {dbg_req, halt_in}
      );
    if (cycle > WATCHDOG) fail("watchdog");
    if (dbg_rst_mismatch) fail("bench copy of the clocked reset net differs from nd_rst_sync");
    edges_low = dbg_rst_n ? 0 : edges_low + 1;

    // Outputs of this cycle against the decisions two cycles back, through the reset
    exp_stop = (d_stop.exists(k - 2) && d_stop[k-2] && e_dbg_en[k-1] && fan_loads[k-1]) ?
        e_port_en[k-1] : '0;
    exp_cont = (d_cont.exists(k - 2) && d_cont[k-2] && e_dbg_en[k-1] && fan_loads[k-1]) ?
        e_port_en[k-1] : '0;
    exp_step = (d_step.exists(k - 2) && d_step[k-2] && e_dbg_en[k-1] && fan_loads[k-1]) ?
        (e_port_en[k-1] & e_step_mask[k-1]) : '0;
    exp_trace = d_trace.exists(k - 1) && d_trace[k-1];
    if (rc_stop !== exp_stop) fail($sformatf("rc_stop %h expected %h", rc_stop, exp_stop));
    if (rc_continue !== exp_cont)
      fail($sformatf("rc_continue %h expected %h", rc_continue, exp_cont));
    if (rc_step !== exp_step) fail($sformatf("rc_step %h expected %h", rc_step, exp_step));
    if (rc_port_en !== m_port_en)
      fail($sformatf("rc_port_en %h expected %h", rc_port_en, m_port_en));
    if (trace_trigger !== exp_trace) fail($sformatf("trace_trigger %b expected %b", trace_trigger, exp_trace));
    if (halt_req !== m_halt_req) fail($sformatf("halt_req %b expected %b", halt_req, m_halt_req));
    if (irq !== m_irq) fail($sformatf("irq %b expected %b", irq, m_irq));
    if (|rc_stop) stops_seen++;
    seen_stop[k] = rc_stop;
    if (|rc_continue) continues_seen++;
    if (|rc_step) steps_seen++;
    if (|halt_req) halts_seen++;
    if (trace_trigger) traces_seen++;

    // cycles 0 and 1 of a debug reset
    if (edges_low == 2 || edges_low == 3) begin
      if (|{rc_stop, rc_continue, rc_step, trace_trigger}) pulses_in_reset++;
      if (|halt_req) halts_in_reset++;
      if (irq) irqs_in_reset++;
    end

    if (!dbg_rst_n) begin
      model_reset();
      read_q.delete();
    end

    // Register read of this cycle sees the state of this cycle. The answer is on the pin net.
    if (dbg_rst_n && rb_valid && rb_addr[15:8] == 8'h01) begin
      queue_answer(rb_write, rb_write ? 0 : model_read(rb_addr, k), 1);
      if (!rb_write && rb_addr == ND_REG_TIME_LO) m_time_hi = ts_time[47:32];
    end
    if (dbg_rst_n && rb_valid && rb_addr[15:8] == ND_REGION_SEQ[15:8] && !rb_write)
      queue_answer(0, model_seq_read(rb_addr), 1);
    time_of[k] = ts_time;

    // Stop time is the first cycle the shells see the stop
    if (dbg_rst_n && record_time_at.exists(k) && record_time_at[k] && ts_time !== m_stop_time)
      fail($sformatf("stop recorded for time %0d, shells blocked at %0d", m_stop_time, ts_time));

    // Halt requests for the next cycle, from last cycle's decisions
    if (!dbg_en) m_halt_req = '0;
    else begin
      if (d_cont.exists(k - 1) && d_cont[k-1]) m_halt_req = '0;
      if (d_stop.exists(k - 1) && d_stop[k-1]) m_halt_req |= m_halt_on_stop;
      if (d_halt.exists(k - 1) && d_halt[k-1]) m_halt_req |= m_halt_on_trig;
    end

    // Interrupt for the next cycle
    m_irq = dbg_en && |(m_irq_status & m_irq_en);

    // Merge decision of this cycle. Triggers, commands and the pin synchronizers are on the
    // pin net, so nothing new is merged from the fall.
    trig_en = dbg_rst_n && dbg_en && m_src_en[0];
    trig_stop = trig_en ? ev_trig_stop : '0;
    halt_rise = '0;
    pin_rise = 0;
    lines = '0;
    if (dbg_rst_n) begin
      pin_sampled[k] = {dbg_req, halt_in};
      lines[ND_SEQ_PORT_LINES-1:0] = ev_seq_event;
      if (pin_sampled.exists(k - 2) && pin_sampled.exists(k - 3)) begin
        // Halt and pin lines of the sequencer do not depend on RC_SRC_EN
        lines[ND_SEQ_LINE_HALT+:NC] = pin_sampled[k-2][NC-1:0] & ~pin_sampled[k-3][NC-1:0];
        lines[ND_SEQ_LINE_PIN] = pin_sampled[k-2][NC] & ~pin_sampled[k-3][NC];
        halt_rise = lines[ND_SEQ_LINE_HALT+:NC] & m_src_en[NC:1];
        pin_rise  = lines[ND_SEQ_LINE_PIN] & m_src_en[NC+1];
      end
    end else begin
      c_stop[k] = 0;
      c_cont[k] = 0;
      c_step[k] = 0;
    end

    // Sequencer, timer held from the cycle after a stop's merge to the continue's merge
    stopped_before = m_stopped;
    seq_act = model_seq_cycle(k, lines, stopped_before);
    if (seq_act[ND_ACT_STOP]) seq_stops++;

    stop = dbg_en && (|trig_stop || |halt_rise || pin_rise || (c_stop.exists(k) && c_stop[k]) ||
                      seq_act[ND_ACT_STOP]);
    cont = dbg_en && !stop && c_cont.exists(k) && c_cont[k];
    step = dbg_en && !stop && !(c_cont.exists(k) && c_cont[k]) && c_step.exists(k) && c_step[k];
    d_stop[k] = stop;
    d_cont[k] = cont;
    d_step[k] = step;
    d_halt[k] = (trig_en && |ev_trig_halt) || seq_act[ND_ACT_HALT];
    d_trace[k] = (trig_en && |ev_trig_trace) || seq_act[ND_ACT_TRACE];
    e_port_en[k] = m_port_en;
    e_step_mask[k] = m_step_mask;
    e_dbg_en[k] = dbg_en;
    fan_loads[k] = clk_before;
    first_stop = stop && !m_stopped;
    if (first_stop) begin
      m_stop_src = '0;
      m_stop_src[NP-1:0] = trig_stop;
      m_stop_src[ND_STOP_SRC_HALT_LSB+:NC] = halt_rise;
      m_stop_src[ND_STOP_SRC_PIN] = pin_rise;
      m_stop_src[ND_STOP_SRC_CMD] = c_stop.exists(k) && c_stop[k];
      m_stop_src[ND_STOP_SRC_SEQ] = seq_act[ND_ACT_STOP];
      m_stop_time = ts_time + 2;
      record_time_at[k+2] = 1;
      m_irq_status[ND_RC_IRQ_STOP] = 1;
    end
    if ((trig_en && |ev_trig_irq) || seq_act[ND_ACT_IRQ]) m_irq_status[ND_RC_IRQ_TRIG] = 1;
    if (seq_done_now) m_irq_status[ND_RC_IRQ_SEQ_DONE] = 1;
    if (d_trace[k]) m_trace_fired = 1;
    if (!dbg_en) m_stopped = 0;
    else if (stop) m_stopped = 1;
    else if (cont) m_stopped = 0;

    // Register access of this cycle
    if (dbg_rst_n && rb_valid && rb_addr[15:8] == 8'h01) begin
      bit [31:0] lanes, wbits;
      lanes = lanes_of(rb_wstrb);
      wbits = rb_wdata & lanes;
      if (rb_write) begin
        case (rb_addr)
          ND_REG_RC_CMD: begin
            c_stop[k+1] = wbits[0];
            c_cont[k+1] = wbits[1];
            c_step[k+1] = wbits[2];
          end
          ND_REG_RC_PORT_EN: m_port_en = (m_port_en & ~lanes[NP-1:0]) | wbits[NP-1:0];
          ND_REG_RC_STEP_MASK: m_step_mask = (m_step_mask & ~lanes[NP-1:0]) | wbits[NP-1:0];
          ND_REG_RC_SRC_EN: m_src_en = (m_src_en & ~lanes[NC+1:0]) | wbits[NC+1:0];
          ND_REG_RC_HALT_CTRL: begin
            m_halt_on_stop = (m_halt_on_stop & ~lanes[NC-1:0]) | wbits[NC-1:0];
            m_halt_on_trig = (m_halt_on_trig & ~lanes[8+:NC]) | wbits[8+:NC];
          end
          ND_REG_RC_IRQ_EN:
          m_irq_en = (m_irq_en & ~lanes[ND_RC_IRQ_W-1:0]) | wbits[ND_RC_IRQ_W-1:0];
          ND_REG_RC_IRQ_STATUS: begin
            // A new event in the same cycle wins
            if (wbits[ND_RC_IRQ_TRIG] && !((trig_en && |ev_trig_irq) || seq_act[ND_ACT_IRQ]))
              m_irq_status[ND_RC_IRQ_TRIG] = 0;
            if (wbits[ND_RC_IRQ_STOP] && !first_stop) m_irq_status[ND_RC_IRQ_STOP] = 0;
            if (wbits[ND_RC_IRQ_SEQ_DONE] && !seq_done_now) m_irq_status[ND_RC_IRQ_SEQ_DONE] = 0;
          end
          ND_REG_RC_STATUS: if (wbits[4] && !d_trace[k]) m_trace_fired = 0;
          default: ;
        endcase
      end
    end
    if (dbg_rst_n && rb_valid && rb_addr[15:8] == ND_REGION_SEQ[15:8] && rb_write) begin
      bit [31:0] lanes;
      lanes = lanes_of(rb_wstrb);
      queue_answer(1, 0, model_seq_write(k, rb_addr, lanes, rb_wdata & lanes));
    end

    // Logic that samples the clocked net clears at edges 2 to L+2
    if (!clk_before) begin
      model_clear();
      d_stop[k]  = 0;
      d_cont[k]  = 0;
      d_step[k]  = 0;
      d_halt[k]  = 0;
      d_trace[k] = 0;
    end
  end

  // Outputs change only at clock edges
  function automatic bit at_rising_edge();
    real phase = $realtime * 1000.0 - 5208.0;
    phase = phase - 10416.0 * $floor(phase / 10416.0 + 0.5);
    return phase > -0.5 && phase < 0.5;
  endfunction

  always @(rc_stop or rc_continue or rc_step or rc_port_en or halt_req or irq or trace_trigger)
    if (cycle > 2 && !at_rising_edge())
      fail($sformatf("network output changed between edges at %0t", $realtime));

  // Mid-cycle samples, kept while a test asks for them
  bit record_mid;
  bit [NP-1:0] mid_pulses[int], mid_port_en[int];
  bit [NC-1:0] mid_halt_req[int];
  bit mid_irq[int];

  always @(negedge clk)
    if (record_mid) begin
      mid_pulses[cycle] = rc_stop | rc_continue | rc_step | {NP{trace_trigger}};
      mid_port_en[cycle] = rc_port_en;
      mid_halt_req[cycle] = halt_req;
      mid_irq[cycle] = irq;
    end

  // ---------------------------------------------------------------------
  // Register bus master, entered just after a rising edge. One process drives every access, so
  // that the many call sites of the tests do not each get a copy of the bus sequence.
  bit last_hit;
  bit bus_pending = 0;
  bit bus_write;
  bit [15:0] bus_addr;
  bit [31:0] bus_wdata, bus_rdata;
  bit [3:0] bus_strb;

  // What the test itself expects, on top of the model's answer
  bit bus_test_answer = 0, bus_test_hit, bus_test_data = 0;
  bit [31:0] bus_test_value;

  task automatic rb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           output bit [31:0] rdata);
    bus_write = write;
    bus_addr = addr;
    bus_wdata = wdata;
    bus_strb = strb;
    bus_pending = 1;
    wait (!bus_pending);
    rdata = bus_rdata;
  endtask

  initial
    forever begin
      read_t r;
      wait (bus_pending);
      #1ps;
      rb_valid = 1;
      rb_write = bus_write;
      rb_addr  = bus_addr;
      rb_wdata = bus_wdata;
      rb_wstrb = bus_write ? bus_strb : 4'h0;
      @(posedge clk);
      #1ps;
      rb_valid = 0;
      @(posedge clk);
      @(posedge clk);
      if (read_q.size() == 0) fail("bus model lost an access");
      r = read_q.pop_front();
      last_hit = rb_hit;
      if (rb_hit !== r.hit)
        fail($sformatf("%s %h hit %b expected %b", bus_write ? "write" : "read", bus_addr, rb_hit,
                       r.hit));
      bus_rdata = rb_rdata;
      if (!bus_write && bus_rdata !== r.rdata)
        fail($sformatf("read %h = %h expected %h", bus_addr, bus_rdata, r.rdata));
      if (bus_write && bus_rdata !== 0) fail("write returned data");
      if (bus_test_answer && rb_hit !== bus_test_hit)
        fail($sformatf("%s %h = %h strobes %b: hit %b, the test expected %b",
                       bus_write ? "write" : "read", bus_addr, bus_wdata, bus_strb, rb_hit,
                       bus_test_hit));
      if (bus_test_data && bus_rdata !== bus_test_value)
        fail($sformatf("read %h = %h, the test expected %h", bus_addr, bus_rdata, bus_test_value));
      bus_test_answer = 0;
      bus_test_data = 0;
      bus_pending = 0;
    end

  task automatic rb_write_reg(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] d;
    rb_access(1, addr, data, strb, d);
  endtask

  task automatic rb_read_reg(bit [15:0] addr, output bit [31:0] d);
    rb_access(0, addr, 0, 0, d);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void clear_triggers();
    ev_trig_stop  = '0;
    ev_trig_halt  = '0;
    ev_trig_irq   = '0;
    ev_trig_trace = '0;
  endfunction

  // Random ports with a chance of below in range + 1, else none
  function automatic bit [NP-1:0] random_pulse(int range, int below = 1);
    return ($urandom_range(0, range) < below) ? 16'($urandom) : '0;
  endfunction

  // Cluster halt input c, or dbg_req for c = NC
  function automatic void raise_pin(int c);
    if (c == NC) dbg_req = 1'b1;
    else halt_in[c] = 1'b1;
  endfunction

  function automatic void drop_pins();
    dbg_req = 1'b0;
    halt_in = '0;
  endfunction

  function automatic void randomize_shells();
    sh_stopped = $urandom;
    sh_settled = $urandom;
    sh_quiescent = $urandom;
    sh_step_pending = $urandom;
  endfunction

  // Trigger flops of the event units, one-cycle pulses
  task automatic pulse_triggers(bit [NP-1:0] stop_mask, bit [NP-1:0] halt_mask = '0,
                                bit [NP-1:0] irq_mask = '0, bit [NP-1:0] trace_mask = '0,
                                bit [NP*4-1:0] seq_lines = '0);
    #1ps;
    ev_trig_stop  = stop_mask;
    ev_trig_halt  = halt_mask;
    ev_trig_irq   = irq_mask;
    ev_trig_trace = trace_mask;
    ev_seq_event  = seq_lines;
    @(posedge clk);
    #1ps;
    clear_triggers();
    ev_seq_event = '0;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  task automatic check_src(bit [ND_STOP_SRC_W-1:0] expect_src);
    bit [31:0] d;
    rb_read_reg(ND_REG_RC_STOP_SRC, d);
    if (d !== 32'(expect_src)) fail($sformatf("RC_STOP_SRC %h expected %h", d, expect_src));
    rb_read_reg(ND_REG_RC_STOP_TIME_LO, d);
    rb_read_reg(ND_REG_RC_STOP_TIME_HI, d);
  endtask

  task automatic do_continue();
    rb_write_reg(ND_REG_RC_CMD, 32'h2);
    wait_cycles(3);
  endtask

  task automatic test_latency();
    for (int i = 0; i < 60; i++) begin
      bit [NP-1:0] mask = '0;
      int sent_at;
      mask[$urandom_range(0, NP-1)] = 1'b1;
      if (i % 4 == 0) rb_write_reg(ND_REG_RC_PORT_EN, $urandom);
      if (i % 7 == 0) rb_write_reg(ND_REG_RC_PORT_EN, 32'hFFFF);
      wait_cycles($urandom_range(0, 3));
      sent_at = edge_now();
      pulse_triggers(mask);
      // rc_stop exactly two cycles after the trigger flop
      while (rc_stop == '0 && edge_now() < sent_at + 6) @(posedge clk);
      if (m_port_en != 0 && edge_now() - sent_at != 3)
        fail($sformatf("stop seen %0d edges after the trigger", edge_now() - sent_at));
      wait_cycles(2);
      check_src({6'd0, mask});
      do_continue();
    end
  endtask

  task automatic test_two_triggers();
    for (int i = 0; i < 30; i++) begin
      bit [NP-1:0] mask = 16'($urandom) | 16'(1 << $urandom_range(0, 15));
      bit cmd = i % 3 == 0;
      if (cmd) begin
        // Command written so that it merges in the same cycle as the triggers
        fork
          rb_write_reg(ND_REG_RC_CMD, 32'h1);
          begin
            @(posedge clk);
            pulse_triggers(mask);
          end
        join
      end else begin
        pulse_triggers(mask);
      end
      wait_cycles(3);
      check_src({cmd, 5'd0, mask});
      // A later trigger while stopped is not recorded
      pulse_triggers(~mask);
      wait_cycles(3);
      check_src({cmd, 5'd0, mask});
      do_continue();
    end
  endtask

  task automatic test_stop_continue();
    for (int i = 0; i < 30; i++) begin
      case (i % 3)
        0: begin
          // Trigger and continue command in one merge cycle
          fork
            rb_write_reg(ND_REG_RC_CMD, 32'h2);
            begin
              @(posedge clk);
              pulse_triggers(16'h1 << (i % NP));
            end
          join
        end
        1: rb_write_reg(ND_REG_RC_CMD, 32'h7);
        default: begin
          fork
            rb_write_reg(ND_REG_RC_CMD, 32'h4);
            begin
              @(posedge clk);
              pulse_triggers(16'h8000);
            end
          join
        end
      endcase
      wait_cycles(3);
      if (!m_stopped) fail("stop lost against continue");
      do_continue();
      rb_write_reg(ND_REG_RC_CMD, 32'h6);
      wait_cycles(3);
    end
    if (stops_seen < 30) fail("too few stops delivered");
  endtask

  task automatic test_halt_pin();
    rb_write_reg(ND_REG_RC_HALT_CTRL, 32'h0000_0A05);
    for (int i = 0; i < 40; i++) begin
      int which = $urandom_range(0, NC);
      if (i % 10 == 5) rb_write_reg(ND_REG_RC_SRC_EN, $urandom);
      if (i % 10 == 9) rb_write_reg(ND_REG_RC_SRC_EN, 32'h3F);
      #($urandom_range(1, 10400) * 1ps);
      raise_pin(which);
      wait_cycles($urandom_range(5, 8));
      #($urandom_range(1, 10400) * 1ps);
      drop_pins();
      wait_cycles(4);
      if (i % 4 == 0) pulse_triggers('0, 16'h1 << $urandom_range(0, NP - 1));
      wait_cycles(3);
      check_src(m_stop_src);
      do_continue();
    end
    if (halts_seen == 0) fail("no halt request seen");
  endtask

  task automatic test_step_mask();
    rb_write_reg(ND_REG_RC_CMD, 32'h1);
    for (int i = 0; i < 40; i++) begin
      rb_write_reg(ND_REG_RC_STEP_MASK, $urandom);
      if (i % 5 == 0) rb_write_reg(ND_REG_RC_PORT_EN, $urandom);
      rb_write_reg(ND_REG_RC_CMD, 32'h4);
      wait_cycles($urandom_range(0, 3));
    end
    if (steps_seen < 30) fail("too few steps delivered");
  endtask

  task automatic test_irq();
    bit [31:0] d;
    rb_write_reg(ND_REG_RC_IRQ_EN, 32'h3);
    for (int i = 0; i < 30; i++) begin
      if (i % 2) pulse_triggers('0, '0, 16'h1 << (i % NP), 16'h1 << ((i + 3) % NP));
      else pulse_triggers(16'h1 << (i % NP));
      wait_cycles(3);
      rb_read_reg(ND_REG_RC_IRQ_STATUS, d);
      rb_read_reg(ND_REG_RC_STATUS, d);
      if (!irq) fail("irq not raised");
      if (i % 3 == 0) rb_write_reg(ND_REG_RC_IRQ_EN, 32'h1);
      rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h3);
      rb_write_reg(ND_REG_RC_STATUS, 32'h10);
      // Clear and a new event in the same cycle
      fork
        rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h1);
        pulse_triggers('0, '0, 16'h1);
      join
      wait_cycles(2);
      rb_write_reg(ND_REG_RC_IRQ_EN, 32'h3);
      do_continue();
      rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h3);
      wait_cycles(2);
      if (irq) fail("irq stays after clear");
    end
  endtask

  task automatic test_time();
    bit [31:0] d;
    for (int i = 0; i < 20; i++) begin
      rb_read_reg(ND_REG_TIME_LO, d);
      rb_read_reg(ND_REG_TIME_HI, d);
      wait_cycles($urandom_range(0, 20));
    end
  endtask

  // Last cycle of time 0 after the first reset (cycle L+2)
  int time_zero_cycle;

  task automatic test_time_hi_first();
    bit [31:0] lo, hi;
    int read_edge;
    // Nothing captured yet, so TIME_HI still holds its reset value
    rb_read_reg(ND_REG_TIME_HI, hi);
    if (hi !== 32'd0) fail($sformatf("TIME_HI before any TIME_LO read %h expected 0", hi));
    rb_read_reg(ND_REG_TIME_HI, hi);
    if (hi !== 32'd0) fail($sformatf("second TIME_HI before any TIME_LO read %h expected 0", hi));
    for (int i = 0; i < 10; i++) begin
      wait_cycles($urandom_range(0, 40));
      read_edge = edge_now();
      rb_read_reg(ND_REG_TIME_LO, lo);
      if (lo !== 32'(read_edge - time_zero_cycle))
        fail($sformatf("TIME_LO %0d expected %0d", lo, read_edge - time_zero_cycle));
      rb_read_reg(ND_REG_TIME_HI, hi);
      if (hi !== 32'd0) fail($sformatf("TIME_HI %h expected 0", hi));
    end
  endtask

  task automatic test_random(int count);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          bit [31:0] d;
          bit [15:0] regs[] = '{
              ND_REG_RC_CMD,
              ND_REG_RC_CMD,
              ND_REG_RC_CMD,
              ND_REG_RC_PORT_EN,
              ND_REG_RC_STEP_MASK,
              ND_REG_RC_SRC_EN,
              ND_REG_RC_HALT_CTRL,
              ND_REG_RC_STATUS,
              ND_REG_RC_STOP_SRC,
              ND_REG_RC_STOP_TIME_LO,
              ND_REG_RC_STOPPED,
              ND_REG_RC_SETTLED,
              ND_REG_RC_STEP_PENDING,
              ND_REG_RC_IRQ_STATUS,
              ND_REG_RC_IRQ_EN,
              ND_REG_TIME_LO,
              ND_REG_TIME_HI,
              ND_REG_RC_QUIESCENT,
              16'h0150
          };
          bit [15:0] a = regs[$urandom_range(0, regs.size()-1)];
          rb_access($urandom_range(0, 1), a, $urandom, 4'($urandom), d);
          wait_cycles($urandom_range(0, 4));
        end
      end
      begin
        for (int i = 0; i < count * 3; i++) begin
          int r = $urandom_range(0, 9);
          #1ps;
          ev_trig_stop  = (r == 0) ? 16'($urandom) : '0;
          ev_trig_halt  = (r == 1) ? 16'($urandom) : '0;
          ev_trig_irq   = (r == 2) ? 16'($urandom) : '0;
          ev_trig_trace = (r == 3) ? 16'($urandom) : '0;
          if (r == 4) dbg_en = $urandom_range(0, 7) != 0;
          randomize_shells();
          @(posedge clk);
        end
        #1ps;
        clear_triggers();
        dbg_en = 1;
      end
      begin
        for (int i = 0; i < count / 4; i++) begin
          #($urandom_range(1, 200000) * 1ps);
          if ($urandom_range(0, 1)) dbg_req = !dbg_req;
          else halt_in[$urandom_range(0, NC-1)] = $urandom;
        end
      end
    join
    if (stops_seen < 10 || continues_seen < 5) fail("random run delivered too little");
  endtask

  task automatic test_dbg_en_low();
    #1ps dbg_en = 0;
    for (int i = 0; i < 20; i++) begin
      pulse_triggers('1, '1, '1, '1);
      rb_write_reg(ND_REG_RC_CMD, 32'h1 << (i % 3));
      wait_cycles(3);
    end
    if (stops_seen || continues_seen || steps_seen) fail("pulse delivered with dbg_en low");
    #1ps dbg_en = 1;
    pulse_triggers('1, '1);
    wait_cycles(2);
    // Stop released when debug is withdrawn
    #1ps dbg_en = 0;
    wait_cycles(4);
    if (m_stopped || halt_req) fail("stop state kept with dbg_en low");
    #1ps dbg_en = 1;
    wait_cycles(3);
  endtask

  // Stop, continue or step command, driven on the bus without the bus master
  function automatic void drive_random_command(bit valid);
    rb_valid = valid;
    rb_write = 1;
    rb_addr  = ND_REG_RC_CMD;
    rb_wdata = 32'h1 << $urandom_range(0, 2);
    rb_wstrb = 4'hF;
  endfunction

  // Debug reset fall, with the trigger flops of the event units cleared
  function automatic void reset_fall(bit late);
    dbg_rst_late = late;
    dbg_rst_raw_n = 0;
    clear_triggers();
  endfunction

  // Debug resets that fall and rise just before or just after a clock edge while triggers and
  // commands are on their way to the shells. At the fall the bench clears the trigger flops,
  // which belong to the event units. dbg_en falls with the clocked net.
  task automatic test_dbg_reset_edge(int count);
    real offsets[5] = '{0.002, 0.01, 0.1, 1.0, 5.0};
    int late_count = 0;
    pulses_in_reset = 0;
    for (int i = 0; i < count; i++) begin
      bit stop_drive = 0;
      int lead = $urandom_range(0, 4);
      int length = $urandom_range(1, 5);
      real fall_offset = offsets[$urandom_range(0, 4)];
      real rise_offset = offsets[$urandom_range(0, 4)];
      bit fall_late = $urandom_range(0, 1);
      bit rise_late = $urandom_range(0, 1);
      bit late = fall_late && fall_offset < 0.5 && $urandom_range(0, 2) == 0;

      rb_write_reg(ND_REG_RC_PORT_EN, $urandom);
      rb_write_reg(ND_REG_RC_STEP_MASK, $urandom);
      rb_write_reg(ND_REG_RC_HALT_CTRL, $urandom);
      rb_write_reg(ND_REG_RC_IRQ_EN, 32'h3);
      if ($urandom_range(0, 1)) begin
        pulse_triggers(16'h1);
        wait_cycles(3);
      end

      // a command write and random triggers up to the fall
      #1ps;
      drive_random_command(1);
      fork
        begin
          @(posedge clk);
          #1ps;
          rb_valid = 0;
          while (!stop_drive) begin
            ev_trig_stop  = random_pulse(3);
            ev_trig_halt  = random_pulse(3);
            ev_trig_irq   = random_pulse(3);
            ev_trig_trace = random_pulse(3);
            @(posedge clk);
            #1ps;
          end
        end
      join_none
      repeat (lead + 1) @(posedge clk);
      if (fall_late) #(PERIOD - fall_offset);
      else #(fall_offset);
      stop_drive = 1;
      reset_fall(late);
      late_count += late;

      fork
        begin
          @(posedge clk);
          #1ps dbg_rst_late = 0;
        end
      join_none

      // release just before or just after an edge
      @(posedge clk);
      repeat (length - 1) @(posedge clk);
      if (rise_late) #(PERIOD - rise_offset);
      else #(rise_offset);
      dbg_rst_raw_n = 1;
      wait_cycles(5);
      #1ps dbg_en = 1;
      @(posedge clk);
    end
    $display("debug resets %0d, late at edge 0 %0d, cycles 0 and 1 with a pulse %0d", count,
             late_count, pulses_in_reset);
    if (pulses_in_reset < count / 4)
      fail($sformatf("a pulse in cycle 0 or 1 in only %0d of %0d resets", pulses_in_reset, count));
    if (late_count == 0) fail("no fall resolved late at edge 0");
  endtask

  // Debug resets with halt requests, the interrupt and the port masks set, and with triggers and
  // a command reaching the merge up to the fall. The fall comes at points across cycle -1.
  task automatic test_dbg_reset_hold(int rounds);
    real offsets[8] = '{0.001, 0.1, 1.0, 2.6, 5.2, 7.8, 10.3, 10.414};
    int late_rounds = 0, irq_held = 0, halt_set = 0, halt_held = 0;
    pulses_in_reset = 0;
    for (int round = 0; round < rounds; round++) begin
      real fall_offset = offsets[$urandom_range(0, 7)];
      bit late = fall_offset > 10.0 && $urandom_range(0, 1);
      int length = $urandom_range(1, 6);
      int command_cycle = -int'($urandom_range(2, 4));
      int fall_cycle, first_clear;
      bit [NP-1:0] port_en = 16'($urandom) | 16'h1;
      logic [2*NP+NC+1:0] before_fall, after_fall;

      rb_write_reg(ND_REG_RC_PORT_EN, 32'(port_en));
      rb_write_reg(ND_REG_RC_STEP_MASK, $urandom);
      rb_write_reg(ND_REG_RC_HALT_CTRL, $urandom);
      rb_write_reg(ND_REG_RC_IRQ_EN, $urandom_range(1, 3));
      case ($urandom_range(0, 2))
        0: pulse_triggers(16'h1 << $urandom_range(0, NP - 1), '0, 16'h2);
        1: pulse_triggers('0, 16'h4, 16'h8);
        default: ;
      endcase
      wait_cycles(3);

      mid_pulses.delete();
      mid_port_en.delete();
      mid_halt_req.delete();
      mid_irq.delete();
      record_mid = 1;

      // trigger pulses in cycles -4 to -2 and a command on the bus in one of them
      fork
        begin
          for (int c = -4; c <= -2; c++) begin
            #1ps;
            ev_trig_stop  = random_pulse(2);
            ev_trig_halt  = random_pulse(2);
            ev_trig_irq   = random_pulse(3);
            ev_trig_trace = random_pulse(3);
            drive_random_command(c == command_cycle);
            @(posedge clk);
          end
          #1ps;
          rb_valid = 0;
          clear_triggers();
        end
        begin
          repeat (3) @(posedge clk);
          #(fall_offset * 1ns);
          before_fall = {rc_stop | rc_continue | rc_step, trace_trigger, rc_port_en, halt_req, irq};
          fall_cycle = cycle;
          reset_fall(late);
          #1ps;
          after_fall = {rc_stop | rc_continue | rc_step, trace_trigger, rc_port_en, halt_req, irq};
          if (after_fall !== before_fall)
            fail($sformatf("outputs changed at the fall: %h before, %h after", before_fall,
                           after_fall));
          @(posedge clk);
          #1ps dbg_rst_late = 0;
          repeat (length - 1) @(posedge clk);
          #($urandom_range(1, 10000) * 1ps);
          dbg_rst_raw_n = 1;
        end
      join
      wait_cycles(6);
      record_mid = 0;
      late_rounds += late;

      // Cycle k of the reset is bench cycle fall_cycle + 1 + k. Edge 2 clears.
      first_clear = late ? 3 : 2;
      for (int k = 0; k <= length + 2; k++) begin
        int c = fall_cycle + 1 + k;
        if (k < first_clear) begin
          if (mid_port_en[c] !== port_en)
            fail($sformatf("rc_port_en %h in cycle %0d of the reset, %h before", mid_port_en[c], k,
                           port_en));
          if (before_fall[0] && mid_irq[c] !== 1'b1)
            fail($sformatf("irq dropped in cycle %0d of the reset", k));
        end else begin
          if (mid_pulses[c] !== '0) fail($sformatf("pulse in cycle %0d of the reset", k));
          if (mid_halt_req[c] !== '0 || mid_irq[c] !== 1'b0)
            fail($sformatf("halt_req %b irq %b in cycle %0d of the reset", mid_halt_req[c],
                           mid_irq[c], k));
          if (mid_port_en[c] !== '1)
            fail($sformatf("rc_port_en %h in cycle %0d of the reset", mid_port_en[c], k));
        end
      end
      if (before_fall[0]) irq_held++;
      if (|before_fall[NC:1] && |mid_halt_req[fall_cycle+first_clear]) halt_held++;
      for (int k = 0; k < first_clear; k++) begin
        if (|(mid_halt_req[fall_cycle+1+k] & ~(k == 0 ? before_fall[NC:1] : mid_halt_req[fall_cycle+k])))
          halt_set++;
      end

      // registers read as reset
      #1ps dbg_en = 1;
      begin
        bit [31:0] d;
        rb_read_reg(ND_REG_RC_PORT_EN, d);
        rb_read_reg(ND_REG_RC_STEP_MASK, d);
        rb_read_reg(ND_REG_RC_HALT_CTRL, d);
        rb_read_reg(ND_REG_RC_IRQ_EN, d);
        rb_read_reg(ND_REG_RC_IRQ_STATUS, d);
      end
    end
    $display("debug resets %0d, late %0d, irq held %0d, halt held %0d, halt set at edge 0 or 1 %0d, cycles 0 and 1 with a pulse %0d",
             rounds, late_rounds, irq_held, halt_held, halt_set, pulses_in_reset);
    if (late_rounds == 0 || irq_held == 0 || halt_held == 0 || halt_set == 0 || pulses_in_reset == 0)
      fail("a case of the reset was not reached");
  endtask

  // ---------------------------------------------------------------------
  // Sequencer tests

  localparam int LINE_A = 9;
  localparam int LINE_B = 40;
  localparam int LINE_C = 63;
  localparam int LINE_D = 22;
  localparam bit [ND_ACT_W-1:0] ACT_STOP = 4'b0001;
  localparam bit [ND_ACT_W-1:0] ACT_HALT = 4'b0010;
  localparam bit [ND_ACT_W-1:0] ACT_IRQ = 4'b0100;
  localparam bit [ND_ACT_W-1:0] ACT_TRACE = 4'b1000;

  // Model cycle in which stimulus driven now (just after an edge) is sampled
  function automatic int next_k();
    return edge_now() + 2;
  endfunction

  task automatic wait_until(int k);
    if (next_k() > k) fail($sformatf("stimulus for cycle %0d scheduled too late", k));
    while (next_k() < k) @(posedge clk);
  endtask

  function automatic bit [ND_SEQ_LINES-1:0] line_mask(int line);
    return ND_SEQ_LINES'(1) << line;
  endfunction

  task automatic seq_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                           bit expect_hit = 1);
    bit [31:0] d;
    bus_test_answer = 1;
    bus_test_hit = expect_hit;
    rb_access(1, addr, data, strb, d);
  endtask

  task automatic seq_read(bit [15:0] addr, bit [31:0] expect_value);
    bit [31:0] d;
    bus_test_data  = 1;
    bus_test_value = expect_value;
    rb_access(0, addr, 0, 0, d);
  endtask

  task automatic seq_program(int stage, bit [ND_SEQ_LINES-1:0] mask, int count = 1,
                             int timeout = 0, bit [ND_ACT_W-1:0] action = '0, bit restart = 0);
    bit [31:0] value[SEQ_FIELDS] = '{
        mask[31:0],
        mask[63:32],
        32'(mask[ND_SEQ_LINES-1:ND_SEQ_PORT_LINES]),
        32'(count),
        32'(timeout),
        32'(action) | (32'(restart) << ND_SEQ_ACTION_RESTART)
    };
    for (int i = 0; i < SEQ_FIELDS; i++)
      seq_write(seq_reg(stage, SEQ_FIELD_OFFSET[i]), value[i]);
  endtask

  // Enable and let the arming cycle pass, so stage 0 counts from the next cycle
  task automatic seq_enable(int last);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, last));
  endtask

  // EN cleared through its own byte lane, LAST left as it is
  task automatic seq_disable();
    seq_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
  endtask

  task automatic check_status(int stage, int count, bit done);
    seq_read(ND_REG_SEQ_STATUS, status_word(stage, count, done));
  endtask

  task automatic pulse_lines(bit [NP*4-1:0] lines);
    pulse_triggers('0, '0, '0, '0, lines);
  endtask

  task automatic pulse_lines_at(int k, bit [NP*4-1:0] lines);
    wait_until(k);
    pulse_lines(lines);
  endtask

  // Back to a running network with nothing pending, the sequencer disabled
  task automatic seq_end_round();
    seq_disable();
    do_continue();
    rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h7);
    rb_write_reg(ND_REG_RC_STATUS, 32'h10);
  endtask

  // Stimulus planned per model cycle, driven by one process
  bit [NP*4-1:0] plan_lines[int];
  bit [NP-1:0] plan_stop[int];

  task automatic run_plan(int until_k);
    while (next_k() <= until_k) begin
      int k = next_k();
      #1ps;
      ev_seq_event = plan_lines.exists(k) ? plan_lines[k] : '0;
      ev_trig_stop = plan_stop.exists(k) ? plan_stop[k] : '0;
      @(posedge clk);
    end
    #1ps;
    ev_seq_event = '0;
    ev_trig_stop = '0;
    plan_lines.delete();
    plan_stop.delete();
  endtask

  function automatic bit [NP*4-1:0] port_line(int line);
    return (NP * 4)'(1) << line;
  endfunction

  task automatic test_seq_basic();
    int rounds = 24;
    for (int round = 0; round < rounds; round++) begin
      int last = round % NS;
      int line[NS], count[NS], need[NS];
      bit [ND_ACT_W-1:0] action[NS], all_actions;
      bit [31:0] irq_enable = (round % 3 == 0) ? 32'h1 : 32'h4;
      int done_k;
      bit [31:0] d;

      all_actions = '0;
      for (int s = 0; s < NS; s++) begin
        line[s] = (round * 7 + s * 17) % 64;
        count[s] = (round + s) % 3;
        need[s] = count[s] == 0 ? 1 : count[s];
        if (round < 16) action[s] = ND_ACT_W'(1) << ((round + s) % 4);
        else if (round % 2) action[s] = 4'hF;
        else action[s] = s == last ? 4'hF : 4'h0;
        if (s <= last) all_actions |= action[s];
      end
      rb_write_reg(ND_REG_RC_IRQ_EN, irq_enable);
      for (int s = 0; s < NS; s++)
        seq_program(s, line_mask(line[s]), count[s], 0, s <= last ? action[s] : 4'h0, 0);
      seq_enable(last);
      check_status(0, 0, 0);
      seq_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, last));

      for (int s = 0; s <= last; s++) begin
        for (int e = 0; e < need[s]; e++) begin
          // a line of another stage changes nothing
          pulse_lines(port_line(line[(s+1)%NS]) | port_line((line[s] + 1) % 64));
          done_k = next_k();
          pulse_lines(port_line(line[s]));
          wait_cycles(e % 2);
          if (e + 1 < need[s]) check_status(s, e + 1, 0);
        end
        if (s < last) check_status(s + 1, 0, 0);
      end
      wait_cycles(2);

      // done, its time, its interrupt and the actions of every stage
      check_status(last, 0, 1);
      seq_read(ND_REG_SEQ_DONE_TIME_LO, time_of[done_k][31:0] + 2);
      seq_read(ND_REG_SEQ_DONE_TIME_HI, 32'(48'(time_of[done_k] + 2) >> 32));
      rb_read_reg(ND_REG_RC_IRQ_STATUS, d);
      if (d !== {29'd0, 1'b1, all_actions[ND_ACT_STOP], all_actions[ND_ACT_IRQ]})
        fail($sformatf("RC_IRQ_STATUS %h after stages with actions %b", d, all_actions));
      if (irq !== ((irq_enable == 32'h4) || all_actions[ND_ACT_IRQ]))
        fail($sformatf("irq %b with RC_IRQ_EN %h and actions %b", irq, irq_enable, all_actions));
      rb_read_reg(ND_REG_RC_STATUS, d);
      if (d[0] !== all_actions[ND_ACT_STOP] || d[4] !== all_actions[ND_ACT_TRACE])
        fail($sformatf("RC_STATUS %h after stages with actions %b", d, all_actions));
      if (all_actions[ND_ACT_STOP]) check_src(ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ);
      if ((halt_req !== '0) !== all_actions[ND_ACT_HALT])
        fail($sformatf("halt_req %b after stages with actions %b", halt_req, all_actions));

      // nothing counts once done
      pulse_lines('1);
      wait_cycles(2);
      check_status(last, 0, 1);
      seq_end_round();
    end
    if (seq_dones != rounds) fail($sformatf("%0d sequences done of %0d", seq_dones, rounds));
    if (stops_seen == 0 || traces_seen == 0 || halts_seen == 0) fail("an action was never seen");
  endtask

  // Completion, restart and timeout of one stage meeting in one cycle
  task automatic test_seq_priority();
    int k0, k1;

    // completion and timeout: completion wins, one cycle later the stage has timed out
    for (int v = 0; v < 9; v++) begin
      int timeout = 2 + v;
      int offset = v % 3 - 1;
      seq_program(0, line_mask(LINE_A));
      seq_program(1, line_mask(LINE_B), 1, timeout, ACT_TRACE);
      seq_enable(1);
      k0 = next_k();
      pulse_lines(port_line(LINE_A));
      pulse_lines_at(k0 + timeout + offset, port_line(LINE_B));
      wait_cycles(2);
      if (offset <= 0) check_status(1, 0, 1);
      else check_status(0, 0, 0);
      seq_end_round();
    end

    // restart and timeout: restart wins and the timer starts again
    for (int v = 0; v < 6; v++) begin
      int timeout = 2 + v;
      bit late = v % 2;
      seq_program(0, line_mask(LINE_A));
      seq_program(1, line_mask(LINE_B), 1, timeout, ACT_TRACE, 1);
      seq_enable(1);
      k0 = next_k();
      pulse_lines(port_line(LINE_A));
      k1 = k0 + timeout;
      pulse_lines_at(k1, port_line(LINE_A));
      pulse_lines_at(k1 + timeout + late, port_line(LINE_B));
      wait_cycles(2);
      if (late) check_status(0, 0, 0);
      else check_status(1, 0, 1);
      seq_end_round();
    end

    // completion and restart: an event in both masks restarts unless it completes
    seq_program(0, line_mask(LINE_A));
    seq_program(1, line_mask(LINE_A) | line_mask(LINE_B), 2, 0, ACT_TRACE, 1);
    seq_enable(1);
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 0);
    pulse_lines(port_line(LINE_B));
    check_status(1, 1, 0);
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 1);
    seq_end_round();

    seq_enable(1);
    pulse_lines(port_line(LINE_A));
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 0);
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 1);
    seq_end_round();

    seq_program(1, line_mask(LINE_B), 2, 0, ACT_TRACE, 1);
    seq_enable(1);
    pulse_lines(port_line(LINE_A));
    pulse_lines(port_line(LINE_B));
    check_status(1, 1, 0);
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 0);
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_A) | port_line(LINE_B));
    check_status(1, 0, 1);
    seq_end_round();

    // TIMEOUT and RESTART of stage 0 have no effect
    seq_program(0, line_mask(LINE_A), 2, 2, 4'h0, 1);
    seq_program(1, line_mask(LINE_B), 1, 0, ACT_TRACE);
    seq_enable(1);
    pulse_lines(port_line(LINE_A));
    wait_cycles(10);
    check_status(0, 1, 0);
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 0);
    seq_end_round();

    // several lines of one mask in one cycle make one event
    seq_program(0, line_mask(LINE_A) | line_mask(LINE_B) | line_mask(LINE_C) |
                line_mask(ND_SEQ_LINE_PIN), 3);
    seq_enable(0);
    pulse_lines(port_line(LINE_A) | port_line(LINE_B) | port_line(LINE_C));
    check_status(0, 1, 0);
    pulse_lines(port_line(LINE_A) | port_line(LINE_C) | port_line(LINE_D));
    check_status(0, 2, 0);
    pulse_lines('1);
    check_status(0, 0, 1);
    seq_end_round();

    // two stages' events in one cycle complete one stage only
    seq_program(0, line_mask(LINE_A));
    seq_program(1, line_mask(LINE_B), 1, 0, ACT_TRACE);
    seq_program(2, line_mask(LINE_C), 1, 0, ACT_IRQ);
    seq_enable(2);
    pulse_lines(port_line(LINE_A) | port_line(LINE_B) | port_line(LINE_C));
    check_status(1, 0, 0);
    pulse_lines(port_line(LINE_B) | port_line(LINE_C));
    check_status(2, 0, 0);
    pulse_lines(port_line(LINE_A) | port_line(LINE_C));
    check_status(2, 0, 1);
    seq_end_round();

    seq_program(0, line_mask(LINE_A), 2);
    seq_program(1, line_mask(LINE_B), 2, 0, ACT_TRACE);
    seq_enable(1);
    pulse_lines(port_line(LINE_A) | port_line(LINE_B));
    check_status(0, 1, 0);
    pulse_lines(port_line(LINE_A) | port_line(LINE_B));
    pulse_lines(port_line(LINE_A) | port_line(LINE_B));
    check_status(1, 1, 0);
    seq_end_round();

    // stage-0 event in the cycle of the return to stage 0 is lost, one cycle later it counts
    for (int v = 0; v < 6; v++) begin
      int timeout = 1 + v;
      seq_program(0, line_mask(LINE_A), 2);
      seq_program(1, line_mask(LINE_B), 1, timeout, ACT_TRACE);
      seq_enable(1);
      pulse_lines(port_line(LINE_A));
      k0 = next_k();
      pulse_lines(port_line(LINE_A));
      pulse_lines_at(k0 + timeout, port_line(LINE_A));
      if (v % 2) pulse_lines(port_line(LINE_A));
      wait_cycles(1);
      check_status(0, v % 2, 0);
      seq_end_round();
    end

    if (seq_restarts < 3 || seq_timeouts < 10) fail("too few restarts or timeouts");
  endtask

  // Timer held while the network is stopped. Stop by a trigger in merge cycle m, continue by a
  // command merged in cycle n.
  task automatic test_seq_timeout_stopped();
    int lengths[4] = '{1, 2, 4, 9};
    int round = 0;
    for (int d = -12; d <= 2; d++) begin
      foreach (lengths[i]) begin
        int timeout = 10;
        int len = lengths[i];
        int k0, m, n, tout, counted, late_at, last_k;
        int mode = round % 3;
        round++;
        seq_program(0, line_mask(LINE_A));
        seq_program(1, line_mask(LINE_B), 1, timeout, ACT_TRACE);
        seq_enable(1);
        k0 = next_k() + 2;
        m = k0 + timeout + d;
        n = m + len;

        // the last counted cycle of stage 1, counted from the cycle after k0
        counted = 0;
        tout = k0;
        while (counted < timeout) begin
          tout++;
          if (!(tout > m && tout <= n)) counted++;
        end

        // B in the last counted cycle, one cycle late, or in a stopped cycle
        case (mode)
          0: late_at = tout;
          1: late_at = tout + 1;
          default: late_at = (round / 3) % 2 ? m + 1 : n;
        endcase
        plan_lines[k0] = port_line(LINE_A);
        plan_stop[m] = 16'h0001;
        plan_lines[late_at] = (plan_lines.exists(late_at) ? plan_lines[late_at] : '0) |
            port_line(LINE_B);
        last_k = tout > n ? tout : n;
        if (late_at > last_k) last_k = late_at;
        fork
          run_plan(last_k + 4);
          begin
            wait_until(n - 1);
            rb_write_reg(ND_REG_RC_CMD, 32'h2);
          end
        join
        wait_cycles(2);
        if (late_at >= k0 + 1 && late_at <= tout) check_status(1, 0, 1);
        else check_status(0, 0, 0);
        seq_end_round();
      end
    end

    // Stage 1 entered while stopped: no cycle counts until the continue, whatever ports the
    // stop reached and whether a step is taken meanwhile
    for (int v = 0; v < 8; v++) begin
      int k0, n;
      bit scoped = v >= 4;
      seq_program(0, line_mask(LINE_A));
      seq_program(1, line_mask(LINE_B), 1, 3, ACT_TRACE);
      if (scoped) rb_write_reg(ND_REG_RC_PORT_EN, 32'h0008);
      seq_enable(1);
      k0 = next_k() + 4;
      n = k0 + 20;
      plan_stop[k0-2] = 16'h0100;
      plan_lines[k0] = port_line(LINE_A);
      // a second stop while stopped changes nothing
      plan_stop[k0+5] = 16'h0001;
      plan_lines[n+3+v%2] = port_line(LINE_B);
      fork
        run_plan(n + 6);
        begin
          if (v % 4 >= 2) begin
            wait_until(k0 + 8);
            rb_write_reg(ND_REG_RC_CMD, 32'h4);
          end
          wait_until(n - 1);
          rb_write_reg(ND_REG_RC_CMD, 32'h2);
        end
      join
      wait_cycles(1);
      if (v % 2) check_status(0, 0, 0);
      else check_status(1, 0, 1);
      seq_end_round();
      rb_write_reg(ND_REG_RC_PORT_EN, 32'hFFFF);
    end
    if (seq_frozen_cycles < 100)
      fail($sformatf("only %0d cycles with the timer held", seq_frozen_cycles));
  endtask

  // Stages 0 to 2 of the sequence of test_seq_regs, so stage 3 is current
  task automatic pulse_to_last_stage();
    pulse_lines(port_line(LINE_A));
    repeat (3) pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_C));
  endtask

  // Refused and accepted writes, the arming cycle, ARM and disable
  task automatic test_seq_regs();
    bit [31:0] widths[SEQ_FIELDS] = '{
        32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h1F, 32'hFFFF, 32'hFFFF_FFFF, 32'h10F
    };
    bit [15:0] unused[6] = '{16'h0510, 16'h053C, 16'h0558, 16'h05BC, 16'h05C0, 16'h05FC};
    bit [31:0] value[NS][SEQ_FIELDS];
    bit [31:0] done_time_lo;
    int w;

    // Stage registers with EN clear, by byte lanes and whole, read back
    for (int s = 0; s < NS; s++)
      for (int i = 0; i < SEQ_FIELDS; i++) begin
        bit [3:0] strb = 4'($urandom);
        bit [31:0] first = $urandom, second = $urandom;
        seq_write(seq_reg(s, SEQ_FIELD_OFFSET[i]), first);
        seq_write(seq_reg(s, SEQ_FIELD_OFFSET[i]), second, strb);
        for (int b = 0; b < 4; b++) if (strb[b]) first[8*b+:8] = second[8*b+:8];
        seq_read(seq_reg(s, SEQ_FIELD_OFFSET[i]), first & widths[i]);
      end
    foreach (unused[i]) begin
      seq_write(unused[i], 32'hFFFF_FFFF);
      seq_read(unused[i], 32'h0);
    end
    seq_write(ND_REG_SEQ_STATUS, 32'hFFFF_FFFF);
    seq_write(ND_REG_SEQ_DONE_TIME_LO, 32'hFFFF_FFFF);
    seq_read(ND_REG_SEQ_STATUS, 32'h0);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, 32'h0);

    // A sequence of four stages, LAST taken with EN in one write, unused bits ignored
    seq_program(0, line_mask(LINE_A));
    seq_program(1, line_mask(LINE_B), 3, 0, ACT_TRACE);
    seq_program(2, line_mask(LINE_C), 1, 0, ACT_IRQ);
    seq_program(3, line_mask(LINE_D), 1, 0, ACT_STOP);
    for (int s = 0; s < NS; s++)
      for (int i = 0; i < SEQ_FIELDS; i++) begin
        bit [31:0] d;
        rb_read_reg(seq_reg(s, SEQ_FIELD_OFFSET[i]), d);
        value[s][i] = d;
      end
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3) | 32'hFFFF_FCFC);
    seq_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
    pulse_lines(port_line(LINE_A));
    pulse_lines(port_line(LINE_B));
    check_status(1, 1, 0);

    // Every offset of the stage block refused while EN is set, also with no byte strobe
    for (bit [15:0] a = 16'h0540; a < 16'h05C0; a += 4) seq_write(a, $urandom, 4'hF, 0);
    for (int i = 0; i < SEQ_FIELDS; i++)
      seq_write(seq_reg(0, SEQ_FIELD_OFFSET[i]), $urandom, 4'h0, 0);
    seq_write(seq_reg(2, ND_REG_SEQ_ACTION), 32'h0, 4'h1, 0);
    for (int s = 0; s < NS; s++)
      for (int i = 0; i < SEQ_FIELDS; i++) seq_read(seq_reg(s, SEQ_FIELD_OFFSET[i]), value[s][i]);
    check_status(1, 1, 0);

    // A LAST change is refused with everything else in the word
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 1, 2), 4'hF, 0);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 0), 4'h2, 0);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 1), 4'h3, 0);
    seq_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
    check_status(1, 1, 0);

    // Accepted writes that keep LAST, EN again without ARM, whole or on lane 0, do not arm
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 0), 4'h1);
    check_status(1, 1, 0);
    pulse_lines(port_line(LINE_B));
    check_status(1, 2, 0);

    // ARM while running, with the event of the arming cycle lost
    w = next_k();
    fork
      seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 0), 4'h1);
      pulse_lines_at(w + 1, port_line(LINE_A));
    join
    check_status(0, 0, 0);
    w = next_k();
    fork
      seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 3));
      pulse_lines_at(w + 2, port_line(LINE_A));
    join
    check_status(1, 0, 0);

    // Disable keeps the status, nothing counts or fires, and ARM with EN ending clear is ignored
    seq_disable();
    seq_read(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 3));
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_B));
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 1, 3));
    check_status(1, 0, 0);
    if (traces_seen != 0) fail("a disabled sequencer fired");

    // Enable from clear: the bus cycle and the arming cycle count nothing
    for (int v = 0; v < 3; v++) begin
      w = next_k();
      fork
        seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
        pulse_lines_at(w + v, port_line(LINE_A));
      join
      check_status(v == 2 ? 1 : 0, 0, 0);
      seq_disable();
    end

    // A stage write in the cycle of a completion is refused, a disable in that cycle is taken
    // after the completion
    seq_enable(3);
    pulse_lines(port_line(LINE_A));
    w = next_k();
    fork
      seq_write(seq_reg(1, ND_REG_SEQ_COUNT), 32'h1, 4'hF, 0);
      pulse_lines_at(w, port_line(LINE_B));
    join
    pulse_lines(port_line(LINE_B));
    w = next_k();
    fork
      seq_disable();
      pulse_lines_at(w, port_line(LINE_B));
    join
    check_status(2, 0, 0);
    seq_read(seq_reg(1, ND_REG_SEQ_COUNT), 32'd3);

    // LAST written below the kept stage while disabled, STAGE still reads the kept stage
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 1));
    check_status(2, 0, 0);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 3));

    // ARM while done: DONE clears, SEQ_DONE_TIME keeps its value
    seq_enable(3);
    pulse_to_last_stage();
    pulse_lines(port_line(LINE_D));
    wait_cycles(1);
    check_status(3, 0, 1);
    rb_read_reg(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);
    if (done_time_lo == 0) fail("SEQ_DONE_TIME not set");
    seq_disable();
    check_status(3, 0, 1);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);

    // once done, STAGE reads LAST as it is now
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 1));
    check_status(1, 0, 1);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 3));
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
    check_status(0, 0, 0);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);
    pulse_to_last_stage();
    pulse_lines(port_line(LINE_D));
    wait_cycles(1);
    check_status(3, 0, 1);
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 3));
    check_status(0, 0, 0);

    // a last stage completing in the bus cycle of an ARM write leaves DONE clear, but its time
    // and interrupt are recorded
    do_continue();
    rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h7);
    pulse_to_last_stage();
    w = next_k();
    fork
      seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 3));
      pulse_lines_at(w, port_line(LINE_D));
    join
    check_status(0, 0, 0);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, time_of[w][31:0] + 2);
    seq_read(ND_REG_RC_IRQ_STATUS, 32'h7);
    seq_end_round();

    // LAST changed while disabled, taken with the enable
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 1));
    seq_read(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 1));
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 0));
    seq_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 0));
    pulse_lines(port_line(LINE_A));
    check_status(0, 0, 1);
    seq_end_round();
    if (seq_refused < 40) fail($sformatf("only %0d writes refused", seq_refused));
  endtask

  // Sequenced stop of stage 0 on the ports of RC_PORT_EN, and its recorded source
  task automatic check_scoped_stop(bit [NP-1:0] port_en, bit [ND_STOP_SRC_W-1:0] stop_src);
    int k;
    seq_enable(0);
    k = next_k();
    pulse_lines(port_line(LINE_A));
    wait_cycles(3);
    if (seen_stop[k+2] !== port_en)
      fail($sformatf("sequenced stop reached %h with RC_PORT_EN %h", seen_stop[k+2], port_en));
    check_src(stop_src);
  endtask

  // Sequenced actions meeting other sources in one merge cycle
  task automatic test_seq_merge();
    bit [31:0] d, time_lo, time_hi;
    int k, seen_before;

    // with a filter trigger stop
    seq_program(0, line_mask(LINE_A), 1, 0, ACT_STOP);
    for (int i = 0; i < 8; i++) begin
      bit [NP-1:0] mask = 16'($urandom) | 16'h1;
      seq_enable(0);
      pulse_triggers(mask, '0, '0, '0, port_line(LINE_A));
      wait_cycles(3);
      check_src((ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ) | ND_STOP_SRC_W'(mask));
      check_status(0, 0, 1);
      seq_end_round();
    end

    // with a halt or pin stop, the edge reaching the merge two cycles after its first sample
    for (int c = 0; c <= NC; c++) begin
      seq_enable(0);
      k = next_k();
      #1ps;
      raise_pin(c);
      pulse_lines_at(k + 2, port_line(LINE_A));
      wait_cycles(3);
      check_src((ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ) |
                (ND_STOP_SRC_W'(1) << (ND_STOP_SRC_HALT_LSB + c)));
      #1ps;
      drop_pins();
      wait_cycles(4);
      seq_end_round();
    end

    // with a continue or a step command, on a running and on a stopped network
    for (int v = 0; v < 4; v++) begin
      bit stopped = v >= 2;
      bit [31:0] command = v % 2 ? 32'h4 : 32'h2;
      int continues_before, steps_before;
      if (stopped) begin
        rb_write_reg(ND_REG_RC_CMD, 32'h1);
        wait_cycles(3);
      end
      rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h7);
      seq_enable(0);
      continues_before = continues_seen;
      steps_before = steps_seen;
      k = next_k();
      fork
        rb_write_reg(ND_REG_RC_CMD, command);
        pulse_lines_at(k + 1, port_line(LINE_A));
      join
      wait_cycles(3);
      if (continues_seen != continues_before || steps_seen != steps_before)
        fail("a command merged with a sequenced stop was delivered");
      rb_read_reg(ND_REG_RC_STATUS, d);
      if (d[0] !== 1'b1) fail("network not stopped");
      check_src(ND_STOP_SRC_W'(1) << (stopped ? ND_STOP_SRC_CMD : ND_STOP_SRC_SEQ));
      seq_read(ND_REG_RC_IRQ_STATUS, stopped ? 32'h4 : 32'h6);
      seq_end_round();
    end

    // while already stopped: delivered again, the stop record unchanged
    for (int v = 0; v < 3; v++) begin
      pulse_triggers(16'h0010);
      wait_cycles(3);
      rb_read_reg(ND_REG_RC_STOP_TIME_LO, time_lo);
      rb_read_reg(ND_REG_RC_STOP_TIME_HI, time_hi);
      rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h7);
      seq_enable(0);
      wait_cycles(v);
      seen_before = stops_seen;
      k = next_k();
      pulse_lines(port_line(LINE_A));
      wait_cycles(3);
      if (stops_seen != seen_before + 1) fail("sequenced stop while stopped not delivered once");
      check_src(ND_STOP_SRC_W'(16'h0010));
      seq_read(ND_REG_RC_STOP_TIME_LO, time_lo);
      seq_read(ND_REG_RC_STOP_TIME_HI, time_hi);
      seq_read(ND_REG_RC_IRQ_STATUS, 32'h4);
      check_status(0, 0, 1);
      seq_read(ND_REG_SEQ_DONE_TIME_LO, time_of[k][31:0] + 2);
      seq_end_round();
    end

    // RC_PORT_EN scoping: one port stopped alone, then half the ports on a running network
    rb_write_reg(ND_REG_RC_PORT_EN, 32'h0020);
    rb_write_reg(ND_REG_RC_CMD, 32'h1);
    wait_cycles(3);
    rb_write_reg(ND_REG_RC_IRQ_STATUS, 32'h7);
    check_scoped_stop(16'h0020, ND_STOP_SRC_W'(1) << ND_STOP_SRC_CMD);
    seq_read(ND_REG_RC_IRQ_STATUS, 32'h4);
    check_status(0, 0, 1);
    seq_end_round();
    rb_write_reg(ND_REG_RC_PORT_EN, 32'h00FF);
    check_scoped_stop(16'h00FF, ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ);
    seq_end_round();
    rb_write_reg(ND_REG_RC_PORT_EN, 32'hFFFF);

    // halt, interrupt and trace meeting the same filter actions give one action
    seq_program(0, line_mask(LINE_A), 1, 0, ACT_HALT | ACT_IRQ | ACT_TRACE);
    rb_write_reg(ND_REG_RC_HALT_CTRL, 32'h0000_0500);
    seq_enable(0);
    seen_before = traces_seen;
    pulse_triggers('0, 16'h0002, 16'h0004, 16'h0008, port_line(LINE_A));
    wait_cycles(3);
    if (traces_seen != seen_before + 1) fail("trace trigger not a single pulse");
    if (halt_req !== 4'b0101) fail($sformatf("halt_req %b expected 0101", halt_req));
    seq_read(ND_REG_RC_IRQ_STATUS, 32'h5);
    seq_end_round();
    if (halt_req !== '0) fail("halt request kept after continue");
  endtask

  // Halt and pin edges as events, with their stop sources off and on
  task automatic test_seq_halt_pin();
    rb_write_reg(ND_REG_RC_SRC_EN, 32'h0);
    for (int round = 0; round < 12; round++) begin
      int c = round % NC;
      int edges = 1 + round % 3;
      seq_program(0, line_mask(ND_SEQ_LINE_HALT + c), edges, 0, ACT_TRACE);
      seq_program(1, line_mask(ND_SEQ_LINE_PIN), 1, 0, ACT_STOP);
      seq_enable(1);

      // another input rises without effect
      #($urandom_range(1, 10400) * 1ps);
      halt_in[(c+1)%NC] = 1'b1;
      wait_cycles(6);
      check_status(0, 0, 0);
      #($urandom_range(1, 10400) * 1ps);
      halt_in = '0;
      wait_cycles(4);

      // one event per rising edge, however long the input stays high
      for (int e = 0; e < edges; e++) begin
        #($urandom_range(1, 10400) * 1ps);
        halt_in[c] = 1'b1;
        wait_cycles($urandom_range(5, 12));
        if (e + 1 < edges) check_status(0, e + 1, 0);
        #($urandom_range(1, 10400) * 1ps);
        halt_in[c] = 1'b0;
        wait_cycles(4);
      end
      check_status(1, 0, 0);

      #($urandom_range(1, 10400) * 1ps);
      dbg_req = 1'b1;
      wait_cycles(6);
      check_status(1, 0, 1);
      check_src(ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ);
      #($urandom_range(1, 10400) * 1ps);
      dbg_req = 1'b0;
      wait_cycles(4);
      seq_end_round();
    end

    // with the sources on, the edge that completes the stage stops in the same merge cycle
    rb_write_reg(ND_REG_RC_SRC_EN, 32'h3F);
    for (int c = 0; c <= NC; c++) begin
      seq_program(0, line_mask(ND_SEQ_LINE_HALT + c), 1, 0, ACT_STOP);
      seq_enable(0);
      #($urandom_range(1, 10400) * 1ps);
      raise_pin(c);
      wait_cycles(6);
      check_src((ND_STOP_SRC_W'(1) << ND_STOP_SRC_SEQ) |
                (ND_STOP_SRC_W'(1) << (ND_STOP_SRC_HALT_LSB + c)));
      check_status(0, 0, 1);
      #($urandom_range(1, 10400) * 1ps);
      drop_pins();
      wait_cycles(4);
      seq_end_round();
    end
    if (seq_halt_events < 12 || seq_pin_events < 12)
      fail($sformatf("halt events %0d, pin events %0d", seq_halt_events, seq_pin_events));
  endtask

  // Debug enable and debug reset in the middle of a sequence
  task automatic test_seq_dbg();
    bit [31:0] done_time_lo, done_time_hi;

    seq_program(0, line_mask(LINE_A));
    seq_program(1, line_mask(LINE_B), 2, 0, ACT_STOP | ACT_TRACE);
    seq_program(2, line_mask(LINE_C), 1, 0, ACT_IRQ);

    // dbg_en low: back to stage 0 at once, nothing counts or fires, EN kept
    for (int v = 0; v < 6; v++) begin
      int seen_before = traces_seen;
      seq_enable(2);
      pulse_lines(port_line(LINE_A));
      pulse_lines(port_line(LINE_B));
      check_status(1, 1, 0);
      #1ps dbg_en = 0;
      wait_cycles(v);
      pulse_lines(port_line(LINE_B));
      check_status(0, 0, 0);
      seq_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 2));
      if (v % 2) begin
        // the first cycle with dbg_en high again counts
        #1ps dbg_en = 1;
        pulse_lines(port_line(LINE_A));
      end else begin
        #1ps dbg_en = 1;
        pulse_lines(port_line(LINE_B));
        pulse_lines(port_line(LINE_A));
      end
      check_status(1, 0, 0);
      if (traces_seen != seen_before) fail("action fired with dbg_en low");
      pulse_lines(port_line(LINE_B));
      pulse_lines(port_line(LINE_B));
      pulse_lines(port_line(LINE_C));
      wait_cycles(1);
      check_status(2, 0, 1);
      seq_end_round();
    end

    // a disabled sequencer keeps its status through dbg_en low
    seq_enable(2);
    pulse_lines(port_line(LINE_A));
    pulse_lines(port_line(LINE_B));
    seq_disable();
    #1ps dbg_en = 0;
    wait_cycles(4);
    check_status(1, 1, 0);
    #1ps dbg_en = 1;
    wait_cycles(1);
    check_status(1, 1, 0);
    seq_end_round();

    // done stays done through dbg_en low
    seq_enable(2);
    pulse_lines(port_line(LINE_A));
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_B));
    pulse_lines(port_line(LINE_C));
    wait_cycles(1);
    rb_read_reg(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);
    rb_read_reg(ND_REG_SEQ_DONE_TIME_HI, done_time_hi);
    #1ps dbg_en = 0;
    wait_cycles(3);
    check_status(2, 0, 1);
    #1ps dbg_en = 1;
    pulse_lines(port_line(LINE_A));
    check_status(2, 0, 1);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);
    seq_read(ND_REG_SEQ_DONE_TIME_HI, done_time_hi);

    // arming acts whatever dbg_en is
    #1ps dbg_en = 0;
    seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 2));
    check_status(0, 0, 0);
    seq_read(ND_REG_SEQ_DONE_TIME_LO, done_time_lo);
    #1ps dbg_en = 1;
    pulse_lines(port_line(LINE_A));
    check_status(1, 0, 0);
    seq_end_round();

    // debug reset in mid-sequence, and a register access in the first cycle the bus can carry
    // one (access 0), the first with the clocked net high (1) or the one after it (2)
    for (int round = 0; round < 12; round++) begin
      int access = round % 3;
      bit write = (round / 3) % 2;
      int length = $urandom_range(1, 5);
      seq_program(0, line_mask(LINE_A));
      seq_program(1, line_mask(LINE_B), 2, 5, ACT_STOP | ACT_TRACE, 1);
      seq_program(2, line_mask(LINE_C), 1, 0, ACT_IRQ);
      rb_write_reg(ND_REG_RC_IRQ_EN, 32'h7);
      seq_enable(2);
      pulse_lines(port_line(LINE_A));
      pulse_lines(port_line(LINE_B));
      pulse_lines(port_line(LINE_B));
      pulse_lines(port_line(LINE_C));
      seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 2));
      pulse_lines(port_line(LINE_A));
      pulse_lines(port_line(LINE_B));
      check_status(1, 1, 0);

      // the fall, with lines still coming from the event units up to it
      #($urandom_range(1, 10400) * 1ps);
      dbg_rst_raw_n = 0;
      ev_seq_event = '0;
      repeat (length) @(posedge clk);
      #($urandom_range(1, 10000) * 1ps);
      dbg_rst_raw_n = 1;
      if (access == 0) begin
        wait (dbg_rst_n === 1'b1);
      end else begin
        wait (dbg_rst_n_clk === 1'b0);
        wait (dbg_rst_n_clk === 1'b1);
      end
      if (access == 2) @(posedge clk);
      if (write) seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 1));
      else seq_read(ND_REG_SEQ_STATUS, 32'h0);
      wait_cycles(3);
      #1ps dbg_en = 1;
      @(posedge clk);

      // every register reads its reset value, except the write that was taken
      seq_read(ND_REG_SEQ_CTRL, write && access != 0 ? ctrl_word(1, 0, 1) : 32'h0);
      check_status(0, 0, 0);
      seq_read(ND_REG_SEQ_DONE_TIME_LO, 32'h0);
      seq_read(ND_REG_SEQ_DONE_TIME_HI, 32'h0);
      for (bit [15:0] a = 16'h0540; a < 16'h05C0; a += 4) seq_read(a, 32'h0);
      seq_read(ND_REG_RC_IRQ_STATUS, 32'h0);
      seq_disable();
      seq_write(ND_REG_SEQ_CTRL, 32'h0);
    end
  endtask

  // Random event lines, triggers, pins, dbg_en, commands and register traffic
  localparam int ACTIVE_LINES = 8;
  int active_line[ACTIVE_LINES] = '{0, 5, 9, 22, 33, 40, 41, 63};

  function automatic bit [ND_SEQ_LINES-1:0] random_mask();
    bit [ND_SEQ_LINES-1:0] m = line_mask(active_line[$urandom_range(0, ACTIVE_LINES - 1)]);
    if ($urandom_range(0, 2) == 0) m |= line_mask(active_line[$urandom_range(0, ACTIVE_LINES - 1)]);
    if ($urandom_range(0, 2) == 0) m |= line_mask(ND_SEQ_LINE_HALT + $urandom_range(0, NC));
    if ($urandom_range(0, 30) == 0) m = '0;
    return m;
  endfunction

  function automatic bit [31:0] random_timeout();
    case ($urandom_range(0, 9))
      0, 1: return 0;
      2: return $urandom;
      default: return $urandom_range(1, 40);
    endcase
  endfunction

  task automatic seq_random_stage_write();
    int stage = $urandom_range(0, NS - 1);
    int which = $urandom_range(0, 7);
    bit [ND_SEQ_LINES-1:0] m = random_mask();
    bit [31:0] data;
    bit [3:0] strb = $urandom_range(0, 4) == 0 ? 4'($urandom) : 4'hF;
    case (which)
      0: data = m[31:0];
      1: data = m[63:32];
      2: data = 32'(m[ND_SEQ_LINES-1:ND_SEQ_PORT_LINES]);
      3: data = $urandom_range(0, 4);
      4: data = random_timeout();
      5: data = $urandom_range(0, 15) | ($urandom_range(0, 1) << ND_SEQ_ACTION_RESTART);
      default: data = $urandom;
    endcase
    if ($urandom_range(0, 9) == 0) data |= $urandom & 32'hFFFF_FE00;
    rb_write_reg(seq_reg(stage, 16'(which * 4)), data, strb);
  endtask

  task automatic seq_random_ctrl_write();
    bit [3:0] strb = $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF;
    int last = $urandom_range(0, 3) == 0 ? $urandom_range(0, 3) : int'(m_seq_last);
    bit en = $urandom_range(0, 3) != 0;
    bit arm = $urandom_range(0, 2) == 0;
    rb_write_reg(ND_REG_SEQ_CTRL, ctrl_word(en, arm, last) | ($urandom & 32'hFFFF_FCFC), strb);
  endtask

  task automatic test_seq_random(int count);
    bit [31:0] d;
    bit stimulus_done = 0;
    bit [15:0] rc_reads[] = '{
        ND_REG_RC_STATUS,
        ND_REG_RC_STOP_SRC,
        ND_REG_RC_STOP_TIME_LO,
        ND_REG_RC_IRQ_STATUS,
        ND_REG_RC_IRQ_EN,
        ND_REG_RC_SRC_EN
    };

    rb_write_reg(ND_REG_RC_IRQ_EN, 32'h7);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int op = $urandom_range(0, 99);
          // a new sequence every 40 accesses or so
          if (i % 40 == 0) begin
            seq_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
            for (int s = 0; s < NS; s++)
              if (i == 0 || $urandom_range(0, 1))
                seq_program(s, random_mask(), $urandom_range(0, 3), random_timeout(),
                            4'($urandom), $urandom_range(0, 1));
            seq_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, $urandom_range(0, NS - 1)));
          end
          if (op < 2) seq_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
          else if (op < 6) seq_random_ctrl_write();
          else if (op < 20) seq_random_stage_write();
          else if (op < 36) rb_read_reg(ND_REG_SEQ_STATUS, d);
          else if (op < 46) rb_read_reg(16'h0500 + 16'($urandom_range(0, 63) * 4), d);
          else if (op < 60) rb_write_reg(ND_REG_RC_CMD, $urandom_range(0, 3) ? 32'h2 : $urandom);
          else if (op < 64) rb_write_reg(ND_REG_RC_CMD, 32'h1 << $urandom_range(0, 2));
          else if (op < 70) rb_write_reg(ND_REG_RC_IRQ_STATUS, $urandom);
          else if (op < 72) rb_write_reg(ND_REG_RC_IRQ_EN, $urandom);
          else if (op < 74) rb_write_reg(ND_REG_RC_PORT_EN, $urandom_range(0, 3) ? 32'hFFFF : $urandom);
          else if (op < 76) rb_write_reg(ND_REG_RC_SRC_EN, $urandom_range(0, 3) ? 32'h3F : $urandom);
          else if (op < 78) rb_write_reg(ND_REG_RC_HALT_CTRL, $urandom);
          else if (op < 80) rb_write_reg(ND_REG_RC_STATUS, 32'h10);
          else rb_read_reg(rc_reads[$urandom_range(0, rc_reads.size() - 1)], d);
          wait_cycles($urandom_range(0, 6));
        end
        stimulus_done = 1;
      end
      begin
        int low_left = 0;
        while (!stimulus_done) begin
          bit [NP*4-1:0] lines = '0;
          #1ps;
          foreach (active_line[i]) if ($urandom_range(0, 99) < 4) lines[active_line[i]] = 1'b1;
          if ($urandom_range(0, 49) == 0)
            foreach (active_line[i]) lines[active_line[i]] = $urandom_range(0, 1);
          if ($urandom_range(0, 199) == 0) lines = {$urandom, $urandom};
          ev_seq_event  = lines;
          ev_trig_stop  = random_pulse(99, 2);
          ev_trig_halt  = random_pulse(99);
          ev_trig_irq   = random_pulse(99);
          ev_trig_trace = random_pulse(99);
          if (low_left > 0) low_left--;
          else if ($urandom_range(0, 399) == 0) low_left = $urandom_range(1, 30);
          dbg_en = low_left == 0;
          randomize_shells();
          @(posedge clk);
        end
        #1ps;
        ev_seq_event = '0;
        clear_triggers();
        dbg_en = 1;
      end
      begin
        while (!stimulus_done) begin
          #($urandom_range(1, 400000) * 1ps);
          if ($urandom_range(0, 1)) dbg_req = !dbg_req;
          else halt_in[$urandom_range(0, NC-1)] = $urandom;
        end
      end
    join
    $display("sequencer: %0d completions, %0d done, %0d restarts, %0d timeouts, %0d refused",
             seq_completes, seq_dones, seq_restarts, seq_timeouts, seq_refused);
    $display("sequencer: %0d arms, %0d held timer cycles, %0d stops, %0d halt and %0d pin events",
             seq_arms, seq_frozen_cycles, seq_stops, seq_halt_events, seq_pin_events);
    if (seq_completes < 100 || seq_dones < 10 || seq_restarts < 10 || seq_timeouts < 10 ||
        seq_refused < 20 || seq_arms < 20 || seq_frozen_cycles < 100 || seq_stops < 5 ||
        seq_halt_events == 0 || seq_pin_events == 0)
      fail("random run reached too few sequencer cases");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($urandom(seed));
    dbg_rst_raw_n = 0;
    clear_triggers();
    halt_in = '0;
    dbg_req = 0;
    dbg_en = 0;
    sh_stopped = '0;
    sh_settled = '0;
    sh_quiescent = '0;
    sh_step_pending = '0;
    bus_idle();
    repeat (3) @(posedge clk);
    #1ps dbg_rst_raw_n = 1;
    time_zero_cycle = edge_now() + 3;
    repeat (4) @(posedge clk);
    #1ps dbg_en = 1;
    @(posedge clk);
    case (test_name)
      "latency": test_latency();
      "two_triggers": test_two_triggers();
      "stop_continue": test_stop_continue();
      "halt_pin": test_halt_pin();
      "step_mask": test_step_mask();
      "irq": test_irq();
      "time": test_time();
      "time_hi_first": test_time_hi_first();
      "dbg_en_low": test_dbg_en_low();
      "random": test_random(1500);
      "dbg_reset_edge": test_dbg_reset_edge(300);
      "dbg_reset_hold": test_dbg_reset_hold(80);
      "seq_basic": test_seq_basic();
      "seq_priority": test_seq_priority();
      "seq_timeout_stopped": test_seq_timeout_stopped();
      "seq_regs": test_seq_regs();
      "seq_merge": test_seq_merge();
      "seq_halt_pin": test_seq_halt_pin();
      "seq_dbg": test_seq_dbg();
      "seq_random": test_seq_random(6000);
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
