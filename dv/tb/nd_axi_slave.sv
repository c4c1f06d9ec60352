// AXI4 target model: random READY, interleaved read data, out-of-order responses across IDs
module nd_axi_slave
  import nd_tb_pkg::*;
#(
    parameter int INDEX = 0,
    parameter int COPY = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [ 5:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic        awlock,
    input  logic [ 3:0] awcache,
    input  logic [ 2:0] awprot,
    input  logic [ 3:0] awqos,
    input  logic        wvalid,
    output logic        wready,
    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
    input  logic        wlast,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 5:0] bid,
    output logic [ 1:0] bresp,
    input  logic        arvalid,
    output logic        arready,
    input  logic [ 5:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic        arlock,
    input  logic [ 3:0] arcache,
    input  logic [ 2:0] arprot,
    input  logic [ 3:0] arqos,
    output logic        rvalid,
    input  logic        rready,
    output logic [ 5:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast
);

  typedef struct {
    cmd_t c;
    bit has_aw;
    int unsigned beats;
    bit w_done;
    int unsigned ready_at;
  } write_t;

  typedef struct {
    cmd_t c;
    int unsigned beat;
    int unsigned ready_at;
    logic [1:0] resp;
  } read_t;

  longint unsigned rng;

  // xorshift64*, on the model's own state
  function automatic longint unsigned next_random();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction
  write_t writes[$];
  read_t reads[$];
  int unsigned cycle_count;

  logic rdy_aw;
  logic rdy_w;
  logic rdy_ar;
  logic mid_w;
  logic w_room;
  logic aw_room;
  logic ar_room;
  logic coupled;
  int cur_read;

  function automatic int unsigned rand_below(int unsigned n);
    longint unsigned r;
    r = next_random();
    if (n == 0) return 0;
    return int'(r[62:31] % n);
  endfunction

  function automatic bit chance(int unsigned pct);
    return rand_below(100) < pct;
  endfunction

  // READY
  always_comb begin
    if (coupled) begin
      awready = rdy_aw && aw_room && !mid_w && awvalid && wvalid;
      wready = mid_w ? rdy_w : (rdy_aw && aw_room && awvalid && wvalid);
    end else begin
      awready = rdy_aw && aw_room;
      wready = rdy_w && w_room;
    end
    arready = rdy_ar && ar_room;
  end

  function automatic int first_without_aw();
    foreach (writes[i]) if (!writes[i].has_aw) return i;
    return -1;
  endfunction

  function automatic int first_open_w();
    foreach (writes[i]) if (!writes[i].w_done) return i;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng = mix_seed(3, INDEX);
      writes.delete();
      reads.delete();
      cycle_count = 0;
      rdy_aw <= 1'b0;
      rdy_w <= 1'b0;
      rdy_ar <= 1'b0;
      mid_w <= 1'b0;
      w_room <= 1'b0;
      aw_room <= 1'b0;
      ar_room <= 1'b0;
      coupled <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      cur_read = -1;
    end else begin
      tgt_cfg_t cfg;
      int k;
      cfg = tgt_cfg[INDEX];
      cycle_count++;

      // AW
      if (awvalid && awready) begin
        cmd_t c;
        c = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
        k = first_without_aw();
        if (k < 0) begin
          write_t n;
          n.c = c;
          n.has_aw = 1'b1;
          n.beats = 0;
          n.w_done = 1'b0;
          n.ready_at = 0;
          writes.push_back(n);
          k = writes.size() - 1;
        end else begin
          writes[k].c = c;
          writes[k].has_aw = 1'b1;
          if (writes[k].w_done && writes[k].beats != c.len + 1)
            fail($sformatf("copy%0d tgt%0d: early W burst of %0d beats for AWLEN %0d", COPY, INDEX,
                           writes[k].beats, c.len));
        end
        writes[k].ready_at = cycle_count + cfg.latency + rand_below(8);
      end

      // W
      if (wvalid && wready) begin
        k = first_open_w();
        if (k < 0) begin
          write_t n;
          n.c = '0;
          n.has_aw = 1'b0;
          n.beats = 0;
          n.w_done = 1'b0;
          n.ready_at = 0;
          writes.push_back(n);
          k = writes.size() - 1;
        end
        writes[k].beats++;
        if (wlast) writes[k].w_done = 1'b1;
        if (writes[k].has_aw && (wlast != (writes[k].beats == writes[k].c.len + 1)))
          fail($sformatf("copy%0d tgt%0d: WLAST %0d at beat %0d of AWLEN %0d", COPY, INDEX, wlast,
                         writes[k].beats, writes[k].c.len));
        mid_w <= !wlast;
      end

      // B
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && !tgt_hold[INDEX] && !tgt_hold_b[INDEX]) begin
        int picks[$];
        picks.delete();
        foreach (writes[i]) begin
          if (writes[i].has_aw && writes[i].w_done && cycle_count >= writes[i].ready_at) begin
            bit older;
            older = 1'b0;
            for (int j = 0; j < i; j++) if (writes[j].has_aw && writes[j].c.id == writes[i].c.id) older = 1'b1;
            if (!older) picks.push_back(i);
          end
        end
        if (picks.size() > 0 && chance(cfg.bvalid_pct)) begin
          k = picks[rand_below(picks.size())];
          bvalid <= 1'b1;
          bid <= writes[k].c.id;
          bresp <= chance(cfg.err_pct) ? 2'b10 : 2'b00;
          writes.delete(k);
        end
      end

      // AR
      if (arvalid && arready) begin
        read_t n;
        n.c = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};
        n.beat = 0;
        n.ready_at = cycle_count + cfg.latency + rand_below(8);
        n.resp = chance(cfg.err_pct) ? 2'b10 : 2'b00;
        reads.push_back(n);
      end

      // R, beats of different IDs interleave
      if (rvalid && rready) begin
        reads[cur_read].beat++;
        if (rlast) reads.delete(cur_read);
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && !tgt_hold[INDEX]) begin
        int picks[$];
        picks.delete();
        foreach (reads[i]) begin
          if (cycle_count >= reads[i].ready_at) begin
            bit older;
            older = 1'b0;
            for (int j = 0; j < i; j++) if (reads[j].c.id == reads[i].c.id) older = 1'b1;
            if (!older) picks.push_back(i);
          end
        end
        if (picks.size() > 0 && chance(cfg.rvalid_pct)) begin
          cur_read = picks[rand_below(picks.size())];
          rvalid <= 1'b1;
          rid <= reads[cur_read].c.id;
          rdata <= next_random();
          rresp <= reads[cur_read].resp;
          rlast <= (reads[cur_read].beat == reads[cur_read].c.len);
        end
      end

      // READY for the next cycle
      rdy_aw <= chance(cfg.ready_pct);
      rdy_w <= chance(cfg.ready_pct);
      rdy_ar <= chance(cfg.ready_pct);
      begin
        int unsigned with_aw;
        int unsigned with_w;
        with_aw = 0;
        with_w = 0;
        foreach (writes[i]) begin
          if (writes[i].has_aw) with_aw++;
          if (writes[i].beats > 0) with_w++;
        end
        aw_room <= with_aw < tgt_max_writes;
        w_room <= with_w < tgt_max_writes;
      end
      ar_room <= reads.size() < cfg.max_reads;
      coupled <= cfg.coupled;
    end
  end

endmodule
