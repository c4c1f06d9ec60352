// Funnel fairness and sink share tests of tb_top (included in the module body)

  localparam int FAIR_WINDOW = 8192;
  localparam int FAIR_WARMUP = 3000;
  localparam int FAIR_WARMUP_MEM = 9000;
  localparam int FAIR_WATCH_LEAD = 1000;
  localparam int BUFFER_WORDS = 4096;
  localparam int BLOCK_WORDS = 64;
  localparam logic [31:0] RING_BASE = 32'h2000_0000;
  localparam int RING_LOG2 = 20;

  localparam logic [31:0] SNK_ENABLE = 32'h1;
  localparam logic [31:0] SNK_MEMORY = 32'h2;
  localparam logic [31:0] SNK_CLEAR = 32'h8;

  // W handshakes of the sink port
  int unsigned snk_beats = 0;
  always @(posedge clk) if (snk_wvalid && snk_wready) snk_beats++;

  // ------------------------------------------------------------------
  // shared steps

  // Initiator i talks only to target i with 64 IDs and nothing waits on a READY, so no port sees
  // an ID ordering stall. traffic_mesh adds the gaps that this setup avoids.
  task automatic traffic_saturate();
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 50;
      init_cfg[i].max_len = 2;
      init_cfg[i].valid_pct = 100;
      init_cfg[i].bready_pct = 100;
      init_cfg[i].rready_pct = 100;
      init_cfg[i].target_mask = 8'(1 << i);
      init_cfg[i].id_mask = 6'h3F;
      init_cfg[i].secure_pct = 0;
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      tgt_cfg[t].ready_pct = 100;
      tgt_cfg[t].rvalid_pct = 100;
      tgt_cfg[t].bvalid_pct = 100;
      tgt_cfg[t].max_reads = 16;
      tgt_cfg[t].latency = 2;
    end
    noc_ready_pct = 100;
    noc_valid_pct = 100;
  endtask

  // Every initiator addresses every target and each target raises READY at its own random rate,
  // so completions at a port come in bursts with gaps. Targets take up to 16 reads and 16 writes
  // at once, so that a slow target still has completions on the way.
  //
  // We keep the fabric below its capacity. A target at 40 % READY takes about one write per ten
  // cycles. At 50 % generation the writes to such a target backed up into every initiator and
  // filled its open slots, so for hundreds of cycles a port completed a transaction only every
  // 100 cycles or so and its FIFO ran empty. At 12 % each target gets about 6 writes per 100
  // cycles, and each port still completes several times its share of the funnel.
  task automatic traffic_mesh();
    string rates;
    traffic_saturate();
    rates = "";
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].target_mask = 8'hFF;
      init_cfg[i].gen_pct = 12;
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      tgt_cfg[t].ready_pct = 40 + $urandom_range(50);
      tgt_cfg[t].latency = 2 + $urandom_range(6);
      rates = {rates, $sformatf(" %0d", tgt_cfg[t].ready_pct)};
    end
    tgt_max_writes = 16;
    $display("share: every initiator to every target, target READY at%s %%", rates);
  endtask

  // filter 0 of every port matches everything and traces, data capture on a random half
  task automatic trace_everything(input bit weighted);
    logic [31:0] weight_word;
    string data_ports;
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    data_ports = "";
    for (int p = 0; p < P; p++) begin
      bit with_data;
      with_data = $urandom_range(1);
      program_filter(p, 0, FC_EN, 32'h0, 32'hFFFF_FFFF, 32'd0, 32'h0);
      reg_write(port_reg(p, ND_REG_PORT_TRACE), with_data ? 32'h11 : 32'h01);
      if (with_data) data_ports = {data_ports, $sformatf(" %0d", p)};
    end
    commit_ports(32'hFFFF, 4000);
    for (int k = 0; k < P / 4; k++) begin
      for (int b = 0; b < 4; b++) weight_word[b*8+:8] = weighted ? 8'((4 * k + b) % 4 + 1) : 8'd1;
      reg_write(ND_REG_FN_WEIGHT + 16'(4 * k), weight_word);
    end
    $display("share: data capture on ports%s", data_ports);
  endtask

  task automatic read_losses(output logic [31:0] loss[P]);
    for (int p = 0; p < P; p++) reg_read(ND_REG_FN_LOSS + 16'(4 * p), loss[p]);
  endtask

  // every source must lose records while the windows are measured, or it was not saturated
  task automatic check_dropping(input logic [31:0] loss_start[P], input logic [31:0] loss_end[P]);
    int unsigned fewest;
    fewest = '1;
    for (int p = 0; p < P; p++) begin
      if (loss_end[p] - loss_start[p] < fewest) fewest = loss_end[p] - loss_start[p];
      if (loss_end[p] == loss_start[p]) fail($sformatf("source %0d lost no record while measured, so it was not saturated", p));
    end
    $display("share: every source dropped records while measured (fewest %0d)", fewest);
  endtask

  // Watch every source's funnel FIFO from now until free_watch_check.
  task automatic free_watch_start();
    for (int p = 0; p < P; p++) begin
      nd_tb_share_pkg::free_empty[p] = 0;
      nd_tb_share_pkg::free_first_empty[p] = 0;
      nd_tb_share_pkg::free_most[p] = 0;
    end
    nd_tb_share_pkg::free_cycles = 0;
    log_cmd("MARK fifo_watch");
    nd_tb_share_pkg::free_watch = 1'b1;
  endtask

  // With must_hold every FIFO must have held a record in every watched cycle. The other
  // fairness tests only report the figure.
  task automatic free_watch_check(input bit must_hold);
    int unsigned empty_sources;
    int unsigned first_port;
    int unsigned most;
    int unsigned most_port;
    nd_tb_share_pkg::free_watch = 1'b0;
    empty_sources = 0;
    first_port = 0;
    most = 0;
    most_port = 0;
    for (int p = 0; p < P; p++) begin
      if (nd_tb_share_pkg::free_most[p] > most) begin
        most = nd_tb_share_pkg::free_most[p];
        most_port = p;
      end
      if (nd_tb_share_pkg::free_empty[p] == 0) continue;
      if (empty_sources == 0 || nd_tb_share_pkg::free_first_empty[p] < nd_tb_share_pkg::free_first_empty[first_port])
        first_port = p;
      empty_sources++;
    end
    $display("%s: funnel FIFOs watched for %0d cycles, largest fn_free %0d (source %0d), %0d sources read empty",
             test_name, nd_tb_share_pkg::free_cycles, most, most_port, empty_sources);
    for (int p = 0; p < P; p++) begin
      if (nd_tb_share_pkg::free_empty[p] != 0)
        $display("%s: source %0d FIFO empty in %0d cycles, first in cycle %0d", test_name, p,
                 nd_tb_share_pkg::free_empty[p], nd_tb_share_pkg::free_first_empty[p]);
    end
    if (!must_hold) return;
    if (nd_tb_share_pkg::free_cycles < 3 * FAIR_WINDOW)
      fail($sformatf("the funnel FIFO probe sampled %0d cycles, expected the whole measured span",
                     nd_tb_share_pkg::free_cycles));
    if (empty_sources != 0)
      fail($sformatf("source %0d FIFO empty in cycle %0d while measured (%0d sources, %0d cycles at source %0d)",
                     first_port, nd_tb_share_pkg::free_first_empty[first_port], empty_sources,
                     nd_tb_share_pkg::free_empty[first_port], first_port));
  endtask

  task automatic wait_sink_idle(input int timeout);
    logic [31:0] status;
    int start;
    start = int'(now());
    forever begin
      reg_read(ND_REG_SNK_STATUS, status);
      if (status[7]) break;
      if (int'(now()) - start > timeout) begin
        fail($sformatf("sink not idle %0d cycles after disable (status %08h)", timeout, status));
        break;
      end
      wait_cycles(50);
    end
  endtask

  // funnel counters after the drain, which the model compares with the stream
  task automatic read_funnel_counts(output logic [31:0] delivered[P]);
    logic [31:0] value;
    for (int p = 0; p < P; p++) begin
      reg_read(ND_REG_FN_RECORDS + 16'(4 * p), delivered[p]);
      reg_read(ND_REG_FN_LOSS + 16'(4 * p), value);
    end
  endtask

  // ------------------------------------------------------------------
  // buffer mode: the funnel stream as logged at the sink, laid out in blocks like the buffer

  task automatic frame_probe_stream(output logic [63:0] words[$], output int unsigned cycles[$],
                                    output int unsigned records[P]);
    int unsigned left;
    words.delete();
    cycles.delete();
    foreach (records[p]) records[p] = 0;
    left = 0;
    foreach (nd_tb_share_pkg::probe_words[i]) begin
      logic [63:0] w;
      bit sop;
      w = nd_tb_share_pkg::probe_words[i];
      sop = nd_tb_share_pkg::probe_sop[i];
      if (sop != (left == 0)) begin
        fail($sformatf("sink word %0d: start of record %0d with %0d words of the last record left", i, sop, left));
        return;
      end
      if (sop) begin
        int unsigned n;
        n = 32'(w[9:8]) + 1;
        if ((words.size() % BLOCK_WORDS) + n > BLOCK_WORDS) begin
          while (words.size() % BLOCK_WORDS != 0) begin
            words.push_back(64'h0);
            cycles.push_back(0);
          end
        end
        left = n;
        if (w[3:0] != ND_REC_PAD) records[w[7:4]]++;
      end
      words.push_back(w);
      cycles.push_back(nd_tb_share_pkg::probe_cycles[i]);
      left--;
    end
  endtask

  task automatic test_fairness_buffer(input bit weighted, input bit mesh = 1'b0);
    logic [31:0] loss_from[P];
    logic [31:0] loss_to[P];
    logic [31:0] delivered[P];
    logic [31:0] value;
    logic [31:0] wrptr;
    logic [31:0] status;
    logic [63:0] words[$];
    int unsigned cycles[$];
    int unsigned records[P];
    int unsigned first;
    int unsigned from_cycle;
    int unsigned to_cycle;
    int unsigned idle;
    max_cycles = 160000;
    if (mesh) traffic_mesh();
    else traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;

    trace_everything(weighted);
    reg_write(ND_REG_SNK_CTRL, SNK_CLEAR);
    nd_tb_share_pkg::probe_on = 1'b1;
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE);
    traffic_enable(1'b1);
    wait_cycles(FAIR_WARMUP - FAIR_WATCH_LEAD);
    free_watch_start();
    wait_cycles(FAIR_WATCH_LEAD);

    // three windows and a bit under saturation
    read_losses(loss_from);
    log_cmd("MARK fair_from");
    from_cycle = now();
    wait_cycles(3 * FAIR_WINDOW + 256);
    log_cmd("MARK fair_to");
    to_cycle = now();
    free_watch_check(mesh);
    read_losses(loss_to);
    check_dropping(loss_from, loss_to);
    idle = to_cycle - from_cycle;
    foreach (nd_tb_share_pkg::probe_cycles[i]) begin
      if (nd_tb_share_pkg::probe_cycles[i] >= from_cycle && nd_tb_share_pkg::probe_cycles[i] < to_cycle) idle--;
    end

    traffic_drain(4000);
    wait_cycles(1000);
    reg_write(ND_REG_SNK_CTRL, 32'h0);
    wait_sink_idle(2000);
    nd_tb_share_pkg::probe_on = 1'b0;
    read_funnel_counts(delivered);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, value);
    reg_read(ND_REG_SNK_STATUS, status);

    // the sink must hold the logged stream with its pads, so the log can stand for it
    frame_probe_stream(words, cycles, records);
    if (value != 32'(words.size())) fail($sformatf("SNK_WORDS %0d, the logged stream frames to %0d words", value, words.size()));
    if (wrptr != 32'(words.size() % BUFFER_WORDS))
      fail($sformatf("SNK_WRPTR %0d, expected %0d", wrptr, words.size() % BUFFER_WORDS));
    if (words.size() > BUFFER_WORDS && !status[4]) fail($sformatf("STATUS.WRAPPED clear after %0d words", words.size()));
    for (int p = 0; p < P; p++) begin
      if (delivered[p] != records[p])
        fail($sformatf("FN_RECORDS[%0d] %0d, %0d records logged at the sink", p, delivered[p], records[p]));
    end
    foreach (words[i]) $fdisplay(fd_trace, "SNK %0h %016h %0d", i, words[i], cycles[i]);

    // read back the whole buffer, oldest word first
    first = (words.size() > BUFFER_WORDS) ? words.size() - BUFFER_WORDS : 0;
    reg_write(ND_REG_SNK_BUF_ADDR, 32'(first % BUFFER_WORDS));
    for (int unsigned i = first; i < words.size(); i++) begin
      logic [31:0] lo_half;
      logic [31:0] hi_half;
      reg_read(ND_REG_SNK_BUF_DATA_LO, lo_half);
      reg_read(ND_REG_SNK_BUF_DATA_HI, hi_half);
      $fdisplay(fd_trace, "APB %0h %016h", i, {hi_half, lo_half});
      if ({hi_half, lo_half} != words[i]) begin
        fail($sformatf("buffer word %0d (stream word %0d) %016h, logged at the sink %016h", i % BUFFER_WORDS, i,
                       {hi_half, lo_half}, words[i]));
        break;
      end
    end
    $display("%s: %0d words framed (%0d read back), %0d cycles without a word while measured",
             test_name, words.size(), words.size() - first, idle);
  endtask

  // ------------------------------------------------------------------
  // memory mode: the ring in the DDR model

  task automatic ring_start(input int share);
    reg_write(ND_REG_SNK_RING_BASE, RING_BASE);
    reg_write(ND_REG_SNK_RING_SIZE, 32'(RING_LOG2));
    if (share >= 0) reg_write(ND_REG_SNK_SHARE, 32'(share));
    reg_write(ND_REG_SNK_CTRL, SNK_CLEAR | SNK_MEMORY);
    reg_write(ND_REG_SNK_CTRL, SNK_ENABLE | SNK_MEMORY);
  endtask

  // drain, write out the open burst, then dump the ring for the model
  task automatic ring_finish(input int idle_timeout);
    logic [31:0] wrptr;
    logic [31:0] words;
    logic [31:0] delivered[P];
    traffic_drain(4000);
    wait_cycles(1000);
    reg_write(ND_REG_SNK_CTRL, SNK_MEMORY);
    wait_sink_idle(idle_timeout);
    read_funnel_counts(delivered);
    reg_read(ND_REG_SNK_WRPTR, wrptr);
    reg_read(ND_REG_SNK_WORDS, words);
    if (wrptr % 128 != 0) fail($sformatf("SNK_WRPTR %08h is not at a burst end after disable", wrptr));
    if (words != wrptr / 8) fail($sformatf("SNK_WORDS %0d, SNK_WRPTR %0d bytes", words, wrptr));
    if (snk_beats != words) fail($sformatf("%0d W beats on the sink port, SNK_WORDS %0d", snk_beats, words));
    if (wrptr >= (32'd1 << RING_LOG2)) fail("the ring wrapped, the test needs a larger ring");
    for (int unsigned i = 0; i < wrptr / 8; i++) begin
      logic [31:0] a;
      a = RING_BASE + 32'(i) * 8;
      $fdisplay(fd_trace, "MEM %0h %016h", i, ddr_mem.exists(a[31:3]) ? ddr_mem[a[31:3]] : 64'h0);
    end
    $display("%s: %0d words in the ring", test_name, words);
  endtask

  task automatic test_fairness_mem();
    logic [31:0] loss_from[P];
    logic [31:0] loss_to[P];
    max_cycles = 160000;
    traffic_saturate();
    start_up(1'b0);
    run_state = RUN_FREE;

    // At this share the sources still expect more than 20 x (weight + 2) records per window.
    trace_everything(1'b0);
    ring_start(512);
    traffic_enable(1'b1);

    // The ring lags the funnel by the staged words, so we wait until it carries saturated traffic.
    wait_cycles(FAIR_WARMUP_MEM - FAIR_WATCH_LEAD);
    free_watch_start();
    wait_cycles(FAIR_WATCH_LEAD);
    read_losses(loss_from);
    log_cmd("MARK fair_from");
    wait_cycles(3 * FAIR_WINDOW + 256);
    log_cmd("MARK fair_to");
    free_watch_check(1'b0);
    read_losses(loss_to);
    check_dropping(loss_from, loss_to);
    ring_finish(20000);
  endtask

  // ------------------------------------------------------------------
  // sink share: three DDR stalls longer than a refill period, each with a W beat raised

  task automatic share_stall(input int cycles);
    int waited;
    ddr_stall = 1'b1;
    wait_cycles(2);
    waited = 0;
    while (!snk_wvalid) begin
      wait_cycles(1);
      if (++waited > 2000) begin
        fail("no W beat raised within 2000 cycles of a stall");
        ddr_stall = 1'b0;
        return;
      end
    end
    log_cmd($sformatf("MARK stall %0d", cycles));
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      if (!snk_wvalid) begin
        fail($sformatf("sink WVALID dropped %0d cycles into a stall", k));
        break;
      end
    end
    ddr_stall = 1'b0;
  endtask

  task automatic test_sink_share(input bit other);
    int share;
    share = -1;
    if (other) share = (seed % 2) ? 500 : 100;
    max_cycles = 160000;
    traffic_saturate();
    ddr_ready_pct = 70;
    ddr_b_delay_max = 40;
    start_up(1'b0);
    run_state = RUN_FREE;

    trace_everything(1'b0);
    ring_start(share);
    traffic_enable(1'b1);
    for (int k = 0; k < 3; k++) begin
      wait_cycles(1500 + $urandom_range(1000));
      share_stall(1100 + $urandom_range(900));
    end
    wait_cycles(3000);
    ring_finish(60000);
  endtask
