// Network interface read-out: access log, walk helpers and the ni_walk_all test
//
// Tasks for the tests (port 0..15, entry 0..37 or NI_ENTRIES for none, list_id 0..63). They return
// PSLVERR in err and never fail on it, except ni_walk, which fails on any error.
//   ni_index(port, entry, list_id, err)               write NI_INDEX, which takes a capture
//   ni_read(port, offset, data, err)                  read one read-out register, offset ND_REG_NI_*
//   ni_write(port, offset, data, err)                 write one read-out register
//   ni_read_captured(port, cap, err)                  read every captured register into an ni_cap_t
//   ni_capture_entry(port, entry, list_id, cap, err)  ni_index, then ni_read_captured
//   ni_walk(port, max_walks, walk)                    walk a stopped port into an ni_walk_t
// Field helpers: ni_valid(word), ni_id(word), ni_len(word), ni_write_dir(ctrl).

  localparam int NI_ENTRIES = OUTSTANDING + 6;

  typedef struct {
    logic [31:0] cap_change;
    logic [31:0] ent_ctrl;
    logic [31:0] ent_addr;
    logic [31:0] ent_issue_lo;
    logic [31:0] ent_issue_hi;
    logic [31:0] ent_links;
    logic [31:0] sum_open;
    logic [31:0] sum_untr;
    logic [31:0] sum_heads;
    logic [31:0] aw_ctrl;
    logic [31:0] aw_addr;
    logic [31:0] ar_ctrl;
    logic [31:0] ar_addr;
    logic [31:0] w_ctrl;
    logic [31:0] w_data_lo;
    logic [31:0] w_data_hi;
  } ni_cap_t;

  // One walk of a port. full is the capture of entry 0 with every register read. entry[e] holds
  // ent_ctrl, and for a valid entry ent_addr, ent_issue_lo and ent_links (the time is taken to fit
  // in ISSUE_LO). heads[id] holds SUM_HEADS for every ID in heads_read, which covers every ID seen.
  typedef struct {
    int walks;
    bit stable;
    logic [31:0] change_before;
    logic [31:0] change;
    ni_cap_t full;
    ni_cap_t entry[NI_ENTRIES];
    logic [31:0] heads[64];
    bit [63:0] ids;
    bit [63:0] heads_read;
  } ni_walk_t;

  function automatic bit ni_valid(logic [31:0] word);
    return word[ND_NI_VALID];
  endfunction

  function automatic bit ni_write_dir(logic [31:0] ctrl);
    return ctrl[ND_NI_WRITE];
  endfunction

  function automatic logic [5:0] ni_id(logic [31:0] word);
    return word[ND_NI_ID_LSB+:6];
  endfunction

  function automatic logic [7:0] ni_len(logic [31:0] word);
    return word[ND_NI_LEN_LSB+:8];
  endfunction

  function automatic bit ni_offset(logic [15:0] offset);
    case (offset)
      ND_REG_NI_INDEX, ND_REG_NI_CHANGE, ND_REG_NI_CAP_CHANGE, ND_REG_NI_ENT_CTRL, ND_REG_NI_ENT_ADDR,
      ND_REG_NI_ENT_ISSUE_LO, ND_REG_NI_ENT_ISSUE_HI, ND_REG_NI_ENT_LINKS, ND_REG_NI_SUM_OPEN,
      ND_REG_NI_SUM_UNTR, ND_REG_NI_SUM_HEADS, ND_REG_NI_AW_CTRL, ND_REG_NI_AW_ADDR, ND_REG_NI_AR_CTRL,
      ND_REG_NI_AR_ADDR, ND_REG_NI_W_CTRL, ND_REG_NI_W_DATA_LO, ND_REG_NI_W_DATA_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // pin logger

  // upstream request channels of one port in one cycle, and the downstream VALIDs left waiting
  typedef struct packed {
    logic aw_valid;
    logic aw_ready;
    logic [5:0] aw_id;
    logic [31:0] aw_addr;
    logic [7:0] aw_len;
    logic [2:0] aw_size;
    logic [1:0] aw_burst;
    logic [2:0] aw_prot;
    logic w_valid;
    logic w_ready;
    logic [63:0] w_data;
    logic [7:0] w_strb;
    logic w_last;
    logic ar_valid;
    logic ar_ready;
    logic [5:0] ar_id;
    logic [31:0] ar_addr;
    logic [7:0] ar_len;
    logic [2:0] ar_size;
    logic [1:0] ar_burst;
    logic [2:0] ar_prot;
    logic [2:0] pending;
  } ni_pins_t;

  localparam int NI_HISTORY = 4;

  int fd_ni = 0;
  ni_pins_t ni_pins[P][NI_HISTORY];

  initial begin
    string dir;
    if (!$value$plusargs("logdir=%s", dir)) dir = ".";
    fd_ni = $fopen({dir, "/ni.log"}, "w");
    if (fd_ni == 0) $display("ERROR cannot open %s/ni.log", dir);
  end

  final begin
    if (fd_ni != 0) $fclose(fd_ni);
  end

  function automatic ni_pins_t ni_pins_now(int p);
    ni_pins_t v;
    v.aw_valid = a_s_awvalid[p];
    v.aw_ready = a_s_awready[p];
    v.aw_id = a_s_awid[p*6+:6];
    v.aw_addr = a_s_awaddr[p*32+:32];
    v.aw_len = a_s_awlen[p*8+:8];
    v.aw_size = a_s_awsize[p*3+:3];
    v.aw_burst = a_s_awburst[p*2+:2];
    v.aw_prot = a_s_awprot[p*3+:3];
    v.w_valid = a_s_wvalid[p];
    v.w_ready = a_s_wready[p];
    v.w_data = a_s_wdata[p*64+:64];
    v.w_strb = a_s_wstrb[p*8+:8];
    v.w_last = a_s_wlast[p];
    v.ar_valid = a_s_arvalid[p];
    v.ar_ready = a_s_arready[p];
    v.ar_id = a_s_arid[p*6+:6];
    v.ar_addr = a_s_araddr[p*32+:32];
    v.ar_len = a_s_arlen[p*8+:8];
    v.ar_size = a_s_arsize[p*3+:3];
    v.ar_burst = a_s_arburst[p*2+:2];
    v.ar_prot = a_s_arprot[p*3+:3];
    v.pending = {a_m_arvalid[p] && !a_m_arready[p], a_m_wvalid[p] && !a_m_wready[p], a_m_awvalid[p] && !a_m_awready[p]};
    return v;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) ni_pins[p][now()%NI_HISTORY] = ni_pins_now(p);
  end

  // Every read-out access completed on the APB pins, and for an index write that was answered the
  // pins of its capture cycle (PREADY cycle - 2) with the waiting VALIDs of the cycle before. The
  // access is logged inside its PREADY cycle, because a test may end at the edge that completes it.
  always @(negedge clk) begin
    int unsigned k;
    #1;
    k = now();
    if (fd_ni != 0 && psel && penable && pready && paddr >= ND_REGION_PORT &&
        paddr < ND_REGION_PORT + 16'(P) * ND_PORT_STRIDE) begin
      int port;
      logic [15:0] offset;
      port = int'((paddr - ND_REGION_PORT) / ND_PORT_STRIDE);
      offset = (paddr - ND_REGION_PORT) % ND_PORT_STRIDE;
      if (ni_offset(offset)) begin
        if (pwrite) $fdisplay(fd_ni, "%0d W %04h %08h %1h %0d", k, paddr, pwdata, pstrb, pslverr);
        else $fdisplay(fd_ni, "%0d R %04h %08h %0d", k, paddr, prdata, pslverr);
        if (pwrite && offset == ND_REG_NI_INDEX && !pslverr) begin
          ni_pins_t c;
          ni_pins_t b;
          c = ni_pins[port][(k-2)%NI_HISTORY];
          b = ni_pins[port][(k-3)%NI_HISTORY];
          $fdisplay(fd_ni, "%0d UP %1h %0d %1h %1h %02h %08h %02h %1h %1h %1h %1h %1h %016h %02h %1h %1h %1h %02h %08h %02h %1h %1h %1h %1h",
                    k, port, k - 2, c.aw_valid, c.aw_ready, c.aw_id, c.aw_addr, c.aw_len, c.aw_size, c.aw_burst,
                    c.aw_prot, c.w_valid, c.w_ready, c.w_data, c.w_strb, c.w_last, c.ar_valid, c.ar_ready, c.ar_id,
                    c.ar_addr, c.ar_len, c.ar_size, c.ar_burst, c.ar_prot, b.pending);
        end
        $fflush(fd_ni);
      end
    end
  end

  // ------------------------------------------------------------------
  // access tasks

  task automatic ni_read(input int port, input logic [15:0] offset, output logic [31:0] data, output bit err);
    u_apb.access(1'b0, port_reg(port, offset), 32'h0, 4'h0, u_apb.default_prot, data, err);
  endtask

  task automatic ni_write(input int port, input logic [15:0] offset, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    u_apb.access(1'b1, port_reg(port, offset), data, 4'hF, u_apb.default_prot, unused, err);
  endtask

  task automatic ni_index(input int port, input int entry, input int list_id, output bit err);
    ni_write(port, ND_REG_NI_INDEX, (32'(entry) & 32'h3F) | ((32'(list_id) & 32'h3F) << ND_NI_LIST_LSB), err);
  endtask

  task automatic ni_read_captured(input int port, output ni_cap_t cap, output bit err);
    bit e;
    err = 1'b0;
    ni_read(port, ND_REG_NI_CAP_CHANGE, cap.cap_change, e);
    err |= e;
    ni_read(port, ND_REG_NI_ENT_CTRL, cap.ent_ctrl, e);
    err |= e;
    ni_read(port, ND_REG_NI_ENT_ADDR, cap.ent_addr, e);
    err |= e;
    ni_read(port, ND_REG_NI_ENT_ISSUE_LO, cap.ent_issue_lo, e);
    err |= e;
    ni_read(port, ND_REG_NI_ENT_ISSUE_HI, cap.ent_issue_hi, e);
    err |= e;
    ni_read(port, ND_REG_NI_ENT_LINKS, cap.ent_links, e);
    err |= e;
    ni_read(port, ND_REG_NI_SUM_OPEN, cap.sum_open, e);
    err |= e;
    ni_read(port, ND_REG_NI_SUM_UNTR, cap.sum_untr, e);
    err |= e;
    ni_read(port, ND_REG_NI_SUM_HEADS, cap.sum_heads, e);
    err |= e;
    ni_read(port, ND_REG_NI_AW_CTRL, cap.aw_ctrl, e);
    err |= e;
    ni_read(port, ND_REG_NI_AW_ADDR, cap.aw_addr, e);
    err |= e;
    ni_read(port, ND_REG_NI_AR_CTRL, cap.ar_ctrl, e);
    err |= e;
    ni_read(port, ND_REG_NI_AR_ADDR, cap.ar_addr, e);
    err |= e;
    ni_read(port, ND_REG_NI_W_CTRL, cap.w_ctrl, e);
    err |= e;
    ni_read(port, ND_REG_NI_W_DATA_LO, cap.w_data_lo, e);
    err |= e;
    ni_read(port, ND_REG_NI_W_DATA_HI, cap.w_data_hi, e);
    err |= e;
  endtask

  task automatic ni_capture_entry(input int port, input int entry, input int list_id, output ni_cap_t cap,
                                  output bit err);
    bit e;
    ni_index(port, entry, list_id, err);
    ni_read_captured(port, cap, e);
    err |= e;
  endtask

  function automatic ni_cap_t ni_cap_clear();
    ni_cap_t cap;
    cap = '{default: 32'h0};
    return cap;
  endfunction

  // Reads NI_CHANGE, captures every entry and the heads of every ID seen, and reads NI_CHANGE again,
  // until the two reads agree or max_walks walks are done. Each capture asks for the heads of the
  // last ID found without them, so most heads come without a capture of their own.
  task automatic ni_walk(input int port, input int max_walks, output ni_walk_t walk);
    bit err;
    walk.walks = 0;
    walk.stable = 1'b0;
    do begin
      int list;
      ni_read(port, ND_REG_NI_CHANGE, walk.change_before, err);
      if (err) begin
        fail($sformatf("port %0d: NI_CHANGE refused at the start of a walk", port));
        return;
      end
      walk.ids = '0;
      walk.heads_read = '0;
      foreach (walk.heads[id]) walk.heads[id] = 32'h0;

      // entry 0 in full, with the heads of ID 0
      ni_capture_entry(port, 0, 0, walk.full, err);
      if (err) begin
        fail($sformatf("port %0d: read-out of entry 0 refused during a walk", port));
        return;
      end
      walk.entry[0] = walk.full;
      walk.heads[0] = walk.full.sum_heads;
      walk.heads_read[0] = 1'b1;
      if (ni_valid(walk.full.ent_ctrl)) walk.ids[ni_id(walk.full.ent_ctrl)] = 1'b1;

      list = -1;
      for (int id = 0; id < 64; id++) if (walk.ids[id] && !walk.heads_read[id]) list = id;
      for (int e = 1; e <= NI_ENTRIES; e++) begin
        bit more;
        if (e == NI_ENTRIES && list < 0) break;
        if (e < NI_ENTRIES) walk.entry[e] = ni_cap_clear();
        ni_index(port, e, list < 0 ? 0 : list, err);
        if (e < NI_ENTRIES) begin
          ni_read(port, ND_REG_NI_ENT_CTRL, walk.entry[e].ent_ctrl, more);
          err |= more;
          if (ni_valid(walk.entry[e].ent_ctrl)) begin
            ni_read(port, ND_REG_NI_ENT_ADDR, walk.entry[e].ent_addr, more);
            err |= more;
            ni_read(port, ND_REG_NI_ENT_ISSUE_LO, walk.entry[e].ent_issue_lo, more);
            err |= more;
            ni_read(port, ND_REG_NI_ENT_LINKS, walk.entry[e].ent_links, more);
            err |= more;
          end
        end
        if (list >= 0) begin
          ni_read(port, ND_REG_NI_SUM_HEADS, walk.heads[list], more);
          err |= more;
          walk.heads_read[list] = 1'b1;
        end
        if (err) begin
          fail($sformatf("port %0d: read-out of entry %0d refused during a walk", port, e));
          return;
        end
        if (e < NI_ENTRIES && ni_valid(walk.entry[e].ent_ctrl)) walk.ids[ni_id(walk.entry[e].ent_ctrl)] = 1'b1;
        list = -1;
        for (int id = 0; id < 64; id++) if (walk.ids[id] && !walk.heads_read[id]) list = id;
      end

      // heads of IDs still left, when several were found at once
      for (int id = 0; id < 64; id++) begin
        if (!walk.ids[id] || walk.heads_read[id]) continue;
        ni_index(port, NI_ENTRIES, id, err);
        if (!err) ni_read(port, ND_REG_NI_SUM_HEADS, walk.heads[id], err);
        if (err) begin
          fail($sformatf("port %0d: heads of ID %0h refused during a walk", port, id));
          return;
        end
        walk.heads_read[id] = 1'b1;
      end

      ni_read(port, ND_REG_NI_CHANGE, walk.change, err);
      if (err) begin
        fail($sformatf("port %0d: NI_CHANGE refused at the end of a walk", port));
        return;
      end
      walk.walks++;
      walk.stable = walk.change == walk.change_before;
    end while (!walk.stable && walk.walks < max_walks);
  endtask

  // ------------------------------------------------------------------
  // ni_walk_all: random traffic, a stop of all ports and a walk of every port, then the fabric
  // checked from the walks and the NoC's queues

  ni_walk_t ni_walks[P];

  // a transaction as its valid entry reads
  typedef struct {
    bit write;
    logic [5:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [2:0] prot;
    longint unsigned issue;
  } ni_txn_t;

  function automatic ni_txn_t ni_txn_of(ni_cap_t cap);
    ni_txn_t t;
    t.write = ni_write_dir(cap.ent_ctrl);
    t.id = ni_id(cap.ent_ctrl);
    t.addr = cap.ent_addr;
    t.len = ni_len(cap.ent_ctrl);
    t.size = cap.ent_ctrl[ND_NI_SIZE_LSB+:3];
    t.burst = cap.ent_ctrl[ND_NI_BURST_LSB+:2];
    t.prot = cap.ent_ctrl[ND_NI_PROT_LSB+:3];
    t.issue = {cap.ent_issue_hi[15:0], cap.ent_issue_lo};
    return t;
  endfunction

  function automatic bit ni_same_cmd(ni_txn_t t, cmd_t c);
    return c.addr == t.addr && c.len == t.len && c.size == t.size && c.burst == t.burst && c.prot == t.prot;
  endfunction

  function automatic bit ni_cmd_reads_as(logic [31:0] ctrl, logic [31:0] addr, cmd_t c);
    return ni_valid(ctrl) && ni_id(ctrl) == c.id && ni_len(ctrl) == c.len && ctrl[ND_NI_SIZE_LSB+:3] == c.size &&
        ctrl[ND_NI_BURST_LSB+:2] == c.burst && ctrl[ND_NI_PROT_LSB+:3] == c.prot && addr == c.addr;
  endfunction

  task automatic ni_walk_fabric(output bit stable);
    stable = 1'b0;
    for (int round = 0; round < 3 && !stable; round++) begin
      stable = 1'b1;
      for (int p = 0; p < P; p++) begin
        logic [31:0] now_change;
        bit err;
        if (round > 0) begin
          ni_read(p, ND_REG_NI_CHANGE, now_change, err);
          if (!err && now_change == ni_walks[p].change) continue;
        end
        log_cmd($sformatf("MARK walk_%0d_port_%0d", round, p));
        ni_walk(p, 4, ni_walks[p]);
        if (!ni_walks[p].stable) fail($sformatf("port %0d still moving after %0d walks", p, ni_walks[p].walks));
        stable = 1'b0;
      end
    end
  endtask

  // Every transaction open at an initiator port is found once: answered at its target with the
  // response on its way back, waiting in the NoC, or open at its target port (an entry, or one of
  // the target's untracked commands). The heads of the NoC queues read as withheld at the targets.
  task automatic ni_check_fabric(output int unsigned withheld_heads);
    int unsigned untracked_need[NUM_TARGETS];
    bit entry_used[NUM_TARGETS][NI_ENTRIES];
    bit queued_used[NUM_TARGETS][2][16];
    int unsigned found_responses = 0;
    int unsigned found_entering = 0;
    int unsigned found_queued = 0;
    int unsigned found_entries = 0;
    int unsigned initiator_untracked = 0;
    withheld_heads = 0;
    foreach (untracked_need[t]) untracked_need[t] = 0;
    foreach (entry_used[t, e]) entry_used[t][e] = 1'b0;

    foreach (queued_used[t, d, k]) queued_used[t][d][k] = 1'b0;
    for (int i = 0; i < NUM_INIT && i < P; i++) begin
      ni_txn_t open[$];
      int unsigned answered[2][64];
      bit entering_used[2][16];
      initiator_untracked += ni_walks[i].full.sum_untr;
      foreach (answered[d, id]) answered[d][id] = u_sys_a.u_noc.responses_queued(i, d == 0, 6'(id));
      foreach (entering_used[d, k]) entering_used[d][k] = 1'b0;
      for (int e = 0; e < NI_ENTRIES; e++)
        if (ni_valid(ni_walks[i].entry[e].ent_ctrl)) open.push_back(ni_txn_of(ni_walks[i].entry[e]));
      open.sort(x) with (x.issue);

      foreach (open[n]) begin
        ni_txn_t t;
        int d;
        int target;
        logic [5:0] tid;
        cmd_t cmds[$];
        int unsigned inits[$];
        logic [5:0] init_ids[$];
        bit heads[$];
        bit found;
        t = open[n];
        d = t.write ? 1 : 0;

        // answered at the target, oldest of its ID first
        if (answered[d][t.id] > 0) begin
          answered[d][t.id]--;
          found_responses++;
          continue;
        end

        // still at the NoC's initiator side
        found = 1'b0;
        u_sys_a.u_noc.list_entering(i, d == 0, cmds);
        foreach (cmds[k]) begin
          if (!found && k < 16 && !entering_used[d][k] && cmds[k].id == t.id && ni_same_cmd(t, cmds[k])) begin
            entering_used[d][k] = 1'b1;
            found = 1'b1;
          end
        end
        if (found) begin
          found_entering++;
          continue;
        end

        // routed: queued towards the target, or open at its port
        target = u_sys_a.u_noc.route_of(i, d == 0, t.id, tid);
        if (target < 0) begin
          fail($sformatf("initiator port %0d: %s ID %0h at %08h open there but nowhere in the fabric", i,
                         t.write ? "write" : "read", t.id, t.addr));
          return;
        end
        u_sys_a.u_noc.list_queued(target, d == 0, cmds, inits, init_ids, heads);
        foreach (cmds[k]) begin
          if (!found && k < 16 && !queued_used[target][d][k] && cmds[k].id == tid && inits[k] == i &&
              ni_same_cmd(t, cmds[k])) begin
            queued_used[target][d][k] = 1'b1;
            found = 1'b1;
          end
        end
        if (found) begin
          found_queued++;
          continue;
        end
        for (int e = 0; e < NI_ENTRIES && !found; e++) begin
          ni_cap_t c;
          c = ni_walks[NUM_INIT+target].entry[e];
          if (!entry_used[target][e] && ni_valid(c.ent_ctrl) && ni_write_dir(c.ent_ctrl) == t.write &&
              ni_id(c.ent_ctrl) == tid) begin
            ni_txn_t x;
            x = ni_txn_of(c);
            if (x.addr == t.addr && x.len == t.len && x.size == t.size && x.burst == t.burst && x.prot == t.prot) begin
              entry_used[target][e] = 1'b1;
              found = 1'b1;
            end
          end
        end
        if (found) found_entries++;
        else untracked_need[target]++;
      end
    end

    // untracked commands at the targets, and entries that no initiator accounts for
    for (int t = 0; t < NUM_TARGETS; t++) begin
      int unsigned untracked;
      untracked = ni_walks[NUM_INIT+t].full.sum_untr[11:0];
      if (untracked_need[t] > untracked)
        fail($sformatf("target port %0d: %0d transactions open at initiators found nowhere else, UNTRACKED_OPEN %0d",
                       NUM_INIT + t, untracked_need[t], untracked));
      if (initiator_untracked == 0) begin
        if (untracked_need[t] != untracked)
          fail($sformatf("target port %0d: UNTRACKED_OPEN %0d, but only %0d open initiator transactions are untracked there",
                         NUM_INIT + t, untracked, untracked_need[t]));
        for (int e = 0; e < NI_ENTRIES; e++) begin
          ni_cap_t c;
          c = ni_walks[NUM_INIT+t].entry[e];
          if (ni_valid(c.ent_ctrl) && !entry_used[t][e])
            fail($sformatf("target port %0d entry %0d (ID %0h at %08h) is open at no initiator port", NUM_INIT + t, e,
                           ni_id(c.ent_ctrl), c.ent_addr));
        end
      end
    end

    // the head of every queue towards a target is withheld there
    for (int t = 0; t < NUM_TARGETS; t++) begin
      ni_cap_t full;
      full = ni_walks[NUM_INIT+t].full;
      for (int d = 0; d < 2; d++) begin
        cmd_t queued[$];
        int unsigned inits[$];
        logic [5:0] init_ids[$];
        bit heads[$];
        logic [31:0] ctrl;
        logic [31:0] addr;
        u_sys_a.u_noc.list_queued(t, d == 0, queued, inits, init_ids, heads);
        if (queued.size() == 0) continue;
        ctrl = d ? full.aw_ctrl : full.ar_ctrl;
        addr = d ? full.aw_addr : full.ar_addr;
        if (!ni_cmd_reads_as(ctrl, addr, queued[0]))
          fail($sformatf("target port %0d: head of the NoC's %s queue (ID %0h at %08h) reads as %08h %08h", NUM_INIT + t,
                         d ? "AW" : "AR", queued[0].id, queued[0].addr, ctrl, addr));
        else withheld_heads++;
      end
      begin
        wbeat_t beats[$];
        u_sys_a.u_noc.list_w_queued(t, beats);
        if (beats.size() > 0) begin
          if (!ni_valid(full.w_ctrl) || full.w_ctrl[ND_NI_W_LAST] != beats[0].last ||
              full.w_ctrl[ND_NI_W_STRB_LSB+:8] != beats[0].strb || {full.w_data_hi, full.w_data_lo} != beats[0].data)
            fail($sformatf("target port %0d: head of the NoC's W queue (%016h %02h last %0d) reads as %08h %08h%08h",
                           NUM_INIT + t, beats[0].data, beats[0].strb, beats[0].last, full.w_ctrl, full.w_data_hi,
                           full.w_data_lo));
          else withheld_heads++;
        end
      end
    end
    $display("ni_walk_all: initiator transactions %0d answered at the target, %0d entering the NoC, %0d queued to a target, %0d in target entries, %0d untracked there; %0d NoC queue heads withheld",
             found_responses, found_entering, found_queued, found_entries,
             untracked_need.sum() with (int'(item)), withheld_heads);
  endtask

  task automatic test_ni_walk_all();
    int held;
    int unsigned held_open;
    int unsigned withheld_heads;
    bit err;
    bit stable;
    max_cycles = 120000;
    traffic_default();

    // One target holds its responses and takes up to 64 commands, so its table overflows and the
    // NoC queues towards it fill up behind its full slave. Half the initiators address only that
    // target, the other half every target.
    held = $urandom_range(NUM_TARGETS - 1);
    tgt_hold[held] = 1'b1;
    tgt_cfg[held].max_reads = 40;
    tgt_max_writes = 24;
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 25;
      if (i < NUM_INIT / 2) init_cfg[i].target_mask = 8'(1 << held);
    end
    start_up(1'b0);
    run_state = RUN_FREE;

    // secure debug on, so addresses and data read in full, and a random granularity per port
    set_spiden(1'b1);
    u_apb.write_prot(ND_REG_DBG_CTRL, 32'h3, 3'b001, err);
    if (err) fail("secure DBG_CTRL write refused");
    for (int p = 0; p < P; p++) reg_write(port_reg(p, ND_REG_PORT_RC), 32'($urandom_range(2)));

    traffic_enable(1'b1);
    for (int w = 0; w < 6000 && corner_open(NUM_INIT + held) < 60; w++) wait_cycles(1);
    held_open = corner_open(NUM_INIT + held);
    run_state = RUN_ANY;
    log_cmd("MARK stop");
    reg_write(ND_REG_RC_CMD, 32'h1);
    if (held_open <= NI_ENTRIES) fail($sformatf("only %0d transactions open at held target port %0d", held_open,
                                                NUM_INIT + held));

    // let the responses and owed data drain, then walk every port until none moved
    wait_cycles(800);
    ni_walk_fabric(stable);
    if (!stable) fail("the ports did not hold still for a whole round of walks");
    if (ni_walks[NUM_INIT+held].full.sum_untr[11:0] == 0)
      fail($sformatf("held target port %0d shows no untracked command with %0d open", NUM_INIT + held, held_open));
    ni_check_fabric(withheld_heads);
    if (withheld_heads == 0) fail("no request withheld at a target shell");
    $display("ni_walk_all: held target port %0d with %0d open at the stop, UNTRACKED_OPEN %0d",
             NUM_INIT + held, held_open, ni_walks[NUM_INIT+held].full.sum_untr);
  endtask
