// Unit testbench of the trace sink, with an AXI4 memory model on its write port
module tb_sink;

  localparam int MAX_CYCLES = 600000;
  localparam int WINDOW = 1024;

  localparam logic [15:0] R_CTRL = 16'h0400;
  localparam logic [15:0] R_STATUS = 16'h0404;
  localparam logic [15:0] R_POST_TRIG = 16'h0408;
  localparam logic [15:0] R_WRPTR = 16'h040C;
  localparam logic [15:0] R_RING_BASE = 16'h0410;
  localparam logic [15:0] R_RING_SIZE = 16'h0414;
  localparam logic [15:0] R_RING_RDPTR = 16'h0418;
  localparam logic [15:0] R_SHARE = 16'h041C;
  localparam logic [15:0] R_ERR_ADDR = 16'h0420;
  localparam logic [15:0] R_BUF_ADDR = 16'h0424;
  localparam logic [15:0] R_BUF_LO = 16'h0428;
  localparam logic [15:0] R_BUF_HI = 16'h042C;
  localparam logic [15:0] R_WORDS = 16'h0430;

  localparam int C_ENABLE = 1;
  localparam int C_MODE = 2;
  localparam int C_STOP = 4;
  localparam int C_CLEAR = 8;
  localparam int C_FLUSH = 16;

  localparam int S_FULL = 0;
  localparam int S_TRIG = 1;
  localparam int S_FROZEN = 2;
  localparam int S_ERROR = 3;
  localparam int S_WRAPPED = 4;
  localparam int S_SECURE = 5;
  localparam int S_LOCKED = 6;
  localparam int S_IDLE = 7;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Trace port clock, slower than clk and unrelated to it unless a stream test
  // shapes it. One period in trc_stretch is a unit longer, so the phase against
  // clk drifts, and trc_shift delays the next rising edge once. trc_hold stops
  // the clock low, or high with trc_hold_high.
  logic trc_clk = 1'b0;
  int trc_high = 7;
  int trc_low = 7;
  int trc_stretch = 0;
  int trc_shift = 0;
  bit trc_hold = 1'b0;
  bit trc_hold_high = 1'b0;
  bit trc_held = 1'b0;

  initial begin
    int periods;
    periods = 0;
    forever begin
      #(trc_low + trc_shift + ((trc_stretch != 0 && periods % trc_stretch == 0) ? 1 : 0));
      trc_shift = 0;
      if (trc_hold && !trc_hold_high) begin
        trc_held = 1'b1;
        wait (!trc_hold);
        trc_held = 1'b0;
      end
      trc_clk = 1'b1;
      #(trc_high);
      if (trc_hold && trc_hold_high) begin
        trc_held = 1'b1;
        wait (!trc_hold);
        trc_held = 1'b0;
      end
      trc_clk = 1'b0;
      periods++;
    end
  end

  // reset inputs as the system drives them, and the nets the sink sees
  logic dbg_rst_n = 1'b0;
  logic fn_rst_n = 1'b0;
  wire dbg_rst_n_sync;
  wire dbg_rst_n_clk;
  wire fn_rst_n_clk;

  /* verilator lint_off PINCONNECTEMPTY */
  // A fall within a setup time of an edge can be missed at that edge by the
  // synchronizer's second stage, so the clocked net acts one edge late while
  // the pin net has already fallen. dbg_late_fall and fn_late_fall model that
  // for the next fall.
  logic dbg_late_fall = 1'b0;
  logic fn_late_fall = 1'b0;

  tb_sink_reset_nets u_dbg_nets (
      .clk       (clk),
      .late_fall (dbg_late_fall),
      .rst_n     (dbg_rst_n),
      .rst_n_sync(dbg_rst_n_sync),
      .rst_n_clk (dbg_rst_n_clk)
  );

  tb_sink_reset_nets u_fn_nets (
      .clk       (clk),
      .late_fall (fn_late_fall),
      .rst_n     (fn_rst_n),
      .rst_n_sync(),
      .rst_n_clk (fn_rst_n_clk)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic sec_dbg_en = 1'b1;
  logic fn_valid = 1'b0;
  logic [63:0] fn_data = '0;
  logic fn_sop = 1'b0;
  logic fn_eop = 1'b0;
  logic fn_secure = 1'b0;
  wire snk_ready;
  logic trace_trigger = 1'b0;
  wire snk_sync_req;
  wire snk_awvalid;
  logic snk_awready = 1'b0;
  wire [5:0] snk_awid;
  wire [31:0] snk_awaddr;
  wire [7:0] snk_awlen;
  wire [2:0] snk_awsize;
  wire [1:0] snk_awburst;
  wire [3:0] snk_awcache;
  wire [2:0] snk_awprot;
  wire snk_wvalid;
  logic snk_wready = 1'b0;
  wire [63:0] snk_wdata;
  wire [7:0] snk_wstrb;
  wire snk_wlast;
  logic snk_bvalid = 1'b0;
  wire snk_bready;
  logic [5:0] snk_bid = '0;
  logic [1:0] snk_bresp = '0;
  logic rb_valid = 1'b0;
  logic rb_write = 1'b0;
  logic [15:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_wstrb = '0;
  logic rb_secure = 1'b0;
  wire rb_hit;
  wire [31:0] rb_rdata;
  wire trc_clk_out;
  wire [15:0] trc_data;
  wire trc_valid;
  wire trc_start;

  nd_trace_sink dut (
      .clk          (clk),
      .dbg_rst_n    (dbg_rst_n_sync),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .fn_rst_n_clk (fn_rst_n_clk),
      .sec_dbg_en   (sec_dbg_en),
      .fn_valid     (fn_valid),
      .fn_data      (fn_data),
      .fn_sop       (fn_sop),
      .fn_eop       (fn_eop),
      .fn_secure    (fn_secure),
      .snk_ready    (snk_ready),
      .trace_trigger(trace_trigger),
      .snk_sync_req (snk_sync_req),
      .snk_awvalid  (snk_awvalid),
      .snk_awready  (snk_awready),
      .snk_awid     (snk_awid),
      .snk_awaddr   (snk_awaddr),
      .snk_awlen    (snk_awlen),
      .snk_awsize   (snk_awsize),
      .snk_awburst  (snk_awburst),
      .snk_awcache  (snk_awcache),
      .snk_awprot   (snk_awprot),
      .snk_wvalid   (snk_wvalid),
      .snk_wready   (snk_wready),
      .snk_wdata    (snk_wdata),
      .snk_wstrb    (snk_wstrb),
      .snk_wlast    (snk_wlast),
      .snk_bvalid   (snk_bvalid),
      .snk_bready   (snk_bready),
      .snk_bid      (snk_bid),
      .snk_bresp    (snk_bresp),
      .rb_valid     (rb_valid),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_wstrb     (rb_wstrb),
      .rb_secure    (rb_secure),
      .rb_hit       (rb_hit),
      .rb_rdata     (rb_rdata),
      .trc_clk      (trc_clk),
      .trc_clk_out  (trc_clk_out),
      .trc_data     (trc_data),
      .trc_valid    (trc_valid),
      .trc_start    (trc_start)
  );

  string test_name;
  int unsigned seed;
  longint cycle = 0;
  int fails = 0;

  task automatic fail(string msg);
    if (fails == 0) begin
      $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, msg);
    end
    fails++;
    $fatal(1, "stopping on first failure");
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Record source and the reference stream
  // ---------------------------------------------------------------------------
  bit gen_run = 1'b0;
  int valid_pct = 100;
  int secure_pct = 0;
  int rec_left = 0;
  int unsigned seq = 0;
  logic [63:0] rec_words[4];
  int rec_len;
  int rec_pos;
  bit mem_mode = 1'b0;

  logic [63:0] exp_stream[$];     // every word the sink must write, pads included
  longint accepted = 0;
  longint accepted_after_trig = 0;
  bit trig_seen = 1'b0;
  longint post_limit = 0;
  bit in_rec = 1'b0;
  int cur_len = 0;
  longint last_accept_cycle = 0;

  function automatic void model_pad_to(int unit);
    while ((exp_stream.size() % unit) != 0) exp_stream.push_back(64'd0);
  endfunction

  always @(posedge clk) begin
    if (dbg_rst_n) begin
      if (fn_valid && snk_ready) begin
        if (fn_sop) begin
          int n;
          n = int'(fn_data[9:8]) + 1;
          if ((exp_stream.size() % 64) + n > 64) model_pad_to(64);
          if (trig_seen && (accepted_after_trig >= post_limit)) begin
            fail("record started after the post-trigger count was reached");
          end
          cur_len = n;
        end
        exp_stream.push_back(fn_data);
        accepted++;
        last_accept_cycle = cycle;
        if (trig_seen) accepted_after_trig++;
        in_rec = !fn_eop;
      end
      if (trace_trigger && !trig_seen) trig_seen = 1'b1;
    end
  end

  // Driver, one word per cycle at most, records back to back
  bit rec_active = 1'b0;

  always @(posedge clk) begin
    if (fn_valid && snk_ready) begin
      rec_pos++;
      if (rec_pos == rec_len) rec_active = 1'b0;
    end
    if (!rec_active && gen_run && ($urandom_range(99) < valid_pct)) begin
      bit sec;
      rec_len = $urandom_range(4, 1);
      rec_pos = 0;
      sec = $urandom_range(99) < secure_pct;
      for (int w = 0; w < 4; w++) rec_words[w] = {$urandom, $urandom};
      rec_words[0][3:0] = ($urandom_range(1) == 1) ? 4'd1 : 4'd2;
      rec_words[0][7:4] = 4'($urandom_range(15));
      rec_words[0][9:8] = 2'(rec_len - 1);
      rec_words[0][10] = sec;
      rec_words[0][63:35] = 29'(seq);
      seq++;
      fn_secure <= sec;
      rec_active = 1'b1;
    end
    if (rec_active) begin
      fn_valid <= 1'b1;
      fn_data <= rec_words[rec_pos];
      fn_sop <= (rec_pos == 0);
      fn_eop <= (rec_pos == rec_len - 1);
    end else begin
      fn_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 memory model
  // ---------------------------------------------------------------------------
  logic [63:0] mem[longint];
  int aw_pct = 80;
  int w_pct = 80;
  int b_pct = 80;
  int b_delay = 4;
  bit hold_w = 1'b0;
  bit hold_b = 1'b0;            // no new BVALID while set
  int err_burst = -1;           // index of the burst answered with SLVERR
  logic [31:0] aw_q[$];
  logic [63:0] wbeat_q[$];
  logic [7:0] wstrb_q[$];
  longint b_due[$];
  logic [1:0] b_resp_q[$];
  logic [31:0] b_addr_q[$];
  logic [31:0] b_addr_out = '0;  // address of the burst whose response is on the bus
  int bursts_done = 0;          // bursts committed since the start
  int bursts_ok = 0;            // OKAY responses handed over
  int aw_count = 0;
  longint w_hs[$];
  int beats_zero_strb = 0;
  int sync_pulses = 0;
  logic [31:0] ring_base = 32'h8000_0000;
  int ring_log2 = 12;
  logic [31:0] err_addr_seen = '0;
  bit check_strobed = 1'b0;     // strobed beats must carry the ring words of their offset
  int strobed_checked = 0;

  always @(posedge clk) begin
    if (dbg_rst_n && snk_sync_req) sync_pulses++;
  end

  // The memory side takes the clocked functional reset, as snk_rst_n at the
  // top, on its reset pins. With mem_clocked set it samples that reset at clock
  // edges instead, which the integration rule allows as well, and then still
  // drives its outputs of edge 1 in cycle 1.
  bit mem_clocked = 1'b0;
  wire mem_rst_n = fn_rst_n_clk;
  wire mem_rst_pin_n = mem_clocked || mem_rst_n;

  nd_snk_port_checker u_port_checker (
      .clk        (clk),
      .mem_rst_n  (mem_rst_n),
      .snk_awvalid(snk_awvalid),
      .snk_awready(snk_awready),
      .snk_awid   (snk_awid),
      .snk_awaddr (snk_awaddr),
      .snk_awlen  (snk_awlen),
      .snk_awsize (snk_awsize),
      .snk_awburst(snk_awburst),
      .snk_awcache(snk_awcache),
      .snk_awprot (snk_awprot),
      .snk_wvalid (snk_wvalid),
      .snk_wready (snk_wready),
      .snk_wdata  (snk_wdata),
      .snk_wstrb  (snk_wstrb),
      .snk_wlast  (snk_wlast),
      .snk_bvalid (snk_bvalid),
      .snk_bready (snk_bready)
  );

  always @(u_port_checker.faults) begin
    if (u_port_checker.faults != 0) fail({"memory port: ", u_port_checker.fault_text});
  end

  always @(posedge clk or negedge mem_rst_pin_n) begin
    if (!mem_rst_n) begin
      aw_q.delete();
      wbeat_q.delete();
      wstrb_q.delete();
      b_due.delete();
      b_resp_q.delete();
      b_addr_q.delete();
      snk_awready <= 1'b0;
      snk_wready <= 1'b0;
      snk_bvalid <= 1'b0;
    end else begin
      if (snk_awvalid && snk_awready) begin
        if (snk_awlen != 8'd15 || snk_awsize != 3'd3 || snk_awburst != 2'd1 || snk_awid != 6'd0 ||
            snk_awcache != 4'b0010 || snk_awprot != 3'b010) begin
          fail("AW attributes");
        end
        if (snk_awaddr[6:0] != 7'd0) fail("AW address not burst aligned");
        if (mem_mode && ((snk_awaddr & ~((32'd1 << ring_log2) - 1)) != ring_base)) begin
          fail($sformatf("AW address %h outside the ring", snk_awaddr));
        end
        aw_q.push_back(snk_awaddr);
        aw_count++;
      end
      if (snk_wvalid && snk_wready) begin
        wbeat_q.push_back(snk_wdata);
        wstrb_q.push_back(snk_wstrb);
        w_hs.push_back(cycle);
        if (snk_wstrb == 8'h00) beats_zero_strb++;
        else if (snk_wstrb != 8'hFF) fail("partial WSTRB");
        if (snk_wlast != ((wbeat_q.size() % 16) == 0)) fail("WLAST misplaced");
      end
      // complete bursts
      if (aw_q.size() > 0 && wbeat_q.size() >= 16) begin
        logic [31:0] a;
        logic [1:0] resp;
        a = aw_q.pop_front();
        resp = (bursts_done == err_burst) ? 2'b10 : 2'b00;
        for (int i = 0; i < 16; i++) begin
          logic [63:0] d;
          logic [7:0] s;
          d = wbeat_q.pop_front();
          s = wstrb_q.pop_front();
          if (resp == 2'b00 && s == 8'hFF) mem[longint'(a) / 8 + i] = d;
          if (check_strobed && s == 8'hFF) begin
            int index;
            strobed_checked++;
            index = int'((a - ring_base) / 8) + i;
            if (index >= exp_stream.size() || d !== exp_stream[index]) begin
              fail($sformatf("beat %0d of the burst at %h has WSTRB set and data %h, not ring word %0d",
                             i, a, d, index));
            end
          end
        end
        if (resp != 2'b00) err_addr_seen = a;
        bursts_done++;
        b_due.push_back(cycle + b_delay + $urandom_range(8));
        b_resp_q.push_back(resp);
        b_addr_q.push_back(a);
      end
      if (snk_bvalid && snk_bready) begin
        if (snk_bresp == 2'b00) bursts_ok++;
        void'(b_due.pop_front());
        void'(b_resp_q.pop_front());
        void'(b_addr_q.pop_front());
        snk_bvalid <= 1'b0;
      end else if (!hold_b && !snk_bvalid && b_due.size() > 0 && b_due[0] <= cycle &&
                   ($urandom_range(99) < b_pct)) begin
        snk_bvalid <= 1'b1;
        snk_bresp <= b_resp_q[0];
        b_addr_out <= b_addr_q[0];
      end
      snk_awready <= $urandom_range(99) < aw_pct;
      snk_wready <= !hold_w && ($urandom_range(99) < w_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses as the sink must count them, from the handshakes on its port
  // ---------------------------------------------------------------------------
  longint edge_no = 0;
  longint ok_edges[$];          // OKAY handshakes since the last clear
  longint err_edge = -1;        // first error handshake since the last clear
  logic [31:0] err_addr_model = '0;
  int b_handshakes = 0;

  // edges of interest around a functional reset, for the hit counts only
  bit edge_log_on = 1'b0;
  longint b_taken_edges[$];
  longint fetch_edges[$];

  // port events by edge around the resets of the port tests
  bit port_log_on = 1'b0;
  longint aw_raise_edges[$];    // edge after which AWVALID is up for a new burst
  logic [31:0] aw_raise_addrs[$];
  longint aw_edges[$];
  longint w_edges[$];
  bit w_strobed[$];
  longint b_edges[$];
  bit aw_up_before = 1'b0;
  bit aw_taken_before = 1'b0;

  always @(posedge clk) begin
    edge_no++;
    if (port_log_on) begin
      if (snk_awvalid && (!aw_up_before || aw_taken_before)) begin
        aw_raise_edges.push_back(edge_no - 1);
        aw_raise_addrs.push_back(snk_awaddr);
      end
      if (snk_awvalid && snk_awready) aw_edges.push_back(edge_no);
      if (snk_wvalid && snk_wready) begin
        w_edges.push_back(edge_no);
        w_strobed.push_back(snk_wstrb != 8'h00);
      end
      if (snk_bvalid && snk_bready) b_edges.push_back(edge_no);
    end
    aw_up_before = snk_awvalid;
    aw_taken_before = snk_awvalid && snk_awready;
    if (snk_bvalid && snk_bready) begin
      b_handshakes++;
      if (edge_log_on) b_taken_edges.push_back(edge_no);
      if (err_edge < 0) begin
        if (snk_bresp[1]) begin
          err_edge = edge_no;
          err_addr_model = b_addr_out;
        end else begin
          ok_edges.push_back(edge_no);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (edge_log_on && dut.u_axi.fetch_req && dut.fetch_gnt) fetch_edges.push_back(edge_no + 1);
  end

  // A response handshake at edge e is counted at edge e+1, so a register read
  // raised in cycle k sees every handshake up to edge k.
  function automatic int acked_words(longint upto);
    int bursts;
    bursts = 0;
    foreach (ok_edges[i]) if (ok_edges[i] <= upto) bursts++;
    return bursts * 16;
  endfunction

  function automatic bit error_seen(longint upto);
    return err_edge >= 0 && err_edge <= upto;
  endfunction

  function automatic void model_clear();
    ok_edges.delete();
    err_edge = -1;
    err_addr_model = '0;
  endfunction

  function automatic bit edge_logged(ref longint edges[$], input longint which);
    foreach (edges[i]) if (edges[i] == which) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register bus master
  // ---------------------------------------------------------------------------
  task automatic rb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           input bit secure, output logic [31:0] rdata);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= write;
    rb_addr <= addr;
    rb_wdata <= wdata;
    rb_wstrb <= 4'hF;
    rb_secure <= secure;
    @(posedge clk);
    rb_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (rb_hit !== 1'b1) fail($sformatf("no rb_hit for address %h", addr));
    rdata = rb_rdata;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    rb_access(1'b1, addr, data, 1'b1, unused);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    rb_access(1'b0, addr, '0, 1'b1, data);
  endtask

  // at a falling edge, a read raised at the next edge, which is returned too
  task automatic rd_now(input logic [15:0] addr, output logic [31:0] data, output longint raised);
    raised = edge_no + 1;
    rd(addr, data);
  endtask

  task automatic rd_edge(input logic [15:0] addr, output logic [31:0] data, output longint raised);
    @(negedge clk);
    rd_now(addr, data, raised);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== value) fail($sformatf("%s: expected %h, read %h", what, value, data));
  endtask

  task automatic read_buf_word(input int index, input bit secure, output logic [63:0] word);
    logic [31:0] lo;
    logic [31:0] hi;
    rb_access(1'b1, R_BUF_ADDR, 32'(index), 1'b1, lo);
    rb_access(1'b0, R_BUF_LO, '0, secure, lo);
    rb_access(1'b0, R_BUF_HI, '0, secure, hi);
    word = {hi, lo};
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_status(int bit_index, int limit, string what);
    logic [31:0] st;
    int guard;
    guard = 0;
    do begin
      rd(R_STATUS, st);
      guard++;
      if (guard > limit) fail({"timeout waiting for ", what});
    end while (!st[bit_index]);
  endtask

  // stop the source at a record boundary and let the sink take what it has
  task automatic stop_source();
    gen_run = 1'b0;
    while (rec_active || fn_valid) @(posedge clk);
    wait_cycles(8);
  endtask

  task automatic start_buffer(bit stop_mode);
    wr(R_CTRL, C_CLEAR | (stop_mode ? C_STOP : 0));
    wr(R_CTRL, C_ENABLE | (stop_mode ? C_STOP : 0));
  endtask

  task automatic start_memory(int log2size, bit stop_mode, int share);
    ring_log2 = log2size;
    mem_mode = 1'b1;
    wr(R_RING_BASE, ring_base);
    wr(R_RING_SIZE, 32'(log2size));
    wr(R_SHARE, 32'(share));
    wr(R_RING_RDPTR, 32'd0);
    wr(R_CTRL, C_CLEAR | C_MODE | (stop_mode ? C_STOP : 0));
    wr(R_CTRL, C_ENABLE | C_MODE | (stop_mode ? C_STOP : 0));
  endtask

  // ---------------------------------------------------------------------------
  // Checks against the reference stream
  // ---------------------------------------------------------------------------
  task automatic check_buffer();
    int n;
    int first;
    logic [63:0] word;
    logic [31:0] data;
    n = exp_stream.size();
    expect_reg(R_WORDS, 32'(n), "SNK_WORDS");
    expect_reg(R_WRPTR, 32'(n % 4096), "SNK_WRPTR");
    first = (n > 4096) ? n - 4096 : 0;
    wr(R_BUF_ADDR, 32'(first % 4096));
    for (int i = first; i < n; i++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      rd(R_BUF_LO, lo);
      rd(R_BUF_HI, hi);
      if ({hi, lo} !== exp_stream[i]) begin
        fail($sformatf("buffer word %0d (index %0d): expected %h, read %h", i, i % 4096,
                       exp_stream[i], {hi, lo}));
      end
    end
    rd(R_STATUS, data);
    if (data[S_WRAPPED] != (n > 4096)) fail("WRAPPED status");
    check_sync(1024);
    $display("buffer: %0d words checked, %0d pad words in stream", n - first, count_pads());
  endtask

  function automatic int count_pads();
    int pads;
    pads = 0;
    foreach (exp_stream[i]) if (exp_stream[i] == 64'd0) pads++;
    return pads;
  endfunction

  task automatic check_sync(int quarter);
    int expected;
    expected = (exp_stream.size() + quarter - 1) / quarter;
    if (sync_pulses != expected) begin
      fail($sformatf("sync requests: expected %0d, seen %0d", expected, sync_pulses));
    end
  endtask

  task automatic check_ring(int upto_words);
    int size_words;
    int first;
    size_words = (1 << ring_log2) / 8;
    first = (upto_words > size_words) ? upto_words - size_words : 0;
    for (int i = first; i < upto_words; i++) begin
      longint a;
      a = longint'(ring_base) / 8 + (i % size_words);
      if (!mem.exists(a)) fail($sformatf("ring word %0d never written", i));
      if (mem[a] !== exp_stream[i]) begin
        fail($sformatf("ring word %0d: expected %h, memory %h", i, exp_stream[i], mem[a]));
      end
    end
    $display("ring: %0d words checked", upto_words - first);
  endtask

  task automatic check_share(int share);
    int limit;
    limit = (share >= 1024) ? 1024 : ((share < 2) ? 2 : share);
    for (int i = 0; i + limit < w_hs.size(); i++) begin
      if (w_hs[i+limit] - w_hs[i] < WINDOW) begin
        fail($sformatf("%0d W beats within %0d cycles from cycle %0d (share %0d)", limit + 1,
                       w_hs[i+limit] - w_hs[i] + 1, w_hs[i], share));
      end
    end
    if (w_hs.size() <= limit) fail("too few beats to check the share");
    begin
      int most;
      int j;
      most = 0;
      j = 0;
      for (int i = 0; i < w_hs.size(); i++) begin
        while (w_hs[i] - w_hs[j] >= WINDOW) j++;
        if (i - j + 1 > most) most = i - j + 1;
      end
      $display("share %0d: %0d beats checked, most beats in any %0d-cycle window %0d", share,
               w_hs.size(), WINDOW, most);
    end
  endtask

  task automatic finish_memory();
    stop_source();
    wr(R_CTRL, C_ENABLE | C_MODE | C_FLUSH);
    model_pad_to(16);
    wait_status(S_IDLE, 40000, "idle after flush");
  endtask

  task automatic run_words(int words);
    gen_run = 1'b1;
    while (accepted < words) @(posedge clk);
    stop_source();
  endtask

  // ---------------------------------------------------------------------------
  // Functional reset inside a cycle
  // ---------------------------------------------------------------------------
  localparam int PERIOD = 10;

  // SNK_WORDS, SNK_WRPTR, SNK_ERR_ADDR and STATUS.ERROR against the handshakes
  task automatic check_counts(input string when);
    logic [31:0] data;
    longint raised;
    int words;
    rd_edge(R_WORDS, data, raised);
    words = acked_words(raised);
    if (data !== 32'(words)) fail($sformatf("%s: SNK_WORDS %0d, expected %0d", when, data, words));
    rd_edge(R_WRPTR, data, raised);
    words = acked_words(raised);
    if (data !== 32'((words * 8) % (1 << ring_log2))) begin
      fail($sformatf("%s: SNK_WRPTR %h, expected %h", when, data, (words * 8) % (1 << ring_log2)));
    end
    rd_edge(R_ERR_ADDR, data, raised);
    if (data !== (error_seen(raised) ? err_addr_model : 32'd0)) begin
      fail($sformatf("%s: SNK_ERR_ADDR %h, expected %h", when, data,
                     error_seen(raised) ? err_addr_model : 32'd0));
    end
    rd_edge(R_STATUS, data, raised);
    if (data[S_ERROR] !== error_seen(raised)) fail($sformatf("%s: STATUS %h, ERROR expected %0d", when,
                                                             data, error_seen(raised)));
  endtask

  function automatic bit port_driven();
    return snk_awvalid || snk_wvalid || snk_bready;
  endfunction

  // cycles of a functional reset in which the port must be quiet, checked at falling edges
  longint quiet_edge0 = 0;
  longint quiet_from = 0;
  longint quiet_to = -1;
  string quiet_when = "";

  always @(negedge clk) begin
    if (edge_no >= quiet_from && edge_no <= quiet_to && port_driven()) begin
      fail($sformatf("%s: memory port driven in cycle %0d", quiet_when, edge_no - quiet_edge0));
    end
  end

  // Bursts still open once both sides have taken the handshakes of edge 1
  longint fn_fall_edge = -10;
  bit fn_abandoned = 1'b0;
  always @(negedge clk) begin
    if (edge_no == fn_fall_edge + 1) fn_abandoned = aw_count + int'(snk_awvalid) > b_handshakes && err_edge < 0;
  end

  // Drops fn_rst_n now, releases it at release_offset into a cycle about hold
  // cycles later, and checks the port up to the first AW after the reset, a
  // register read raised in cycle L+3 and the AW handshake at edge L+4. The
  // port may still be driven in cycle 0 only.
  task automatic fn_reset_pulse(input int hold, input int release_offset, output longint edge0);
    bit abandoned;
    bit aw_pending;
    int aw_before;
    longint edge_l;
    longint raised;
    logic [31:0] words;

    aw_pct = 100;
    fn_rst_n = 1'b0;
    edge0 = edge_no + 1;
    fn_fall_edge = edge0;

    repeat (hold) begin
      @(negedge clk);
      if (edge_no >= edge0 + 1 && port_driven()) fail("memory port driven during the functional reset");
    end
    @(posedge clk);
    #(release_offset);
    fn_rst_n = 1'b1;
    edge_l = edge_no + 1;

    // quiet from cycle 1 up to cycle L+2
    do begin
      @(negedge clk);
      if (edge_no >= edge0 + 1 && port_driven()) begin
        fail($sformatf("memory port driven in cycle %0d, L = %0d", edge_no - edge0, edge_l - edge0));
      end
    end while (edge_no < edge_l + 2);
    abandoned = fn_abandoned;

    fork
      begin
        rd_now(R_WORDS, words, raised);
      end
      begin
        @(posedge clk);
        #1;
        if (abandoned && !snk_awvalid) fail("no AW in cycle L+3 for the bursts abandoned at the reset");
        aw_pending = !snk_awvalid;
        if (snk_awvalid) begin
          check_first_aw();
          aw_before = aw_count;
          @(posedge clk);
          #1;
          if (aw_count != aw_before + 1) fail("AW raised in cycle L+3 not taken at edge L+4");
        end
      end
    join
    if (words !== 32'(acked_words(raised))) begin
      fail($sformatf("SNK_WORDS %0d read in cycle L+3, expected %0d", words, acked_words(raised)));
    end
    aw_pct = 80;

    if (aw_pending && err_edge < 0) begin
      int guard;
      guard = 0;
      while (!snk_awvalid && guard < 3000) begin
        @(negedge clk);
        guard++;
      end
      if (snk_awvalid) check_first_aw();
    end
  endtask

  // the first burst after a functional reset is the oldest one without a response
  task automatic check_first_aw();
    logic [31:0] expected;
    expected = ring_base + 32'((acked_words(edge_no) * 8) % (1 << ring_log2));
    if (snk_awaddr !== expected) fail($sformatf("first AW after the reset at %h, expected %h", snk_awaddr, expected));
  endtask

  // A CLEAR write whose decision falls on edge d of a functional reset that
  // falls offset into its cycle. The write is raised in cycle k and applied
  // at edge k+2.
  task automatic clear_at_reset_edge(input int d, input int offset, output longint edge0);
    longint start;
    @(negedge clk);
    start = edge_no;
    fork
      begin
        repeat (2) @(posedge clk);
        wr(R_CTRL, C_CLEAR | C_MODE);
      end
      begin
        repeat (4 - d) @(posedge clk);
        #(offset);
        fn_rst_n = 1'b0;
      end
    join
    edge0 = start + 5 - d;
  endtask


  // ---------------------------------------------------------------------------
  // Resets placed around a handshake on the memory port
  // ---------------------------------------------------------------------------
  localparam int EVENT_AW = 0;
  localparam int EVENT_W = 1;
  localparam int EVENT_B = 2;
  localparam int PORT_PCT = 70;
  localparam int PORT_RING_LOG2 = 18;

  function automatic string event_name(int kind);
    return (kind == EVENT_AW) ? "AW" : (kind == EVENT_W) ? "W" : "B";
  endfunction

  // at a falling edge once edge n has passed
  task automatic until_cycle(input longint n);
    while (edge_no < n) @(negedge clk);
  endtask

  // offset time units after edge n, called from a falling edge before it
  task automatic into_cycle(input longint n, input int offset);
    until_cycle(n - 1);
    if (edge_no != n - 1) fail($sformatf("bench: cycle %0d already passed", n));
    @(posedge clk);
    #(offset);
  endtask

  function automatic int count_from(ref longint edges[$], input longint first, input longint last);
    int n;
    n = 0;
    foreach (edges[i]) if (edges[i] >= first && edges[i] <= last) n++;
    return n;
  endfunction

  function automatic void port_log_clear();
    aw_raise_edges.delete();
    aw_raise_addrs.delete();
    aw_edges.delete();
    w_edges.delete();
    w_strobed.delete();
    b_edges.delete();
  endfunction

  // Stalls the memory until the event could happen at the next edge the memory
  // allows: AWVALID waiting, WVALID waiting inside a burst, or a response due.
  task automatic wait_event_ready(input int kind);
    int guard;
    guard = 0;
    aw_pct = (kind == EVENT_AW) ? 0 : PORT_PCT;
    w_pct = PORT_PCT;
    hold_b = kind == EVENT_B;
    forever begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail($sformatf("no %s handshake could be set up within 20000 cycles", event_name(kind)));
      if (kind == EVENT_AW && snk_awvalid && !snk_awready) break;
      if (kind == EVENT_W) begin
        if (snk_wvalid && !snk_wready && u_port_checker.w_beat inside {[1 : 14]}) break;
        w_pct = (u_port_checker.w_beat inside {[1 : 13]}) ? 0 : PORT_PCT;
      end
      if (kind == EVENT_B && !snk_bvalid && snk_bready && b_due.size() > 0 && b_due[0] <= cycle) break;
    end
    aw_pct = 0;
    w_pct = 0;
  endtask

  // The memory lets the event through at edge h = now + 4 and the reset falls
  // in the cycle before edge h + offset, which becomes its edge 0.
  task automatic reset_around(input int kind, input int offset, input bit debug, output longint edge0,
                              output longint h, output int stale);
    int fall_offset;
    h = edge_no + 4;
    edge0 = h + offset;
    stale = 0;
    fall_offset = $urandom_range(PERIOD - 1, 1);
    fork
      begin
        until_cycle(h - 2);
        if (kind == EVENT_AW) aw_pct = 100;
        if (kind == EVENT_W) w_pct = 100;
        if (kind == EVENT_B) begin
          hold_b = 1'b0;
          b_pct = 100;
        end
        until_cycle(h - 1);
        aw_pct = 0;
        w_pct = 0;
      end
      begin
        into_cycle(edge0 - 1, fall_offset);
        if (debug) begin
          dbg_rst_n = 1'b0;
          gen_run = 1'b0;
          rec_active = 1'b0;
          fn_valid = 1'b0;
        end else begin
          fn_rst_n = 1'b0;
        end
        until_cycle(edge0 + 1);
        stale = open_bursts();
      end
    join
  endtask

  localparam logic [15:0] PORT_REGS[3] = '{R_WRPTR, R_WORDS, R_STATUS};

  // After a debug reset STATUS reads 0 while the bursts raised before edge 2
  // wait for their responses, and 0x80 once they are in. A response within two
  // edges of the read may fall on either side of it.
  longint dbg_edge0 = 0;
  int dbg_stale = 0;

  task automatic check_reset_status(input logic [31:0] data, input longint raised, input string when);
    int in_early;
    int in_late;
    in_early = count_from(b_edges, dbg_edge0 + 2, raised - 2);
    in_late = count_from(b_edges, dbg_edge0 + 2, raised + 2);
    if (data[6:0] !== 7'h00) fail($sformatf("%s: STATUS %h after the debug reset", when, data));
    if (in_late < dbg_stale && data[S_IDLE] !== 1'b0) begin
      fail($sformatf("%s: STATUS %h with %0d of %0d stale responses in, expected 00000000", when, data, in_late,
                     dbg_stale));
    end
    if (in_early >= dbg_stale && data[S_IDLE] !== 1'b1) begin
      fail($sformatf("%s: STATUS %h with every stale response in, expected 00000080", when, data));
    end
  endtask

  // A read raised in cycle raised, with staged words taken by then. After a
  // debug reset every value is its reset value.
  task automatic check_port_reg(input logic [15:0] addr, input logic [31:0] data, input longint raised,
                                input int staged, input bit debug, input string when);
    int words;
    logic [31:0] expected;
    if (debug) begin
      if (addr == R_STATUS) check_reset_status(data, raised, when);
      else if (data !== 32'h0) fail($sformatf("%s: register %h read %h after the debug reset, expected 0", when, addr, data));
      return;
    end
    words = acked_words(raised);
    case (addr)
      R_WRPTR: begin
        expected = 32'((words * 8) % (1 << ring_log2));
        if (data !== expected) fail($sformatf("%s: SNK_WRPTR %h, expected %h", when, data, expected));
      end
      R_WORDS: begin
        if (data !== 32'(words)) fail($sformatf("%s: SNK_WORDS %0d, expected %0d", when, data, words));
      end
      default: begin
        expected = error_seen(raised) ? 32'h08 : 32'h00;
        if (data[6:0] !== expected[6:0]) fail($sformatf("%s: STATUS %h, expected %h in bits 6:0", when, data, expected));
        if (data[S_IDLE] && acked_words(raised + 2) < staged) begin
          fail($sformatf("%s: STATUS.IDLE with %0d words staged and %0d acknowledged", when, staged,
                         acked_words(raised + 2)));
        end
      end
    endcase
  endtask

  // first access raised in cycle first, the other two registers right after
  task automatic read_after_reset(input longint first, input int which, input bit debug, input string when);
    logic [31:0] data;
    longint raised;
    int staged;
    until_cycle(first - 1);
    if (edge_no != first - 1) fail($sformatf("bench: cycle %0d for the first access already passed", first));
    for (int k = 0; k < 3; k++) begin
      logic [15:0] addr;
      addr = PORT_REGS[(which + k) % 3];
      if (k > 0) @(negedge clk);
      staged = exp_stream.size();
      rd_now(addr, data, raised);
      if (k == 0 && raised != first) fail("bench: first access not raised in its cycle");
      check_port_reg(addr, data, raised, staged, debug, $sformatf("%s, read of %h raised in cycle %0d", when, addr,
                                                                raised));
    end
  endtask

  // bursts open on the port: every raised AW has its beats and its response
  task automatic wait_port_quiet(input int limit, input string what);
    int guard;
    guard = 0;
    while (snk_awvalid || snk_wvalid || aw_q.size() != 0 || wbeat_q.size() != 0 || b_due.size() != 0 ||
           snk_bvalid) begin
      @(negedge clk);
      guard++;
      if (guard > limit) fail({"memory port still busy ", what});
    end
  endtask

  // After a debug reset with edge 0 at edge0 and stale bursts: no AW from
  // edge 2, at most one raised at edges 0 and 1, one response per stale burst
  // from edge 2 and only the first beat from edge 2 with strobes.
  task automatic check_debug_port(input longint edge0, input longint last, input int stale, input string when);
    int early_raises;
    int strobed_late;
    bit first_late;
    early_raises = count_from(aw_raise_edges, edge0, edge0 + 1);
    if (early_raises > 1) fail($sformatf("%s: %0d AW raised at edges 0 and 1", when, early_raises));
    foreach (aw_raise_edges[i]) begin
      if (aw_raise_edges[i] >= edge0 + 2 && aw_raise_edges[i] <= last) begin
        fail($sformatf("%s: AW raised at edge %0d of the debug reset", when, aw_raise_edges[i] - edge0));
      end
    end
    if (count_from(b_edges, edge0 + 2, last) != stale) begin
      fail($sformatf("%s: %0d responses from edge 2 for %0d stale bursts", when, count_from(b_edges, edge0 + 2, last),
                     stale));
    end
    strobed_late = 0;
    first_late = 1'b1;
    foreach (w_edges[i]) begin
      if (w_edges[i] >= edge0 + 2 && w_edges[i] <= last) begin
        if (w_strobed[i] && !first_late) begin
          fail($sformatf("%s: beat taken at edge %0d of the debug reset has WSTRB set", when, w_edges[i] - edge0));
        end
        first_late = 1'b0;
      end
    end
  endtask

  // bursts raised before edge 2 and not answered by edge 1, at the falling edge of cycle 1
  function automatic int open_bursts();
    return aw_count + int'(snk_awvalid) - b_handshakes;
  endfunction

  // a fresh ring after a debug reset, once its stale bursts are done
  task automatic restart_memory(input int share);
    exp_stream.delete();
    mem.delete();
    accepted = 0;
    model_clear();
    aw_pct = PORT_PCT;
    w_pct = PORT_PCT;
    b_pct = 80;
    start_memory(PORT_RING_LOG2, 1'b0, share);
    gen_run = 1'b1;
  endtask

  // Debug reset already fallen in the cycle before edge0, held a few cycles and
  // released inside a cycle, with the first register access in cycle L+3.
  // Returns edge L and the stale bursts counted at cycle 1.
  task automatic debug_reset_hold(input longint edge0, input int which, input string when, output longint edge_l,
                                  inout int stale);
    int hold;
    hold = $urandom_range(10, 3);
    while (edge_no < edge0 + hold - 1) begin
      @(negedge clk);
      if (edge_no == edge0 + 1) stale = open_bursts();
    end
    into_cycle(edge0 + hold, $urandom_range(PERIOD - 1, 1));
    dbg_rst_n = 1'b1;
    edge_l = edge0 + hold + 1;
    dbg_edge0 = edge0;
    dbg_stale = stale;
    fork
      begin
        until_cycle(edge_l + $urandom_range(4, 1));
        aw_pct = PORT_PCT;
        w_pct = PORT_PCT;
        b_pct = 80;
      end
      read_after_reset(edge_l + 3, which, 1'b1, when);
    join
  endtask

  // the rest of a debug reset with the memory answering: stale bursts end, nothing moves
  task automatic debug_reset_end(input longint edge0, input int which, input string when, input int stale_known);
    longint edge_l;
    int stale;
    stale = stale_known;
    debug_reset_hold(edge0, which, when, edge_l, stale);
    hold_b = 1'b0;
    wait_port_quiet(5000, when);
    check_debug_port(edge0, edge_no, stale, when);
    expect_reg(R_WRPTR, 32'h0, {when, ", SNK_WRPTR after the stale responses"});
    expect_reg(R_WORDS, 32'h0, {when, ", SNK_WORDS after the stale responses"});
    expect_reg(R_STATUS, 32'h80, {when, ", STATUS after the stale responses"});
    $display("%s: %0d stale bursts, %0d beats and %0d responses after edge 1, released at edge %0d", when, stale,
             count_from(w_edges, edge0 + 2, edge_no), count_from(b_edges, edge0 + 2, edge_no), edge_l - edge0);
  endtask

  task automatic report_port_checker();
    $display("memory port checker: %0d AW, %0d W, %0d B handshakes, %0d held VALIDs, %0d output changes, %0d reset edges",
             u_port_checker.aw_checked, u_port_checker.w_checked, u_port_checker.b_checked,
             u_port_checker.held_checked, u_port_checker.output_changes, u_port_checker.reset_checked);
    if (u_port_checker.aw_checked == 0 || u_port_checker.w_checked == 0 || u_port_checker.b_checked == 0 ||
        u_port_checker.held_checked == 0 || u_port_checker.output_changes == 0) begin
      fail("the memory port checker saw nothing to check");
    end
  endtask

  task automatic final_ring_check();
    stop_source();
    aw_pct = PORT_PCT;
    w_pct = PORT_PCT;
    b_pct = 80;
    hold_b = 1'b0;
    finish_memory();
    check_ring(exp_stream.size());
    expect_reg(R_WORDS, 32'(exp_stream.size()), "SNK_WORDS at the end");
    expect_reg(R_WRPTR, 32'((exp_stream.size() * 8) % (1 << ring_log2)), "SNK_WRPTR at the end");
    expect_reg(R_STATUS, 32'h80, "STATUS at the end");
  endtask

  // ---------------------------------------------------------------------------
  // Trace port capture and the stream-mode tests
  // ---------------------------------------------------------------------------
  bit capture_on = 1'b0;

  nd_tb_capture u_capture (
      .trc_clk_out(trc_clk_out),
      .trc_data   (trc_data),
      .trc_valid  (trc_valid),
      .trc_start  (trc_start),
      .active     (capture_on),
      .cycle      (32'(cycle))
  );

`include "tb_sink_stream.svh"

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    logic [63:0] word;
    if (!$value$plusargs("test=%s", test_name)) test_name = "buf_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    dbg_rst_n <= 1'b1;
    fn_rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "regs": begin
        expect_reg(R_CTRL, 32'h0, "CTRL reset");
        expect_reg(R_STATUS, 32'h80, "STATUS reset");
        expect_reg(R_POST_TRIG, 32'd2048, "POST_TRIG reset");
        expect_reg(R_RING_SIZE, 32'd12, "RING_SIZE reset");
        expect_reg(R_SHARE, 32'd256, "SHARE reset");
        wr(R_RING_SIZE, 32'd3);
        expect_reg(R_RING_SIZE, 32'd12, "RING_SIZE clamp low");
        wr(R_RING_SIZE, 32'd30);
        expect_reg(R_RING_SIZE, 32'd24, "RING_SIZE clamp high");
        wr(R_RING_BASE, 32'h1234_5678);
        expect_reg(R_RING_BASE, 32'h1234_5000, "RING_BASE low bits");
      end

      "buf_basic": begin
        valid_pct = 70;
        start_buffer(1'b0);
        gen_run = 1'b1;
        // reads while the sink writes, of words written long ago
        for (int k = 0; k < 60; k++) begin
          wait_cycles($urandom_range(40));
          if (exp_stream.size() > 200) begin
            int index;
            index = $urandom_range(exp_stream.size() - 100);
            read_buf_word(index, 1'b1, word);
            if (word !== exp_stream[index]) begin
              fail($sformatf("read during capture, word %0d: expected %h, read %h", index,
                             exp_stream[index], word));
            end
          end
        end
        while (accepted < 3000) @(posedge clk);
        stop_source();
        wait_status(S_IDLE, 100, "idle");
        check_buffer();
      end

      "buf_wrap": begin
        start_buffer(1'b0);
        run_words(10000 + $urandom_range(500));
        wait_status(S_IDLE, 100, "idle");
        check_buffer();
      end

      "buf_stop": begin
        valid_pct = 90;
        start_buffer(1'b1);
        gen_run = 1'b1;
        wait_status(S_FULL, 2000, "full");
        wait_cycles(200);
        if (cycle - last_accept_cycle < 150) fail("sink still accepts after full");
        gen_run = 1'b0;
        // the sink stops at the first record boundary with fewer than four words left
        if (exp_stream.size() > 4096 || exp_stream.size() <= 4092 || in_rec) begin
          fail($sformatf("stopped with %0d words", exp_stream.size()));
        end
        check_buffer();
      end

      "post_trig": begin
        int limit;
        limit = $urandom_range(1500, 50);
        post_limit = limit;
        wr(R_POST_TRIG, 32'(limit));
        start_buffer(1'b0);
        gen_run = 1'b1;
        while (accepted < 2000 + $urandom_range(3000)) @(posedge clk);
        @(posedge clk);
        trace_trigger <= 1'b1;
        @(posedge clk);
        trace_trigger <= 1'b0;
        wait_status(S_FROZEN, 2000, "frozen");
        wait_cycles(100);
        if (in_rec) fail("frozen inside a record");
        if (accepted_after_trig < limit || accepted_after_trig > limit + 4) begin
          fail($sformatf("post-trigger words %0d for a count of %0d", accepted_after_trig, limit));
        end
        if (cycle - last_accept_cycle < 90) fail("sink still accepts after freeze");
        gen_run = 1'b0;
        rd(R_STATUS, data);
        if (!data[S_TRIG]) fail("TRIGGERED status");
        check_buffer();
      end

      "secure_lock": begin
        secure_pct = 50;
        start_buffer(1'b0);
        run_words(500);
        expect_reg(R_STATUS, 32'h0000_00A0, "status with secure content");
        sec_dbg_en <= 1'b0;
        wait_cycles(4);
        rd(R_STATUS, data);
        if (!data[S_LOCKED]) fail("LOCKED not set after withdrawal");
        read_buf_word(0, 1'b0, word);
        if (word !== 64'd0) fail("non-secure read returned buffer data while locked");
        read_buf_word(0, 1'b1, word);
        if (word !== exp_stream[0]) fail("secure read while locked");
        sec_dbg_en <= 1'b1;
        wait_cycles(4);
        read_buf_word(1, 1'b0, word);
        if (word !== 64'd0) fail("lock released without a clear");
        wr(R_CTRL, 0);
        wr(R_CTRL, C_CLEAR);
        rd(R_STATUS, data);
        if (data[S_LOCKED] || data[S_SECURE]) fail("clear kept the lock");
        read_buf_word(1, 1'b0, word);
        if (word !== 64'd0) fail("word from before the clear read back after it");
        exp_stream.delete();
        accepted = 0;
        wr(R_CTRL, C_ENABLE);
        run_words(20);
        read_buf_word(1, 1'b0, word);
        if (word !== exp_stream[1]) fail("non-secure read after clear");
      end

      "enable_no_clear": begin
        int target;
        // ENABLE straight after the debug reset, so the reset fill policy is in use
        valid_pct = 90;
        target = 5000 + $urandom_range(3000);
        expect_reg(R_STATUS, 32'h80, "STATUS before enable");
        wr(R_CTRL, C_ENABLE);
        last_accept_cycle = cycle;
        gen_run = 1'b1;
        while (accepted < target) begin
          @(posedge clk);
          if (cycle - last_accept_cycle > 200) begin
            fail($sformatf("sink stopped taking words after %0d words, expected wrap up to %0d",
                           accepted, target));
          end
        end
        rd(R_STATUS, data);
        if (!data[S_WRAPPED] || data[S_FULL]) begin
          fail($sformatf("STATUS %h while capturing past the buffer end, expected WRAPPED and not FULL",
                         data));
        end
        stop_source();
        wait_status(S_IDLE, 100, "idle");
        rd(R_STATUS, data);
        if (data[S_FULL]) fail("FULL set in the reset fill policy");
        check_buffer();
      end

      "mem_basic", "mem_share": begin
        int share;
        share = 256;
        if (test_name == "mem_share") begin
          int pick;
          pick = $urandom_range(3);
          share = (pick == 0) ? 40 : (pick == 1) ? 512 : (pick == 2) ? 1000 : 1024;
        end
        aw_pct = 50;
        w_pct = 60;
        b_pct = 50;
        ring_base = 32'h8000_0000 + ($urandom_range(15) << 13);
        start_memory(13, 1'b0, share);
        run_words((share < 256) ? 1000 : 3000 + $urandom_range(2000));
        finish_memory();
        check_ring(exp_stream.size());
        expect_reg(R_WORDS, 32'(exp_stream.size()), "SNK_WORDS");
        expect_reg(R_WRPTR, 32'((exp_stream.size() * 8) % 8192), "SNK_WRPTR");
        check_sync(256);
        check_share(share);
      end

      "mem_refill_stall": begin
        aw_pct = 100;
        w_pct = 100;
        start_memory(16, 1'b0, 256);
        gen_run = 1'b1;
        for (int k = 0; k < 4; k++) begin
          wait_cycles(1500 + $urandom_range(500));
          // stall with a beat raised while the bucket refills to its depth
          while (!(snk_wvalid && !snk_wready)) begin
            hold_w = 1'b1;
            @(posedge clk);
          end
          hold_w = 1'b1;
          wait_cycles(1024 + $urandom_range(1024));
          hold_w = 1'b0;
        end
        stop_source();
        finish_memory();
        check_ring(exp_stream.size());
        check_share(256);
      end

      "mem_stop_full": begin
        int consumed;
        int size_words;
        aw_pct = 70;
        w_pct = 80;
        consumed = 0;
        size_words = 512;
        start_memory(12, 1'b1, 1024);
        gen_run = 1'b1;
        while (consumed < 6000) begin
          logic [31:0] wrptr;
          int avail;
          wait_cycles($urandom_range(1500, 200));
          rd(R_WRPTR, wrptr);
          avail = ((int'(wrptr) / 8) - (consumed % size_words) + size_words) % size_words;
          for (int j = 0; j < avail; j++) begin
            longint a;
            a = longint'(ring_base) / 8 + ((consumed + j) % size_words);
            if (!mem.exists(a) || mem[a] !== exp_stream[consumed + j]) begin
              fail($sformatf("consumer word %0d: expected %h, memory %h", consumed + j,
                             exp_stream[consumed + j], mem.exists(a) ? mem[a] : 64'hx));
            end
          end
          consumed += avail;
          wr(R_RING_RDPTR, 32'((consumed % size_words) * 8));
        end
        $display("consumer: %0d words checked in order", consumed);
        stop_source();
      end

      "mem_fn_reset": begin
        aw_pct = 60;
        w_pct = 60;
        b_pct = 40;
        b_delay = 20;
        start_memory(16, 1'b0, 512);
        gen_run = 1'b1;
        for (int k = 0; k < 5; k++) begin
          wait_cycles($urandom_range(2000, 300));
          // hit it while bursts are open
          while (!(snk_awvalid || snk_wvalid)) @(posedge clk);
          fn_rst_n <= 1'b0;
          wait_cycles($urandom_range(30, 2));
          fn_rst_n <= 1'b1;
        end
        stop_source();
        finish_memory();
        check_ring(exp_stream.size());
      end

      "mem_dbg_reset": begin
        int aw_before;
        int beats_before;
        int zero_before;
        aw_pct = 100;
        w_pct = 70;
        b_delay = 10;
        start_memory(14, 1'b0, 256);
        gen_run = 1'b1;
        wait_cycles(600);
        while (!(snk_wvalid && !snk_wready)) begin
          hold_w = 1'b1;
          @(posedge clk);
        end
        hold_w = 1'b1;
        begin
          logic [63:0] held_data;
          logic [7:0] held_strb;
          held_data = snk_wdata;
          held_strb = snk_wstrb;
          @(negedge clk);
          dbg_rst_n = 1'b0;
          gen_run = 1'b0;
          aw_before = aw_count + (snk_awvalid ? 1 : 0);
          zero_before = beats_zero_strb;
          wait_cycles(30);
          if (!snk_wvalid || snk_wdata !== held_data || snk_wstrb !== held_strb) begin
            fail("raised beat not held through the debug reset");
          end
          beats_before = w_hs.size();
          hold_w = 1'b0;
          wait_cycles(400);
          // one burst decided before the clocked reset acts may still be raised
          if (snk_awvalid || snk_wvalid || aw_count > aw_before + 1) fail("sink not idle in debug reset");
          aw_before = aw_count;
          if (w_hs.size() != aw_before * 16) begin
            fail($sformatf("%0d beats for %0d bursts", w_hs.size(), aw_before));
          end
          if (wstrb_q.size() != 0 || bursts_done != aw_before) fail("bursts left open");
          // every beat after the held one carries no strobes
          if (beats_zero_strb - zero_before != w_hs.size() - beats_before - 1) begin
            fail($sformatf("%0d of %0d beats after the reset had WSTRB zero",
                           beats_zero_strb - zero_before, w_hs.size() - beats_before - 1));
          end
          if (b_due.size() != 0) fail("responses not collected");
        end
        dbg_rst_n <= 1'b1;
        wait_cycles(50);
        expect_reg(R_CTRL, 32'h0, "CTRL after the debug reset");
        if (aw_count != aw_before) fail("AW after the debug reset");
      end

      "dbg_reset_issue": begin
        int rise_edge[3];
        int hold;
        longint fall_cycle;
        bit aw_seen;
        aw_pct = 90;
        w_pct = 90;
        b_delay = 6;
        check_strobed = 1'b1;
        rise_edge = '{0, 0, 0};
        for (int delay = 0; delay < 21; delay++) begin
          exp_stream.delete();
          mem.delete();
          accepted = 0;
          aw_pct = (delay < 18) ? 90 : 25;
          start_memory(16, 1'b0, 1024);
          gen_run = 1'b1;
          wait_cycles(150 + $urandom_range(100));

          if (delay < 18) begin
            // Find a cycle in which the writer decides to raise an AW
            do @(negedge clk); while (!dut.u_axi.aw_issue);
            repeat (delay) @(negedge clk);
          end else begin
            // An AW taken at the next edge with another burst ready behind
            // it, so the writer raises that one at edge 1 of the reset. A slow
            // AWREADY lets the bursts queue up.
            int guard;
            guard = 0;
            do begin
              @(negedge clk);
              guard++;
              if (guard > 3000) fail("no AW handshake with a burst waiting behind it");
            end while (!(snk_awvalid && snk_awready && dut.u_axi.issue_ready && dut.u_axi.ring_room));
          end

          // The funnel clears with the reset, so the words stop at the fall
          dbg_rst_n = 1'b0;
          gen_run = 1'b0;
          rec_active = 1'b0;
          fn_valid = 1'b0;
          fall_cycle = cycle;
          aw_seen = snk_awvalid;
          hold = $urandom_range(40, 3);
          for (int edge_index = 0; edge_index < hold; edge_index++) begin
            @(negedge clk);
            if (snk_awvalid && !aw_seen) begin
              if (edge_index >= 2) fail($sformatf("AW raised at edge %0d of the debug reset", edge_index));
              rise_edge[edge_index]++;
            end
            aw_seen = snk_awvalid;
          end
          dbg_rst_n = 1'b1;

          // Every burst raised is finished and its response collected
          wait_cycles(20);
          begin
            int guard;
            guard = 0;
            while (snk_awvalid || snk_wvalid || aw_q.size() != 0 || wbeat_q.size() != 0 ||
                   b_due.size() != 0 || snk_bvalid) begin
              @(posedge clk);
              guard++;
              if (guard > 5000) fail("memory port still busy after the debug reset");
            end
          end
          wait_status(S_IDLE, 200, "idle after the debug reset");
          expect_reg(R_CTRL, 32'h0, "CTRL after the debug reset");
          if (aw_q.size() != 0 || wbeat_q.size() != 0) fail("beats left without their AW");
          $display("delay %0d: reset held %0d cycles from cycle %0d, %0d bursts so far", delay, hold,
                   fall_cycle, bursts_done);
        end

        // The sink starts again on a fresh ring
        aw_pct = 90;
        exp_stream.delete();
        mem.delete();
        accepted = 0;
        start_memory(16, 1'b0, 1024);
        run_words(1500);
        finish_memory();
        check_ring(exp_stream.size());
        expect_reg(R_WORDS, 32'(exp_stream.size()), "SNK_WORDS after the restart");
        $display("AW raised at edge 0 in %0d runs and at edge 1 in %0d runs, %0d strobed beats checked",
                 rise_edge[0], rise_edge[1], strobed_checked);
        if (strobed_checked == 0) fail("no strobed beat checked");
        if (rise_edge[0] == 0) fail("no run raised an AW at edge 0 of the reset");
        if (rise_edge[1] == 0) fail("no run raised an AW at edge 1 of the reset");
      end

      "fn_reset_edge": begin
        int hits[string];
        longint edge0;
        string names[$];
        names = '{"B taken at edge -1", "B taken at edge 0", "fetch at edge -1",
                  "fetch at edge 0", "fetch at edge 1", "CLEAR at edge -1", "CLEAR at edge 0",
                  "CLEAR at edge 1", "CLEAR at edge 2", "CLEAR at edge 3"};
        foreach (names[i]) hits[names[i]] = 0;
        aw_pct = 80;
        w_pct = 80;
        b_pct = 90;
        b_delay = 2;
        check_strobed = 1'b1;
        edge_log_on = 1'b1;
        ring_base = 32'h8000_0000 + ($urandom_range(7) << 18);
        model_clear();
        start_memory(18, 1'b0, 1024);
        gen_run = 1'b1;

        // Falls just before or after the edge of a response or a beat fetch
        for (int pulse = 0; pulse < 24; pulse++) begin
          bit on_fetch;
          bit after;
          int offset;
          longint target;
          on_fetch = pulse % 2 == 1;
          after = $urandom_range(1);
          b_taken_edges.delete();
          fetch_edges.delete();
          wait_cycles($urandom_range(300, 60));
          do begin
            @(posedge clk);
            #1;
          end while (!(on_fetch ? (dut.u_axi.fetch_req && dut.fetch_gnt) : snk_bvalid));
          target = edge_no + 1;
          offset = $urandom_range(1) ? (after ? 1 : PERIOD - 1) : $urandom_range(PERIOD - 1, 2);
          if (after) #(PERIOD - 1 + offset);
          else #(offset - 1);
          fn_reset_pulse($urandom_range(12, 2), $urandom_range(PERIOD - 1, 1), edge0);
          $display("pulse %0d: fall %0d into the cycle before edge %0d, %s at edge %0d", pulse, offset,
                   edge0, on_fetch ? "fetch" : "response", target - edge0);
          if (edge_logged(b_taken_edges, edge0 - 1)) hits["B taken at edge -1"]++;
          if (edge_logged(b_taken_edges, edge0)) hits["B taken at edge 0"]++;
          if (edge_logged(fetch_edges, edge0 - 1)) hits["fetch at edge -1"]++;
          if (edge_logged(fetch_edges, edge0)) hits["fetch at edge 0"]++;
          if (edge_logged(fetch_edges, edge0 + 1)) hits["fetch at edge 1"]++;
          check_counts($sformatf("after pulse %0d", pulse));
        end
        edge_log_on = 1'b0;
        stop_source();
        finish_memory();
        check_ring(exp_stream.size());
        check_counts("after the pulses");
        if (acked_words(edge_no) != exp_stream.size()) begin
          fail($sformatf("%0d words acknowledged on the port, %0d staged", acked_words(edge_no),
                         exp_stream.size()));
        end

        // CLEAR decided around the fall: idle, with bursts open, and stopped by
        // an error with bursts open
        wr(R_CTRL, C_MODE);
        for (int trial = 0; trial < 15; trial++) begin
          int kind;
          int d;
          int offset;
          bit open_bursts;
          bit expect_clear;
          logic [31:0] data;
          kind = trial % 3;
          d = trial / 3 - 1;
          exp_stream.delete();
          mem.delete();
          accepted = 0;
          model_clear();
          b_pct = 90;
          err_burst = (kind == 2) ? bursts_done + $urandom_range(5, 2) : -1;

          // Bursts raised behind an error are fetched one burst early, which
          // is allowed because they lie past SNK_WRPTR.
          check_strobed = kind != 2;
          start_memory(14, 1'b0, 1024);
          gen_run = 1'b1;
          if (kind == 2) begin
            int guard;
            guard = 0;
            while (err_edge < 0) begin
              @(negedge clk);
              guard++;
              if (guard > 20000) fail("no error response");
            end
            b_pct = 0;

            // the sink takes nothing after the error, so the record is dropped
            gen_run = 1'b0;
            rec_active = 1'b0;
            wait_cycles(2);
          end else begin
            while (accepted < 200 + $urandom_range(300)) @(posedge clk);
            stop_source();
          end
          if (kind == 1) b_pct = 0;
          wr(R_CTRL, C_MODE);
          if (kind != 2) model_pad_to(16);
          if (kind == 0) begin
            int guard;
            guard = 0;
            while (acked_words(edge_no) != exp_stream.size()) begin
              @(negedge clk);
              guard++;
              if (guard > 20000) fail("bursts not acknowledged before the CLEAR");
            end
          end
          wait_cycles(40);

          // who wins follows from the port alone
          open_bursts = aw_count + int'(snk_awvalid) > b_handshakes;
          if (kind == 2) expect_clear = !open_bursts || d >= 3;
          else expect_clear = acked_words(edge_no) == exp_stream.size();
          if (kind == 1 && expect_clear) fail("no burst left open for the CLEAR");

          offset = $urandom_range(PERIOD - 1, 1);
          clear_at_reset_edge(d, offset, edge0);
          hits[$sformatf("CLEAR at edge %0d", d)]++;
          begin
            longint edge_l;
            wait_cycles($urandom_range(6, 1));
            @(posedge clk);
            #($urandom_range(PERIOD - 1, 1));
            fn_rst_n = 1'b1;
            edge_l = edge_no + 1;
            while (edge_no < edge_l + 2) @(negedge clk);
          end
          if (expect_clear) model_clear();
          $display("CLEAR at edge %0d, fall %0d into its cycle, %s, %s", d, offset,
                   (kind == 0) ? "idle" : (kind == 1) ? "bursts open" : "error with bursts open",
                   expect_clear ? "taken" : "ignored");
          check_counts($sformatf("CLEAR at edge %0d", d));
          rd(R_STATUS, data);
          if (expect_clear && (data & 32'h7F) != 32'h0) fail($sformatf("STATUS %h after the CLEAR", data));

          // the sink finishes what it had, then takes a CLEAR again
          b_pct = 90;
          wait_status(S_IDLE, 4000, "idle after the CLEAR trial");
          if (!expect_clear && kind == 1) begin
            check_ring(exp_stream.size());
            check_counts("bursts written again after the reset");
          end
          wr(R_CTRL, C_CLEAR | C_MODE);
          model_clear();
          check_counts("second CLEAR");
        end

        foreach (names[i]) $display("%s: %0d", names[i], hits[names[i]]);
        foreach (names[i]) if (hits[names[i]] == 0) fail({"never hit: ", names[i]});
      end


      "port_fn_reset": begin
        int resets;
        int taken;
        ring_base = 32'h8000_0000 + ($urandom_range(7) << 18);
        check_strobed = 1'b1;
        port_log_on = 1'b1;
        b_delay = 4;
        restart_memory(512);
        wait_cycles(400);
        resets = 0;
        taken = 0;
        for (int kind = 0; kind < 3; kind++) begin
          for (int offset = -2; offset <= 3; offset++) begin
            longint edge0;
            longint planned_edge0;
            longint h;
            longint edge_l;
            longint first;
            longint last_taken;
            int pick;
            int len;
            int late;
            int unused_stale;
            bit expect_taken;
            bit is_taken;
            string when;
            string fall_name[2] = '{"normal", "late"};
            string memory_name[2] = '{"asynchronous", "clocked"};
            string taken_name[2] = '{"not taken", "taken"};

            // L of 1, 3 or 4 to 11, either memory side and a late fall on about
            // half of the resets, in turns that move with the seed
            pick = offset + 2;
            mem_clocked = (pick + kind + seed) % 2 == 1;
            late = ((pick + seed) / 2 + kind) % 2;
            case ((pick / 2 + seed) % 3)
              0: len = 1;
              1: len = 3;
              default: len = $urandom_range(11, 4);
            endcase
            wait_cycles($urandom_range(300, 80));
            port_log_clear();
            wait_event_ready(kind);

            // Both sides take the handshakes up to edge 1 (edge 2 with a late
            // fall), and the port is quiet from the cycle after that edge.
            planned_edge0 = edge_no + 4 + offset;
            edge_l = planned_edge0 + len;
            last_taken = planned_edge0 + 1 + late;
            when = $sformatf("functional reset %0d, %s due at edge %0d, L = %0d, %s fall, %s memory side", resets,
                             event_name(kind), -offset, len, fall_name[late], memory_name[mem_clocked]);
            quiet_when = when;
            quiet_edge0 = planned_edge0;
            quiet_from = last_taken;
            quiet_to = edge_l + 2;
            fn_late_fall = late != 0;
            fork
              reset_around(kind, offset, 1'b0, edge0, h, unused_stale);
              if (len == 1) begin
                into_cycle(planned_edge0, $urandom_range(PERIOD - 1, 1));
                fn_rst_n = 1'b1;
              end
            join
            fn_late_fall = 1'b0;
            if (edge0 != planned_edge0) begin
              fail($sformatf("bench: reset placed at edge %0d, planned %0d", edge0, planned_edge0));
            end
            if (len > 1) begin
              into_cycle(edge0 + len - 1, $urandom_range(PERIOD - 1, 1));
              fn_rst_n = 1'b1;
            end
            first = (resets % 2 == 0) ? edge_l + 1 : edge_l + 3;
            fork
              begin
                int guard;
                until_cycle(edge_l + 2);
                aw_pct = PORT_PCT;
                w_pct = PORT_PCT;
                b_pct = 80;
                guard = 0;
                while (!snk_awvalid) begin
                  @(negedge clk);
                  guard++;
                  if (guard > 3000) fail({when, ": no AW after the reset"});
                end
                check_first_aw();
              end
              read_after_reset(first, resets % 3, 1'b0, when);
            join

            // no handshake on the wires from there to edge L+3, with either memory side
            if (count_from(aw_edges, last_taken + 1, edge_l + 3) != 0 ||
                count_from(w_edges, last_taken + 1, edge_l + 3) != 0 ||
                count_from(b_edges, last_taken + 1, edge_l + 3) != 0) begin
              fail($sformatf("%s: handshake on the port at edges %0d to L+3", when, last_taken + 1 - edge0));
            end
            is_taken = (kind == EVENT_AW && count_from(aw_edges, h, h) != 0) ||
                (kind == EVENT_W && count_from(w_edges, h, h) != 0) ||
                (kind == EVENT_B && count_from(b_edges, h, h) != 0);
            expect_taken = h <= last_taken;
            if (is_taken != expect_taken) begin
              fail($sformatf("%s: the %s due at edge %0d was %s", when, event_name(kind), h - edge0,
                             taken_name[is_taken]));
            end
            if (is_taken) taken++;
            $display("%s: %s, fall in cycle %0d, first access in cycle L+%0d", when, taken_name[is_taken], edge0 - 1,
                     first - edge_l);
            resets++;
          end
        end
        mem_clocked = 1'b0;
        final_ring_check();
        report_port_checker();
        $display("%0d functional resets, %0d planned handshakes taken, %0d edges checked with the memory side in reset",
                 resets, taken, u_port_checker.reset_checked);
      end

      "port_dbg_reset": begin
        int resets;
        ring_base = 32'h8000_0000 + ($urandom_range(7) << 18);
        check_strobed = 1'b1;
        port_log_on = 1'b1;
        b_delay = 4;
        restart_memory(512);
        wait_cycles(400);
        resets = 0;
        for (int kind = 0; kind < 3; kind++) begin
          for (int offset = -2; offset <= 3; offset++) begin
            longint edge0;
            longint h;
            int stale;
            string when;
            wait_cycles($urandom_range(400, 150));
            port_log_clear();
            wait_event_ready(kind);
            reset_around(kind, offset, 1'b1, edge0, h, stale);
            when = $sformatf("debug reset %0d, %s due at edge %0d", resets, event_name(kind), h - edge0);
            debug_reset_end(edge0, resets % 3, when, stale);

            // the memory side is live, so a waiting VALID is taken at its READY
            if (kind == EVENT_AW && count_from(aw_edges, h, h) == 0) fail({when, ": waiting AW not taken"});
            if (kind == EVENT_W && count_from(w_edges, h, h) == 0) fail({when, ": waiting W beat not taken"});
            if (kind == EVENT_B && count_from(b_edges, h, h) == 0) $display("%s: response not taken at its edge", when);
            restart_memory(512);
            resets++;
          end
        end
        final_ring_check();
        report_port_checker();
        $display("%0d debug resets, %0d strobed beats checked against the ring", resets, strobed_checked);
      end

      "dbg_reset_late_fall": begin
        int resets;
        int fetch_at_zero;
        ring_base = 32'h8000_0000 + ($urandom_range(7) << 18);
        check_strobed = 1'b1;
        port_log_on = 1'b1;
        restart_memory(1024);
        fetch_at_zero = 0;
        for (resets = 0; resets < 12; resets++) begin
          longint edge0;
          longint fetch_edge;
          bit fall_first;
          string side;
          string when;
          int guard;
          wait_cycles($urandom_range(400, 150));
          port_log_clear();

          // a beat fetch at the next edge, and the fall one time unit before or after it.
          // Every other fall before the edge is also late for the synchronizer, and
          // then the memory takes every beat and the fetch is one with at most two beats
          // ahead of it in the queue, so its beat reaches the W register at edge 2, the
          // last edge before the writer sees the reset.
          fall_first = resets % 2 == 0;
          dbg_late_fall = fall_first && (resets % 4 == 0);
          if (dbg_late_fall) begin
            // the source pauses at a record boundary until the writer has fetched
            // everything, so the next burst starts its fetches with the queue empty
            w_pct = 100;
            aw_pct = 100;
            gen_run = 1'b0;
            guard = 0;
            do begin
              @(negedge clk);
              guard++;
              if (guard > 20000) fail("the writer did not drain within 20000 cycles");
            end while (dut.u_axi.fetch_req || dut.u_axi.ax_fetch_pend_q || dut.u_axi.ax_queue_count_q != 0);
            gen_run = 1'b1;
          end
          guard = 0;
          do begin
            @(negedge clk);
            guard++;
            if (guard > 20000) fail("no beat fetch within 20000 cycles");
          end while (!(dut.u_axi.fetch_req && dut.fetch_gnt &&
                       (!dbg_late_fall || (32'(dut.u_axi.ax_queue_count_q) + 32'(dut.u_axi.ax_fetch_pend_q) <= 2))));
          fetch_edge = edge_no + 1;
          if (fall_first) #(PERIOD / 2 - 1);
          else begin
            @(posedge clk);
            #1;
          end
          dbg_rst_n = 1'b0;
          gen_run = 1'b0;
          rec_active = 1'b0;
          fn_valid = 1'b0;
          edge0 = fall_first ? fetch_edge : fetch_edge + 1;
          if (fall_first) fetch_at_zero++;
          side = fall_first ? "before" : "after";
          when = $sformatf("debug reset %0d falling 1 unit %s the edge of a beat fetch%s", resets, side,
                           dbg_late_fall ? ", late for the synchronizer" : "");
          // with a late fall every clocked effect comes one edge later
          debug_reset_end(dbg_late_fall ? edge0 + 1 : edge0, resets % 3, when, 0);
          dbg_late_fall = 1'b0;
          restart_memory(1024);
        end
        final_ring_check();
        report_port_checker();
        $display("%0d debug resets, %0d with the fetch at edge 0, %0d strobed beats checked against the ring", resets,
                 fetch_at_zero, strobed_checked);
        if (strobed_checked == 0) fail("no strobed beat checked");
      end

      "dbg_reset_late_b": begin
        ring_base = 32'h8000_0000 + ($urandom_range(7) << 18);
        check_strobed = 1'b1;
        port_log_on = 1'b1;
        b_delay = 2;
        restart_memory(1024);
        for (int round = 0; round < 4; round++) begin
          longint edge0;
          longint edge_l;
          longint last_b;
          longint raised;
          logic [31:0] data;
          int stale;
          int guard;
          string when;
          wait_cycles($urandom_range(600, 300));
          port_log_clear();

          // responses held back from before the fall
          hold_b = 1'b1;
          guard = 0;
          while (b_due.size() < 2) begin
            @(negedge clk);
            guard++;
            if (guard > 20000) fail("no two bursts waiting for their responses");
          end
          wait_cycles($urandom_range(20));
          @(posedge clk);
          #($urandom_range(PERIOD - 1, 1));
          edge0 = edge_no + 1;
          dbg_rst_n = 1'b0;
          gen_run = 1'b0;
          rec_active = 1'b0;
          fn_valid = 1'b0;
          when = $sformatf("debug reset %0d with responses held", round);
          stale = 0;
          debug_reset_hold(edge0, round % 3, when, edge_l, stale);

          // the stale bursts get their beats while their responses stay out
          guard = 0;
          while (snk_awvalid || snk_wvalid || aw_q.size() != 0 || wbeat_q.size() != 0) begin
            @(negedge clk);
            guard++;
            if (guard > 5000) fail({when, ": stale bursts not written"});
          end
          if (b_due.size() != stale) fail($sformatf("%s: %0d responses due for %0d stale bursts", when, b_due.size(), stale));

          // a CLEAR while the stale responses are out is ignored
          wr(R_CTRL, C_CLEAR | C_MODE);
          wait_cycles($urandom_range(400, 200));
          rd_edge(R_STATUS, data, raised);
          check_reset_status(data, raised, {when, ", with only stale bursts open"});
          expect_reg(R_WRPTR, 32'h0, {when, ", SNK_WRPTR with stale responses out"});
          expect_reg(R_WORDS, 32'h0, {when, ", SNK_WORDS with stale responses out"});

          // the late responses only lower the stale count
          hold_b = 1'b0;
          guard = 0;
          while (count_from(b_edges, edge0 + 2, edge_no) < stale) begin
            @(negedge clk);
            guard++;
            if (guard > 5000) fail({when, ": stale responses not taken"});
          end
          last_b = edge_no;
          wait_cycles(4);
          rd_edge(R_WRPTR, data, raised);
          if (data !== 32'h0) fail($sformatf("%s: SNK_WRPTR %h after the stale responses, expected 0", when, data));
          rd_edge(R_STATUS, data, raised);
          check_reset_status(data, raised, {when, ", after the stale responses"});
          check_debug_port(edge0, edge_no, stale, when);

          // a new ring once the sink is idle, from offset 0
          restart_memory(1024);
          guard = 0;
          while (count_from(aw_raise_edges, edge0 + 2, edge_no) == 0) begin
            @(negedge clk);
            guard++;
            if (guard > 5000) fail({when, ": no burst on the new ring"});
          end
          if (aw_raise_edges[$] <= last_b) fail({when, ": burst raised before the last stale response"});
          if (aw_raise_addrs[$] !== ring_base) begin
            fail($sformatf("%s: first burst of the new ring at %h", when, aw_raise_addrs[$]));
          end
          $display("%s: %0d stale responses taken up to edge %0d, first new burst raised at edge %0d", when, stale,
                   last_b - edge0, aw_raise_edges[$] - edge0);
        end
        final_ring_check();
        report_port_checker();
      end

      "mem_error": begin
        int size_words;
        err_burst = $urandom_range(30, 5);
        aw_pct = 60;
        w_pct = 70;
        start_memory(13, 1'b0, 512);
        size_words = 1024;
        gen_run = 1'b1;
        wait_status(S_ERROR, 5000, "error");
        wait_cycles(300);
        gen_run = 1'b0;
        wait_status(S_IDLE, 2000, "idle after error");
        expect_reg(R_ERR_ADDR, err_addr_seen, "SNK_ERR_ADDR");
        expect_reg(R_ERR_ADDR, ring_base + 32'((err_burst * 128) % 8192), "SNK_ERR_ADDR offset");
        expect_reg(R_WRPTR, 32'((err_burst * 128) % 8192), "SNK_WRPTR at the error");
        if (aw_count > err_burst + 5) fail($sformatf("%0d bursts issued after the error", aw_count));
        check_ring(err_burst * 16);
        wait_cycles(500);
        if (cycle - last_accept_cycle < 400) fail("sink still accepts after the error");
      end

      "stream_widths", "stream_clocks", "stream_secure", "stream_clear", "stream_dbg_reset", "stream_full",
          "stream_idle", "stale_read", "stream_registers",
          "stream_buf_reads":
        run_stream_test();

      default: fail({"unknown test ", test_name});
    endcase

    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

// The two nets of nd_rst_sync that the sink takes, after the cycle table of
// the interface specification: the reset-pin net is low from the fall and
// high from cycle L+1, and the clocked net low in cycles 1 to L+1 and high
// from cycle L+2.
module tb_sink_reset_nets (
    input  logic clk,
    input  logic late_fall,
    input  logic rst_n,
    output logic rst_n_sync,
    output logic rst_n_clk
);

  logic rst_n_first = 1'b0;
  logic rst_n_meta = 1'b0;

  initial begin
    rst_n_sync = 1'b0;
    rst_n_clk  = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_first <= 1'b0;
      rst_n_sync  <= 1'b0;
    end else begin
      rst_n_first <= 1'b1;
      rst_n_sync  <= rst_n_first;
    end
  end

  // the first edge after a late fall still samples the first stage as high
  int falls = 0;
  int falls_seen = 0;
  always @(negedge rst_n) falls++;

  always @(posedge clk) begin
    rst_n_meta <= (late_fall && falls != falls_seen) ? 1'b1 : rst_n_first;
    falls_seen <= falls;
    rst_n_clk  <= rst_n_meta;
  end

endmodule
