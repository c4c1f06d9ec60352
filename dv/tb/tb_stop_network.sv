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

  string test_name;
  int unsigned seed;
  int cycle;
  int stops_seen, continues_seen, steps_seen, halts_seen;

  task automatic fail(string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, msg);
    $fatal(1);
  endtask

  // Time base as nd_timestamp makes it, on the clocked reset net
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) ts_time <= '0;
    else ts_time <= ts_time + 1;
  end

  // dbg_en from nd_config_regs is low from the cycle in which the clocked net falls
  always @(negedge dbg_rst_n_clk) dbg_en = 1'b0;

  // ---------------------------------------------------------------------
  // Model. Index k is the cycle that ends at rising edge k.
  bit [NP-1:0] m_port_en, m_step_mask;
  bit [NC+1:0] m_src_en;
  bit [NC-1:0] m_halt_on_stop, m_halt_on_trig, m_halt_req;
  bit [1:0] m_irq_en, m_irq_status;
  bit m_trace_fired, m_stopped;
  bit [21:0] m_stop_src;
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

  typedef struct {
    bit write;
    bit [15:0] addr;
    bit [31:0] rdata;
  } read_t;
  read_t read_q[$];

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

  bit [NP-1:0] exp_stop, exp_cont, exp_step;
  bit exp_trace;
  bit fan_loads[int];
  int edges_low;
  int pulses_in_reset, halts_in_reset, irqs_in_reset;

  always @(posedge clk) begin
    bit [NP-1:0] trig_stop;
    bit [NC-1:0] halt_rise;
    bit pin_rise, stop, cont, step, trig_en, first_stop, clk_before;
    int k;

    cycle++;
    k = cycle;
    clk_before = dbg_rst_n_clk;
    if ($test$plusargs("trace"))
      $display(
          "c%0d rst=%b/%b trig=%h rbv=%b a=%h w=%b stop=%h pen=%h mpen=%h den=%b halt=%h irq=%b",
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
          irq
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
    if (|rc_continue) continues_seen++;
    if (|rc_step) steps_seen++;
    if (|halt_req) halts_seen++;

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
      read_t r;
      r.write = rb_write;
      r.addr  = rb_addr;
      r.rdata = rb_write ? 0 : model_read(rb_addr, k);
      read_q.push_back(r);
      if (!rb_write && rb_addr == ND_REG_TIME_LO) m_time_hi = ts_time[47:32];
    end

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
    if (dbg_rst_n) begin
      pin_sampled[k] = {dbg_req, halt_in};
      if (pin_sampled.exists(k - 2) && pin_sampled.exists(k - 3)) begin
        halt_rise = pin_sampled[k-2][NC-1:0] & ~pin_sampled[k-3][NC-1:0] & m_src_en[NC:1];
        pin_rise  = pin_sampled[k-2][NC] & ~pin_sampled[k-3][NC] & m_src_en[NC+1];
      end
    end else begin
      c_stop[k] = 0;
      c_cont[k] = 0;
      c_step[k] = 0;
    end
    stop = dbg_en && (|trig_stop || |halt_rise || pin_rise || (c_stop.exists(k) && c_stop[k]));
    cont = dbg_en && !stop && c_cont.exists(k) && c_cont[k];
    step = dbg_en && !stop && !(c_cont.exists(k) && c_cont[k]) && c_step.exists(k) && c_step[k];
    d_stop[k] = stop;
    d_cont[k] = cont;
    d_step[k] = step;
    d_halt[k] = trig_en && |ev_trig_halt;
    d_trace[k] = trig_en && |ev_trig_trace;
    e_port_en[k] = m_port_en;
    e_step_mask[k] = m_step_mask;
    e_dbg_en[k] = dbg_en;
    fan_loads[k] = clk_before;
    first_stop = stop && !m_stopped;
    if (first_stop) begin
      m_stop_src = '0;
      m_stop_src[NP-1:0] = trig_stop;
      m_stop_src[19:16] = halt_rise;
      m_stop_src[20] = pin_rise;
      m_stop_src[21] = c_stop.exists(k) && c_stop[k];
      m_stop_time = ts_time + 2;
      record_time_at[k+2] = 1;
      m_irq_status[1] = 1;
    end
    if (trig_en && |ev_trig_irq) m_irq_status[0] = 1;
    if (d_trace[k]) m_trace_fired = 1;
    if (!dbg_en) m_stopped = 0;
    else if (stop) m_stopped = 1;
    else if (cont) m_stopped = 0;

    // Register access of this cycle
    if (dbg_rst_n && rb_valid && rb_addr[15:8] == 8'h01) begin
      bit [31:0] lanes, wbits;
      lanes = {{8{rb_wstrb[3]}}, {8{rb_wstrb[2]}}, {8{rb_wstrb[1]}}, {8{rb_wstrb[0]}}};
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
          ND_REG_RC_IRQ_EN: m_irq_en = (m_irq_en & ~lanes[1:0]) | wbits[1:0];
          ND_REG_RC_IRQ_STATUS: begin
            // A new event in the same cycle wins
            if (wbits[0] && !(trig_en && |ev_trig_irq)) m_irq_status[0] = 0;
            if (wbits[1] && !first_stop) m_irq_status[1] = 0;
          end
          ND_REG_RC_STATUS: if (wbits[4] && !d_trace[k]) m_trace_fired = 0;
          default: ;
        endcase
      end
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
  // Register bus master, entered just after a rising edge
  task automatic rb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           output bit [31:0] rdata);
    read_t r;
    #1ps;
    rb_valid = 1;
    rb_write = write;
    rb_addr  = addr;
    rb_wdata = wdata;
    rb_wstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1ps;
    rb_valid = 0;
    @(posedge clk);
    @(posedge clk);
    if (rb_hit !== 1'b1) fail($sformatf("no hit for %h", addr));
    rdata = rb_rdata;
    if (read_q.size() == 0) fail("bus model lost an access");
    r = read_q.pop_front();
    if (!write && rdata !== r.rdata)
      fail($sformatf("read %h = %h expected %h", addr, rdata, r.rdata));
    if (write && rdata !== 0) fail("write returned data");
  endtask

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

  // Trigger flops of the event units, one-cycle pulses
  task automatic pulse_triggers(bit [NP-1:0] stop_mask, bit [NP-1:0] halt_mask = '0,
                                bit [NP-1:0] irq_mask = '0, bit [NP-1:0] trace_mask = '0);
    #1ps;
    ev_trig_stop  = stop_mask;
    ev_trig_halt  = halt_mask;
    ev_trig_irq   = irq_mask;
    ev_trig_trace = trace_mask;
    @(posedge clk);
    #1ps;
    ev_trig_stop  = '0;
    ev_trig_halt  = '0;
    ev_trig_irq   = '0;
    ev_trig_trace = '0;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  task automatic check_src(bit [21:0] expect_src);
    bit [31:0] d;
    rb_read_reg(ND_REG_RC_STOP_SRC, d);
    if (d[21:0] !== expect_src) fail($sformatf("RC_STOP_SRC %h expected %h", d, expect_src));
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
      if (which == NC) dbg_req = 1'b1;
      else halt_in[which] = 1'b1;
      wait_cycles($urandom_range(5, 8));
      #($urandom_range(1, 10400) * 1ps);
      dbg_req = 1'b0;
      halt_in = '0;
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
          sh_stopped = $urandom;
          sh_settled = $urandom;
          sh_quiescent = $urandom;
          sh_step_pending = $urandom;
          @(posedge clk);
        end
        #1ps;
        ev_trig_stop = '0;
        ev_trig_halt = '0;
        ev_trig_irq = '0;
        ev_trig_trace = '0;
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
      rb_valid = 1;
      rb_write = 1;
      rb_addr = ND_REG_RC_CMD;
      rb_wdata = 32'h1 << $urandom_range(0, 2);
      rb_wstrb = 4'hF;
      fork
        begin
          @(posedge clk);
          #1ps;
          rb_valid = 0;
          while (!stop_drive) begin
            ev_trig_stop  = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            ev_trig_halt  = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            ev_trig_irq   = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            ev_trig_trace = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            @(posedge clk);
            #1ps;
          end
        end
      join_none
      repeat (lead + 1) @(posedge clk);
      if (fall_late) #(PERIOD - fall_offset);
      else #(fall_offset);
      stop_drive = 1;
      dbg_rst_late = late;
      dbg_rst_raw_n = 0;
      ev_trig_stop = '0;
      ev_trig_halt = '0;
      ev_trig_irq = '0;
      ev_trig_trace = '0;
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
            ev_trig_stop  = ($urandom_range(0, 2) == 0) ? 16'($urandom) : '0;
            ev_trig_halt  = ($urandom_range(0, 2) == 0) ? 16'($urandom) : '0;
            ev_trig_irq   = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            ev_trig_trace = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
            rb_valid = c == command_cycle;
            rb_write = 1;
            rb_addr  = ND_REG_RC_CMD;
            rb_wdata = 32'h1 << $urandom_range(0, 2);
            rb_wstrb = 4'hF;
            @(posedge clk);
          end
          #1ps;
          rb_valid = 0;
          ev_trig_stop = '0;
          ev_trig_halt = '0;
          ev_trig_irq = '0;
          ev_trig_trace = '0;
        end
        begin
          repeat (3) @(posedge clk);
          #(fall_offset * 1ns);
          before_fall = {rc_stop | rc_continue | rc_step, trace_trigger, rc_port_en, halt_req, irq};
          fall_cycle = cycle;
          dbg_rst_late = late;
          dbg_rst_raw_n = 0;
          ev_trig_stop = '0;
          ev_trig_halt = '0;
          ev_trig_irq = '0;
          ev_trig_trace = '0;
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

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($urandom(seed));
    dbg_rst_raw_n = 0;
    ev_trig_stop = '0;
    ev_trig_halt = '0;
    ev_trig_irq = '0;
    ev_trig_trace = '0;
    halt_in = '0;
    dbg_req = 0;
    dbg_en = 0;
    sh_stopped = '0;
    sh_settled = '0;
    sh_quiescent = '0;
    sh_step_pending = '0;
    rb_valid = 0;
    rb_write = 0;
    rb_addr = 0;
    rb_wdata = 0;
    rb_wstrb = 0;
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
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
