// Random AXI4 initiator with response checking
module nd_axi_master
  import nd_tb_pkg::*;
#(
    parameter int INDEX = 0,
    parameter int COPY = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [ 5:0] awid,
    output logic [31:0] awaddr,
    output logic [ 7:0] awlen,
    output logic [ 2:0] awsize,
    output logic [ 1:0] awburst,
    output logic        awlock,
    output logic [ 3:0] awcache,
    output logic [ 2:0] awprot,
    output logic [ 3:0] awqos,
    output logic        wvalid,
    input  logic        wready,
    output logic [63:0] wdata,
    output logic [ 7:0] wstrb,
    output logic        wlast,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 5:0] bid,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [ 5:0] arid,
    output logic [31:0] araddr,
    output logic [ 7:0] arlen,
    output logic [ 2:0] arsize,
    output logic [ 1:0] arburst,
    output logic        arlock,
    output logic [ 3:0] arcache,
    output logic [ 2:0] arprot,
    output logic [ 3:0] arqos,
    input  logic        rvalid,
    output logic        rready,
    input  logic [ 5:0] rid,
    input  logic [63:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rlast
);

  longint unsigned rng;

  // xorshift64*, on the model's own state
  function automatic longint unsigned next_random();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction

  cmd_t aw_queue[$];
  cmd_t w_queue[$];
  cmd_t ar_queue[$];

  // write bookkeeping by sequence number
  int unsigned aw_done;
  int unsigned w_started;
  int unsigned w_done;
  int unsigned w_beat;
  cmd_t w_cmd;
  int unsigned wr_seq_by_id[64][$];
  int unsigned aw_seq;
  int unsigned open_count;

  // read bookkeeping
  cmd_t rd_by_id[64][$];
  int unsigned rd_beat[64];

  // statistics for the bench
  int unsigned writes_done;
  int unsigned reads_done;

  // test hook: stop generating new transactions
  bit hold_new = 1'b0;

  function automatic int unsigned rand_below(int unsigned n);
    longint unsigned r;
    r = next_random();
    if (n == 0) return 0;
    return int'(r[62:31] % n);
  endfunction

  function automatic bit chance(int unsigned pct);
    return rand_below(100) < pct;
  endfunction

  function automatic cmd_t make_cmd(bit is_write);
    cmd_t c;
    init_cfg_t cfg;
    int unsigned tgt;
    int unsigned kind;
    int unsigned bytes;
    int unsigned total;
    logic [31:0] base;
    logic [31:0] offset;
    int picks[$];
    cfg = init_cfg[INDEX];
    for (int t = 0; t < NUM_TARGETS; t++) if (cfg.target_mask[t]) picks.push_back(t);
    if (picks.size() == 0) picks.push_back(0);
    tgt = picks[rand_below(picks.size())];
    c.id = 6'(rand_below(64)) & cfg.id_mask;
    c.lock = 1'b0;
    c.cache = 4'(rand_below(16));
    c.qos = 4'(rand_below(16));
    c.prot = 3'(rand_below(8));
    c.prot[1] = chance(cfg.secure_pct) ? 1'b0 : 1'b1;
    c.size = 3'(rand_below(4));
    bytes = 1 << c.size;
    kind = rand_below(10);
    if (kind < 2) begin
      c.burst = 2'd0;
      c.len = 8'(rand_below(16));
    end else if (kind < 4) begin
      c.burst = 2'd2;
      case (rand_below(4))
        0: c.len = 8'd1;
        1: c.len = 8'd3;
        2: c.len = 8'd7;
        default: c.len = 8'd15;
      endcase
    end else begin
      c.burst = 2'd1;
      if (chance(70)) c.len = 8'(rand_below(cfg.max_len < 8 ? cfg.max_len : 8));
      else c.len = 8'(rand_below(cfg.max_len));
    end
    base = {1'b0, 3'(tgt), 28'h0};
    offset = 32'(rand_below(cfg.window));
    if (c.burst == 2'd2) begin
      offset = offset & ~32'(bytes - 1);
    end else if (c.burst == 2'd1) begin
      // stay inside one 4 KiB page
      total = bytes * (c.len + 1);
      if ((offset & 32'hFFF) + total > 32'h1000) offset = (offset & ~32'hFFF) + 32'h1000 - total;
      offset = offset & ~32'(bytes - 1);
      if (chance(30)) offset = offset + 32'(rand_below(bytes));
    end else if (chance(30)) begin
      offset = offset + 32'(rand_below(bytes));
    end
    c.addr = base + offset;
    if (hot_on && hot_mask[INDEX] && chance(hot_pct)) begin
      c.burst = 2'd1;
      c.size = 3'd3;
      c.len = 8'(rand_below(4));
      c.prot[1] = 1'b1;
      c.addr = hot_lo + ((32'(rand_below(hot_hi - hot_lo + 1)) & ~32'h7) & 32'h3E0);
    end
    return c;
  endfunction

  task automatic clear_state();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    for (int i = 0; i < 64; i++) begin
      wr_seq_by_id[i].delete();
      rd_by_id[i].delete();
      rd_beat[i] = 0;
    end
    aw_done = 0;
    aw_seq = 0;
    w_started = 0;
    w_done = 0;
    w_beat = 0;
    open_count = 0;
  endtask

  // One process per model, so both system copies draw their random numbers in the same order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng = mix_seed(1, INDEX);
      clear_state();
      awvalid <= 1'b0;
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos} <= '0;
      wvalid <= 1'b0;
      wdata <= '0;
      wstrb <= '0;
      wlast <= 1'b0;
      arvalid <= 1'b0;
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} <= '0;
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      bit take;
      bit more;

      // responses
      if (bvalid && bready) begin
        if (wr_seq_by_id[bid].size() == 0) begin
          fail($sformatf("copy%0d init%0d: B with ID %0h and no open write", COPY, INDEX, bid));
        end else begin
          int unsigned s;
          s = wr_seq_by_id[bid].pop_front();
          if (s >= w_done) fail($sformatf("copy%0d init%0d: B for ID %0h before its W burst ended", COPY, INDEX, bid));
          writes_done++;
          open_count--;
        end
      end
      if (rvalid && rready) begin
        if (rd_by_id[rid].size() == 0) begin
          fail($sformatf("copy%0d init%0d: R with ID %0h and no open read", COPY, INDEX, rid));
        end else begin
          bit expect_last;
          expect_last = (rd_beat[rid] == rd_by_id[rid][0].len);
          if (rlast != expect_last)
            fail($sformatf("copy%0d init%0d: RLAST %0d at beat %0d of ID %0h len %0d", COPY, INDEX, rlast,
                           rd_beat[rid], rid, rd_by_id[rid][0].len));
          if (rlast || expect_last) begin
            void'(rd_by_id[rid].pop_front());
            rd_beat[rid] = 0;
            reads_done++;
            open_count--;
          end else begin
            rd_beat[rid]++;
          end
        end
      end
      bready <= chance(init_cfg[INDEX].bready_pct);
      rready <= chance(init_cfg[INDEX].rready_pct);

      // generate
      if (!hold_new && init_cfg[INDEX].enable && open_count < init_cfg[INDEX].max_out &&
          chance(init_cfg[INDEX].gen_pct)) begin
        if (chance(init_cfg[INDEX].write_pct)) begin
          cmd_t c;
          c = make_cmd(1'b1);
          aw_queue.push_back(c);
          w_queue.push_back(c);
        end else begin
          ar_queue.push_back(make_cmd(1'b0));
        end
        open_count++;
      end

      // AW
      take = !awvalid || awready;
      if (awvalid && awready) begin
        wr_seq_by_id[awid].push_back(aw_seq);
        aw_seq++;
        aw_done++;
      end
      if (take) begin
        if (aw_queue.size() > 0 && chance(init_cfg[INDEX].valid_pct)) begin
          cmd_t c;
          c = aw_queue.pop_front();
          awvalid <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos} <=
              {c.id, c.addr, c.len, c.size, c.burst, c.lock, c.cache, c.prot, c.qos};
        end else begin
          awvalid <= 1'b0;
        end
      end

      // W, bursts in AW order, a limited number ahead of accepted AWs
      take = !wvalid || wready;
      if (wvalid && wready) begin
        w_beat++;
        if (wlast) begin
          w_done++;
          w_beat = 0;
        end
      end
      more = (w_started > w_done) ||
          (w_queue.size() > 0 && w_started < aw_done + 1 + init_cfg[INDEX].early_bursts);
      if (take) begin
        if (more && chance(init_cfg[INDEX].valid_pct)) begin
          logic [7:0] lanes;
          if (w_started == w_done) begin
            w_cmd = w_queue.pop_front();
            w_started++;
            w_beat = 0;
          end
          lanes = beat_lanes(w_cmd, w_beat);
          wvalid <= 1'b1;
          wdata <= next_random();
          wstrb <= chance(85) ? lanes : (lanes & 8'(rand_below(256)));
          wlast <= (w_beat == w_cmd.len);
        end else begin
          wvalid <= 1'b0;
        end
      end

      // AR
      take = !arvalid || arready;
      if (arvalid && arready) begin
        cmd_t c;
        c = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};
        rd_by_id[arid].push_back(c);
      end
      if (take) begin
        if (ar_queue.size() > 0 && chance(init_cfg[INDEX].valid_pct)) begin
          cmd_t c;
          c = ar_queue.pop_front();
          arvalid <= 1'b1;
          {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} <=
              {c.id, c.addr, c.len, c.size, c.burst, c.lock, c.cache, c.prot, c.qos};
        end else begin
          arvalid <= 1'b0;
        end
      end
    end
  end

  initial begin
    writes_done = 0;
    reads_done = 0;
  end

endmodule
