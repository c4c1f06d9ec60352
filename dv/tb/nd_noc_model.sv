// NoC model: eight initiator ports to eight target ports by address decode.
// Writes are stored and forwarded whole, so W order at a target always follows its AW order.
// Target-side IDs come from a per-target table that keeps one (initiator, ID) pair per entry.
module nd_noc_model
  import nd_tb_pkg::*;
#(
    parameter int N = 8,
    parameter int COPY = 0
) (
    input logic clk,
    input logic rst_n,

    // initiator side, the NoC is the slave
    input  logic [   N-1:0] i_awvalid,
    output logic [   N-1:0] i_awready,
    input  logic [ N*6-1:0] i_awid,
    input  logic [N*32-1:0] i_awaddr,
    input  logic [ N*8-1:0] i_awlen,
    input  logic [ N*3-1:0] i_awsize,
    input  logic [ N*2-1:0] i_awburst,
    input  logic [   N-1:0] i_awlock,
    input  logic [ N*4-1:0] i_awcache,
    input  logic [ N*3-1:0] i_awprot,
    input  logic [ N*4-1:0] i_awqos,
    input  logic [   N-1:0] i_wvalid,
    output logic [   N-1:0] i_wready,
    input  logic [N*64-1:0] i_wdata,
    input  logic [ N*8-1:0] i_wstrb,
    input  logic [   N-1:0] i_wlast,
    output logic [   N-1:0] i_bvalid,
    input  logic [   N-1:0] i_bready,
    output logic [ N*6-1:0] i_bid,
    output logic [ N*2-1:0] i_bresp,
    input  logic [   N-1:0] i_arvalid,
    output logic [   N-1:0] i_arready,
    input  logic [ N*6-1:0] i_arid,
    input  logic [N*32-1:0] i_araddr,
    input  logic [ N*8-1:0] i_arlen,
    input  logic [ N*3-1:0] i_arsize,
    input  logic [ N*2-1:0] i_arburst,
    input  logic [   N-1:0] i_arlock,
    input  logic [ N*4-1:0] i_arcache,
    input  logic [ N*3-1:0] i_arprot,
    input  logic [ N*4-1:0] i_arqos,
    output logic [   N-1:0] i_rvalid,
    input  logic [   N-1:0] i_rready,
    output logic [ N*6-1:0] i_rid,
    output logic [N*64-1:0] i_rdata,
    output logic [ N*2-1:0] i_rresp,
    output logic [   N-1:0] i_rlast,

    // target side, the NoC is the master
    output logic [   N-1:0] t_awvalid,
    input  logic [   N-1:0] t_awready,
    output logic [ N*6-1:0] t_awid,
    output logic [N*32-1:0] t_awaddr,
    output logic [ N*8-1:0] t_awlen,
    output logic [ N*3-1:0] t_awsize,
    output logic [ N*2-1:0] t_awburst,
    output logic [   N-1:0] t_awlock,
    output logic [ N*4-1:0] t_awcache,
    output logic [ N*3-1:0] t_awprot,
    output logic [ N*4-1:0] t_awqos,
    output logic [   N-1:0] t_wvalid,
    input  logic [   N-1:0] t_wready,
    output logic [N*64-1:0] t_wdata,
    output logic [ N*8-1:0] t_wstrb,
    output logic [   N-1:0] t_wlast,
    input  logic [   N-1:0] t_bvalid,
    output logic [   N-1:0] t_bready,
    input  logic [ N*6-1:0] t_bid,
    input  logic [ N*2-1:0] t_bresp,
    output logic [   N-1:0] t_arvalid,
    input  logic [   N-1:0] t_arready,
    output logic [ N*6-1:0] t_arid,
    output logic [N*32-1:0] t_araddr,
    output logic [ N*8-1:0] t_arlen,
    output logic [ N*3-1:0] t_arsize,
    output logic [ N*2-1:0] t_arburst,
    output logic [   N-1:0] t_arlock,
    output logic [ N*4-1:0] t_arcache,
    output logic [ N*3-1:0] t_arprot,
    output logic [ N*4-1:0] t_arqos,
    input  logic [   N-1:0] t_rvalid,
    output logic [   N-1:0] t_rready,
    input  logic [ N*6-1:0] t_rid,
    input  logic [N*64-1:0] t_rdata,
    input  logic [ N*2-1:0] t_rresp,
    input  logic [   N-1:0] t_rlast
);

  localparam int CMD_DEPTH = 4;
  localparam int WBUF_DEPTH = 640;

  typedef struct {
    int unsigned count;
    int unsigned init;
    logic [5:0] oid;
  } map_t;

  longint unsigned rng;

  // xorshift64*, on the model's own state
  function automatic longint unsigned next_random();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction

  cmd_t aw_in[N][$];
  wbeat_t w_buf[N][$];
  cmd_t ar_in[N][$];
  bresp_t b_out[N][$];
  rbeat_t r_out[N][$];

  // open commands per initiator, direction and ID, and the target they went to
  int unsigned open_count[N][2][64];
  int unsigned open_target[N][2][64];

  cmd_t aw_q[N][$];
  wbeat_t w_q[N][$];
  cmd_t ar_q[N][$];
  map_t id_map[N][2][64];
  int unsigned rr_write[N];
  int unsigned rr_read[N];

  function automatic int unsigned rand_below(int unsigned n);
    longint unsigned r;
    r = next_random();
    if (n == 0) return 0;
    return int'(r[62:31] % n);
  endfunction

  function automatic bit chance(int unsigned pct);
    return rand_below(100) < pct;
  endfunction

  function automatic int unsigned decode(logic [31:0] addr);
    return int'(addr[30:28]);
  endfunction

  // Target-side ID for (initiator, ID), or -1 when the table is full. The searches stay loops,
  // because unrolled inside the routing loops below they made the clocked block of each copy
  // about 155,000 lines of C++, which gcc took about six minutes each to compile.
  function automatic int map_id(int unsigned t, int dir, int unsigned i, logic [5:0] oid);
    /*verilator unroll_disable*/
    for (int e = 0; e < 64; e++)
      if (id_map[t][dir][e].count > 0 && id_map[t][dir][e].init == i && id_map[t][dir][e].oid == oid) return e;
    if (id_map[t][dir][oid].count == 0) return int'(oid);
    /*verilator unroll_disable*/
    for (int e = 0; e < 64; e++) if (id_map[t][dir][e].count == 0) return e;
    return -1;
  endfunction

  task automatic clear_state();
    for (int p = 0; p < N; p++) begin
      aw_in[p].delete();
      w_buf[p].delete();
      ar_in[p].delete();
      b_out[p].delete();
      r_out[p].delete();
      aw_q[p].delete();
      w_q[p].delete();
      ar_q[p].delete();
      rr_write[p] = 0;
      rr_read[p] = 0;
      for (int d = 0; d < 2; d++)
        for (int e = 0; e < 64; e++) begin
          open_count[p][d][e] = 0;
          open_target[p][d][e] = 0;
          id_map[p][d][e].count = 0;
          id_map[p][d][e].init = 0;
          id_map[p][d][e].oid = '0;
        end
    end
  endtask

  // ------------------------------------------------------------------
  // read-only views of the queues for the tests, head first

  // Requests routed towards target t and not yet taken there (AR when read is set, else AW), with
  // the target-side ID in each command, the initiator and its own ID, and a flag on the head.
  task automatic list_queued(input int unsigned t, input bit read, output cmd_t cmds[$], output int unsigned inits[$],
                             output logic [5:0] init_ids[$], output bit heads[$]);
    int dir;
    dir = read ? 0 : 1;
    cmds.delete();
    inits.delete();
    init_ids.delete();
    heads.delete();
    for (int k = 0; k < (read ? ar_q[t].size() : aw_q[t].size()); k++) begin
      cmd_t c;
      c = read ? ar_q[t][k] : aw_q[t][k];
      cmds.push_back(c);
      inits.push_back(id_map[t][dir][c.id].init);
      init_ids.push_back(id_map[t][dir][c.id].oid);
      heads.push_back(k == 0);
    end
  endtask

  // W beats queued towards target t
  task automatic list_w_queued(input int unsigned t, output wbeat_t beats[$]);
    beats.delete();
    foreach (w_q[t][k]) beats.push_back(w_q[t][k]);
  endtask

  // commands taken from initiator i that wait for routing (or, for a write, for its whole burst)
  task automatic list_entering(input int unsigned i, input bit read, output cmd_t cmds[$]);
    cmds.delete();
    if (read) foreach (ar_in[i][k]) cmds.push_back(ar_in[i][k]);
    else foreach (aw_in[i][k]) cmds.push_back(aw_in[i][k]);
  endtask

  // Target and target-side ID of the routed commands of (initiator, ID) that the target has not
  // answered yet; -1 when there are none.
  function automatic int route_of(int unsigned i, bit read, logic [5:0] id, output logic [5:0] target_id);
    int dir;
    int unsigned t;
    dir = read ? 0 : 1;
    target_id = '0;
    if (open_count[i][dir][id] == 0) return -1;
    t = open_target[i][dir][id];
    for (int e = 0; e < 64; e++) begin
      if (id_map[t][dir][e].count > 0 && id_map[t][dir][e].init == i && id_map[t][dir][e].oid == id) begin
        target_id = 6'(e);
        return int'(t);
      end
    end
    return -1;
  endfunction

  // responses on their way back to initiator i with its ID: B, or R beats with RLAST
  function automatic int unsigned responses_queued(int unsigned i, bit read, logic [5:0] id);
    int unsigned n;
    n = 0;
    if (read) begin
      foreach (r_out[i][k]) if (r_out[i][k].id == id && r_out[i][k].last) n++;
    end else begin
      foreach (b_out[i][k]) if (b_out[i][k].id == id) n++;
    end
    return n;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng = mix_seed(2, 0);
      clear_state();
      i_awready <= '0;
      i_wready <= '0;
      i_arready <= '0;
      i_bvalid <= '0;
      i_bid <= '0;
      i_bresp <= '0;
      i_rvalid <= '0;
      i_rid <= '0;
      i_rdata <= '0;
      i_rresp <= '0;
      i_rlast <= '0;
      t_awvalid <= '0;
      {t_awid, t_awaddr, t_awlen, t_awsize, t_awburst, t_awlock, t_awcache, t_awprot, t_awqos} <= '0;
      t_wvalid <= '0;
      t_wdata <= '0;
      t_wstrb <= '0;
      t_wlast <= '0;
      t_bready <= '0;
      t_arvalid <= '0;
      {t_arid, t_araddr, t_arlen, t_arsize, t_arburst, t_arlock, t_arcache, t_arprot, t_arqos} <= '0;
      t_rready <= '0;
    end else begin

      // initiator side handshakes
      for (int i = 0; i < N; i++) begin
        if (i_awvalid[i] && i_awready[i])
          aw_in[i].push_back({i_awid[i*6+:6], i_awaddr[i*32+:32], i_awlen[i*8+:8], i_awsize[i*3+:3],
                              i_awburst[i*2+:2], i_awlock[i], i_awcache[i*4+:4], i_awprot[i*3+:3],
                              i_awqos[i*4+:4]});
        if (i_wvalid[i] && i_wready[i]) w_buf[i].push_back({i_wdata[i*64+:64], i_wstrb[i*8+:8], i_wlast[i]});
        if (i_arvalid[i] && i_arready[i])
          ar_in[i].push_back({i_arid[i*6+:6], i_araddr[i*32+:32], i_arlen[i*8+:8], i_arsize[i*3+:3],
                              i_arburst[i*2+:2], i_arlock[i], i_arcache[i*4+:4], i_arprot[i*3+:3],
                              i_arqos[i*4+:4]});
        if (i_bvalid[i] && i_bready[i]) void'(b_out[i].pop_front());
        if (i_rvalid[i] && i_rready[i]) void'(r_out[i].pop_front());
      end

      // target side handshakes
      for (int t = 0; t < N; t++) begin
        if (t_awvalid[t] && t_awready[t]) void'(aw_q[t].pop_front());
        if (t_wvalid[t] && t_wready[t]) void'(w_q[t].pop_front());
        if (t_arvalid[t] && t_arready[t]) void'(ar_q[t].pop_front());
        if (t_bvalid[t] && t_bready[t]) begin
          int e;
          e = int'(t_bid[t*6+:6]);
          if (id_map[t][1][e].count == 0) begin
            fail($sformatf("copy%0d noc: B with ID %0h from target %0d matches no write", COPY, e, t));
          end else begin
            int unsigned i;
            bresp_t b;
            i = id_map[t][1][e].init;
            b.id = id_map[t][1][e].oid;
            b.resp = t_bresp[t*2+:2];
            b_out[i].push_back(b);
            id_map[t][1][e].count--;
            open_count[i][1][b.id]--;
          end
        end
        if (t_rvalid[t] && t_rready[t]) begin
          int e;
          e = int'(t_rid[t*6+:6]);
          if (id_map[t][0][e].count == 0) begin
            fail($sformatf("copy%0d noc: R with ID %0h from target %0d matches no read", COPY, e, t));
          end else begin
            int unsigned i;
            rbeat_t r;
            i = id_map[t][0][e].init;
            r.id = id_map[t][0][e].oid;
            r.data = t_rdata[t*64+:64];
            r.resp = t_rresp[t*2+:2];
            r.last = t_rlast[t];
            r_out[i].push_back(r);
            if (t_rlast[t]) begin
              id_map[t][0][e].count--;
              open_count[i][0][r.id]--;
            end
          end
        end
      end

      // route whole writes and reads, one of each per target per cycle
      for (int t = 0; t < N; t++) begin
        /*verilator unroll_disable*/
        for (int k = 0; k < N; k++) begin
          int unsigned i;
          i = (rr_write[t] + k) % N;
          if (aw_in[i].size() > 0 && aw_q[t].size() < CMD_DEPTH) begin
            cmd_t c;
            c = aw_in[i][0];
            if (decode(c.addr) == t && w_buf[i].size() > c.len &&
                (open_count[i][1][c.id] == 0 || open_target[i][1][c.id] == t)) begin
              int e;
              e = map_id(t, 1, i, c.id);
              if (e >= 0) begin
                void'(aw_in[i].pop_front());
                for (int b = 0; b <= c.len; b++) begin
                  wbeat_t w;
                  w = w_buf[i].pop_front();
                  if (w.last != (b == c.len))
                    fail($sformatf("copy%0d noc: WLAST %0d at beat %0d of AWLEN %0d from initiator %0d", COPY,
                                   w.last, b, c.len, i));
                  w.last = (b == c.len);
                  w_q[t].push_back(w);
                end
                id_map[t][1][e].count++;
                id_map[t][1][e].init = i;
                id_map[t][1][e].oid = c.id;
                open_count[i][1][c.id]++;
                open_target[i][1][c.id] = t;
                c.id = 6'(e);
                aw_q[t].push_back(c);
                rr_write[t] = (i + 1) % N;
                break;
              end
            end
          end
        end
        /*verilator unroll_disable*/
        for (int k = 0; k < N; k++) begin
          int unsigned i;
          i = (rr_read[t] + k) % N;
          if (ar_in[i].size() > 0 && ar_q[t].size() < CMD_DEPTH) begin
            cmd_t c;
            c = ar_in[i][0];
            if (decode(c.addr) == t && (open_count[i][0][c.id] == 0 || open_target[i][0][c.id] == t)) begin
              int e;
              e = map_id(t, 0, i, c.id);
              if (e >= 0) begin
                void'(ar_in[i].pop_front());
                id_map[t][0][e].count++;
                id_map[t][0][e].init = i;
                id_map[t][0][e].oid = c.id;
                open_count[i][0][c.id]++;
                open_target[i][0][c.id] = t;
                c.id = 6'(e);
                ar_q[t].push_back(c);
                rr_read[t] = (i + 1) % N;
                break;
              end
            end
          end
        end
      end

      // drive both sides for the next cycle, holding every raised VALID
      for (int p = 0; p < N; p++) begin
        if (!t_awvalid[p] || t_awready[p]) begin
          // the handshaken command is already popped
          if (aw_q[p].size() > 0 && chance(noc_valid_pct)) begin
            cmd_t c;
            c = aw_q[p][0];
            t_awvalid[p] <= 1'b1;
            t_awid[p*6+:6] <= c.id;
            t_awaddr[p*32+:32] <= c.addr;
            t_awlen[p*8+:8] <= c.len;
            t_awsize[p*3+:3] <= c.size;
            t_awburst[p*2+:2] <= c.burst;
            t_awlock[p] <= c.lock;
            t_awcache[p*4+:4] <= c.cache;
            t_awprot[p*3+:3] <= c.prot;
            t_awqos[p*4+:4] <= c.qos;
          end else begin
            t_awvalid[p] <= 1'b0;
          end
        end
        if (!t_wvalid[p] || t_wready[p]) begin
          if (w_q[p].size() > 0 && chance(noc_valid_pct)) begin
            t_wvalid[p] <= 1'b1;
            t_wdata[p*64+:64] <= w_q[p][0].data;
            t_wstrb[p*8+:8] <= w_q[p][0].strb;
            t_wlast[p] <= w_q[p][0].last;
          end else begin
            t_wvalid[p] <= 1'b0;
          end
        end
        if (!t_arvalid[p] || t_arready[p]) begin
          if (ar_q[p].size() > 0 && chance(noc_valid_pct)) begin
            cmd_t c;
            c = ar_q[p][0];
            t_arvalid[p] <= 1'b1;
            t_arid[p*6+:6] <= c.id;
            t_araddr[p*32+:32] <= c.addr;
            t_arlen[p*8+:8] <= c.len;
            t_arsize[p*3+:3] <= c.size;
            t_arburst[p*2+:2] <= c.burst;
            t_arlock[p] <= c.lock;
            t_arcache[p*4+:4] <= c.cache;
            t_arprot[p*3+:3] <= c.prot;
            t_arqos[p*4+:4] <= c.qos;
          end else begin
            t_arvalid[p] <= 1'b0;
          end
        end
        t_bready[p] <= chance(noc_ready_pct);
        t_rready[p] <= chance(noc_ready_pct);

        if (!i_bvalid[p] || i_bready[p]) begin
          if (b_out[p].size() > 0 && chance(noc_valid_pct)) begin
            i_bvalid[p] <= 1'b1;
            i_bid[p*6+:6] <= b_out[p][0].id;
            i_bresp[p*2+:2] <= b_out[p][0].resp;
          end else begin
            i_bvalid[p] <= 1'b0;
          end
        end
        if (!i_rvalid[p] || i_rready[p]) begin
          if (r_out[p].size() > 0 && chance(noc_valid_pct)) begin
            i_rvalid[p] <= 1'b1;
            i_rid[p*6+:6] <= r_out[p][0].id;
            i_rdata[p*64+:64] <= r_out[p][0].data;
            i_rresp[p*2+:2] <= r_out[p][0].resp;
            i_rlast[p] <= r_out[p][0].last;
          end else begin
            i_rvalid[p] <= 1'b0;
          end
        end
        i_awready[p] <= chance(noc_ready_pct) && aw_in[p].size() < CMD_DEPTH;
        i_wready[p] <= chance(noc_ready_pct) && w_buf[p].size() < WBUF_DEPTH;
        i_arready[p] <= chance(noc_ready_pct) && ar_in[p].size() < CMD_DEPTH;
      end
    end
  end

endmodule
