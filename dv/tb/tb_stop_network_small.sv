// Two-port stop network bench for the trigger sequencer's registers and a sequenced stop
`timescale 1ns / 1ps

module tb_stop_network_small;

  `include "nd_defs.vh"

  // One network with four clusters and one with two, both at two ports, on the same stimulus
  localparam int NP = 2;
  localparam int NC_FULL = 4;
  localparam int NC_HALF = 2;
  localparam int LINES = NP * ND_NUM_FILTERS;
  localparam int NS = ND_SEQ_STAGES;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  logic dbg_rst_raw_n;
  wire dbg_rst_n, dbg_rst_n_clk, dbg_rst_mismatch;
  logic [LINES-1:0] ev_seq_event;
  logic [NC_FULL-1:0] halt_in;
  logic dbg_en;
  logic [ND_TIME_W-1:0] ts_time;
  logic rb_valid, rb_write;
  logic [15:0] rb_addr;
  logic [31:0] rb_wdata;
  logic [ 3:0] rb_wstrb;

  wire [NP-1:0] rc_stop[2], rc_continue[2], rc_step[2], rc_port_en[2];
  wire irq[2], trace_trigger[2], rb_hit[2];
  wire [31:0] rb_rdata[2];
  wire [NC_FULL-1:0] halt_req[2];

  nd_tb_dbg_reset u_dbg_reset (
      .clk           (clk),
      .rst_n_in      (dbg_rst_raw_n),
      .late          (1'b0),
      .rst_n         (dbg_rst_n),
      .rst_n_clk     (dbg_rst_n_clk),
      .rst_n_clk_next(),
      .mismatch      (dbg_rst_mismatch)
  );

  // Network 0 with four clusters, network 1 with two
  for (genvar d = 0; d < 2; d++) begin : g_network
    localparam int CLUSTERS = d == 0 ? NC_FULL : NC_HALF;
    wire [CLUSTERS-1:0] cluster_halt_req;

    assign halt_req[d] = NC_FULL'(cluster_halt_req);

    nd_stop_network #(
        .NUM_PORTS   (NP),
        .NUM_CLUSTERS(CLUSTERS)
    ) u_dut (
        .clk            (clk),
        .dbg_rst_n      (dbg_rst_n),
        .dbg_rst_n_clk  (dbg_rst_n_clk),
        .ev_trig_stop   ('0),
        .ev_trig_halt   ('0),
        .ev_trig_irq    ('0),
        .ev_trig_trace  ('0),
        .ev_seq_event   (ev_seq_event),
        .halt_in        (halt_in[CLUSTERS-1:0]),
        .dbg_req        (1'b0),
        .dbg_en         (dbg_en),
        .ts_time        (ts_time),
        .sh_stopped     ('0),
        .sh_settled     ('0),
        .sh_quiescent   ('0),
        .sh_step_pending('0),
        .rc_stop        (rc_stop[d]),
        .rc_continue    (rc_continue[d]),
        .rc_step        (rc_step[d]),
        .rc_port_en     (rc_port_en[d]),
        .halt_req       (cluster_halt_req),
        .irq            (irq[d]),
        .trace_trigger  (trace_trigger[d]),
        .rb_valid       (rb_valid),
        .rb_write       (rb_write),
        .rb_addr        (rb_addr),
        .rb_wdata       (rb_wdata),
        .rb_wstrb       (rb_wstrb),
        .rb_secure      (1'b0),
        .rb_hit         (rb_hit[d]),
        .rb_rdata       (rb_rdata[d])
    );
  end

`include "nd_tb_stop_common.svh"

  // ---------------------------------------------------------------------
  // Output log. Index k is the cycle that ends at rising edge k, and stimulus driven just after
  // edge k is seen in cycle k+1.
  int stop_cycle[2][$];
  int trace_cycle[2][$];
  bit [ND_TIME_W-1:0] time_of[int];
  int continues_seen, steps_seen, irq_cycles, halt_cycles;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");
    if (dbg_rst_mismatch) fail("bench copy of the clocked reset net differs from nd_rst_sync");
    time_of[cycle] = ts_time;
    for (int d = 0; d < 2; d++) begin
      if (rc_stop[d] != '0) begin
        // the stops of this bench find every port enabled
        if (rc_stop[d] !== '1)
          fail($sformatf("network %0d: rc_stop %b on part of the ports", d, rc_stop[d]));
        stop_cycle[d].push_back(cycle);
      end
      if (trace_trigger[d]) trace_cycle[d].push_back(cycle);
      if (rc_continue[d] != '0) continues_seen++;
      if (rc_step[d] != '0) steps_seen++;
      if (irq[d]) irq_cycles++;
    end
    if (halt_req[0] != '0 || halt_req[1] != '0) halt_cycles++;
  end

  // ---------------------------------------------------------------------
  // Register bus, one access at a time, entered just after a rising edge. The answer is in the
  // second cycle after the request cycle.
  task automatic rb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           output bit hit[2], output bit [31:0] rdata[2]);
    rb_valid = 1;
    rb_write = write;
    rb_addr  = addr;
    rb_wdata = wdata;
    rb_wstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1ps;
    rb_valid = 0;
    rb_write = 0;
    rb_wdata = 0;
    rb_wstrb = 0;
    @(posedge clk);
    #1ps;
    for (int d = 0; d < 2; d++) begin
      hit[d]   = rb_hit[d];
      rdata[d] = rb_rdata[d];
    end
  endtask

  task automatic reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                           bit expect_hit = 1);
    bit hit[2];
    bit [31:0] rdata[2];
    rb_access(1, addr, data, strb, hit, rdata);
    for (int d = 0; d < 2; d++) begin
      if (hit[d] !== expect_hit)
        fail($sformatf(
             "network %0d: write %h = %h strobes %b hit %b, expected %b",
             d,
             addr,
             data,
             strb,
             hit[d],
             expect_hit
             ));
      if (rdata[d] !== 32'h0)
        fail($sformatf("network %0d: write %h returned data %h", d, addr, rdata[d]));
    end
  endtask

  // expect[0] for four clusters, expect[1] for two
  task automatic reg_read_each(bit [15:0] addr, bit [31:0] expect_value[2]);
    bit hit[2];
    bit [31:0] rdata[2];
    rb_access(0, addr, 0, 0, hit, rdata);
    for (int d = 0; d < 2; d++) begin
      bit [31:0] value = expect_value[d];
      if (hit[d] !== 1'b1) fail($sformatf("network %0d: read %h not answered", d, addr));
      if (rdata[d] !== value)
        fail($sformatf("network %0d: read %h = %h, expected %h", d, addr, rdata[d], value));
    end
  endtask

  task automatic reg_read(bit [15:0] addr, bit [31:0] expect_value);
    reg_read_each(addr, '{expect_value, expect_value});
  endtask

  task automatic release_debug_reset();
    #1ps dbg_rst_raw_n = 1;
    wait (dbg_rst_n_clk);
    repeat (2) @(posedge clk);
    #1ps dbg_en = 1;
  endtask

  task automatic debug_reset();
    #1ps dbg_rst_raw_n = 0;
    repeat (4) @(posedge clk);
    release_debug_reset();
  endtask

  // ---------------------------------------------------------------------
  // Sequencer registers as the specification gives them
  localparam int MASK_LO = 0;
  localparam int MASK_HI = 1;
  localparam int MASK_EXT = 2;
  localparam int COUNT = 3;
  localparam int TIMEOUT = 4;
  localparam int ACTION = 5;

  // Offsets that hold nothing, inside and outside the stage block
  localparam bit [15:0] UNUSED_OFFSET[8] = '{
      16'h0510,
      16'h053C,
      16'h0558,
      16'h055C,
      16'h0598,
      16'h05BC,
      16'h05C0,
      16'h05FC
  };

  // Stored bits of a field. Lines of absent ports and clusters are not stored.
  function automatic bit [31:0] field_bits(int network, int field);
    int clusters = network == 0 ? NC_FULL : NC_HALF;
    case (field)
      MASK_LO: return 32'hFF;
      MASK_HI: return 32'h0;
      MASK_EXT: return 32'h10 | ((32'h1 << clusters) - 1);
      COUNT: return 32'hFFFF;
      TIMEOUT: return 32'hFFFF_FFFF;
      default: return 32'h10F;
    endcase
  endfunction

  function automatic bit [15:0] stage_reg(int stage, int field);
    return seq_reg(stage, SEQ_FIELD_OFFSET[field]);
  endfunction

  bit [31:0] m_stage[2][NS][SEQ_FIELDS];

  function automatic void model_clear();
    m_stage = '{default: '0};
  endfunction

  // Accepted stage write on both networks
  task automatic stage_write(int stage, int field, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] lanes = lanes_of(strb);
    reg_write(stage_reg(stage, field), data, strb);
    for (int d = 0; d < 2; d++)
      m_stage[d][stage][field] = ((m_stage[d][stage][field] & ~lanes) | (data & lanes)) &
          field_bits(d, field);
  endtask

  task automatic write_all_stages(bit [31:0] data);
    for (int s = 0; s < NS; s++) for (int f = 0; f < SEQ_FIELDS; f++) stage_write(s, f, data);
  endtask

  task automatic check_stages();
    for (int s = 0; s < NS; s++)
      for (int f = 0; f < SEQ_FIELDS; f++)
        reg_read_each(stage_reg(s, f), '{m_stage[0][s][f], m_stage[1][s][f]});
  endtask

  task automatic check_unused();
    foreach (UNUSED_OFFSET[i]) reg_read(UNUSED_OFFSET[i], 32'h0);
  endtask

  task automatic check_status(int stage, int count, bit done);
    reg_read(ND_REG_SEQ_STATUS, status_word(stage, count, done));
  endtask

  task automatic check_cleared();
    reg_read(ND_REG_SEQ_CTRL, 32'h0);
    reg_read(ND_REG_SEQ_STATUS, 32'h0);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, 32'h0);
    reg_read(ND_REG_SEQ_DONE_TIME_HI, 32'h0);
    check_stages();
    check_unused();
  endtask

  task automatic check_no_actions();
    for (int d = 0; d < 2; d++)
      if (stop_cycle[d].size() != 0 || trace_cycle[d].size() != 0)
        fail($sformatf(
             "network %0d: %0d stops and %0d trace triggers without a sequence",
             d,
             stop_cycle[d].size(),
             trace_cycle[d].size()
             ));
    if (continues_seen || steps_seen || irq_cycles || halt_cycles)
      fail("continue, step, irq or halt_req without a cause");
  endtask

  // Event unit flops, one cycle
  task automatic pulse_lines(bit [LINES-1:0] lines);
    ev_seq_event = lines;
    @(posedge clk);
    #1ps ev_seq_event = '0;
  endtask

  // ---------------------------------------------------------------------
  // Tests

  // Reset values, all ones and zeros, random writes by byte lanes, and a debug reset
  task automatic test_regs();
    model_clear();
    check_cleared();

    write_all_stages(32'hFFFF_FFFF);
    foreach (UNUSED_OFFSET[i]) reg_write(UNUSED_OFFSET[i], 32'hFFFF_FFFF);
    reg_write(ND_REG_SEQ_STATUS, 32'hFFFF_FFFF);
    reg_write(ND_REG_SEQ_DONE_TIME_LO, 32'hFFFF_FFFF);
    reg_write(ND_REG_SEQ_DONE_TIME_HI, 32'hFFFF_FFFF);
    check_stages();
    check_unused();
    reg_read(ND_REG_SEQ_STATUS, 32'h0);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, 32'h0);
    reg_read(ND_REG_SEQ_DONE_TIME_HI, 32'h0);

    write_all_stages(32'h0);
    check_stages();

    for (int i = 0; i < 60; i++)
      stage_write($urandom_range(0, NS - 1), $urandom_range(0, SEQ_FIELDS - 1), $urandom,
                  4'($urandom));
    check_stages();

    // Everything set, EN with LAST 3 and the sequencer armed, then the debug reset
    write_all_stages(32'hFFFF_FFFF);
    reg_write(ND_REG_SEQ_CTRL, 32'hFFFF_FFFF);
    reg_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 3));
    check_status(0, 0, 0);
    check_stages();
    debug_reset();
    model_clear();
    check_cleared();
    check_no_actions();
  endtask

  // Writes while EN is set are refused, get no hit and change nothing
  task automatic test_refused();
    int line = $urandom_range(0, LINES - 1);

    model_clear();
    for (int s = 0; s < NS; s++) for (int f = 0; f < SEQ_FIELDS; f++) stage_write(s, f, $urandom);
    stage_write(0, MASK_LO, 32'h1 << line);
    stage_write(0, MASK_EXT, 32'h0);
    stage_write(0, COUNT, 32'd3);
    stage_write(0, ACTION, 32'h0);
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 2));
    reg_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 2));
    pulse_lines(LINES'(1) << line);
    check_status(0, 1, 0);

    // Every word of the stage block, by all lanes, one lane and none
    for (bit [15:0] a = 16'h0540; a < 16'h05C0; a += 4) begin
      reg_write(a, $urandom, 4'hF, 0);
      reg_write(a, $urandom, 4'(1 << $urandom_range(0, 3)), 0);
      reg_write(a, $urandom, 4'h0, 0);
    end
    check_stages();
    check_status(0, 1, 0);

    // A LAST change is refused whole, EN and ARM included
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 1), 4'hF, 0);
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 0), 4'hF, 0);
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(0, 1, 3), 4'h3, 0);
    reg_read(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 2));
    check_status(0, 1, 0);

    // The same LAST is taken: ARM restarts the count, EN cleared on lane 0 keeps LAST
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(1, 1, 2));
    check_status(0, 0, 0);
    reg_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
    reg_read(ND_REG_SEQ_CTRL, ctrl_word(0, 0, 2));

    // With EN clear the stage block is writable again
    stage_write(3, TIMEOUT, $urandom);
    stage_write(1, MASK_EXT, 32'hFFFF_FFFF, 4'h1);
    check_stages();
    check_no_actions();
  endtask

  // Two stages on port lines that fire a stop and a trace trigger, then two on a port line and
  // a halt line with the network's own halt and pin sources disabled
  task automatic test_stages();
    int first = $urandom_range(0, LINES - 1);
    int second = (first + $urandom_range(1, LINES - 1)) % LINES;
    int halt = $urandom_range(0, NC_HALF - 1);
    bit [LINES-1:0] first_line = LINES'(1) << first;
    bit [LINES-1:0] second_line = LINES'(1) << second;
    bit [31:0] stop_src = 32'h1 << ND_STOP_SRC_SEQ;
    int merge, change;
    bit [ND_TIME_W-1:0] stop_time;

    // Stage 0 counts two events of the first line, stage 1 completes on the second line
    model_clear();
    stage_write(0, MASK_LO, 32'(first_line));
    stage_write(0, COUNT, 32'd2);
    stage_write(1, MASK_LO, 32'(second_line));
    stage_write(1, ACTION, 32'(1 << ND_ACT_STOP | 1 << ND_ACT_TRACE));
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 1));
    pulse_lines(second_line);
    check_status(0, 0, 0);
    pulse_lines(first_line);
    check_status(0, 1, 0);

    // Both lines in one cycle make one event of stage 0 only
    pulse_lines(first_line | second_line);
    check_status(1, 0, 0);
    check_no_actions();

    merge = cycle + 1;
    pulse_lines(second_line);
    repeat (4) @(posedge clk);
    #1ps;
    for (int d = 0; d < 2; d++) begin
      if (stop_cycle[d].size() != 1 || stop_cycle[d][0] != merge + 2)
        fail($sformatf(
             "network %0d: stops in cycles %p, expected one in %0d (merge cycle %0d)",
             d,
             stop_cycle[d],
             merge + 2,
             merge
             ));
      if (trace_cycle[d].size() != 1 || trace_cycle[d][0] != merge + 1)
        fail($sformatf(
             "network %0d: trace triggers in cycles %p, expected one in %0d",
             d,
             trace_cycle[d],
             merge + 1
             ));
    end
    stop_time = time_of[merge+2];
    check_status(1, 0, 1);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, stop_time[31:0]);
    reg_read(ND_REG_SEQ_DONE_TIME_HI, 32'(stop_time[47:32]));
    reg_read(ND_REG_RC_STOP_TIME_LO, stop_time[31:0]);
    reg_read(ND_REG_RC_STOP_TIME_HI, 32'(stop_time[47:32]));
    reg_read(ND_REG_RC_STOP_SRC, stop_src);
    reg_read(ND_REG_RC_IRQ_STATUS, 32'h6);
    reg_read(ND_REG_RC_STATUS, 32'h11);

    // Nothing counts once done
    pulse_lines('1);
    check_status(1, 0, 1);

    reg_write(ND_REG_RC_CMD, 32'h2);
    reg_write(ND_REG_RC_IRQ_STATUS, 32'h7);
    reg_write(ND_REG_RC_STATUS, 32'h10);
    reg_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
    repeat (4) @(posedge clk);
    #1ps;
    if (continues_seen != 2) fail($sformatf("%0d continues after the first stop", continues_seen));
    reg_read(ND_REG_RC_STATUS, 32'h0);

    // Stage 1 on a halt line, which is a sequencer event with RC_SRC_EN clear
    reg_write(ND_REG_RC_SRC_EN, 32'h0);
    stage_write(0, COUNT, 32'd1);
    stage_write(1, MASK_LO, 32'h0);
    stage_write(1, MASK_EXT, 32'h1 << halt);
    stage_write(1, ACTION, 32'(1 << ND_ACT_STOP));
    reg_write(ND_REG_SEQ_CTRL, ctrl_word(1, 0, 1));
    check_stages();

    // An edge while stage 0 is current is no event of it
    halt_in[halt] = 1;
    repeat (6) @(posedge clk);
    #1ps halt_in[halt] = 0;
    repeat (4) @(posedge clk);
    #1ps;
    check_status(0, 0, 0);
    pulse_lines(first_line);
    check_status(1, 0, 0);

    // The edge reaches the merge two or three cycles after the change
    change = cycle + 1;
    halt_in[halt] = 1;
    repeat (8) @(posedge clk);
    #1ps;
    for (int d = 0; d < 2; d++) begin
      int second_stop = stop_cycle[d].size() == 2 ? stop_cycle[d][1] : 0;
      if (second_stop < change + 4 || second_stop > change + 5)
        fail($sformatf(
             "network %0d: stops in cycles %p, expected a second one in %0d or %0d",
             d,
             stop_cycle[d],
             change + 4,
             change + 5
             ));
    end
    if (stop_cycle[0][1] != stop_cycle[1][1]) fail("the two networks stopped in different cycles");
    stop_time = time_of[stop_cycle[0][1]];
    check_status(1, 0, 1);
    reg_read(ND_REG_SEQ_DONE_TIME_LO, stop_time[31:0]);
    reg_read(ND_REG_RC_STOP_TIME_LO, stop_time[31:0]);
    reg_read(ND_REG_RC_STOP_SRC, stop_src);
    reg_read(ND_REG_RC_IRQ_STATUS, 32'h6);
    if (trace_cycle[0].size() != 1 || trace_cycle[1].size() != 1)
      fail("trace trigger from a stage without the trace action");
    if (irq_cycles || halt_cycles) fail("irq or halt_req with RC_IRQ_EN clear and no halt action");

    #1ps halt_in[halt] = 0;
    reg_write(ND_REG_RC_CMD, 32'h2);
    reg_write(ND_REG_SEQ_CTRL, 32'h0, 4'h1);
    reg_write(ND_REG_RC_SRC_EN, 32'hFFFF_FFFF);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($urandom(seed));
    dbg_rst_raw_n = 0;
    ev_seq_event = '0;
    halt_in = '0;
    dbg_en = 0;
    bus_idle();
    repeat (3) @(posedge clk);
    release_debug_reset();
    case (test_name)
      "regs": test_regs();
      "refused": test_refused();
      "stages": test_stages();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(posedge clk);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
