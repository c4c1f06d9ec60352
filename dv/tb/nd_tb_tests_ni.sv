// Network interface read-out tests

  // ------------------------------------------------------------------
  // bench view of the watched port

  typedef struct {
    bit write;
    cmd_t c;
    int unsigned cycle;
    int unsigned done;
    int unsigned burst;
    longint unsigned issue;
  } readout_txn_t;

  // one cycle of the request channels, with the W burst the next beat belongs to
  typedef struct {
    int unsigned cycle;
    logic [2:0] offered;
    logic [2:0] taken;
    logic [2:0] pending;
    cmd_t aw;
    cmd_t ar;
    wbeat_t w;
    int unsigned w_burst;
  } readout_view_t;

  typedef struct {
    int unsigned at;
    bit sec;
    bit entry_read;
    bit summary_read;
    bit held_read;
    int txn;
    logic [31:0] index;
    logic [31:0] change;
    logic [31:0] ctrl;
    logic [31:0] addr;
    logic [31:0] issue_lo;
    logic [31:0] issue_hi;
    logic [31:0] links;
    logic [31:0] open;
    logic [31:0] untracked;
    logic [31:0] heads;
    logic [31:0] aw_ctrl;
    logic [31:0] aw_addr;
    logic [31:0] ar_ctrl;
    logic [31:0] ar_addr;
    logic [31:0] w_ctrl;
    logic [31:0] w_lo;
    logic [31:0] w_hi;
    readout_view_t seen;
    readout_view_t prior;
  } readout_cap_t;

  localparam int READOUT_ENTRIES = 38;
  localparam int READOUT_NO_ENTRY = 63;
  localparam int READ_ENTRY = 1;
  localparam int READ_SUMMARY = 2;
  localparam int READ_HELD = 4;
  localparam int RING = 16;

  int readout_port = -1;
  int unsigned readout_w_links = 0;
  bit readout_sec = 1'b0;
  readout_txn_t readout_txns[$];
  int unsigned readout_rbeat_txn[$];
  int unsigned readout_rbeat_cycle[$];
  int unsigned readout_wbeat_burst[$];
  int unsigned readout_wbeat_cycle[$];
  bit readout_wbeat_last[$];
  int unsigned readout_aw_cycle[int unsigned];
  int unsigned readout_aw_next = 0;
  int unsigned readout_w_next = 0;
  int unsigned readout_busy[$];
  int unsigned readout_falls[$];
  int unsigned readout_releases[$];
  bit readout_in_reset = 1'b0;
  readout_view_t readout_ring[RING];

  // change count reference, taken from the first value read after a debug reset
  bit readout_ref_ok = 1'b0;
  logic [31:0] readout_ref_value = '0;
  int unsigned readout_ref_at = 0;

  // last walk
  readout_cap_t readout_caps[$];
  logic [31:0] readout_first = '0;
  logic [31:0] readout_last = '0;
  int unsigned readout_first_at = 0;
  int unsigned readout_last_at = 0;
  int readout_rounds = 0;

  task automatic readout_watch(input int port);
    readout_txns.delete();
    readout_rbeat_txn.delete();
    readout_rbeat_cycle.delete();
    readout_wbeat_burst.delete();
    readout_wbeat_cycle.delete();
    readout_wbeat_last.delete();
    readout_aw_cycle.delete();
    readout_busy.delete();
    readout_falls.delete();
    readout_releases.delete();
    readout_aw_next = 0;
    readout_w_next = 0;
    readout_in_reset = 1'b0;
    readout_ref_ok = 1'b0;
    readout_sec = 1'b0;
    foreach (readout_ring[k]) readout_ring[k] = '{default: '0};
    readout_port = port;
  endtask

  function automatic int readout_oldest_open(bit write, logic [5:0] id);
    foreach (readout_txns[i])
      if (readout_txns[i].write == write && readout_txns[i].done == 0 && readout_txns[i].c.id == id) return i;
    return -1;
  endfunction

  // The monitor's table, early-write buffer and pairing clear with the reset, and the pairing
  // starts over with new burst numbers.
  function automatic void readout_fn_fall(int unsigned t);
    int unsigned base;
    readout_falls.push_back(t);
    foreach (readout_txns[i]) if (readout_txns[i].done == 0) readout_txns[i].done = t;
    base = ((readout_aw_next > readout_w_next) ? readout_aw_next : readout_w_next) + 1000;
    readout_aw_next = base;
    readout_w_next = base;
  endfunction

  function automatic void readout_sample(int p);
    logic [4:0] sv;
    logic [4:0] sr;
    logic [4:0] dv;
    logic [4:0] dr;
    logic [4:0] hs;
    readout_view_t v;
    int unsigned t;
    int k;
    t = now();
    view_a(p, sv, sr, dv, dr);
    hs = dv & dr;
    v.cycle = t;
    v.offered = {sv[CH_AR], sv[CH_W], sv[CH_AW]};
    v.taken = {hs[CH_AR], hs[CH_W], hs[CH_AW]};
    v.pending = {dv[CH_AR] & ~dr[CH_AR], dv[CH_W] & ~dr[CH_W], dv[CH_AW] & ~dr[CH_AW]};
    v.aw = aw_cmd_a(p);
    v.ar = ar_cmd_a(p);
    v.w = {a_m_wdata[p*64+:64], a_m_wstrb[p*8+:8], a_m_wlast[p]};
    v.w_burst = readout_w_next;
    readout_ring[t%RING] = v;

    if (!fn_rst_n) begin
      if (!readout_in_reset) readout_fn_fall(t);
      readout_in_reset = 1'b1;
      return;
    end
    if (readout_in_reset) readout_releases.push_back(t);
    readout_in_reset = 1'b0;

    if (hs != 0) readout_busy.push_back(t);
    if (hs[CH_AW]) begin
      readout_txn_t n;
      n.write = 1'b1;
      n.c = aw_cmd_a(p);
      n.cycle = t;
      n.done = 0;
      n.burst = readout_aw_next;
      n.issue = time_of(t);
      readout_aw_cycle[readout_aw_next] = t;
      readout_aw_next++;
      readout_txns.push_back(n);
    end
    if (hs[CH_AR]) begin
      readout_txn_t n;
      n.write = 1'b0;
      n.c = ar_cmd_a(p);
      n.cycle = t;
      n.done = 0;
      n.burst = 0;
      n.issue = time_of(t);
      readout_txns.push_back(n);
    end
    if (hs[CH_W]) begin
      readout_wbeat_burst.push_back(readout_w_next);
      readout_wbeat_cycle.push_back(t);
      readout_wbeat_last.push_back(a_m_wlast[p]);
      if (a_m_wlast[p]) readout_w_next++;
    end
    if (hs[CH_B]) begin
      k = readout_oldest_open(1'b1, a_m_bid[p*6+:6]);
      if (k >= 0) readout_txns[k].done = t;
    end
    if (hs[CH_R]) begin
      k = readout_oldest_open(1'b0, a_m_rid[p*6+:6]);
      if (k >= 0) begin
        readout_rbeat_txn.push_back(k);
        readout_rbeat_cycle.push_back(t);
        if (a_m_rlast[p]) readout_txns[k].done = t;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (readout_port >= 0) readout_sample(readout_port);
  end

  function automatic readout_view_t readout_view_at(int unsigned cycle);
    readout_view_t v;
    v = readout_ring[cycle%RING];
    if (v.cycle != cycle) fail($sformatf("bench view of cycle %0d is gone (ring holds %0d)", cycle, v.cycle));
    return v;
  endfunction

  // ------------------------------------------------------------------
  // bench state at a capture cycle C: the table holds the handshakes up to C-2

  // first cycle whose beats still count at C, after the last functional reset the table has seen
  function automatic int unsigned readout_epoch(int unsigned at);
    int unsigned from;
    from = 0;
    foreach (readout_falls[k]) if (readout_falls[k] + 2 <= at) from = readout_falls[k];
    return from;
  endfunction

  function automatic bit readout_open_at(int i, int unsigned at);
    return readout_txns[i].cycle + 2 <= at && (readout_txns[i].done == 0 || readout_txns[i].done + 2 > at);
  endfunction

  function automatic int unsigned readout_beats_at(int i, int unsigned at);
    int unsigned n;
    n = 0;
    if (readout_txns[i].write) begin
      foreach (readout_wbeat_cycle[k])
        if (readout_wbeat_burst[k] == readout_txns[i].burst && readout_wbeat_cycle[k] + 2 <= at) n++;
    end else begin
      foreach (readout_rbeat_cycle[k]) if (readout_rbeat_txn[k] == i && readout_rbeat_cycle[k] + 2 <= at) n++;
    end
    return n;
  endfunction

  function automatic bit readout_data_done_at(int i, int unsigned at);
    if (!readout_txns[i].write) return 1'b0;
    foreach (readout_wbeat_cycle[k])
      if (readout_wbeat_burst[k] == readout_txns[i].burst && readout_wbeat_last[k] && readout_wbeat_cycle[k] + 2 <= at)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit readout_is_old(int i);
    return readout_txns[i].cycle <= dbg_release + 2;
  endfunction

  // early beats held at C and the number of bursts they belong to
  function automatic void readout_early_at(int unsigned at, output int unsigned beats, output int unsigned bursts);
    int unsigned from;
    bit seen[int unsigned];
    from = readout_epoch(at);
    beats = 0;
    foreach (readout_wbeat_cycle[k]) begin
      int unsigned b;
      b = readout_wbeat_burst[k];
      if (readout_wbeat_cycle[k] < from || readout_wbeat_cycle[k] + 2 > at) continue;
      if (readout_aw_cycle.exists(b) && readout_aw_cycle[b] + 2 <= at) continue;
      beats++;
      seen[b] = 1'b1;
    end
    bursts = seen.num();
  endfunction

  // oldest write at C that still owes data, -1 when none
  function automatic int readout_w_head_at(int unsigned at);
    int best;
    best = -1;
    foreach (readout_txns[i]) begin
      if (!readout_txns[i].write || !readout_open_at(i, at) || readout_data_done_at(i, at)) continue;
      if (best < 0 || readout_txns[i].burst < readout_txns[best].burst) best = i;
    end
    return best;
  endfunction

  function automatic int readout_owner_of(int unsigned burst);
    foreach (readout_txns[i]) if (readout_txns[i].write && readout_txns[i].burst == burst) return i;
    return -1;
  endfunction

  // spec cycles 1 to L+1 of a functional reset
  function automatic bit readout_reset_window(int unsigned at);
    foreach (readout_falls[k]) begin
      int unsigned last;
      last = (k < readout_releases.size()) ? readout_releases[k] + 2 : 32'hFFFF_FFFF;
      if (readout_falls[k] + 2 <= at && at <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Change count from x1 to x2 (value cycles): one per cycle with a handshake two cycles
  // earlier, and one for each functional reset at its edge 2.
  function automatic int unsigned readout_moves(int unsigned x1, int unsigned x2);
    int unsigned n;
    n = 0;
    for (int k = readout_busy.size() - 1; k >= 0; k--) begin
      if (readout_busy[k] + 1 < x1) break;
      if (readout_busy[k] + 2 <= x2) n++;
    end
    foreach (readout_falls[k]) if (x1 < readout_falls[k] + 3 && readout_falls[k] + 3 <= x2) n++;
    return n;
  endfunction

  function automatic int unsigned readout_busy_between(int unsigned first, int unsigned last);
    int unsigned n;
    n = 0;
    for (int k = readout_busy.size() - 1; k >= 0; k--) begin
      if (readout_busy[k] < first) break;
      if (readout_busy[k] <= last) n++;
    end
    return n;
  endfunction

  function automatic void readout_check_change(logic [31:0] value, int unsigned at, string what);
    logic [31:0] want;
    if (!readout_ref_ok) begin
      readout_ref_ok = 1'b1;
      readout_ref_value = value;
      readout_ref_at = at;
      return;
    end
    want = readout_ref_value + 32'(readout_moves(readout_ref_at, at));
    if (value != want)
      fail($sformatf("%s %0d of cycle %0d, expected %0d (%0d at cycle %0d and the port's handshakes since)", what,
                     value, at, want, readout_ref_value, readout_ref_at));
    readout_ref_value = value;
    readout_ref_at = at;
  endfunction

  // ------------------------------------------------------------------
  // register access

  task automatic readout_access(input bit write, input int port, input logic [15:0] offset, input logic [31:0] wdata,
                                output logic [31:0] rdata, output bit err, output int unsigned done);
    u_apb.access(write, port_reg(port, offset), wdata, write ? 4'hF : 4'h0, u_apb.default_prot, rdata, err);
    done = now();
  endtask

  task automatic readout_read(input int port, input logic [15:0] offset, output logic [31:0] data,
                              output int unsigned done);
    bit err;
    readout_access(1'b0, port, offset, 32'h0, data, err, done);
    if (err) fail($sformatf("read-out read %04h of stopped port %0d refused", port_reg(port, offset), port));
  endtask

  task automatic readout_write(input int port, input logic [15:0] offset, input logic [31:0] data,
                               output int unsigned done);
    logic [31:0] unused;
    bit err;
    readout_access(1'b1, port, offset, data, unused, err, done);
    if (err) fail($sformatf("read-out write %04h of stopped port %0d refused", port_reg(port, offset), port));
  endtask

  task automatic readout_refused(input int port, input bit write, input logic [15:0] offset, input logic [31:0] wdata,
                                 input string what);
    logic [31:0] data;
    bit err;
    int unsigned done;
    readout_access(write, port, offset, wdata, data, err, done);
    if (!err)
      fail($sformatf("%s: %s of %04h answered (data %08h), expected a refusal", what, write ? "write" : "read",
                     port_reg(port, offset), data));
    else if (data != 0) fail($sformatf("%s: refused read of %04h returned %08h", what, port_reg(port, offset), data));
  endtask

  task automatic readout_answered(input int port, input logic [15:0] offset, input string what,
                                  output logic [31:0] data);
    bit err;
    int unsigned done;
    readout_access(1'b0, port, offset, 32'h0, data, err, done);
    if (err) fail($sformatf("%s: read of %04h refused, expected an answer", what, port_reg(port, offset)));
  endtask

  task automatic readout_change(input int port, output logic [31:0] value, output int unsigned at);
    int unsigned done;
    readout_read(port, ND_REG_NI_CHANGE, value, done);
    at = done - 2;
    readout_check_change(value, at, "NI_CHANGE");
  endtask

  // one TAP window access, logged as the other TAP accesses are
  task automatic readout_tap(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output bit err);
    bit busy;
    logic [31:0] unused;
    tap_scan(1'b1, write, addr, wdata, busy, err, unused);
    tap_scan(1'b0, 1'b0, 16'h0, 32'h0, busy, err, rdata);
    if (write) log_cmd($sformatf("TAPW %04h %08h %0d", addr, wdata, {busy, err}));
    else log_cmd($sformatf("TAPR %04h %08h %0d", addr, rdata, {busy, err}));
    if (busy) fail($sformatf("TAP access to %04h still busy", addr));
  endtask

  task automatic readout_tap_select();
    logic [63:0] unused;
    u_jtag.scan(1'b1, 4, {60'h0, IR_DBG_ACCESS}, unused);
    u_jtag.idle(TAP_IDLE);
  endtask

  // ------------------------------------------------------------------
  // judging one capture against the bench

  function automatic logic [31:0] readout_cmd_word(cmd_t c);
    return (32'(c.len) << ND_NI_LEN_LSB) | (32'(c.id) << ND_NI_ID_LSB) | (32'(c.size) << ND_NI_SIZE_LSB) |
        (32'(c.burst) << ND_NI_BURST_LSB) | (32'(c.prot) << ND_NI_PROT_LSB);
  endfunction

  function automatic void readout_judge_entry(inout readout_cap_t cap);
    int entry;
    logic [47:0] issue;
    entry = int'(cap.index[5:0]);
    cap.txn = -1;
    if (!cap.ctrl[ND_NI_VALID]) begin
      if (cap.ctrl != 0 || cap.addr != 0 || cap.issue_lo != 0 || cap.issue_hi != 0 || cap.links != 0)
        fail($sformatf("entry %0d captured at %0d reads invalid with fields set (ctrl %08h addr %08h issue %08h_%08h links %08h)",
                       entry, cap.at, cap.ctrl, cap.addr, cap.issue_hi, cap.issue_lo, cap.links));
      return;
    end
    if (entry >= READOUT_ENTRIES) begin
      fail($sformatf("ENTRY %0d selects no entry but its capture at %0d reads valid (%08h)", entry, cap.at, cap.ctrl));
      return;
    end
    issue = {cap.issue_hi[15:0], cap.issue_lo};
    foreach (readout_txns[i]) begin
      if (readout_txns[i].write != cap.ctrl[ND_NI_WRITE] || !readout_open_at(i, cap.at)) continue;
      if (readout_cmd_word(readout_txns[i].c) != (cap.ctrl & 32'hFF3F_7370)) continue;
      if (readout_txns[i].issue[47:0] != issue) continue;
      cap.txn = i;
      break;
    end
    if (cap.txn < 0) begin
      fail($sformatf("entry %0d captured at %0d (ctrl %08h, issue %0d) holds no transaction open at the port then",
                     entry, cap.at, cap.ctrl, issue));
      return;
    end
    begin
      readout_txn_t x;
      int unsigned beats;
      bit done_bit;
      bit old;
      logic [31:0] addr;
      x = readout_txns[cap.txn];
      beats = readout_beats_at(cap.txn, cap.at);
      done_bit = readout_data_done_at(cap.txn, cap.at);
      old = readout_is_old(cap.txn);
      addr = (x.c.prot[1] || cap.sec) ? x.c.addr : 32'h0;
      if (cap.ctrl[ND_NI_DATA_DONE] != done_bit || cap.ctrl[ND_NI_OLD] != old || (cap.ctrl & 32'h00C0_8C80) != 0)
        fail($sformatf("entry %0d captured at %0d: ctrl %08h, expected DATA_DONE %0d OLD %0d (%s ID %02h from cycle %0d)",
                       entry, cap.at, cap.ctrl, done_bit, old, x.write ? "write" : "read", x.c.id, x.cycle));
      if (cap.addr != addr)
        fail($sformatf("entry %0d captured at %0d: ADDR %08h, expected %08h (PROT %0d, sec_dbg_en %0d)", entry, cap.at,
                       cap.addr, addr, x.c.prot, cap.sec));
      if (cap.issue_hi[31:16] != 0) fail($sformatf("entry %0d: ISSUE_HI %08h has bits above 15", entry, cap.issue_hi));
      if (cap.links[ND_NI_BEATS_LSB+:8] != 8'(beats))
        fail($sformatf("entry %0d captured at %0d: BEATS %0d, expected %0d (%s ID %02h LEN %0d)", entry, cap.at,
                       cap.links[7:0], beats % 256, x.write ? "write" : "read", x.c.id, x.c.len));
      if ((cap.links & 32'hFF40_4000) != 0) fail($sformatf("entry %0d: LINKS %08h has reserved bits set", entry, cap.links));
    end
  endfunction

  function automatic void readout_judge_summary(input readout_cap_t cap);
    int unsigned reads;
    int unsigned writes;
    int unsigned untracked;
    int unsigned open_reads;
    int unsigned open_writes;
    int unsigned early;
    int unsigned early_bursts;
    logic [5:0] list_id;
    bit read_of_id;
    bit write_of_id;
    int head;
    reads = cap.open[ND_NI_READS_LSB+:6];
    writes = cap.open[ND_NI_WRITES_LSB+:6];
    untracked = cap.untracked[11:0];
    list_id = cap.index[ND_NI_LIST_LSB+:6];
    open_reads = 0;
    open_writes = 0;
    read_of_id = 1'b0;
    write_of_id = 1'b0;
    foreach (readout_txns[i]) begin
      if (!readout_open_at(i, cap.at)) continue;
      if (readout_txns[i].write) open_writes++;
      else open_reads++;
      if (readout_txns[i].c.id == list_id) begin
        if (readout_txns[i].write) write_of_id = 1'b1;
        else read_of_id = 1'b1;
      end
    end
    if (reads + writes + untracked != open_reads + open_writes)
      fail($sformatf("summary captured at %0d: READS %0d WRITES %0d UNTRACKED_OPEN %0d, the port has %0d reads and %0d writes open",
                     cap.at, reads, writes, untracked, open_reads, open_writes));
    if (untracked == 0 && (reads != open_reads || writes != open_writes))
      fail($sformatf("summary captured at %0d: READS %0d WRITES %0d with nothing untracked, the port has %0d and %0d open",
                     cap.at, reads, writes, open_reads, open_writes));
    readout_early_at(cap.at, early, early_bursts);
    if (early_bursts <= 4 && early <= 256 && cap.open[ND_NI_EARLY_LSB+:9] != 9'(early))
      fail($sformatf("summary captured at %0d: EARLY_BEATS %0d, expected %0d in %0d bursts ahead of their AW", cap.at,
                     cap.open[ND_NI_EARLY_LSB+:9], early, early_bursts));
    if ((cap.open & 32'hFE00_C0C0) != 0 || cap.untracked[31:12] != 0 || (cap.heads & 32'hFF40_4040) != 0)
      fail($sformatf("summary captured at %0d has reserved bits set (%08h %08h %08h)", cap.at, cap.open,
                     cap.untracked, cap.heads));
    if (cap.heads[ND_NI_RD_BUSY] && !read_of_id)
      fail($sformatf("RD_BUSY for ID %02h captured at %0d, no read of that ID open", list_id, cap.at));
    if (cap.heads[ND_NI_WR_BUSY] && !write_of_id)
      fail($sformatf("WR_BUSY for ID %02h captured at %0d, no write of that ID open", list_id, cap.at));
    head = readout_w_head_at(cap.at);
    if (cap.heads[ND_NI_W_BUSY] && head < 0)
      fail($sformatf("W_BUSY captured at %0d, no write owes data", cap.at));
    if (untracked == 0) begin
      if (cap.heads[ND_NI_RD_BUSY] != read_of_id || cap.heads[ND_NI_WR_BUSY] != write_of_id)
        fail($sformatf("heads of ID %02h captured at %0d: RD_BUSY %0d WR_BUSY %0d, reads open %0d writes open %0d",
                       list_id, cap.at, cap.heads[ND_NI_RD_BUSY], cap.heads[ND_NI_WR_BUSY], read_of_id, write_of_id));
      if (cap.heads[ND_NI_W_BUSY] != (head >= 0))
        fail($sformatf("W_BUSY %0d captured at %0d, a write owes data %0d", cap.heads[ND_NI_W_BUSY], cap.at, head >= 0));
    end
  endfunction

  function automatic void readout_judge_command(input readout_cap_t cap, input int lane, input string name,
                                                input logic [31:0] ctrl, input logic [31:0] addr);
    bit valid;
    bit waiting;
    cmd_t c;
    logic [31:0] want_ctrl;
    logic [31:0] want_addr;
    valid = cap.seen.offered[lane] && !cap.seen.taken[lane] && !readout_reset_window(cap.at);
    waiting = cap.prior.pending[lane];
    c = (lane == 0) ? cap.seen.aw : cap.seen.ar;
    want_ctrl = (32'(waiting) << ND_NI_WAIT) | (valid ? (readout_cmd_word(c) | 32'h1) : 32'h0);
    want_addr = (valid && (c.prot[1] || cap.sec)) ? c.addr : 32'h0;
    if (ctrl != want_ctrl || addr != want_addr)
      fail($sformatf("withheld %s captured at %0d: ctrl %08h addr %08h, expected %08h %08h (upstream VALID %0d handshake %0d)",
                     name, cap.at, ctrl, addr, want_ctrl, want_addr, cap.seen.offered[lane], cap.seen.taken[lane]));
  endfunction

  function automatic void readout_judge_held(input readout_cap_t cap);
    bit valid;
    bit waiting;
    bit nonsecure;
    bit shown;
    wbeat_t w;
    logic [31:0] want;
    int owner;
    readout_judge_command(cap, 0, "AW", cap.aw_ctrl, cap.aw_addr);
    readout_judge_command(cap, 2, "AR", cap.ar_ctrl, cap.ar_addr);

    valid = cap.seen.offered[1] && !cap.seen.taken[1] && !readout_reset_window(cap.at);
    waiting = cap.prior.pending[1];
    nonsecure = cap.w_ctrl[ND_NI_W_NONSECURE];
    w = cap.seen.w;
    if (cap.w_ctrl[ND_NI_VALID] != valid || cap.w_ctrl[ND_NI_WAIT] != waiting || (cap.w_ctrl & 32'hFFFF_00F0) != 0)
      fail($sformatf("withheld W captured at %0d: ctrl %08h, expected VALID %0d WAIT %0d (upstream VALID %0d handshake %0d)",
                     cap.at, cap.w_ctrl, valid, waiting, cap.seen.offered[1], cap.seen.taken[1]));
    if (!valid) begin
      if (cap.w_ctrl[ND_NI_W_LAST] || cap.w_ctrl[ND_NI_W_STRB_LSB+:8] != 0 || cap.w_lo != 0 || cap.w_hi != 0)
        fail($sformatf("withheld W captured at %0d without VALID shows a beat (ctrl %08h data %08h_%08h)", cap.at,
                       cap.w_ctrl, cap.w_hi, cap.w_lo));
      return;
    end
    if (cap.w_ctrl[ND_NI_W_LAST] != w.last)
      fail($sformatf("withheld W captured at %0d: LAST %0d, the beat upstream has WLAST %0d", cap.at,
                     cap.w_ctrl[ND_NI_W_LAST], w.last));

    // NONSECURE only for a beat whose own write is known to the table and not secure
    owner = readout_owner_of(cap.seen.w_burst);
    if (nonsecure) begin
      if (owner < 0 || readout_txns[owner].cycle + 2 > cap.at)
        fail($sformatf("withheld W captured at %0d reads NONSECURE, but its AW had not passed by cycle %0d", cap.at,
                       cap.at - 2));
      else if (!readout_txns[owner].c.prot[1])
        fail($sformatf("withheld W captured at %0d reads NONSECURE, but its write (ID %02h from cycle %0d) is secure",
                       cap.at, readout_txns[owner].c.id, readout_txns[owner].cycle));
      if (cap.prior.taken[1])
        fail($sformatf("withheld W captured at %0d reads NONSECURE right after a W handshake in cycle %0d", cap.at,
                       cap.at - 1));
    end
    if (cap.summary_read && cap.untracked[11:0] == 0) begin
      int head;
      bit want_ns;
      head = readout_w_head_at(cap.at);
      want_ns = head >= 0 && readout_txns[head].c.prot[1] && !cap.prior.taken[1];
      if (nonsecure != want_ns)
        fail($sformatf("withheld W captured at %0d: NONSECURE %0d, expected %0d (W order head %0d, W handshake at %0d %0d)",
                       cap.at, nonsecure, want_ns, head, cap.at - 1, cap.prior.taken[1]));
    end
    shown = nonsecure || cap.sec;
    want = shown ? 32'(w.strb) : 32'h0;
    if (cap.w_ctrl[ND_NI_W_STRB_LSB+:8] != want[7:0] || cap.w_lo != (shown ? w.data[31:0] : 32'h0) ||
        cap.w_hi != (shown ? w.data[63:32] : 32'h0))
      fail($sformatf("withheld W captured at %0d: STRB %02h data %08h_%08h, expected %s (NONSECURE %0d, sec_dbg_en %0d)",
                     cap.at, cap.w_ctrl[15:8], cap.w_hi, cap.w_lo, shown ? "the beat upstream" : "zero", nonsecure,
                     cap.sec));
  endfunction

  // ------------------------------------------------------------------
  // capture and walk

  // reads and judges a capture whose NI_INDEX write completed in cycle done
  task automatic readout_capture_at_body(input int port, input int unsigned done, input logic [31:0] index,
                                    input int parts, output readout_cap_t cap);
    cap = '{default: '0};
    cap.txn = -1;
    cap.index = index;
    cap.sec = readout_sec;
    cap.at = done - 2;
    cap.seen = readout_view_at(cap.at);
    cap.prior = readout_view_at(cap.at - 1);
    readout_read(port, ND_REG_NI_CAP_CHANGE, cap.change, done);
    if (parts & READ_ENTRY) begin
      cap.entry_read = 1'b1;
      readout_read(port, ND_REG_NI_ENT_CTRL, cap.ctrl, done);
      if (cap.ctrl[ND_NI_VALID]) begin
        readout_read(port, ND_REG_NI_ENT_ADDR, cap.addr, done);
        readout_read(port, ND_REG_NI_ENT_ISSUE_LO, cap.issue_lo, done);
        readout_read(port, ND_REG_NI_ENT_ISSUE_HI, cap.issue_hi, done);
        readout_read(port, ND_REG_NI_ENT_LINKS, cap.links, done);
      end
    end
    if (parts & READ_SUMMARY) begin
      cap.summary_read = 1'b1;
      readout_read(port, ND_REG_NI_SUM_OPEN, cap.open, done);
      readout_read(port, ND_REG_NI_SUM_UNTR, cap.untracked, done);
      readout_read(port, ND_REG_NI_SUM_HEADS, cap.heads, done);
    end
    if (parts & READ_HELD) begin
      cap.held_read = 1'b1;
      readout_read(port, ND_REG_NI_AW_CTRL, cap.aw_ctrl, done);
      readout_read(port, ND_REG_NI_AW_ADDR, cap.aw_addr, done);
      readout_read(port, ND_REG_NI_AR_CTRL, cap.ar_ctrl, done);
      readout_read(port, ND_REG_NI_AR_ADDR, cap.ar_addr, done);
      readout_read(port, ND_REG_NI_W_CTRL, cap.w_ctrl, done);
      readout_read(port, ND_REG_NI_W_DATA_LO, cap.w_lo, done);
      readout_read(port, ND_REG_NI_W_DATA_HI, cap.w_hi, done);
    end
    readout_check_change(cap.change, cap.at, "NI_CAP_CHANGE");
    if (cap.entry_read) readout_judge_entry(cap);
    if (cap.summary_read) readout_judge_summary(cap);
    if (cap.held_read) readout_judge_held(cap);
  endtask

  function automatic logic [31:0] readout_index(int entry, int list_id);
    return 32'(entry & 'h3F) | (32'(list_id & 'h3F) << ND_NI_LIST_LSB);
  endfunction

  task automatic readout_capture_body(input int port, input int entry, input int list_id, input int parts,
                                      output readout_cap_t cap);
    int unsigned done;
    readout_write(port, ND_REG_NI_INDEX, readout_index(entry, list_id), done);
    readout_capture_at_body(port, done, readout_index(entry, list_id), parts, cap);
  endtask

  function automatic int readout_entry_of(int txn);
    for (int e = 0; e < READOUT_ENTRIES && e < readout_caps.size(); e++) if (readout_caps[e].txn == txn) return e;
    return -1;
  endfunction

  // next younger valid entry of the same list, -1 when none; W order lists follow the AW order
  function automatic int readout_younger(int e, bit w_order);
    int best;
    readout_txn_t x;
    x = readout_txns[readout_caps[e].txn];
    best = -1;
    for (int f = 0; f < READOUT_ENTRIES; f++) begin
      readout_txn_t y;
      if (readout_caps[f].txn < 0 || f == e) continue;
      y = readout_txns[readout_caps[f].txn];
      if (w_order) begin
        if (!y.write || readout_caps[f].ctrl[ND_NI_DATA_DONE] || y.burst <= x.burst) continue;
        if (best < 0 || y.burst < readout_txns[readout_caps[best].txn].burst) best = f;
      end else begin
        if (y.write != x.write || y.c.id != x.c.id || y.cycle <= x.cycle) continue;
        if (best < 0 || y.cycle < readout_txns[readout_caps[best].txn].cycle) best = f;
      end
    end
    return best;
  endfunction

  // oldest valid entry of a list, -1 when none
  function automatic int readout_oldest(bit write, logic [5:0] id, bit w_order);
    int best;
    best = -1;
    for (int f = 0; f < READOUT_ENTRIES; f++) begin
      readout_txn_t y;
      if (readout_caps[f].txn < 0) continue;
      y = readout_txns[readout_caps[f].txn];
      if (w_order) begin
        if (!y.write || readout_caps[f].ctrl[ND_NI_DATA_DONE]) continue;
        if (best < 0 || y.burst < readout_txns[readout_caps[best].txn].burst) best = f;
      end else begin
        if (y.write != write || y.c.id != id) continue;
        if (best < 0 || y.cycle < readout_txns[readout_caps[best].txn].cycle) best = f;
      end
    end
    return best;
  endfunction

  function automatic void readout_check_head(input readout_cap_t h, input string name, input bit busy,
                                             input logic [5:0] head, input int want);
    if (busy != (want >= 0) || (busy && int'(head) != want))
      fail($sformatf("%s captured at %0d: busy %0d head %0d, expected %s", name, h.at, busy, head,
                     want >= 0 ? $sformatf("entry %0d", want) : "none"));
  endfunction

  // Checks across the captures of one walk. Any walk holds each transaction in one entry only,
  // and a walk whose change count stood still also gives the whole table, its links and heads.
  function automatic void readout_cross(input bit stable);
    int unsigned at;
    int unsigned reads;
    int unsigned writes;
    for (int e = 0; e < READOUT_ENTRIES; e++)
      for (int f = e + 1; f < READOUT_ENTRIES; f++)
        if (readout_caps[e].txn >= 0 && readout_caps[e].txn == readout_caps[f].txn)
          fail($sformatf("entries %0d and %0d both hold the transaction of cycle %0d", e, f,
                         readout_txns[readout_caps[e].txn].cycle));
    if (!stable) return;

    at = readout_caps[0].at;
    if (readout_caps[0].untracked[11:0] == 0) begin
      foreach (readout_txns[i])
        if (readout_open_at(i, at) && readout_entry_of(i) < 0)
          fail($sformatf("%s ID %02h from cycle %0d is open at the port but in no entry of the walk",
                         readout_txns[i].write ? "write" : "read", readout_txns[i].c.id, readout_txns[i].cycle));
    end

    reads = 0;
    writes = 0;
    for (int e = 0; e < READOUT_ENTRIES; e++) begin
      int want;
      readout_cap_t cap;
      cap = readout_caps[e];
      if (cap.txn < 0) continue;
      if (readout_txns[cap.txn].write) writes++;
      else reads++;
      want = readout_younger(e, 1'b0);
      if (cap.links[ND_NI_NEXT_ID_VALID] != (want >= 0) ||
          (want >= 0 && int'(cap.links[ND_NI_NEXT_ID_LSB+:6]) != want))
        fail($sformatf("entry %0d: NEXT_ID %0d valid %0d, expected %s", e, cap.links[13:8],
                       cap.links[ND_NI_NEXT_ID_VALID], want >= 0 ? $sformatf("entry %0d", want) : "none"));
      if (readout_txns[cap.txn].write && !cap.ctrl[ND_NI_DATA_DONE]) begin
        want = readout_younger(e, 1'b1);
        if (want >= 0) readout_w_links++;
        if (cap.links[ND_NI_NEXT_W_VALID] != (want >= 0) ||
            (want >= 0 && int'(cap.links[ND_NI_NEXT_W_LSB+:6]) != want))
          fail($sformatf("entry %0d: NEXT_W %0d valid %0d, expected %s", e, cap.links[21:16],
                         cap.links[ND_NI_NEXT_W_VALID], want >= 0 ? $sformatf("entry %0d", want) : "none"));
      end
    end
    if (readout_caps[0].open[ND_NI_READS_LSB+:6] != 6'(reads) || readout_caps[0].open[ND_NI_WRITES_LSB+:6] != 6'(writes))
      fail($sformatf("READS %0d WRITES %0d, the walk found %0d and %0d valid entries",
                     readout_caps[0].open[5:0], readout_caps[0].open[13:8], reads, writes));

    for (int k = READOUT_ENTRIES; k < readout_caps.size(); k++) begin
      readout_cap_t h;
      logic [5:0] id;
      h = readout_caps[k];
      id = h.index[ND_NI_LIST_LSB+:6];
      readout_check_head(h, $sformatf("RD_HEAD of ID %02h", id), h.heads[ND_NI_RD_BUSY], h.heads[ND_NI_RD_HEAD_LSB+:6],
                         readout_oldest(1'b0, id, 1'b0));
      readout_check_head(h, $sformatf("WR_HEAD of ID %02h", id), h.heads[ND_NI_WR_BUSY], h.heads[ND_NI_WR_HEAD_LSB+:6],
                         readout_oldest(1'b1, id, 1'b0));
      readout_check_head(h, "W_HEAD", h.heads[ND_NI_W_BUSY], h.heads[ND_NI_W_HEAD_LSB+:6], readout_oldest(1'b1, 0, 1'b1));
    end
  endfunction

  // Reads NI_CHANGE, captures every entry and the list heads of every ID in use, reads NI_CHANGE
  // again, and walks again while the count moved.
  task automatic readout_walk_body(input int port, input int limit, input int parts, output bit stable);
    stable = 1'b0;
    readout_rounds = 0;
    while (readout_rounds < limit && !stable && !fail_seen) begin
      bit ids[64];
      readout_cap_t cap;
      readout_rounds++;
      readout_caps.delete();
      foreach (ids[k]) ids[k] = 1'b0;
      readout_change(port, readout_first, readout_first_at);
      for (int e = 0; e < READOUT_ENTRIES; e++) begin
        readout_capture_body(port, e, 0, READ_ENTRY | parts | ((e == 0) ? (READ_SUMMARY | READ_HELD) : 0), cap);
        readout_caps.push_back(cap);
        if (cap.txn >= 0) ids[readout_txns[cap.txn].c.id] = 1'b1;
      end
      foreach (ids[id]) begin
        if (!ids[id]) continue;
        readout_capture_body(port, READOUT_NO_ENTRY, id, READ_ENTRY | READ_SUMMARY, cap);
        readout_caps.push_back(cap);
      end
      readout_change(port, readout_last, readout_last_at);
      stable = readout_first == readout_last;
      readout_cross(stable);
    end
  endtask

  // Walks and captures run in this one process, so that their code is generated once and not
  // at every call in the tests.
  int readout_op = 0;
  int readout_op_port = 0;
  int readout_op_limit = 0;
  int readout_op_parts = 0;
  int readout_op_entry = 0;
  int readout_op_list = 0;
  int unsigned readout_op_done = 0;
  logic [31:0] readout_op_index = '0;
  bit readout_op_stable = 1'b0;
  readout_cap_t readout_op_cap;

  initial begin
    forever begin
      wait (readout_op != 0);
      case (readout_op)
        1: readout_walk_body(readout_op_port, readout_op_limit, readout_op_parts, readout_op_stable);
        2: readout_capture_body(readout_op_port, readout_op_entry, readout_op_list, readout_op_parts, readout_op_cap);
        default:
        readout_capture_at_body(readout_op_port, readout_op_done, readout_op_index, readout_op_parts, readout_op_cap);
      endcase
      readout_op = 0;
    end
  end

  task automatic readout_walk(input int port, input int limit, input int parts, output bit stable);
    readout_op_port = port;
    readout_op_limit = limit;
    readout_op_parts = parts;
    readout_op = 1;
    wait (readout_op == 0);
    stable = readout_op_stable;
  endtask

  task automatic readout_capture(input int port, input int entry, input int list_id, input int parts,
                                 output readout_cap_t cap);
    readout_op_port = port;
    readout_op_entry = entry;
    readout_op_list = list_id;
    readout_op_parts = parts;
    readout_op = 2;
    wait (readout_op == 0);
    cap = readout_op_cap;
  endtask

  task automatic readout_capture_at(input int port, input int unsigned done, input logic [31:0] index,
                                    input int parts, output readout_cap_t cap);
    readout_op_port = port;
    readout_op_done = done;
    readout_op_index = index;
    readout_op_parts = parts;
    readout_op = 3;
    wait (readout_op == 0);
    cap = readout_op_cap;
  endtask

  // entries of the last walk that hold a transaction: all (0), writes (1) or secure ones (2)
  function automatic int unsigned readout_entries(int kind);
    int unsigned n;
    n = 0;
    for (int e = 0; e < READOUT_ENTRIES && e < readout_caps.size(); e++)
      if (readout_caps[e].txn >= 0)
        case (kind)
          1: n += readout_txns[readout_caps[e].txn].write;
          2: n += !readout_txns[readout_caps[e].txn].c.prot[1];
          default: n++;
        endcase
    return n;
  endfunction

  // ------------------------------------------------------------------
  // stimulus

  // one command straight into an initiator's queues, as if it had drawn it itself
`define READOUT_PUSH(I) \
      I: begin \
        if (write) begin \
          u_sys_a.g_init[I].u_master.aw_queue.push_back(c); \
          u_sys_a.g_init[I].u_master.w_queue.push_back(c); \
        end else begin \
          u_sys_a.g_init[I].u_master.ar_queue.push_back(c); \
        end \
        u_sys_a.g_init[I].u_master.open_count++; \
      end

  task automatic readout_issue(input int initiator, input bit write, input cmd_t c);
    @(negedge clk);
    case (initiator)
      `READOUT_PUSH(0)
      `READOUT_PUSH(1)
      `READOUT_PUSH(2)
      `READOUT_PUSH(3)
      `READOUT_PUSH(4)
      `READOUT_PUSH(5)
      `READOUT_PUSH(6)
      `READOUT_PUSH(7)
      default: fail($sformatf("no initiator %0d", initiator));
    endcase
  endtask
`undef READOUT_PUSH

  function automatic int unsigned readout_master_open(int initiator);
    case (initiator)
      0: return u_sys_a.g_init[0].u_master.open_count;
      1: return u_sys_a.g_init[1].u_master.open_count;
      2: return u_sys_a.g_init[2].u_master.open_count;
      3: return u_sys_a.g_init[3].u_master.open_count;
      4: return u_sys_a.g_init[4].u_master.open_count;
      5: return u_sys_a.g_init[5].u_master.open_count;
      6: return u_sys_a.g_init[6].u_master.open_count;
      default: return u_sys_a.g_init[7].u_master.open_count;
    endcase
  endfunction

  function automatic cmd_t readout_cmd(int t, logic [5:0] id, logic [31:0] offset, logic [7:0] len, bit secure);
    cmd_t c;
    c.id = id;
    c.addr = {1'b0, 3'(t), 28'h0} + offset;
    c.len = len;
    c.size = 3'd3;
    c.burst = 2'd1;
    c.lock = 1'b0;
    c.cache = 4'h3;
    c.prot = secure ? 3'b000 : 3'b010;
    c.qos = 4'h0;
    return c;
  endfunction

  task automatic readout_bring_up(input int port, input bit shell_log);
    readout_watch(port);
    if (shell_log) begin
      corner_start();
    end else begin
      start_up(1'b0);
      corner_counts_clear();
      run_state = RUN_FREE;
      reg_write(ND_REG_DBG_CTRL, 32'h1);
    end
  endtask

  task automatic readout_stop(input logic [31:0] ports);
    run_state = RUN_ANY;
    reg_write(ND_REG_RC_PORT_EN, ports);
    reg_write(ND_REG_RC_CMD, 32'h1);
    wait_cycles(4);
  endtask

  // sec_dbg_en through the pin and a secure DBG_CTRL write, settled before any read depends on it
  task automatic readout_secure_debug(input bit on);
    bit err;
    if (on) set_spiden(1'b1);
    wait_cycles(5);
    u_apb.write_prot(ND_REG_DBG_CTRL, on ? 32'h3 : 32'h1, 3'b001, err);
    if (err) fail("secure DBG_CTRL write got PSLVERR");
    wait_cycles(6);
    readout_sec = on;
  endtask

  task automatic readout_step(input int port, input int timeout);
    reg_write(ND_REG_RC_STEP_MASK, 32'(1) << port);
    reg_write(ND_REG_RC_CMD, 32'h4);
    wait_reg(ND_REG_RC_STEP_PENDING, 32'(1) << port, 32'h0, timeout, "step");
  endtask

  // request handshakes at the watched port, counted as they happen
  int unsigned readout_requests = 0;
  always @(posedge clk) begin
    if (readout_port >= 0) begin
      int p;
      p = readout_port;
      readout_requests += int'(a_m_awvalid[p] && a_m_awready[p]) + int'(a_m_wvalid[p] && a_m_wready[p]) +
          int'(a_m_arvalid[p] && a_m_arready[p]);
    end
  end

  // traffic off, and every initiator empty within the time given
  task automatic readout_drain(input int timeout);
    int left;
    traffic_enable(1'b0);
    for (int w = 0; w < timeout; w += 20) begin
      left = 0;
      for (int i = 0; i < NUM_INIT; i++) left += readout_master_open(i);
      if (left == 0) break;
      wait_cycles(20);
    end
    for (int i = 0; i < NUM_INIT; i++)
      if (readout_master_open(i) != 0)
        fail($sformatf("initiator %0d still has %0d transactions open after %0d cycles", i, readout_master_open(i),
                       timeout));
  endtask

  task automatic readout_finish(input int drain);
    reg_write(ND_REG_RC_PORT_EN, 32'hFFFF);
    continue_fabric(20);
    readout_drain(drain);
  endtask

  // ------------------------------------------------------------------
  // ni_gran_*: a stop at one granularity, a walk of the busy port, a step, another walk

  task automatic test_ni_gran(input int gran);
    int port;
    bit stable;
    int unsigned open_at_stop;
    int unsigned requests_before;
    int unsigned passed;
    int unsigned moved;
    logic [31:0] before_step;
    int unsigned before_at;
    max_cycles = 200000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 30;
    for (int t = 0; t < NUM_TARGETS; t++) begin
      tgt_cfg[t].latency = 30 + 4 * t;
      tgt_cfg[t].max_reads = 16;
    end
    port = $urandom_range(P - 1);
    readout_bring_up(port, 1'b1);
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(gran));
    traffic_enable(1'b1);
    wait_cycles(1000 + $urandom_range(500));
    for (int w = 0; w < 5000 && corner_open(port) < 6; w++) wait_cycles(1);

    // responses held while stopped, so the walk finds the port's transactions still open
    log_cmd("MARK stop");
    tgt_hold = '1;
    readout_stop(32'(1) << port);
    open_at_stop = corner_open(port);
    readout_walk(port, 8, 0, stable);
    if (!stable) fail($sformatf("port %0d: NI_CHANGE still moving after %0d walks", port, readout_rounds));
    if (readout_entries(0) == 0)
      fail($sformatf("port %0d had %0d transactions open at the stop and the walk found no valid entry", port,
                     open_at_stop));
    $display("ni_gran: port %0d granularity %0d, %0d open at the stop, %0d valid entries after %0d walks", port, gran,
             open_at_stop, readout_entries(0), readout_rounds);

    log_cmd("MARK step");
    tgt_hold = '0;
    wait_reg(ND_REG_RC_SETTLED, 32'(1) << port, 32'(1) << port, 20000, "settled before the step");
    before_step = readout_last;
    before_at = readout_last_at;
    requests_before = readout_requests;
    // a burst step ends without its response, so with responses held again its transaction stays open;
    // a transaction step ends only when nothing is outstanding, so its walk must find the table empty
    if (gran == ND_GRAN_BURST) tgt_hold = '1;
    readout_step(port, 20000);
    passed = readout_requests - requests_before;
    readout_walk(port, 8, 0, stable);
    if (!stable) fail($sformatf("port %0d: NI_CHANGE still moving after the step, %0d walks", port, readout_rounds));
    if (gran == ND_GRAN_BURST && readout_entries(0) == 0)
      fail($sformatf("port %0d: the burst step's transaction is not open in the walk after it", port));
    if (gran == ND_GRAN_TXN && readout_entries(0) != 0)
      fail($sformatf("port %0d: %0d valid entries after a transaction step, which ends with nothing outstanding",
                     port, readout_entries(0)));
    tgt_hold = '0;
    moved = readout_busy_between(before_at - 1, readout_first_at - 2);
    if (passed == 0) fail($sformatf("the step passed no request at port %0d", port));
    if (moved != 0 && readout_first == before_step)
      fail($sformatf("NI_CHANGE stood at %0d although the port had handshakes in %0d cycles around the step",
                     before_step, moved));
    $display("ni_gran: the step passed %0d request handshakes, NI_CHANGE %0d before and %0d after, %0d valid entries, %0d NEXT_W links checked",
             passed, before_step, readout_first, readout_entries(0), readout_w_links);
    readout_finish(8000);
  endtask

  // ------------------------------------------------------------------
  // ni_walk_moving: W beats owed and R beats flowing at a burst stop, so the first walk moves

  function automatic bit readout_owed_and_reading(int port);
    return (aw_count[port] > wb_count[port]) && (corner_ar[port] >= corner_rlast[port] + 4);
  endfunction

  task automatic test_ni_walk_moving();
    int t;
    int port;
    bit stable;
    bit found;
    longint unsigned w_before;
    longint unsigned r_before;
    max_cycles = 250000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 20;
      init_cfg[i].max_len = 64;
      init_cfg[i].early_bursts = 0;
    end
    t = $urandom_range(NUM_TARGETS - 1);
    port = NUM_INIT + t;
    tgt_cfg[t].coupled = 1'b0;
    tgt_cfg[t].latency = 60;
    tgt_cfg[t].max_reads = 16;
    readout_bring_up(port, 1'b1);
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_BURST));
    traffic_enable(1'b1);
    wait_cycles(1500);

    found = 1'b0;
    for (int attempt = 0; attempt < 6 && !found && !fail_seen; attempt++) begin
      log_cmd($sformatf("MARK attempt_%0d", attempt));
      for (int w = 0; w < 5000 && !readout_owed_and_reading(port); w++) wait_cycles(1);
      // the slave takes W beats and returns R beats slowly from here
      // and holds B, so that the writes are still open for the repeated walk
      tgt_cfg[t].ready_pct = 10;
      tgt_cfg[t].rvalid_pct = 8;
      tgt_hold_b[t] = 1'b1;
      readout_stop(32'(1) << port);
      found = readout_owed_and_reading(port);
      if (!found) begin
        tgt_hold_b[t] = 1'b0;
        tgt_cfg[t].ready_pct = 75;
        tgt_cfg[t].rvalid_pct = 80;
        continue_fabric(20);
        wait_cycles(500 + $urandom_range(500));
      end
    end
    if (!found) begin
      fail($sformatf("no stop of port %0d found W beats owed and reads outstanding", port));
      return;
    end

    log_cmd("MARK moving_walk");
    w_before = corner_w[port];
    r_before = corner_r_beats[port];
    readout_walk(port, 1, 0, stable);
    if (stable)
      fail($sformatf("NI_CHANGE stood at %0d through a walk with %0d W bursts owed and %0d reads outstanding",
                     readout_first, aw_count[port] - wb_count[port], corner_ar[port] - corner_rlast[port]));
    $display("ni_walk_moving: port %0d, first walk saw %0d W and %0d R beats, NI_CHANGE %0d to %0d", port,
             corner_w[port] - w_before, corner_r_beats[port] - r_before, readout_first, readout_last);

    // W, B and R held, so the repeated walk finds the writes still owing data, ordered through NEXT_W
    tgt_cfg[t].ready_pct = 0;
    tgt_cfg[t].rvalid_pct = 80;
    tgt_hold[t] = 1'b1;
    log_cmd("MARK repeated_walk");
    readout_walk(port, 8, 0, stable);
    if (!stable) fail($sformatf("port %0d: NI_CHANGE still moving after %0d more walks", port, readout_rounds));
    $display("ni_walk_moving: stable after %0d more walks, %0d valid entries, %0d of them writes, %0d NEXT_W links checked",
             readout_rounds, readout_entries(0), readout_entries(1), readout_w_links);
    if (readout_entries(1) == 0) fail("the repeated walk found no write open");
    tgt_cfg[t].ready_pct = 75;
    tgt_hold[t] = 1'b0;
    tgt_hold_b[t] = 1'b0;
    readout_finish(8000);
  endtask

  // ------------------------------------------------------------------
  // ni_long_read: 256-beat reads return one beat per cycle while the port is walked

  task automatic test_ni_long_read();
    int i;
    int t;
    int port;
    int reads;
    bit stable;
    int pick[$];
    int checked;
    int unsigned from;
    int unsigned stream_end;
    int unsigned beats;
    readout_cap_t cap;
    max_cycles = 200000;
    traffic_default();
    i = $urandom_range(NUM_INIT - 1);
    t = $urandom_range(NUM_TARGETS - 1);
    port = i;
    noc_valid_pct = 100;
    noc_ready_pct = 100;
    init_cfg[i].rready_pct = 100;
    tgt_cfg[t].rvalid_pct = 100;
    tgt_cfg[t].latency = 2;
    tgt_cfg[t].max_reads = 32;
    tgt_cfg[t].coupled = 1'b0;
    tgt_cfg[t].ready_pct = 100;
    readout_bring_up(port, 1'b1);

    log_cmd("MARK issue");
    reads = 16;
    for (int k = 0; k < reads; k++) readout_issue(i, 1'b0, readout_cmd(t, 6'(k % 8), 32'(k) * 32'h800, 8'd255, 1'b0));
    for (int w = 0; w < 3000 && corner_ar[port] < reads; w++) wait_cycles(1);
    if (corner_ar[port] != reads) begin
      fail($sformatf("only %0d of %0d long reads passed port %0d", corner_ar[port], reads, port));
      return;
    end
    readout_stop(32'(1) << port);
    from = now();

    log_cmd("MARK walk");
    readout_walk(port, 1, 0, stable);
    if (stable) fail($sformatf("NI_CHANGE stood at %0d through a walk while reads returned", readout_first));

    // two entries that still hold open reads, captured in turn
    for (int e = 0; e < READOUT_ENTRIES; e++)
      if (readout_caps[e].txn >= 0 && readout_txns[readout_caps[e].txn].done == 0) pick.push_back(e);
    if (pick.size() < 2) begin
      fail($sformatf("only %0d entries hold open reads after the walk", pick.size()));
      return;
    end
    log_cmd("MARK alternate");
    checked = 0;
    for (int k = 0; k < 24 && !fail_seen; k++) begin
      int e;
      int want;
      e = pick[k%2];
      want = readout_caps[e].txn;
      readout_capture(port, e, 0, READ_ENTRY, cap);
      if (cap.txn >= 0 && cap.txn != want)
        fail($sformatf("entry %0d captured at %0d holds the read of cycle %0d, the walk found the read of cycle %0d there",
                       e, cap.at, readout_txns[cap.txn].cycle, readout_txns[want].cycle));
      if (cap.txn < 0 && readout_open_at(want, cap.at))
        fail($sformatf("entry %0d captured at %0d reads invalid while its read of cycle %0d is open", e, cap.at,
                       readout_txns[want].cycle));
      checked += (cap.txn >= 0);
    end
    stream_end = now();

    // one R beat in every cycle of the stream
    if (readout_rbeat_cycle.size() != 0 && readout_rbeat_cycle[$] < stream_end) stream_end = readout_rbeat_cycle[$];
    beats = 0;
    foreach (readout_rbeat_cycle[k]) beats += (readout_rbeat_cycle[k] >= from && readout_rbeat_cycle[k] <= stream_end);
    $display("ni_long_read: port %0d, %0d R beats in %0d cycles of the walk, %0d captures of open long reads", port,
             beats, stream_end - from + 1, checked);
    if (beats * 10 < (stream_end - from + 1) * 9)
      fail($sformatf("R beats in only %0d of %0d cycles, the stream was not one beat per cycle", beats, stream_end - from + 1));
    if (checked < 12) fail($sformatf("only %0d captures found a long read still open", checked));

    for (int w = 0; w < 8000 && corner_rlast[port] < reads; w++) wait_cycles(1);
    log_cmd("MARK drained");
    readout_walk(port, 4, 0, stable);
    if (!stable || readout_entries(0) != 0)
      fail($sformatf("after the reads: stable %0d, %0d valid entries", stable, readout_entries(0)));
    readout_finish(4000);
  endtask

  // ------------------------------------------------------------------
  // ni_secure: addresses and write data of secure transactions with sec_dbg_en low and high

  task automatic test_ni_secure();
    int t;
    int port;
    bit stable;
    bit err;
    int unsigned secure_low;
    int unsigned secure_high;
    int unsigned done;
    int unsigned setup;
    int unsigned tries;
    longint unsigned count_from;
    longint unsigned aw_before;
    longint unsigned w_before;
    logic [31:0] unused;
    cmd_t w1;
    cmd_t w2;
    cmd_t wn;
    cmd_t ws;
    readout_cap_t cap;
    readout_cap_t head;
    max_cycles = 300000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) begin
      init_cfg[i].gen_pct = 25;
      init_cfg[i].secure_pct = 50;
    end
    t = $urandom_range(NUM_TARGETS - 1);
    port = NUM_INIT + t;
    tgt_cfg[t].coupled = 1'b0;
    tgt_cfg[t].err_pct = 0;
    readout_bring_up(port, 1'b1);
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_BEAT));
    traffic_enable(1'b1);
    wait_cycles(2500);

    // random traffic, walked with secure debug off and then on
    secure_low = 0;
    for (int attempt = 0; attempt < 4 && secure_low == 0 && !fail_seen; attempt++) begin
      if (attempt > 0) begin
        continue_fabric(20);
        wait_cycles(500 + $urandom_range(500));
      end
      log_cmd($sformatf("MARK secure_off_%0d", attempt));
      readout_stop(32'(1) << port);
      readout_walk(port, 8, 0, stable);
      if (!stable) fail("NI_CHANGE still moving with secure debug off");
      secure_low = readout_entries(2);
    end
    log_cmd("MARK secure_on");
    readout_secure_debug(1'b1);
    readout_walk(port, 8, 0, stable);
    if (!stable) fail("NI_CHANGE still moving with secure debug on");
    secure_high = readout_entries(2);
    readout_secure_debug(1'b0);
    $display("ni_secure: port %0d, %0d secure entries with sec_dbg_en low, %0d with it high", port, secure_low,
             secure_high);
    if (secure_low == 0 || secure_high == 0) fail("no secure transaction open at the stop");
    continue_fabric(20);
    readout_drain(8000);

    // Case A: every entry busy with held reads, a secure AW comes untracked, a read completes,
    // and a non-secure AW behind it is tracked while the secure write still owes data.
    log_cmd("MARK case_a");
    noc_valid_pct = 100;
    tgt_hold[t] = 1'b1;
    tgt_cfg[t].max_reads = 64;
    tgt_cfg[t].ready_pct = 100;
    count_from = corner_ar[port];
    for (int k = 0; k < READOUT_ENTRIES; k++)
      readout_issue(k % 2, 1'b0, readout_cmd(t, 6'((k / 2) % 8), 32'h1000 + 32'(k) * 32'h40, 8'd0, 1'b0));
    for (int w = 0; w < 3000 && corner_ar[port] < count_from + READOUT_ENTRIES; w++) wait_cycles(1);
    if (corner_open(port) != READOUT_ENTRIES) begin
      fail($sformatf("case A: %0d open at port %0d, expected the %0d held reads", corner_open(port), port,
                     READOUT_ENTRIES));
      return;
    end
    w1 = readout_cmd(t, 6'h11, 32'h8000, 8'd7, 1'b1);
    aw_before = corner_aw[port];
    readout_issue(2, 1'b1, w1);
    for (int w = 0; w < 2000 && corner_aw[port] == aw_before; w++) wait_cycles(1);
    tgt_cfg[t].ready_pct = 0;
    tries = 0;
    count_from = corner_rlast[port];
    while (corner_rlast[port] == count_from && tries < 40) begin
      tries++;
      @(negedge clk);
      tgt_hold[t] = 1'b0;
      @(negedge clk);
      tgt_hold[t] = 1'b1;
      for (int w = 0; w < 100 && a_m_rvalid[port]; w++) wait_cycles(1);
      wait_cycles(1);
    end
    wait_cycles(4);
    w2 = readout_cmd(t, 6'h12, 32'h9000, 8'd0, 1'b0);
    readout_issue(3, 1'b1, w2);
    for (int w = 0; w < 2000 && !(a_m_awvalid[port] && a_m_awaddr[port*32+:32] == w2.addr); w++) wait_cycles(1);
    readout_stop(32'(1) << port);
    tgt_cfg[t].ready_pct = 100;
    for (int w = 0; w < 200 && corner_aw[port] < aw_before + 2; w++) wait_cycles(1);
    wait_cycles(20);
    if (corner_aw[port] != aw_before + 2 || !(a_s_wvalid[port] && !a_m_wvalid[port]) ||
        readout_owner_of(readout_w_next) < 0 || readout_txns[readout_owner_of(readout_w_next)].c.addr != w1.addr)
      fail($sformatf("case A not reached: %0d AWs passed, W upstream %0d downstream %0d", corner_aw[port] - aw_before,
                     a_s_wvalid[port], a_m_wvalid[port]));
    readout_capture(port, 0, 0, READ_ENTRY | READ_SUMMARY | READ_HELD, cap);
    if (!cap.w_ctrl[ND_NI_VALID] || cap.w_ctrl[ND_NI_W_NONSECURE] || cap.w_lo != 0 || cap.w_hi != 0)
      fail($sformatf("case A: withheld W of the secure write reads ctrl %08h data %08h_%08h, expected VALID, not NONSECURE, no data",
                     cap.w_ctrl, cap.w_hi, cap.w_lo));
    if (cap.untracked[11:0] != 1)
      fail($sformatf("case A: UNTRACKED_OPEN %0d, expected the secure AW alone", cap.untracked[11:0]));
    if (!cap.heads[ND_NI_W_BUSY]) fail("case A: W_BUSY low with the non-secure write in the W order");
    readout_capture(port, int'(cap.heads[ND_NI_W_HEAD_LSB+:6]), 0, READ_ENTRY, head);
    if (head.txn < 0 || readout_txns[head.txn].c.addr != w2.addr)
      fail($sformatf("case A: W_HEAD %0d does not hold the non-secure write", cap.heads[ND_NI_W_HEAD_LSB+:6]));
    readout_walk(port, 4, 0, stable);
    if (!stable) fail("case A: NI_CHANGE moving");
    readout_secure_debug(1'b1);
    readout_capture(port, 0, 0, READ_SUMMARY | READ_HELD, cap);
    if ({cap.w_hi, cap.w_lo} != cap.seen.w.data || cap.w_ctrl[ND_NI_W_STRB_LSB+:8] != cap.seen.w.strb)
      fail($sformatf("case A: with sec_dbg_en high the beat reads %08h_%08h, upstream %016h", cap.w_hi, cap.w_lo,
                     cap.seen.w.data));
    readout_secure_debug(1'b0);
    $display("ni_secure: case A at port %0d, %0d reads released for one entry, UNTRACKED_OPEN %0d, W head entry %0d",
             port, tries, cap.untracked[11:0], head.index[5:0]);
    tgt_hold[t] = 1'b0;
    continue_fabric(20);
    for (int w = 0; w < 6000 && corner_open(port) != 0; w++) wait_cycles(1);

    // Case B: a beat step passes WLAST of a non-secure write in cycle C-1, and the first beat
    // of a secure write is upstream in the capture cycle C.
    log_cmd("MARK case_b");
    readout_stop(32'(1) << port);
    wn = readout_cmd(t, 6'h13, 32'hA000, 8'd1, 1'b0);
    ws = readout_cmd(t, 6'h14, 32'hB000, 8'd3, 1'b1);
    aw_before = corner_aw[port];
    w_before = corner_w[port];
    readout_issue(4, 1'b1, wn);
    readout_issue(4, 1'b1, ws);
    for (int w = 0; w < 2000 && !(a_s_awvalid[port] && a_s_wvalid[port]); w++) wait_cycles(1);
    wait_cycles(4);
    readout_step(port, 2000);
    if (corner_aw[port] != aw_before + 1 || corner_w[port] != w_before + 1)
      fail($sformatf("case B: the first step passed %0d AW and %0d W", corner_aw[port] - aw_before,
                     corner_w[port] - w_before));
    tgt_cfg[t].ready_pct = 0;
    wait_cycles(3);
    reg_write(ND_REG_RC_CMD, 32'h4);
    for (int w = 0; w < 200 && !a_m_wvalid[port]; w++) wait_cycles(1);

    // The index write is on the register bus in cycle r = setup + 3, so the slave takes WLAST
    // in exactly that cycle.
    fork
      readout_access(1'b1, port, ND_REG_NI_INDEX, 32'h0, unused, err, done);
      begin
        forever begin
          @(posedge clk);
          if (psel && !penable && paddr == port_reg(port, ND_REG_NI_INDEX)) break;
        end
        setup = now();
        @(negedge clk);
        @(negedge clk);
        tgt_cfg[t].ready_pct = 100;
        @(negedge clk);
        tgt_cfg[t].ready_pct = 0;
      end
    join
    if (err) fail("case B: NI_INDEX write refused");
    if (done != setup + 6)
      fail($sformatf("case B: NI_INDEX write set up in cycle %0d completed in %0d, expected %0d", setup, done, setup + 6));
    readout_capture_at(port, done, 32'h0, READ_ENTRY | READ_SUMMARY | READ_HELD, cap);
    if (readout_wbeat_cycle.size() == 0 || readout_wbeat_cycle[$] != cap.at - 1 || !readout_wbeat_last[$] ||
        !(cap.seen.offered[1] && !cap.seen.taken[1]))
      fail($sformatf("case B not reached: last W handshake in cycle %0d, capture in %0d, W upstream %0d",
                     readout_wbeat_cycle.size() ? readout_wbeat_cycle[$] : 0, cap.at, cap.seen.offered[1]));
    if (!cap.w_ctrl[ND_NI_VALID] || cap.w_ctrl[ND_NI_W_NONSECURE] || cap.w_lo != 0 || cap.w_hi != 0 ||
        cap.w_ctrl[ND_NI_W_STRB_LSB+:8] != 0)
      fail($sformatf("case B: capture right after WLAST reads W ctrl %08h data %08h_%08h, expected VALID and no data",
                     cap.w_ctrl, cap.w_hi, cap.w_lo));
    $display("ni_secure: case B at port %0d, WLAST in cycle %0d, capture in %0d reads W ctrl %08h", port, cap.at - 1,
             cap.at, cap.w_ctrl);
    tgt_cfg[t].ready_pct = 100;
    readout_walk(port, 4, 0, stable);
    readout_finish(8000);
  endtask

  // ------------------------------------------------------------------
  // ni_fn_reset: a functional reset in the middle of a walk

  task automatic test_ni_fn_reset();
    int port;
    int reset_entry;
    int unsigned fall;
    int unsigned in_window;
    int unsigned done;
    bit stable;
    logic [31:0] value;
    readout_cap_t cap;
    readout_cap_t kept;
    max_cycles = 200000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 25;
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].latency = 30;
    port = $urandom_range(NUM_INIT - 1);
    readout_bring_up(port, 1'b0);
    traffic_enable(1'b1);
    wait_cycles(1000);
    for (int w = 0; w < 5000 && corner_open(port) < 6; w++) wait_cycles(1);
    // responses held, so the table is full of open transactions when the reset comes
    tgt_hold = '1;
    readout_stop(32'(1) << port);
    readout_walk(port, 8, 0, stable);
    if (!stable) fail("NI_CHANGE still moving before the functional reset");
    if (readout_entries(0) == 0) fail($sformatf("no transaction open at port %0d", port));

    log_cmd("MARK reset_walk");
    reset_entry = $urandom_range(6, 28);
    readout_caps.delete();
    readout_change(port, readout_first, readout_first_at);
    fall = 0;
    for (int e = 0; e < READOUT_ENTRIES; e++) begin
      if (e == reset_entry) begin
        kept = readout_caps[e-1];
        set_fn_rst(1'b0);
        fall = now();
        // no new capture yet, so the registers still give the last one
        readout_read(port, ND_REG_NI_INDEX, value, done);
        if (value != kept.index) fail($sformatf("NI_INDEX %08h in the functional reset, %08h was written", value, kept.index));
        readout_read(port, ND_REG_NI_ENT_CTRL, value, done);
        if (value != kept.ctrl) fail($sformatf("NI_ENT_CTRL %08h in the functional reset, %08h before it", value, kept.ctrl));
        readout_read(port, ND_REG_NI_CAP_CHANGE, value, done);
        if (value != kept.change)
          fail($sformatf("NI_CAP_CHANGE %0d in the functional reset, %0d before it", value, kept.change));
      end
      readout_capture(port, e, 0, READ_ENTRY | READ_SUMMARY | READ_HELD, cap);
      readout_caps.push_back(cap);
      if (e == reset_entry + 1) begin
        set_fn_rst(1'b1);
        tgt_hold = '0;
      end
    end
    readout_change(port, readout_last, readout_last_at);
    if (readout_last == readout_first)
      fail($sformatf("NI_CHANGE stood at %0d across a functional reset", readout_first));

    in_window = 0;
    foreach (readout_caps[k]) begin
      readout_cap_t c;
      c = readout_caps[k];
      if (c.at < fall + 2) continue;
      if (readout_reset_window(c.at)) in_window++;
      if (c.ctrl[ND_NI_VALID] || c.open != 0 || c.untracked != 0)
        fail($sformatf("entry %0d captured at %0d after the reset edge (fall at %0d): ctrl %08h open %08h untracked %08h",
                       c.index[5:0], c.at, fall, c.ctrl, c.open, c.untracked));
    end
    $display("ni_fn_reset: port %0d, reset at entry %0d (cycle %0d), %0d captures inside it, NI_CHANGE %0d to %0d",
             port, reset_entry, fall, in_window, readout_first, readout_last);
    if (in_window == 0) fail("no capture fell inside the functional reset");

    log_cmd("MARK after_reset");
    readout_walk(port, 4, 0, stable);
    if (!stable || readout_entries(0) != 0)
      fail($sformatf("after the functional reset: stable %0d, %0d valid entries", stable, readout_entries(0)));
    readout_finish(8000);
  endtask

  // ------------------------------------------------------------------
  // ni_dbg_reset: transactions open across a debug reset, then new ones of the same IDs

  task automatic readout_quiet_master(input int i, input int port, input int timeout);
    init_cfg[i].enable = 1'b0;
    for (int w = 0; w < timeout; w++) begin
      if (readout_master_open(i) == corner_open(port) && aw_count[port] == wb_count[port] && !w_open[port]) break;
      wait_cycles(1);
    end
    wait_cycles(20);
  endtask

  task automatic test_ni_dbg_reset();
    int i;
    int t;
    int port;
    bit stable;
    int unsigned old_open;
    int unsigned old_entries;
    int unsigned reused;
    max_cycles = 200000;
    traffic_default();
    i = $urandom_range(NUM_INIT - 1);
    t = $urandom_range(NUM_TARGETS - 1);
    port = i;
    init_cfg[i].gen_pct = 30;
    init_cfg[i].target_mask = 8'(1 << t);
    init_cfg[i].id_mask = 6'h07;
    init_cfg[i].max_out = 10;
    init_cfg[i].max_len = 8;
    init_cfg[i].early_bursts = 0;
    tgt_hold[t] = 1'b1;
    tgt_cfg[t].max_reads = 64;
    tgt_max_writes = 64;
    readout_bring_up(port, 1'b0);

    log_cmd("MARK before_reset");
    init_cfg[i].enable = 1'b1;
    for (int w = 0; w < 6000 && corner_open(port) < 8; w++) wait_cycles(1);
    readout_quiet_master(i, port, 3000);
    old_open = corner_open(port);

    log_cmd("MARK dbg_reset");
    set_dbg_rst(1'b0);
    wait_cycles(20 + $urandom_range(20));
    set_dbg_rst(1'b1);
    readout_ref_ok = 1'b0;
    wait_cycles(10);
    reg_write(ND_REG_DBG_CTRL, 32'h1);

    log_cmd("MARK after_reset");
    init_cfg[i].max_out = 24;
    init_cfg[i].enable = 1'b1;
    for (int w = 0; w < 6000 && corner_open(port) < old_open + 8; w++) wait_cycles(1);
    readout_quiet_master(i, port, 3000);
    readout_stop(32'(1) << port);
    readout_walk(port, 6, 0, stable);
    if (!stable) fail("NI_CHANGE still moving after the debug reset");

    old_entries = 0;
    for (int e = 0; e < READOUT_ENTRIES; e++) old_entries += readout_caps[e].ctrl[ND_NI_OLD];
    if (old_entries != old_open)
      fail($sformatf("%0d entries read OLD, %0d transactions were open across the debug reset", old_entries, old_open));

    // every list from its head: the old transactions first
    reused = 0;
    for (int k = READOUT_ENTRIES; k < readout_caps.size(); k++) begin
      for (int dir = 0; dir < 2; dir++) begin
        bit busy;
        int e;
        int steps;
        bit seen_new;
        bit seen_old;
        busy = dir ? readout_caps[k].heads[ND_NI_WR_BUSY] : readout_caps[k].heads[ND_NI_RD_BUSY];
        e = dir ? int'(readout_caps[k].heads[ND_NI_WR_HEAD_LSB+:6]) : int'(readout_caps[k].heads[ND_NI_RD_HEAD_LSB+:6]);
        seen_new = 1'b0;
        seen_old = 1'b0;
        steps = 0;
        while (busy && e < READOUT_ENTRIES && steps < READOUT_ENTRIES) begin
          if (readout_caps[e].ctrl[ND_NI_OLD]) begin
            if (seen_new)
              fail($sformatf("ID %02h %s list: old entry %0d after a new one", readout_caps[k].index[13:8],
                             dir ? "write" : "read", e));
            seen_old = 1'b1;
          end else begin
            seen_new = 1'b1;
          end
          busy = readout_caps[e].links[ND_NI_NEXT_ID_VALID];
          e = int'(readout_caps[e].links[ND_NI_NEXT_ID_LSB+:6]);
          steps++;
        end
        if (seen_old && seen_new) reused++;
      end
    end
    $display("ni_dbg_reset: port %0d, %0d open across the reset, %0d valid entries, %0d lists with old and new entries",
             port, old_open, readout_entries(0), reused);
    if (reused == 0) fail("no ID was used again while its transactions from before the debug reset were open");
    tgt_hold[t] = 1'b0;
    readout_finish(6000);
  endtask

  // ------------------------------------------------------------------
  // ni_refused: accesses that the access rules refuse, and the edges around them

  task automatic test_ni_refused();
    int port;
    int unsigned rel;
    int unsigned done;
    bit err;
    logic [31:0] value;
    logic [31:0] data;
    logic [15:0] offsets[$];
    readout_cap_t kept;
    max_cycles = 200000;
    traffic_default();
    for (int i = 0; i < NUM_INIT; i++) init_cfg[i].gen_pct = 15;
    port = $urandom_range(P - 1);
    readout_bring_up(port, 1'b0);
    u_jtag.logic_reset();
    readout_tap_select();
    traffic_enable(1'b1);
    wait_cycles(1000);
    offsets = '{ND_REG_NI_INDEX, ND_REG_NI_CHANGE, ND_REG_NI_CAP_CHANGE, ND_REG_NI_ENT_CTRL, ND_REG_NI_ENT_ADDR,
                ND_REG_NI_ENT_ISSUE_LO, ND_REG_NI_ENT_ISSUE_HI, ND_REG_NI_ENT_LINKS, ND_REG_NI_SUM_OPEN,
                ND_REG_NI_SUM_UNTR, ND_REG_NI_SUM_HEADS, ND_REG_NI_AW_CTRL, ND_REG_NI_AW_ADDR, ND_REG_NI_AR_CTRL,
                ND_REG_NI_AR_ADDR, ND_REG_NI_W_CTRL, ND_REG_NI_W_DATA_LO, ND_REG_NI_W_DATA_HI};

    log_cmd("MARK running");
    foreach (offsets[k]) readout_refused(port, 1'b0, offsets[k], 32'h0, "running");
    readout_refused(port, 1'b1, ND_REG_NI_INDEX, 32'h0000_0105, "running");
    readout_tap(1'b0, port_reg(port, ND_REG_NI_CHANGE), 32'h0, data, err);
    if (!err || data != 0) fail($sformatf("TAP read of NI_CHANGE while running: error %0d data %08h", err, data));
    readout_tap(1'b1, port_reg(port, ND_REG_NI_INDEX), 32'h0000_0207, data, err);
    if (!err) fail("TAP write of NI_INDEX while running answered");

    log_cmd("MARK stopped");
    readout_stop(32'(1) << port);
    readout_capture(port, 5, 3, READ_ENTRY | READ_SUMMARY, kept);
    readout_answered(port, ND_REG_NI_INDEX, "stopped", value);
    if (value != kept.index) fail($sformatf("NI_INDEX reads %08h, %08h was written", value, kept.index));

    // a continue written through APB reaches the shells before the next access
    log_cmd("MARK after_continue");
    reg_write(ND_REG_RC_CMD, 32'h2);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "first access after a continue write");
    readout_refused(port, 1'b1, ND_REG_NI_INDEX, 32'h0000_0209, "running after a continue write");
    readout_stop(32'(1) << port);
    readout_answered(port, ND_REG_NI_INDEX, "stopped again", value);
    if (value != kept.index) fail($sformatf("NI_INDEX %08h after refused writes, expected %08h", value, kept.index));
    readout_answered(port, ND_REG_NI_CAP_CHANGE, "stopped again", value);
    if (value != kept.change) fail($sformatf("NI_CAP_CHANGE %0d after a refused NI_INDEX write, expected %0d", value, kept.change));
    readout_answered(port, ND_REG_NI_ENT_CTRL, "stopped again", value);
    if (value != kept.ctrl) fail($sformatf("NI_ENT_CTRL %08h after a refused NI_INDEX write, expected %08h", value, kept.ctrl));

    log_cmd("MARK tap_after_continue");
    reg_write(ND_REG_RC_CMD, 32'h2);
    readout_tap(1'b0, port_reg(port, ND_REG_NI_CHANGE), 32'h0, data, err);
    if (!err || data != 0)
      fail($sformatf("TAP read of NI_CHANGE as the first access after a continue write: error %0d data %08h", err, data));

    // debug disabled through DBG_CTRL, then through the dbgen pin; either clears the stop
    log_cmd("MARK dbg_en_clear");
    readout_stop(32'(1) << port);
    readout_answered(port, ND_REG_NI_CHANGE, "stopped", value);
    reg_write(ND_REG_DBG_CTRL, 32'h0);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "DBG_EN clear");
    readout_refused(port, 1'b1, ND_REG_NI_INDEX, 32'h0000_010A, "DBG_EN clear");
    readout_tap(1'b0, port_reg(port, ND_REG_NI_ENT_CTRL), 32'h0, data, err);
    if (!err || data != 0) fail($sformatf("TAP read of NI_ENT_CTRL with DBG_EN clear: error %0d data %08h", err, data));
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "debug enabled again, stop cleared with it");
    readout_stop(32'(1) << port);
    readout_answered(port, ND_REG_NI_INDEX, "stopped after DBG_EN", value);
    if (value != kept.index) fail($sformatf("NI_INDEX %08h after a refused write with DBG_EN clear", value));
    readout_answered(port, ND_REG_NI_CAP_CHANGE, "stopped after DBG_EN", value);
    if (value != kept.change) fail($sformatf("NI_CAP_CHANGE %0d after a refused write with DBG_EN clear", value));

    log_cmd("MARK dbgen_low");
    set_dbgen(1'b0);
    wait_cycles(6);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "dbgen pin low");
    readout_refused(port, 1'b0, ND_REG_NI_SUM_OPEN, 32'h0, "dbgen pin low");
    readout_tap(1'b0, port_reg(port, ND_REG_NI_SUM_OPEN), 32'h0, data, err);
    if (!err) fail("TAP read of NI_SUM_OPEN with the dbgen pin low answered");
    set_dbgen(1'b1);
    wait_cycles(6);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "dbgen high again, stop cleared with it");
    readout_stop(32'(1) << port);
    readout_answered(port, ND_REG_NI_CHANGE, "stopped after dbgen", value);

    // a TAP reset changes nothing in the read-out
    log_cmd("MARK tap_reset_stopped");
    u_jtag.set_trst(1'b0);
    u_jtag.idle(3);
    u_jtag.set_trst(1'b1);
    readout_tap_select();
    readout_tap(1'b0, port_reg(port, ND_REG_NI_INDEX), 32'h0, data, err);
    if (err || data != kept.index)
      fail($sformatf("TAP read of NI_INDEX right after a TAP reset, stopped: error %0d data %08h", err, data));
    log_cmd("MARK tap_reset_running");
    reg_write(ND_REG_RC_CMD, 32'h2);
    u_jtag.set_trst(1'b0);
    u_jtag.idle(3);
    u_jtag.set_trst(1'b1);
    readout_tap_select();
    readout_tap(1'b0, port_reg(port, ND_REG_NI_CHANGE), 32'h0, data, err);
    if (!err) fail("TAP read of NI_CHANGE right after a TAP reset, running, answered");
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "running after a TAP reset");

    // a functional reset: a running port refuses right after it, a stopped one answers through it
    log_cmd("MARK fn_reset_running");
    fn_reset_pulse(10 + $urandom_range(20), rel);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "running, right after a functional reset");
    wait_cycles(300);
    log_cmd("MARK fn_reset_stopped");
    readout_stop(32'(1) << port);
    set_fn_rst(1'b0);
    readout_answered(port, ND_REG_NI_CHANGE, "stopped, inside a functional reset", value);
    set_fn_rst(1'b1);
    readout_answered(port, ND_REG_NI_INDEX, "stopped, right after a functional reset", value);
    if (value != kept.index) fail($sformatf("NI_INDEX %08h after a functional reset, expected %08h", value, kept.index));

    // a debug reset: the transfer waiting through it is the first one after it
    log_cmd("MARK dbg_reset");
    set_dbg_rst(1'b0);
    wait_cycles(10);
    fork
      readout_access(1'b0, port, ND_REG_NI_CHANGE, 32'h0, data, err, done);
    join_none
    wait_cycles(6);
    set_dbg_rst(1'b1);
    rel = now();
    wait fork;
    readout_ref_ok = 1'b0;
    if (!err || data != 0)
      fail($sformatf("read waiting through the debug reset (PREADY in %0d, release in %0d): error %0d data %08h", done,
                     rel, err, data));
    readout_refused(port, 1'b0, ND_REG_NI_INDEX, 32'h0, "after the debug reset, debug off");
    reg_write(ND_REG_DBG_CTRL, 32'h1);
    readout_refused(port, 1'b0, ND_REG_NI_CHANGE, 32'h0, "debug enabled after the debug reset, running");
    readout_stop(32'(1) << port);
    readout_answered(port, ND_REG_NI_INDEX, "after the debug reset", value);
    if (value != 0) fail($sformatf("NI_INDEX %08h after the debug reset", value));
    readout_answered(port, ND_REG_NI_CAP_CHANGE, "after the debug reset", value);
    if (value != 0) fail($sformatf("NI_CAP_CHANGE %0d after the debug reset", value));
    readout_answered(port, ND_REG_NI_ENT_CTRL, "after the debug reset", value);
    if (value != 0) fail($sformatf("NI_ENT_CTRL %08h after the debug reset", value));
    // the first TAP access after a debug reset reports it, so one ordinary read goes first
    readout_tap(1'b0, ND_REG_ID, 32'h0, data, err);
    readout_tap(1'b0, port_reg(port, ND_REG_NI_INDEX), 32'h0, data, err);
    if (err) fail("TAP read of NI_INDEX after the debug reset, stopped, refused");
    reg_write(ND_REG_RC_CMD, 32'h2);
    wait_cycles(10);

    // The withheld-request registers sit in the gaps between the filters, so the filter
    // registers on either side of them answer while the port runs.
    log_cmd("MARK filter_neighbours");
    for (int f = 0; f < 3; f++) begin
      logic [15:0] addrs[2];
      logic [31:0] patterns[2];
      addrs[0] = flt_reg(port, f, ND_REG_FLT_ACTION);
      addrs[1] = flt_reg(port, f + 1, ND_REG_FLT_CTRL);
      patterns[0] = 32'h4;
      patterns[1] = 32'h0A00_0000 | (32'(f) << 16);
      for (int k = 0; k < 2; k++) begin
        u_apb.access(1'b1, addrs[k], patterns[k], 4'hF, u_apb.default_prot, data, err);
        if (err) fail($sformatf("filter register at %04h refused a write while the port runs", addrs[k]));
        u_apb.access(1'b0, addrs[k], 32'h0, 4'h0, u_apb.default_prot, data, err);
        if (err || data != patterns[k])
          fail($sformatf("filter register at %04h reads %08h (error %0d), %08h was written", addrs[k], data, err,
                         patterns[k]));
      end
    end
    readout_finish(6000);
  endtask

  // ------------------------------------------------------------------
  // ni_early_w: write data ahead of its address when the stop takes effect

  task automatic test_ni_early_w();
    int i;
    int port;
    bit stable;
    bit reached;
    int unsigned early;
    int unsigned bursts;
    readout_cap_t cap;
    max_cycles = 250000;
    traffic_default();
    for (int k = 0; k < NUM_INIT; k++) init_cfg[k].gen_pct = 15;
    i = $urandom_range(NUM_INIT - 1);
    port = i;
    init_cfg[i].gen_pct = 40;
    init_cfg[i].write_pct = 90;
    init_cfg[i].early_bursts = 3;
    init_cfg[i].max_len = 16;
    for (int t = 0; t < NUM_TARGETS; t++) tgt_cfg[t].ready_pct = 25;
    readout_bring_up(port, 1'b1);
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_BEAT));
    traffic_enable(1'b1);
    wait_cycles(1000);

    reached = 1'b0;
    for (int round = 0; round < 8 && !reached && !fail_seen; round++) begin
      log_cmd($sformatf("MARK round_%0d", round));
      for (int w = 0; w < 5000 && !data_ahead_ports()[port]; w++) wait_cycles(1);
      readout_stop(32'(1) << port);
      readout_walk(port, 6, 0, stable);
      if (!stable) fail($sformatf("round %0d: NI_CHANGE still moving", round));
      cap = readout_caps[0];
      readout_early_at(cap.at, early, bursts);
      reached = cap.open[ND_NI_EARLY_LSB+:9] != 0 && cap.w_ctrl[ND_NI_VALID] && readout_owner_of(cap.seen.w_burst) < 0;
      $display("ni_early_w: round %0d, port %0d, EARLY_BEATS %0d (bench %0d in %0d bursts), W ctrl %08h", round, port,
               cap.open[ND_NI_EARLY_LSB+:9], early, bursts, cap.w_ctrl);
      if (reached) begin
        // the same beat with secure debug on shows its data
        readout_secure_debug(1'b1);
        readout_capture(port, 0, 0, READ_ENTRY | READ_SUMMARY | READ_HELD, cap);
        if ({cap.w_hi, cap.w_lo} != cap.seen.w.data)
          fail($sformatf("early beat reads %08h_%08h with sec_dbg_en high, upstream %016h", cap.w_hi, cap.w_lo,
                         cap.seen.w.data));
        readout_secure_debug(1'b0);
      end
      continue_fabric(20);
      wait_cycles(300 + $urandom_range(500));
    end
    if (!reached) fail("no stop found early write beats held with a withheld beat ahead of its address");
    readout_drain(8000);
  endtask

  // ------------------------------------------------------------------
  // ni_interleave: reads of several IDs interleave their data, walked after each beat step

  task automatic test_ni_interleave();
    int i;
    int t;
    int port;
    bit stable;
    int unsigned most_ids;
    int unsigned most_partial;
    longint unsigned ar_before;
    max_cycles = 250000;
    traffic_default();
    i = $urandom_range(NUM_INIT - 1);
    t = $urandom_range(NUM_TARGETS - 1);
    port = i;
    for (int k = 0; k < NUM_INIT; k++) begin
      init_cfg[k].gen_pct = 10;
      init_cfg[k].target_mask = 8'hFF & ~8'(1 << t);
    end
    init_cfg[i].gen_pct = 60;
    init_cfg[i].write_pct = 0;
    init_cfg[i].target_mask = 8'(1 << t);
    init_cfg[i].id_mask = 6'h3F;
    init_cfg[i].max_len = 16;
    tgt_cfg[t].max_reads = 16;
    tgt_cfg[t].latency = 40;
    tgt_cfg[t].rvalid_pct = 90;
    readout_bring_up(port, 1'b1);
    reg_write(port_reg(port, ND_REG_PORT_RC), 32'(ND_GRAN_BEAT));
    tgt_hold[t] = 1'b1;
    traffic_enable(1'b1);
    for (int w = 0; w < 5000 && corner_open(port) < 12; w++) wait_cycles(1);
    readout_stop(32'(1) << port);

    most_ids = 0;
    most_partial = 0;
    for (int s = 0; s < 3 && !fail_seen; s++) begin
      int unsigned quiet;
      int unsigned partial;
      bit ids[64];
      int unsigned id_count;
      log_cmd($sformatf("MARK step_%0d", s));
      for (int w = 0; w < 2000 && !(a_s_arvalid[port] && !a_m_arvalid[port]); w++) wait_cycles(1);
      ar_before = corner_ar[port];
      readout_step(port, 2000);
      if (corner_ar[port] != ar_before + 1)
        fail($sformatf("step %0d passed %0d ARs at port %0d", s, corner_ar[port] - ar_before, port));

      // a few cycles of R beats from several reads, then held again until the NoC is empty
      tgt_hold[t] = 1'b0;
      wait_cycles(6 + $urandom_range(10));
      tgt_hold[t] = 1'b1;
      quiet = 0;
      for (int w = 0; w < 3000 && quiet < 40; w++) begin
        wait_cycles(1);
        quiet = (a_m_rvalid[port] && a_m_rready[port]) ? 0 : quiet + 1;
      end
      readout_walk(port, 4, 0, stable);
      if (!stable) fail($sformatf("step %0d: NI_CHANGE still moving with the responses held", s));

      foreach (ids[k]) ids[k] = 1'b0;
      partial = 0;
      id_count = 0;
      for (int e = 0; e < READOUT_ENTRIES; e++) begin
        int x;
        int unsigned beats;
        x = readout_caps[e].txn;
        if (x < 0) continue;
        beats = readout_beats_at(x, readout_caps[e].at);
        if (beats > 0 && beats <= readout_txns[x].c.len) partial++;
        if (!ids[readout_txns[x].c.id]) id_count++;
        ids[readout_txns[x].c.id] = 1'b1;
      end
      if (id_count > most_ids) most_ids = id_count;
      if (partial > most_partial) most_partial = partial;
      $display("ni_interleave: step %0d, port %0d, %0d valid entries, %0d IDs, %0d reads part returned", s, port,
               readout_entries(0), id_count, partial);
    end
    if (most_ids < 3 || most_partial < 2)
      fail($sformatf("walks saw at most %0d read IDs open and %0d reads part returned", most_ids, most_partial));
    tgt_hold[t] = 1'b0;
    readout_finish(8000);
  endtask

  // ------------------------------------------------------------------
  // dispatch

  task automatic ni_run_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ni_gran_beat": test_ni_gran(ND_GRAN_BEAT);
      "ni_gran_burst": test_ni_gran(ND_GRAN_BURST);
      "ni_gran_txn": test_ni_gran(ND_GRAN_TXN);
      "ni_walk_moving": test_ni_walk_moving();
      "ni_long_read": test_ni_long_read();
      "ni_secure": test_ni_secure();
      "ni_fn_reset": test_ni_fn_reset();
      "ni_dbg_reset": test_ni_dbg_reset();
      "ni_refused": test_ni_refused();
      "ni_early_w": test_ni_early_w();
      "ni_interleave": test_ni_interleave();
      "ni_walk_all": test_ni_walk_all();
      default: found = 1'b0;
    endcase
  endtask
