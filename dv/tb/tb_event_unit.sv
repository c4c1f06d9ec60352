// Unit testbench of nd_event_unit against a cycle model of its counters, statistics and triggers
module tb_event_unit;
  `include "nd_defs.vh"

  import "DPI-C" function int unsigned nd_zlib_crc_block(
    input int unsigned crc,
    input longint unsigned lo,
    input longint unsigned hi
  );

  localparam int PortIndex = 3;
  localparam logic [15:0] PortBase = ND_REGION_PORT + PortIndex * ND_PORT_STRIDE;
  localparam int F = ND_NUM_FILTERS;
  localparam longint unsigned Max32 = 64'hFFFF_FFFF;
  localparam longint unsigned Max48 = 64'hFFFF_FFFF_FFFF;
  localparam int Watchdog = 400000;
  localparam int HistForced[4] = '{0, 1, 2, 15};

  // DUT signals
  logic clk = 1'b0;
  logic dbg_rst_n = 1'b0;
  logic dbg_en = 1'b0;
  logic sec_dbg_en = 1'b0;
  logic [F*ND_FLT_W-1:0] cfg_filter = '0;
  logic cfg_stat_filt_en = 1'b0;
  logic [1:0] cfg_stat_filt_sel = 2'd0;
  logic [15:0] cfg_hist_base = 16'd0;
  logic [3:0] cfg_hist_shift = 4'd0;
  logic [F*3-1:0] mon_match_count = '0;
  logic mon_beat = 1'b0;
  logic mon_cplw_valid = 1'b0;
  logic [ND_CPL_W-1:0] mon_cplw = '0;
  logic mon_cplr_valid = 1'b0;
  logic [ND_CPL_W-1:0] mon_cplr = '0;
  wire ev_trig_stop;
  wire ev_trig_halt;
  wire ev_trig_irq;
  wire ev_trig_trace;
  wire [F-1:0] ev_seq_event;
  wire ev_idle;
  logic rb_valid = 1'b0;
  logic rb_write = 1'b0;
  logic [15:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_wstrb = '0;
  logic rb_secure = 1'b0;
  wire rb_hit;
  wire [31:0] rb_rdata;

  nd_event_unit dut (
      .clk(clk),
      .dbg_rst_n(dbg_rst_n),
      .port_index(4'(PortIndex)),
      .dbg_en(dbg_en),
      .sec_dbg_en(sec_dbg_en),
      .cfg_filter(cfg_filter),
      .cfg_stat_filt_en(cfg_stat_filt_en),
      .cfg_stat_filt_sel(cfg_stat_filt_sel),
      .cfg_hist_base(cfg_hist_base),
      .cfg_hist_shift(cfg_hist_shift),
      .mon_match_count(mon_match_count),
      .mon_beat(mon_beat),
      .mon_cplw_valid(mon_cplw_valid),
      .mon_cplw(mon_cplw),
      .mon_cplr_valid(mon_cplr_valid),
      .mon_cplr(mon_cplr),
      .ev_trig_stop(ev_trig_stop),
      .ev_trig_halt(ev_trig_halt),
      .ev_trig_irq(ev_trig_irq),
      .ev_trig_trace(ev_trig_trace),
      .ev_seq_event(ev_seq_event),
      .ev_idle(ev_idle),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_secure(rb_secure),
      .rb_hit(rb_hit),
      .rb_rdata(rb_rdata)
  );

  always #5 clk = ~clk;

  // test knobs
  string test_name;
  int unsigned seed;
  int p_match;  // percent of cycles with a match count per filter
  int p_cpl;  // percent per direction
  int p_dbg_off;  // percent chance per cycle to start a disabled stretch
  int p_sec_flip;
  int p_secure;
  int p_op;  // percent of idle bus cycles that start an operation
  int p_clear;  // percent of operations that are a clear
  int p_snap;  // percent of operations that are a snapshot with a sweep
  int p_big_lat;
  int thresh_max;
  int run_cycles;
  bit do_saturation;
  bit do_pair;
  bit do_seq;
  int p_en_flip;  // per mille per filter and cycle

  // model state
  typedef struct {
    longint unsigned min;
    longint unsigned max;
    longint unsigned sum;
    longint unsigned count;
    longint unsigned hist[16];
  } lat_t;

  longint unsigned m_match[F];
  bit [F-1:0] m_trig_status;
  longint unsigned m_cycles;
  longint unsigned m_busy;
  lat_t m_lat[2];  // 0 read, 1 write
  int unsigned m_crc;
  longint unsigned s_cycles;
  longint unsigned s_busy;
  lat_t s_lat[2];
  int unsigned s_crc;

  // expectations and bookkeeping
  int cyc = 0;
  bit started = 0;
  bit [3:0] exp_trig;  // stop, halt, irq, trace for the current cycle
  bit [F-1:0] exp_seq;
  bit q_hist[2];  // qualified completion one and two cycles ago
  int snap_at = -1;
  int clear_at = -1;
  int req_cycle = -1;
  bit req_write;
  logic [15:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_wstrb;
  bit exp_hit;
  logic [31:0] exp_rdata;
  int resp_cycle = -1;
  int bus_busy_until = 0;
  int fired_pairs = 0;
  int fires = 0;
  int clears = 0;
  int snaps = 0;
  int reads = 0;
  bit [5:0] sat_seen = '0;  // match, cycles, busy, sum, count, bin
  int quiet = 0;

  // sequencer event cases reached
  int seq_events = 0;
  int seq_saturated = 0;
  int seq_in_clear = 0;
  int seq_thresh_zero = 0;
  int seq_no_action = 0;
  int seq_en_off = 0;
  int seq_dbg_off = 0;
  int dbg_off_left = 0;
  longint unsigned now_time;

  // operation queue for the register bus
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] wstrb;
  } op_t;
  op_t ops[$];

  task automatic fail(input string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cyc, msg);
    $fatal(1);
  endtask

  function automatic longint unsigned sat_add(longint unsigned a, longint unsigned b,
                                              longint unsigned max);
    longint unsigned s = a + b;
    return (s > max) ? max : s;
  endfunction

  function automatic lat_t lat_init();
    lat_t l;
    l.min = Max32;
    l.max = 0;
    l.sum = 0;
    l.count = 0;
    for (int b = 0; b < 16; b++) l.hist[b] = 0;
    return l;
  endfunction

  function automatic void model_reset();
    for (int f = 0; f < F; f++) m_match[f] = 0;
    m_trig_status = '0;
    m_cycles = 0;
    m_busy = 0;
    m_lat[0] = lat_init();
    m_lat[1] = lat_init();
    m_crc = 0;
  endfunction

  function automatic longint unsigned thresh_of(int f);
    return longint'(cfg_filter[f*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W]);
  endfunction

  function automatic bit [3:0] action_of(int f);
    return cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+:ND_ACT_W];
  endfunction

  function automatic longint unsigned latency_of(logic [ND_CPL_W-1:0] c);
    longint unsigned done = longint'(c[ND_CPL_DONE_LSB+:ND_TIME_W]);
    longint unsigned issue = longint'(c[ND_CPL_ISSUE_LSB+:ND_TIME_W]);
    longint unsigned l = (done - issue) & Max48;
    return (l > Max32) ? Max32 : l;
  endfunction

  function automatic void lat_add(int dir, longint unsigned lat);
    lat_t l = m_lat[dir];
    longint unsigned bin;
    if (lat < l.min) l.min = lat;
    if (lat > l.max) l.max = lat;
    l.sum = sat_add(l.sum, lat, Max48);
    l.count = sat_add(l.count, 1, Max32);
    if (lat < longint'(cfg_hist_base)) bin = 0;
    else begin
      bin = (lat - longint'(cfg_hist_base)) >> cfg_hist_shift;
      if (bin > 15) bin = 15;
    end
    l.hist[bin] = sat_add(l.hist[bin], 1, Max32);
    m_lat[dir] = l;
  endfunction

  function automatic void crc_add(logic [ND_CPL_W-1:0] c, bit write);
    bit hidden = c[ND_CPL_SECURE] & ~sec_dbg_en;
    longint unsigned lo;
    longint unsigned hi;
    logic [7:0] attr;
    attr = {c[ND_CPL_RESP_LSB+:2], write, c[ND_CPL_BURST_LSB+:2], c[ND_CPL_SIZE_LSB+:3]};
    lo = hidden ? 0 : longint'(c[ND_CPL_ADDR_LSB+:32]);
    lo |= longint'(c[ND_CPL_ID_LSB+:6]) << 32;
    lo |= longint'(c[ND_CPL_LEN_LSB+:8]) << 40;
    lo |= longint'(attr) << 48;
    lo |= longint'(c[ND_CPL_MATCH_LSB+:4]) << 56;
    hi = (hidden || !c[ND_CPL_DATA_VALID]) ? 0 : c[ND_CPL_DATA_LSB+:64];
    m_crc = nd_zlib_crc_block(m_crc, lo, hi);
  endfunction

  function automatic bit stat_ok(logic valid, logic [ND_CPL_W-1:0] c);
    return dbg_en && valid && c[ND_CPL_TRACKED] &&
        (!cfg_stat_filt_en || c[ND_CPL_MATCH_LSB+cfg_stat_filt_sel]);
  endfunction

  function automatic bit crc_ok(logic valid, logic [ND_CPL_W-1:0] c);
    return dbg_en && valid && c[ND_CPL_TRACKED] && (c[ND_CPL_MATCH_LSB+:4] != 0);
  endfunction

  // Process the inputs of the cycle that ends at this edge.
  function automatic void model_step();
    bit [F-1:0] fire = '0;

    // sequencer events, whatever the counter, THRESH and ACTION
    for (int f = 0; f < F; f++) begin
      bit present = mon_match_count[f*3+:3] != 0;
      bit enabled = cfg_filter[f*ND_FLT_W+ND_FLT_EN];
      exp_seq[f] = dbg_en && enabled && present;
      if (exp_seq[f]) begin
        seq_events++;
        if (m_match[f] == Max32) seq_saturated++;
        if (clear_at == cyc) seq_in_clear++;
        if (thresh_of(f) == 0) seq_thresh_zero++;
        if (action_of(f) == 0) seq_no_action++;
      end
      if (present && dbg_en && !enabled) seq_en_off++;
      if (present && !dbg_en && enabled) seq_dbg_off++;
    end

    if (snap_at == cyc) begin
      s_cycles = m_cycles;
      s_busy = m_busy;
      s_lat = m_lat;
      s_crc = m_crc;
    end
    if (clear_at == cyc) begin
      model_reset();
    end else begin
      for (int f = 0; f < F; f++) begin
        longint unsigned add = dbg_en ? longint'(mon_match_count[f*3+:3]) : 0;
        longint unsigned next = sat_add(m_match[f], add, Max32);
        longint unsigned th = thresh_of(f);
        if (th != 0 && m_match[f] < th && next >= th) fire[f] = 1'b1;
        m_match[f] = next;
      end
      m_trig_status |= fire;
      if (dbg_en) begin
        m_cycles = sat_add(m_cycles, 1, Max48);
        if (mon_beat) m_busy = sat_add(m_busy, 1, Max48);
      end
      if (stat_ok(mon_cplr_valid, mon_cplr)) lat_add(0, latency_of(mon_cplr));
      if (stat_ok(mon_cplw_valid, mon_cplw)) lat_add(1, latency_of(mon_cplw));
      if (crc_ok(mon_cplw_valid, mon_cplw)) crc_add(mon_cplw, 1'b1);
      if (crc_ok(mon_cplr_valid, mon_cplr)) crc_add(mon_cplr, 1'b0);
    end
    exp_trig = '0;
    for (int f = 0; f < F; f++) begin
      if (fire[f]) exp_trig |= action_of(f);
      if (m_match[f] == Max32) sat_seen[0] = 1'b1;
    end
    if (m_cycles == Max48) sat_seen[1] = 1'b1;
    if (m_busy == Max48) sat_seen[2] = 1'b1;
    for (int d = 0; d < 2; d++) begin
      if (m_lat[d].sum == Max48) sat_seen[3] = 1'b1;
      if (m_lat[d].count == Max32) sat_seen[4] = 1'b1;
      for (int b = 0; b < 16; b++) if (m_lat[d].hist[b] == Max32) sat_seen[5] = 1'b1;
    end
    if ($countones(fire) > 1) fired_pairs++;
    fires += $countones(fire);
  endfunction

  function automatic bit any_qualified();
    return stat_ok(mon_cplw_valid, mon_cplw) || stat_ok(mon_cplr_valid, mon_cplr) ||
        crc_ok(mon_cplw_valid, mon_cplw) || crc_ok(mon_cplr_valid, mon_cplr);
  endfunction

  function automatic logic [31:0] lat_word(lat_t l, int idx);
    case (idx)
      0: return l.min[31:0];
      1: return l.max[31:0];
      2: return l.sum[31:0];
      3: return {16'd0, l.sum[47:32]};
      default: return l.count[31:0];
    endcase
  endfunction

  // expected read data of one event register, by offset inside the port block
  function automatic logic [31:0] reg_value(logic [15:0] off);
    int w = (off - ND_REG_EV_CTRL) >> 2;
    if (off >= ND_REG_EV_RHIST && off < ND_REG_EV_WHIST) return s_lat[0].hist[w-32][31:0];
    if (off >= ND_REG_EV_WHIST) return s_lat[1].hist[w-48][31:0];
    if (off >= ND_REG_EV_MATCH && off < ND_REG_EV_MATCH + 16)
      return m_match[(off-ND_REG_EV_MATCH)>>2][31:0];
    case (off)
      ND_REG_EV_CYCLES_LO: return s_cycles[31:0];
      ND_REG_EV_CYCLES_HI: return {16'd0, s_cycles[47:32]};
      ND_REG_EV_BUSY_LO: return s_busy[31:0];
      ND_REG_EV_BUSY_HI: return {16'd0, s_busy[47:32]};
      ND_REG_EV_CRC: return s_crc;
      ND_REG_EV_TRIG_STATUS: return {28'd0, m_trig_status};
      default: ;
    endcase
    if (off >= ND_REG_EV_RLAT_MIN && off <= ND_REG_EV_RLAT_COUNT)
      return lat_word(s_lat[0], (off - ND_REG_EV_RLAT_MIN) >> 2);
    if (off >= ND_REG_EV_WLAT_MIN && off <= ND_REG_EV_WLAT_COUNT)
      return lat_word(s_lat[1], (off - ND_REG_EV_WLAT_MIN) >> 2);
    return 32'd0;
  endfunction

  function automatic void push_read(logic [15:0] addr);
    op_t o;
    o.write = 0;
    o.addr = addr;
    o.wdata = $urandom;
    o.wstrb = 4'hF;
    ops.push_back(o);
  endfunction

  function automatic void push_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    op_t o;
    o.write = 1;
    o.addr = addr;
    o.wdata = data;
    o.wstrb = strb;
    ops.push_back(o);
  endfunction

  function automatic void push_sweep();
    push_write(PortBase + ND_REG_EV_CTRL, 32'h1, 4'h1);
    for (int w = 0; w < 64; w++) push_read(PortBase + ND_REG_EV_CTRL + 16'(w * 4));
  endfunction

  // random completion bundle
  function automatic logic [ND_CPL_W-1:0] make_cpl(bit write);
    logic [ND_CPL_W-1:0] c = '0;
    longint unsigned lat;
    c[ND_CPL_WRITE] = write;
    c[ND_CPL_ID_LSB+:6] = $urandom;
    c[ND_CPL_RESP_LSB+:2] = $urandom;
    if ($urandom_range(99) < 10) return c;
    c[ND_CPL_TRACKED] = 1'b1;
    c[ND_CPL_SECURE] = ($urandom_range(99) < p_secure);
    c[ND_CPL_DATA_VALID] = ($urandom_range(99) < 90);
    c[ND_CPL_MATCH_LSB+:4] = ($urandom_range(99) < 30) ? 4'd0 : 4'($urandom);
    c[ND_CPL_LEN_LSB+:8] = $urandom;
    c[ND_CPL_SIZE_LSB+:3] = $urandom;
    c[ND_CPL_BURST_LSB+:2] = $urandom;
    c[ND_CPL_PROT_LSB+:3] = {1'b0, ~c[ND_CPL_SECURE], 1'b0};
    c[ND_CPL_ADDR_LSB+:32] = $urandom;
    c[ND_CPL_DATA_LSB+:64] = {$urandom, $urandom};
    if ($urandom_range(999) < p_big_lat) lat = {$urandom_range(3), $urandom};
    else if ($urandom_range(99) < 70) lat = $urandom_range(300);
    else lat = $urandom_range(70000);
    c[ND_CPL_DONE_LSB+:48] = now_time[47:0];
    c[ND_CPL_ISSUE_LSB+:48] = 48'(now_time - lat);
    return c;
  endfunction

  function automatic void random_config();
    cfg_filter = '0;
    for (int f = 0; f < F; f++) begin
      longint unsigned th;
      if ($urandom_range(99) < 15) th = 0;
      else th = $urandom_range(thresh_max, 1);
      cfg_filter[f*ND_FLT_W+ND_FLT_EN] = 1'b1;
      cfg_filter[f*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W] = th[31:0];
      cfg_filter[f*ND_FLT_W+ND_FLT_ACTION_LSB+:ND_ACT_W] = 4'($urandom);
      cfg_filter[f*ND_FLT_W+ND_FLT_TRACE_EN] = $urandom;
    end
    cfg_hist_base = $urandom_range(200);
    cfg_hist_shift = $urandom_range(6);
  endfunction

  // register bus engine: one access in flight, request in cycle 0, response in cycle 2
  task automatic bus_check();
    if (resp_cycle == cyc) begin
      if (rb_hit !== exp_hit || rb_rdata !== exp_rdata)
        fail($sformatf(
            "%s addr=%h expected hit=%0d rdata=%h seen hit=%0d rdata=%h",
            req_write ? "write" : "read",
            req_addr,
            exp_hit,
            exp_rdata,
            rb_hit,
            rb_rdata
        ));
      resp_cycle = -1;
    end else if (rb_hit !== 1'b0 || rb_rdata !== 32'd0) begin
      fail($sformatf("response without a request hit=%0d rdata=%h", rb_hit, rb_rdata));
    end
  endtask

  // expected response of a request in the ending cycle, after the model took that cycle
  task automatic bus_request();
    if (req_cycle == cyc) begin
      logic [15:0] off = req_addr - PortBase;
      exp_hit = (req_addr >= PortBase + ND_PORT_EVENT_OFFSET) &&
          (req_addr < PortBase + ND_PORT_STRIDE);
      exp_rdata = (exp_hit && !req_write) ? reg_value(off) : 32'd0;
      if (exp_hit && req_write && off == ND_REG_EV_CTRL && req_wstrb[0]) begin
        if (req_wdata[ND_EV_CTRL_SNAPSHOT]) begin
          snap_at = cyc + 1;
          snaps++;
        end
        if (req_wdata[ND_EV_CTRL_CLEAR]) begin
          clear_at = cyc + 1;
          clears++;
        end
      end
      if (!req_write) reads++;
      resp_cycle = cyc + 2;
    end
  endtask

  task automatic drive_bus();
    // The sequencer test forces match counters while clears are frequent. No access is started
    // around a force, so that no clear or read meets the forced value in the DUT alone.
    bit hold = do_seq && (cyc % 400) >= 190 && (cyc % 400) < 215;
    rb_valid <= 1'b0;
    rb_write <= 1'b0;
    rb_addr <= 16'($urandom);
    rb_wdata <= $urandom;
    rb_wstrb <= 4'($urandom);
    rb_secure <= $urandom;
    if (cyc + 1 >= bus_busy_until && ops.size() == 0 && !hold && $urandom_range(99) < p_op) begin
      int kind = $urandom_range(99);
      if (kind < p_clear) push_write(PortBase + ND_REG_EV_CTRL, 32'h2 | 32'($urandom_range(1)), 4'h1);
      else if (kind < p_clear + p_snap) push_sweep();
      else if (kind < p_clear + p_snap + 10) begin
        // writes that must be ignored
        case ($urandom_range(3))
          0: push_write(PortBase + ND_REG_EV_CTRL, 32'h3, 4'hE);
          1: push_write(PortBase + ND_REG_EV_MATCH + 16'($urandom_range(3) * 4), $urandom, 4'hF);
          2: push_write(PortBase + ND_REG_EV_CTRL - ND_PORT_STRIDE, 32'h3, 4'hF);
          default: push_write(PortBase + ND_REG_EV_CTRL + ND_PORT_STRIDE, 32'h3, 4'hF);
        endcase
      end else if (kind < p_clear + p_snap + 15) begin
        push_read(PortBase + 16'($urandom_range(127) * 4) - 16'h100);
      end else begin
        push_read(PortBase + ND_REG_EV_CTRL + 16'($urandom_range(63) * 4));
      end
    end
    if (cyc + 1 >= bus_busy_until && ops.size() != 0 && !hold) begin
      op_t o = ops.pop_front();
      rb_valid <= 1'b1;
      rb_write <= o.write;
      rb_addr <= o.addr;
      rb_wdata <= o.wdata;
      rb_wstrb <= o.wstrb;
      req_cycle = cyc + 1;
      req_write = o.write;
      req_addr = o.addr;
      req_wdata = o.wdata;
      req_wstrb = o.wstrb;
      bus_busy_until = cyc + 1 + 3 + $urandom_range(1);
    end
  endtask

  // saturation: load near-maximum values into the DUT and the model together
  bit force_now = 0;
  int force_step = 0;

  task automatic force_dut();
    case (do_seq ? 0 : force_step % 4)
      0: begin
        force dut.ev_match_q[0] = 32'hFFFF_FFF0;
        force dut.ev_match_q[1] = 32'hFFFF_FFF1;
        force dut.ev_match_q[2] = 32'hFFFF_FFF2;
        force dut.ev_match_q[3] = 32'hFFFF_FFF3;
      end
      1: begin
        force dut.ev_cycles_q = 48'hFFFF_FFFF_FFF0;
        force dut.ev_busy_q = 48'hFFFF_FFFF_FFF8;
      end
      2: begin
        force dut.u_rlat.ev_sum_q = 48'hFFFF_FFFF_0000;
        force dut.u_rlat.ev_count_q = 32'hFFFF_FFF0;
        force dut.u_wlat.ev_sum_q = 48'hFFFF_FFFE_0000;
        force dut.u_wlat.ev_count_q = 32'hFFFF_FFF8;
      end
      default: begin
        force dut.u_rlat.ev_hist_q[0] = 32'hFFFF_FFF8;
        force dut.u_rlat.ev_hist_q[1] = 32'hFFFF_FFF8;
        force dut.u_rlat.ev_hist_q[2] = 32'hFFFF_FFF8;
        force dut.u_rlat.ev_hist_q[15] = 32'hFFFF_FFF8;
        force dut.u_wlat.ev_hist_q[0] = 32'hFFFF_FFFC;
        force dut.u_wlat.ev_hist_q[1] = 32'hFFFF_FFFC;
        force dut.u_wlat.ev_hist_q[2] = 32'hFFFF_FFFC;
        force dut.u_wlat.ev_hist_q[15] = 32'hFFFF_FFFC;
      end
    endcase
  endtask

  function automatic void force_model();
    case (do_seq ? 0 : force_step % 4)
      0: begin
        for (int f = 0; f < F; f++) m_match[f] = 64'hFFFF_FFF0 + f;
      end
      1: begin
        m_cycles = 64'hFFFF_FFFF_FFF0;
        m_busy = 64'hFFFF_FFFF_FFF8;
      end
      2: begin
        m_lat[0].sum = 64'hFFFF_FFFF_0000;
        m_lat[0].count = 64'hFFFF_FFF0;
        m_lat[1].sum = 64'hFFFF_FFFE_0000;
        m_lat[1].count = 64'hFFFF_FFF8;
      end
      default: begin
        foreach (HistForced[i]) begin
          m_lat[0].hist[HistForced[i]] = 64'hFFFF_FFF8;
          m_lat[1].hist[HistForced[i]] = 64'hFFFF_FFFC;
        end
      end
    endcase
  endfunction

  task automatic release_force();
    release dut.ev_match_q[0];
    release dut.ev_match_q[1];
    release dut.ev_match_q[2];
    release dut.ev_match_q[3];
    release dut.ev_cycles_q;
    release dut.ev_busy_q;
    release dut.u_rlat.ev_sum_q;
    release dut.u_rlat.ev_count_q;
    release dut.u_wlat.ev_sum_q;
    release dut.u_wlat.ev_count_q;
    release dut.u_rlat.ev_hist_q[0];
    release dut.u_rlat.ev_hist_q[1];
    release dut.u_rlat.ev_hist_q[2];
    release dut.u_rlat.ev_hist_q[15];
    release dut.u_wlat.ev_hist_q[0];
    release dut.u_wlat.ev_hist_q[1];
    release dut.u_wlat.ev_hist_q[2];
    release dut.u_wlat.ev_hist_q[15];
  endtask

  // A value forced in the second half of a cycle replaces the DUT's update at the edge that ends
  // it and is released half a cycle later, so the next update starts from it.
  bit release_pending = 0;

  always @(negedge clk) begin
    if (release_pending) begin
      release_force();
      release_pending = 0;
    end
    // a forced value moves a counter down, which the bound checker rightly flags
    if (force_now) begin
      $assertoff;
      force_dut();
    end else if (!release_pending && do_saturation && quiet == 0) begin
      $asserton;
    end
  end

  // main cycle process

  always @(posedge clk) begin
    if (started) begin
      // outputs of the ending cycle
      if ({ev_trig_stop, ev_trig_halt, ev_trig_irq, ev_trig_trace} !==
          {exp_trig[ND_ACT_STOP], exp_trig[ND_ACT_HALT], exp_trig[ND_ACT_IRQ], exp_trig[ND_ACT_TRACE]})
        fail($sformatf(
            "trigger expected stop/halt/irq/trace=%b%b%b%b seen %b%b%b%b",
            exp_trig[ND_ACT_STOP],
            exp_trig[ND_ACT_HALT],
            exp_trig[ND_ACT_IRQ],
            exp_trig[ND_ACT_TRACE],
            ev_trig_stop,
            ev_trig_halt,
            ev_trig_irq,
            ev_trig_trace
        ));
      if (ev_seq_event !== exp_seq)
        fail($sformatf("ev_seq_event expected %b seen %b", exp_seq, ev_seq_event));
      begin
        bit exp_idle;
        exp_idle = !mon_cplw_valid && !mon_cplr_valid && mon_match_count == 0 &&
            !q_hist[0] && !q_hist[1];
        if (ev_idle !== exp_idle) fail($sformatf("ev_idle expected %0d seen %0d", exp_idle, ev_idle));
      end
      bus_check();
      q_hist[1] = q_hist[0];
      q_hist[0] = any_qualified();
      // the DUT already shows the forced values in the second half of the cycle
      if (force_now) force_model();
      model_step();
      bus_request();
      if (force_now) begin
        force_model();
        force_now = 0;
        release_pending = 1;
        force_step++;
      end

      // next inputs
      if (cyc >= Watchdog) fail("watchdog");
      now_time = now_time + 1;
      if (quiet > 0) quiet--;
      if (dbg_off_left > 0) dbg_off_left--;
      else if ($urandom_range(999) < p_dbg_off) dbg_off_left = $urandom_range(40, 5);
      dbg_en <= (dbg_off_left == 0);
      if ($urandom_range(999) < p_sec_flip) sec_dbg_en <= ~sec_dbg_en;
      if (do_seq) begin
        for (int f = 0; f < F; f++)
          if ($urandom_range(999) < p_en_flip)
            cfg_filter[f*ND_FLT_W+ND_FLT_EN] <= ~cfg_filter[f*ND_FLT_W+ND_FLT_EN];
      end
      mon_beat <= $urandom_range(1);
      begin
        logic [F*3-1:0] mc;
        mc = '0;
        for (int f = 0; f < F; f++) begin
          if ($urandom_range(99) < p_match) mc[f*3+:3] = 3'($urandom_range(4));
        end
        // filters 0 and 1 share threshold and stream, so they cross in one cycle
        if (do_pair) mc[5:3] = mc[2:0];
        if (quiet > 0) mc = '0;
        mon_match_count <= mc;
      end
      if (quiet == 0 && $urandom_range(99) < p_cpl) begin
        mon_cplw_valid <= 1'b1;
        mon_cplw <= make_cpl(1'b1);
      end else begin
        mon_cplw_valid <= 1'b0;
        mon_cplw <= $urandom_range(1) ? make_cpl(1'b1) : '0;
      end
      if (quiet == 0 && $urandom_range(99) < p_cpl) begin
        mon_cplr_valid <= 1'b1;
        mon_cplr <= make_cpl(1'b0);
      end else begin
        mon_cplr_valid <= 1'b0;
        mon_cplr <= '0;
      end
      if (do_saturation && quiet == 0 && (cyc % 400) == 200) quiet = 6;
      if (do_saturation && quiet == 3) force_now = 1;
      drive_bus();
    end
    cyc++;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    p_match = 20;
    p_cpl = 40;
    p_dbg_off = 2;
    p_sec_flip = 5;
    p_secure = 30;
    p_op = 20;
    p_clear = 5;
    p_snap = 10;
    p_big_lat = 5;
    thresh_max = 400;
    run_cycles = 100000;
    do_saturation = 0;
    do_pair = 0;
    do_seq = 0;
    p_en_flip = 0;
    case (test_name)
      "random": ;
      "triggers": begin
        thresh_max = 30;
        p_clear = 30;
        p_match = 40;
        do_pair = 1;
      end
      "clear": begin
        p_clear = 50;
        p_op = 40;
        p_cpl = 70;
      end
      "snapshot": begin
        p_snap = 80;
        p_op = 60;
        p_cpl = 70;
      end
      "statfilter": begin
        cfg_stat_filt_en = 1'b1;
        cfg_stat_filt_sel = 2'($urandom);
      end
      "secure": begin
        p_secure = 70;
        p_sec_flip = 50;
      end
      "saturation": begin
        do_saturation = 1;
        p_clear = 0;
        p_match = 90;
        p_cpl = 60;
        p_big_lat = 100;
      end
      "seq_event": begin
        // Counters forced to saturation every 400 cycles, frequent clears, and filters that
        // switch EN on and off and come with THRESH 0 or no ACTION
        do_saturation = 1;
        do_seq = 1;
        p_en_flip = 20;
        p_match = 50;
        p_clear = 40;
        p_op = 30;
        p_dbg_off = 4;
        thresh_max = 60;
      end
      default: begin
        $display("RESULT FAIL %s seed=%0d cycle=0 unknown test", test_name, seed);
        $fatal(1);
      end
    endcase
    // The cycle process draws from the thread's generator, which the process seed above does
    // not reach. The older tests keep their stimulus.
    if (do_seq) void'($urandom(seed));
    random_config();
    if (do_seq) begin
      cfg_filter[1*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W] = 32'd0;
      cfg_filter[2*ND_FLT_W+ND_FLT_ACTION_LSB+:ND_ACT_W] = 4'd0;
    end
    if (do_saturation && !do_seq) begin
      for (int f = 0; f < F; f++)
        cfg_filter[f*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W] = (f == 3) ? 32'hFFFF_FFFF : 32'hFFFF_FFF4 + 32'(f);
    end
    if (do_pair) begin
      cfg_filter[0*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W] = 32'd6;
      cfg_filter[1*ND_FLT_W+ND_FLT_THRESH_LSB+:ND_THRESH_W] = 32'd6;
      cfg_filter[0*ND_FLT_W+ND_FLT_ACTION_LSB+:ND_ACT_W] = 4'b0001;
      cfg_filter[1*ND_FLT_W+ND_FLT_ACTION_LSB+:ND_ACT_W] = 4'b0100;
    end
    now_time = {16'h0123, $urandom};
    model_reset();
    s_cycles = 0;
    s_busy = 0;
    s_lat[0] = lat_init();
    s_lat[1] = lat_init();
    s_crc = 0;
    exp_trig = '0;
    exp_seq = '0;
    q_hist[0] = 0;
    q_hist[1] = 0;
    repeat (3) @(posedge clk);
    dbg_rst_n = 1'b1;
    @(posedge clk);
    started = 1;
    wait (cyc >= run_cycles);
    @(posedge clk);
    // drain and final sweep
    p_cpl = 0;
    p_op = 0;
    p_dbg_off = 0;
    wait (ops.size() == 0 && resp_cycle == -1);
    push_sweep();
    wait (ops.size() == 0 && resp_cycle == -1);
    repeat (4) @(posedge clk);
    if (fires == 0) fail("no trigger fired");
    if (snaps == 0 || reads == 0) fail("no snapshot read");
    if (do_pair && fired_pairs == 0) fail("no two filters fired in one cycle");
    if (test_name == "clear" && clears < 20) fail("too few clears");
    if (do_saturation && !do_seq && sat_seen != '1)
      fail($sformatf("saturation not reached %b", sat_seen));
    if (do_seq) begin
      $display("sequencer events %0d: saturated %0d, in a clear %0d, THRESH 0 %0d, no ACTION %0d",
               seq_events, seq_saturated, seq_in_clear, seq_thresh_zero, seq_no_action);
      $display("sequencer events withheld: EN off %0d, dbg_en off %0d", seq_en_off, seq_dbg_off);
      if (seq_saturated == 0 || seq_in_clear == 0 || seq_thresh_zero == 0 || seq_no_action == 0 ||
          seq_en_off == 0 || seq_dbg_off == 0)
        fail("a sequencer event case was not reached");
    end
    $display("fires=%0d pairs=%0d clears=%0d snapshots=%0d reads=%0d", fires, fired_pairs, clears,
             snaps, reads);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
