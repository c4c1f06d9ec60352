// Port monitor alone on a random AXI4 port, checked against a reference model
`timescale 1ns / 1ps

module tb_monitor #(
    parameter int WAHEAD = 256
);

  `include "nd_defs.vh"

  localparam int NUM_OUT = 32;
  localparam int SPARES = 6;
  localparam int ENTRIES = NUM_OUT + SPARES;
  localparam int EARLY_SLOTS = 4;
  localparam int F = ND_NUM_FILTERS;
  localparam int T = ND_TIME_W;
  localparam int LAT = 3;
  localparam int WATCHDOG = 400000;

  // --------------------------------------------------------------------------
  // Transactions

  class Txn;
    int uid;
    bit write;
    bit [5:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [2:0] prot;
    bit [63:0] data[$];
    bit [1:0] rresp[$];
    bit [1:0] bresp;

    // stimulus
    int issue_at;
    int resp_at;
    int cmd_cycle;
    bit [T-1:0] issue_time;
    int last_w_cycle;
    int w_sent;
    int r_sent;

    // model
    bit tracked;
    int done_cycle;
    bit [F-1:0] matched;
    int traced_cycle;
    bit e_stored;
    bit e_dropped;
    int e_count;
    int claim_cycle;
    int w_cycles[$];  // every W beat, early ones included
    int r_cycles[$];
    int e_cycles[$];  // early beats stored in the buffer

    function new();
      cmd_cycle = -1;
      last_w_cycle = -1;
      done_cycle = -1;
      traced_cycle = -1;
      claim_cycle = -1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;
  logic dbg_rst_n = 1'b0;
  logic dbg_pin_q = 1'b0;
  logic dbg_rst_n_clk = 1'b0;
  logic fn_rst_n = 1'b0;
  logic fn_rst_n_clk = 1'b0;
  logic aw_valid = 0, aw_ready = 0;
  logic [ 5:0] aw_id = 0;
  logic [31:0] aw_addr = 0;
  logic [ 7:0] aw_len = 0;
  logic [ 2:0] aw_size = 0;
  logic [ 1:0] aw_burst = 0;
  logic [ 2:0] aw_prot = 0;
  logic w_valid = 0, w_ready = 0, w_last = 0;
  logic [63:0] w_data = 0;
  logic b_valid = 0, b_ready = 0;
  logic [5:0] b_id = 0;
  logic [1:0] b_resp = 0;
  logic ar_valid = 0, ar_ready = 0;
  logic [ 5:0] ar_id = 0;
  logic [31:0] ar_addr = 0;
  logic [ 7:0] ar_len = 0;
  logic [ 2:0] ar_size = 0;
  logic [ 1:0] ar_burst = 0;
  logic [ 2:0] ar_prot = 0;
  logic r_valid = 0, r_ready = 0, r_last = 0;
  logic [  5:0] r_id = 0;
  logic [ 63:0] r_data = 0;
  logic [  1:0] r_resp = 0;
  logic [T-1:0] ts_time = 0;
  logic dbg_en = 0, sec_dbg_en = 0;
  logic [F*ND_FLT_W-1:0] cfg_filter = '0;
  wire [F*3-1:0] mon_match_count;
  wire mon_beat;
  wire mon_cplw_valid;
  wire [ND_CPL_W-1:0] mon_cplw;
  wire mon_cplr_valid;
  wire [ND_CPL_W-1:0] mon_cplr;
  wire [1:0] mon_untracked_lost;
  wire mon_fnrst_lost_valid;
  wire [6:0] mon_fnrst_lost_count;
  wire [31:0] mon_untracked_count;
  wire mon_idle;
  logic ni_capture = 1'b0;
  logic [5:0] ni_index = '0;
  logic [5:0] ni_list_id = '0;
  wire [31:0] ni_change;
  wire [ND_NI_CAP_W-1:0] ni_captured;
  wire ni_w_nonsecure;

  nd_port_monitor #(
      .NUM_OUTSTANDING(NUM_OUT),
      .WAHEAD_BEATS   (WAHEAD)
  ) dut (
      .clk                 (clk),
      .dbg_rst_n           (dbg_pin_q),
      .dbg_rst_n_clk       (dbg_rst_n_clk),
      .fn_rst_n_clk        (fn_rst_n_clk),
      .aw_valid            (aw_valid),
      .aw_ready            (aw_ready),
      .aw_id               (aw_id),
      .aw_addr             (aw_addr),
      .aw_len              (aw_len),
      .aw_size             (aw_size),
      .aw_burst            (aw_burst),
      .aw_prot             (aw_prot),
      .w_valid             (w_valid),
      .w_ready             (w_ready),
      .w_data              (w_data),
      .w_last              (w_last),
      .b_valid             (b_valid),
      .b_ready             (b_ready),
      .b_id                (b_id),
      .b_resp              (b_resp),
      .ar_valid            (ar_valid),
      .ar_ready            (ar_ready),
      .ar_id               (ar_id),
      .ar_addr             (ar_addr),
      .ar_len              (ar_len),
      .ar_size             (ar_size),
      .ar_burst            (ar_burst),
      .ar_prot             (ar_prot),
      .r_valid             (r_valid),
      .r_ready             (r_ready),
      .r_id                (r_id),
      .r_data              (r_data),
      .r_resp              (r_resp),
      .r_last              (r_last),
      .ts_time             (ts_time),
      .dbg_en              (dbg_en),
      .sec_dbg_en          (sec_dbg_en),
      .cfg_filter          (cfg_filter),
      .mon_match_count     (mon_match_count),
      .mon_beat            (mon_beat),
      .mon_cplw_valid      (mon_cplw_valid),
      .mon_cplw            (mon_cplw),
      .mon_cplr_valid      (mon_cplr_valid),
      .mon_cplr            (mon_cplr),
      .mon_untracked_lost  (mon_untracked_lost),
      .mon_fnrst_lost_valid(mon_fnrst_lost_valid),
      .mon_fnrst_lost_count(mon_fnrst_lost_count),
      .mon_untracked_count (mon_untracked_count),
      .mon_idle            (mon_idle),
      .ni_capture          (ni_capture),
      .ni_index            (ni_index),
      .ni_list_id          (ni_list_id),
      .ni_change           (ni_change),
      .ni_captured         (ni_captured),
      .ni_w_nonsecure      (ni_w_nonsecure)
  );

  // Functional reset nets as nd_rst_sync makes them. The shell's gates close at
  // the fall and open from cycle L+2, and the clocked net falls just after
  // edge 1 and rises just after edge L+2. A fall within a setup time of edge 0
  // can reach the gates or the clocked net one edge late, which gate_late and
  // sync_late stand for.
  logic fn_sync_q = 1'b0;
  logic fn_pin_q = 1'b0;
  logic fn_gate_q = 1'b0;
  logic fn_clk_meta_q = 1'b0;
  bit sync_late = 1'b0;

  always @(posedge clk or negedge fn_rst_n) begin
    if (!fn_rst_n) begin
      fn_sync_q <= 1'b0;
      fn_pin_q  <= 1'b0;
      fn_gate_q <= 1'b0;
    end else begin
      fn_sync_q <= 1'b1;
      fn_pin_q  <= fn_sync_q;
      fn_gate_q <= fn_pin_q;
    end
  end

  always @(posedge clk) begin
    fn_clk_meta_q <= fn_sync_q | sync_late;
    fn_rst_n_clk  <= fn_clk_meta_q;
  end

  // Debug reset nets in the same way. The monitor takes both nets, and the
  // clocked net also drives the time base and the enables.
  logic dbg_sync_q = 1'b0;
  logic dbg_clk_meta_q = 1'b0;
  logic dbg_out_live = 1'b0;
  bit dbg_sync_late = 1'b0;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      dbg_sync_q <= 1'b0;
      dbg_pin_q  <= 1'b0;
    end else begin
      dbg_sync_q <= 1'b1;
      dbg_pin_q  <= dbg_sync_q;
    end
  end

  always @(posedge clk) begin
    dbg_clk_meta_q <= dbg_sync_q | dbg_sync_late;
    dbg_rst_n_clk  <= dbg_clk_meta_q;
  end

  // monitor outputs hold their reset until the first edge after the pin net rises
  always @(posedge clk or negedge dbg_pin_q) begin
    if (!dbg_pin_q) dbg_out_live <= 1'b0;
    else dbg_out_live <= 1'b1;
  end

  // Global time as the timestamp unit keeps it, on the clocked net's reset
  // pin. It counts at edges 0 and 1, reads 0 from cycle 1 to cycle L+2 and 1
  // in cycle L+3, and changes only just after clock edges.
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) ts_time <= '0;
    else ts_time <= ts_time + 1'b1;
  end

  // DBG_CTRL is on the clocked net too, so the enables drop just after edge 1
  // (edge 2 when late). Only the tests that play software's part use this.
  bit enables_follow_reset = 1'b0;

  always @(negedge dbg_rst_n_clk) begin
    if (enables_follow_reset) begin
      dbg_en = 1'b0;
      sec_dbg_en = 1'b0;
    end
  end

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Test state

  string test_name;
  int unsigned seed;
  int cyc = 0;
  int uid_next = 0;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cyc, msg);
    $fatal(1);
  endtask

  // filter fields, kept unpacked for the model
  bit f_en[F], f_addr_en[F], f_data_en[F], f_id_en[F], f_dir_en[F], f_prot_en[F], f_dir[F];
  bit f_trace[F];
  bit [2:0] f_prot_val[F], f_prot_mask[F];
  bit [5:0] f_id_val[F], f_id_mask[F];
  bit [31:0] f_lo[F], f_hi[F];
  bit [63:0] f_dval[F], f_dmask[F];

  task automatic pack_filters();
    bit [ND_FLT_W-1:0] v;
    for (int f = 0; f < F; f++) begin
      v = '0;
      v[ND_FLT_EN] = f_en[f];
      v[ND_FLT_ADDR_EN] = f_addr_en[f];
      v[ND_FLT_DATA_EN] = f_data_en[f];
      v[ND_FLT_ID_EN] = f_id_en[f];
      v[ND_FLT_DIR_EN] = f_dir_en[f];
      v[ND_FLT_PROT_EN] = f_prot_en[f];
      v[ND_FLT_DIR] = f_dir[f];
      v[ND_FLT_PROT_VAL_LSB+:3] = f_prot_val[f];
      v[ND_FLT_PROT_MASK_LSB+:3] = f_prot_mask[f];
      v[ND_FLT_ID_VAL_LSB+:6] = f_id_val[f];
      v[ND_FLT_ID_MASK_LSB+:6] = f_id_mask[f];
      v[ND_FLT_ADDR_LO_LSB+:32] = f_lo[f];
      v[ND_FLT_ADDR_HI_LSB+:32] = f_hi[f];
      v[ND_FLT_DATA_VAL_LSB+:64] = f_dval[f];
      v[ND_FLT_DATA_MASK_LSB+:64] = f_dmask[f];
      // action and threshold belong to the event unit, filled with noise
      v[ND_FLT_ACTION_LSB+:4] = 4'($urandom);
      v[ND_FLT_THRESH_LSB+:32] = $urandom;
      v[ND_FLT_TRACE_EN] = f_trace[f];
      cfg_filter[f*ND_FLT_W+:ND_FLT_W] = v;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus settings

  int p_cmd = 60;  // command handshake when one is ready
  int p_w = 70;
  int p_b = 50;
  int p_r = 60;
  int p_write = 50;
  int out_limit = 24;  // transactions open at the master
  int lead_beats = 0;  // W beats allowed ahead of their AW
  int lead_bursts = 0;  // W bursts allowed ahead of their AW
  int resp_delay_max = 8;
  int max_len = 16;
  int long_pct = 3;  // bursts up to 256 beats
  int id_range = 8;
  int secure_pct = 20;
  bit gen_on = 1'b0;
  int gen_until = 0;
  bit toggle_enables = 1'b0;
  bit [31:0] addr_base = 32'h1000_0000;
  int addr_span = 32'h4000;

  Txn aw_q[$];  // writes waiting for AW, in order
  Txn w_q[$];  // writes still sending W, same order
  Txn ar_q[$];
  Txn rd_open[64][$];
  Txn wr_open[64][$];
  Txn all_txns[$];
  int outstanding = 0;

  function automatic Txn new_txn(bit write);
    Txn t = new();
    int nbytes;
    int room;
    t.uid = uid_next++;
    t.write = write;
    t.id = 6'($urandom_range(0, id_range - 1));
    t.prot = 3'($urandom);
    t.prot[1] = ($urandom_range(0, 99) < secure_pct) ? 1'b0 : 1'b1;
    t.size = 3'($urandom_range(0, 3));
    case ($urandom_range(
        0, 9
    ))
      0, 1: t.burst = ND_BURST_FIXED;
      2, 3, 4: t.burst = ND_BURST_WRAP;
      default: t.burst = ND_BURST_INCR;
    endcase
    t.addr = addr_base + $urandom_range(0, addr_span - 1);
    nbytes = 1 << t.size;
    if (t.burst == ND_BURST_WRAP) begin
      t.len  = 8'((2 << $urandom_range(0, 3)) - 1);
      t.addr = t.addr & ~(nbytes - 1);
    end else if (t.burst == ND_BURST_FIXED) begin
      t.len = 8'($urandom_range(0, 15));
    end else begin
      if ($urandom_range(0, 99) < long_pct) t.len = 8'($urandom_range(0, 255));
      else t.len = 8'($urandom_range(0, max_len - 1));
      // no 4 KiB crossing
      room = (4096 - (t.addr & 12'hFFF & ~(nbytes - 1))) / nbytes;
      if (t.len + 1 > room) t.len = 8'(room - 1);
    end
    for (int i = 0; i <= t.len; i++) begin
      t.data.push_back({$urandom, $urandom});
      t.rresp.push_back(2'($urandom_range(0, 9) == 0 ? $urandom : 0));
    end
    t.bresp = 2'($urandom_range(0, 9) == 0 ? $urandom : 0);
    t.resp_at = 0;
    t.issue_at = 0;
    return t;
  endfunction

  task automatic queue_txn(Txn t);
    all_txns.push_back(t);
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endtask

  // --------------------------------------------------------------------------
  // Reference model

  bit dbg_hist[int];
  bit sec_hist[int];
  bit [T-1:0] time_hist[int];
  bit hs_any  [int];
  bit hs_out  [int];

  typedef struct {
    int cnt[F];
    int lost;
    bit beat;
    bit cplw_v;
    bit [ND_CPL_W-1:0] cplw;
    bit cplr_v;
    bit [ND_CPL_W-1:0] cplr;
    int untr;
    bit fnrst_v;
    int fnrst;
  } exp_t;

  exp_t expect_q[int];
  Txn held[$];  // tracked, entry not yet reusable
  Txn early_q[$];  // writes with beats ahead of their AW
  Txn stored_q[$];  // early bursts holding buffer beats
  int model_open = 0;
  int model_untracked = 0;
  int model_tracked_done = 0;
  int model_untracked_done = 0;
  int total_matches[F];
  int untr_count = 0;
  int last_hs = -10;

  // --------------------------------------------------------------------------
  // Network interface read-out. Captures are taken at random cycles and, in a
  // walk, in every entry while the port is held still. A capture in cycle C
  // shows the handshakes up to cycle C-2, and is checked against the model's
  // transactions with their beat and completion cycles. The model does not
  // know which entry a command gets, so an entry is matched to the open
  // transaction of its direction and ISSUE time, and must then keep it until
  // it closes. A link or head index is checked once its target's entry is known.

  bit ni_on = 1'b0;
  bit ni_hold = 1'b0;
  int ni_cap_pct = 30;
  int ni_events[int];  // change count steps by the edge that takes them
  bit ni_w_hs[int];
  bit [31:0] ni_count = 0;
  int ni_cap_cycle = -1;
  bit [5:0] ni_cap_index, ni_cap_list;
  int ni_block_from = -1, ni_block_to = -1;
  Txn ni_at[ENTRIES];
  int ni_walk_queue[$];
  int ni_walk_seen[int];
  int ni_walks = 0;
  bit [ND_NI_CAP_W-1:0] ni_last_words = '0;
  bit ni_last_nonsecure = 1'b0;
  int ni_captures = 0, ni_valid_entries = 0, ni_done_entries = 0, ni_linked_entries = 0;
  int ni_index_checks = 0, ni_nonsecure_seen = 0, ni_early_seen = 0, ni_untr_seen = 0;

  function automatic void ni_step(int edge_no);
    ni_events[edge_no] = ni_events.exists(edge_no) ? ni_events[edge_no] + 1 : 1;
  endfunction

  // Tracking cleared by a functional reset counts once, at edge 2 (3 when late). The
  // table empties at edge 1, which the model reflects at once, so captures around the
  // reset are left out.
  function automatic void ni_fn_reset(int c, bit late);
    ni_step(c + 2 + int'(late));
    ni_block_from = c - 1;
    ni_block_to = c + 16;
    foreach (ni_at[i]) ni_at[i] = null;
  endfunction

  function automatic bit ni_blocked(int c);
    return c >= ni_block_from && c <= ni_block_to;
  endfunction

  function automatic bit ni_open_at(Txn t, int h);
    return t.cmd_cycle >= 0 && t.cmd_cycle <= h && !(t.done_cycle >= 0 && t.done_cycle <= h);
  endfunction

  // a write still owes W beats
  function automatic bit ni_owes_at(Txn t, int h);
    return t.write && !(t.last_w_cycle >= 0 && t.last_w_cycle <= h);
  endfunction

  function automatic int ni_upto(int cycles[$], int h);
    int n = 0;
    foreach (cycles[i]) if (cycles[i] <= h) n++;
    return n;
  endfunction

  function automatic int ni_entry_of(Txn t);
    foreach (ni_at[i]) if (ni_at[i] == t) return i;
    return -1;
  endfunction

  // oldest transaction of the set with a command after the given cycle
  function automatic Txn ni_oldest(Txn set[$], int after);
    Txn best = null;
    foreach (set[i])
    if (set[i].cmd_cycle > after && (best == null || set[i].cmd_cycle < best.cmd_cycle)) best = set[i];
    return best;
  endfunction

  // index field with its valid bit: the index is compared only when its entry is known
  function automatic void ni_link(Txn t, int lsb, int valid_bit, inout bit [31:0] want,
                                  inout bit [31:0] care);
    int at;
    care[valid_bit] = 1'b1;
    if (t == null) return;
    want[valid_bit] = 1'b1;
    at = ni_entry_of(t);
    if (at < 0) return;
    want[lsb+:6] = 6'(at);
    care[lsb+:6] = '1;
    ni_index_checks++;
  endfunction

  task automatic ni_check_capture(int c, bit [31:0] change);
    int h = c - 2;
    bit [31:0] seen[ND_NI_WORDS], want[ND_NI_WORDS], care[ND_NI_WORDS];
    string names[ND_NI_WORDS] = '{"change", "ctrl", "addr", "issue lo", "issue hi", "links", "open", "untracked",
                                  "heads"};
    Txn open[$], same[$], order[$], owners[$];
    Txn t = null, owner = null, head;
    int reads = 0, writes = 0, untracked = 0, early = 0;
    bit want_nonsecure;

    for (int k = 0; k < ND_NI_WORDS; k++) begin
      seen[k] = ni_captured[k*32+:32];
      want[k] = '0;
      care[k] = '1;
    end
    foreach (all_txns[i]) begin
      Txn x = all_txns[i];
      if (ni_open_at(x, h)) begin
        if (x.tracked) open.push_back(x);
        else untracked++;
      end
      if (x.write && x.cmd_cycle >= 0 && x.cmd_cycle <= h && ni_owes_at(x, h)) owners.push_back(x);
      if (x.e_stored && !(x.claim_cycle >= 0 && x.claim_cycle <= h)) early += ni_upto(x.e_cycles, h);
    end
    foreach (open[i]) begin
      if (open[i].write) writes++;
      else reads++;
      if (ni_owes_at(open[i], h)) order.push_back(open[i]);
    end

    // the entry, matched to its transaction
    if (ni_cap_index < ENTRIES) begin
      Txn was = ni_at[ni_cap_index];
      if (was != null && !(was.tracked && ni_open_at(was, h))) was = null;
      if (seen[ND_NI_WORD_CTRL][ND_NI_VALID]) begin
        bit [T-1:0] issue = {seen[ND_NI_WORD_ISSUE_HI][T-33:0], seen[ND_NI_WORD_ISSUE_LO]};
        foreach (open[i])
        if (open[i].write == seen[ND_NI_WORD_CTRL][ND_NI_WRITE] && open[i].issue_time == issue) t = open[i];
        if (t == null)
          fail($sformatf("capture in cycle %0d: entry %0d valid, control %h ISSUE %0d, matches no open tracked transaction",
                         c, ni_cap_index, seen[ND_NI_WORD_CTRL], issue));
        if (was != null && was != t)
          fail($sformatf("capture in cycle %0d: entry %0d held transaction %0d and now shows %0d", c,
                         ni_cap_index, was.uid, t.uid));
        foreach (ni_at[i])
        if (i != ni_cap_index && ni_at[i] == t && ni_open_at(t, h))
          fail($sformatf("capture in cycle %0d: transaction %0d in entries %0d and %0d", c, t.uid, i,
                         ni_cap_index));
        ni_at[ni_cap_index] = t;
        ni_walk_seen[t.uid] = ni_walks;
      end else begin
        if (was != null)
          fail($sformatf("capture in cycle %0d: entry %0d invalid while transaction %0d is open", c,
                         ni_cap_index, was.uid));
        ni_at[ni_cap_index] = null;
      end
    end

    want[ND_NI_WORD_CHANGE] = change;
    if (t != null) begin
      bit [31:0] ctrl = '0;
      bit [31:0] links = '0;
      bit [31:0] links_care = '0;
      ctrl[ND_NI_VALID] = 1'b1;
      ctrl[ND_NI_WRITE] = t.write;
      ctrl[ND_NI_DATA_DONE] = t.write && !ni_owes_at(t, h);
      ctrl[ND_NI_PROT_LSB+:3] = t.prot;
      ctrl[ND_NI_BURST_LSB+:2] = t.burst;
      ctrl[ND_NI_SIZE_LSB+:3] = t.size;
      ctrl[ND_NI_ID_LSB+:6] = t.id;
      ctrl[ND_NI_LEN_LSB+:8] = t.len;
      want[ND_NI_WORD_CTRL] = ctrl;
      // OLD is known here only while no debug reset has been seen
      if (age_from.size() != 0) care[ND_NI_WORD_CTRL][ND_NI_OLD] = 1'b0;
      want[ND_NI_WORD_ADDR] = t.addr;
      want[ND_NI_WORD_ISSUE_LO] = t.issue_time[31:0];
      want[ND_NI_WORD_ISSUE_HI] = 32'(t.issue_time[T-1:32]);

      links[ND_NI_BEATS_LSB+:8] = 8'(t.write ? ni_upto(t.w_cycles, h) : ni_upto(t.r_cycles, h));
      links_care[ND_NI_BEATS_LSB+:8] = '1;
      foreach (open[i]) if (open[i].write == t.write && open[i].id == t.id) same.push_back(open[i]);
      ni_link(ni_oldest(same, t.cmd_cycle), ND_NI_NEXT_ID_LSB, ND_NI_NEXT_ID_VALID, links, links_care);
      if (ni_owes_at(t, h)) ni_link(ni_oldest(order, t.cmd_cycle), ND_NI_NEXT_W_LSB, ND_NI_NEXT_W_VALID, links,
                                    links_care);
      else links_care[ND_NI_NEXT_W_VALID] = 1'b1;
      links_care |= 32'hFF00_4040;  // unlisted bits read zero
      want[ND_NI_WORD_LINKS] = links;
      care[ND_NI_WORD_LINKS] = links_care;
      ni_valid_entries++;
      if (ctrl[ND_NI_DATA_DONE]) ni_done_entries++;
      if (links[ND_NI_NEXT_ID_VALID]) ni_linked_entries++;
    end

    want[ND_NI_WORD_OPEN] = {7'd0, 9'(early), 2'd0, 6'(writes), 2'd0, 6'(reads)};
    want[ND_NI_WORD_UNTR] = 32'(untracked);
    if (early != 0) ni_early_seen++;
    if (untracked != 0) ni_untr_seen++;

    // heads of LIST_ID and of the W order
    begin
      Txn rd[$], wr[$];
      bit [31:0] heads = '0;
      bit [31:0] heads_care = 32'hFF40_4040;
      foreach (open[i])
      if (open[i].id == ni_cap_list) begin
        if (open[i].write) wr.push_back(open[i]);
        else rd.push_back(open[i]);
      end
      ni_link(ni_oldest(rd, -1), ND_NI_RD_HEAD_LSB, ND_NI_RD_BUSY, heads, heads_care);
      ni_link(ni_oldest(wr, -1), ND_NI_WR_HEAD_LSB, ND_NI_WR_BUSY, heads, heads_care);
      ni_link(ni_oldest(order, -1), ND_NI_W_HEAD_LSB, ND_NI_W_BUSY, heads, heads_care);
      want[ND_NI_WORD_HEADS] = heads;
      care[ND_NI_WORD_HEADS] = heads_care;
    end

    for (int k = 0; k < ND_NI_WORDS; k++)
    if (((seen[k] ^ want[k]) & care[k]) != 0)
      fail($sformatf("capture in cycle %0d, entry %0d list %0d: %s word expected %h seen %h (compared bits %h)", c,
                     ni_cap_index, ni_cap_list, names[k], want[k], seen[k], care[k]));

    // owner of the next W beat: the oldest write still owed data, if it is tracked
    owner = ni_oldest(owners, -1);
    want_nonsecure = owner != null && owner.tracked && owner.prot[1] && !ni_w_hs.exists(c - 1);
    if (ni_w_nonsecure !== want_nonsecure)
      fail($sformatf("capture in cycle %0d: W owner non-secure expected %0d seen %0d (oldest owing write %0d, tracked %0d)",
                     c, want_nonsecure, ni_w_nonsecure, owner == null ? -1 : owner.uid,
                     owner == null ? 0 : owner.tracked));
    if (want_nonsecure) ni_nonsecure_seen++;
    ni_captures++;
  endtask

  // Runs at every falling edge: the change count of the cycle just started, the capture
  // taken at the last edge, then the capture of the next cycle
  task automatic ni_negedge();
    bit [31:0] previous = ni_count;
    if (!dbg_pin_q) ni_count = 0;
    else if (ni_events.exists(cyc)) ni_count += 32'(ni_events[cyc]);
    ni_events.delete(cyc);
    ni_w_hs.delete(cyc - 8);
    if (ni_on && dbg_out_live && ni_change !== ni_count)
      fail($sformatf("change count expected %0d seen %0d", ni_count, ni_change));

    // the captured words clear with the debug reset and hold until the next capture
    if (!dbg_pin_q) begin
      ni_last_words = '0;
      ni_last_nonsecure = 1'b0;
    end else if (ni_cap_cycle == cyc) begin
      if (!ni_blocked(cyc)) ni_check_capture(cyc, previous);
      ni_last_words = ni_captured;
      ni_last_nonsecure = ni_w_nonsecure;
    end
    if (ni_captured !== ni_last_words || ni_w_nonsecure !== ni_last_nonsecure)
      fail($sformatf("captured words changed without a capture: %h/%b, held %h/%b", ni_captured, ni_w_nonsecure,
                     ni_last_words, ni_last_nonsecure));
    ni_cap_cycle = -1;

    ni_capture = 1'b0;
    if (!ni_on || ni_blocked(cyc + 1) || !fn_gate_q) return;
    if (ni_walk_queue.size() != 0) begin
      ni_index = 6'(ni_walk_queue.pop_front());
    end else if (chance(ni_cap_pct)) begin
      ni_index = chance(10) ? 6'($urandom_range(ENTRIES, 63)) : 6'($urandom_range(0, ENTRIES - 1));
    end else begin
      return;
    end
    ni_list_id = chance(80) ? 6'($urandom_range(0, id_range - 1)) : 6'($urandom);
    ni_capture = 1'b1;
    ni_cap_cycle = cyc + 1;
    ni_cap_index = ni_index;
    ni_cap_list = ni_list_id;
  endtask

  // Every entry captured while no handshake happens, after which every open tracked
  // transaction must have been found in one of them
  task automatic ni_walk();
    Txn open[$];
    ni_hold = 1;
    wait_cycles(4);
    ni_walks++;
    for (int i = 0; i < ENTRIES; i++) ni_walk_queue.push_back(i);
    ni_walk_queue.shuffle();
    wait_cycles(ENTRIES + 4);
    foreach (all_txns[i])
    if (all_txns[i].tracked && ni_open_at(all_txns[i], cyc - 2) &&
        !(ni_walk_seen.exists(all_txns[i].uid) && ni_walk_seen[all_txns[i].uid] == ni_walks))
      fail($sformatf("walk %0d: open transaction %0d found in no entry", ni_walks, all_txns[i].uid));
    ni_hold = 0;
  endtask

  // A command up to reset cycle L+1 is old. From reset cycle 0 (1 when the
  // clocked net is late) every later handshake of it is judged as untracked,
  // with no new match. The last old command is not known until the release,
  // so until then every command counts as old.
  int age_from[$];
  int age_last[$];

  function automatic void note_dbg_fall(bit late);
    age_from.push_back(cyc + 2 + int'(late));
    age_last.push_back(32'h7fff_ffff);
  endfunction

  // called just after the input rises in reset cycle L-1
  function automatic void note_dbg_release();
    if (age_last.size() != 0) age_last[$] = cyc + 3;
  endfunction

  function automatic bit is_old(Txn t, int c);
    if (t.cmd_cycle < 0) return 0;
    foreach (age_from[i]) if (t.cmd_cycle <= age_last[i] && age_from[i] <= c) return 1;
    return 0;
  endfunction

  // beats of old transactions that a data filter would have taken, had they been new
  int old_beat_hits = 0;

  function automatic void count_old_beat(Txn t, int n, int c);
    for (int f = 0; f < F; f++)
    if (f_data_en[f] && attrs_ok(f, t, c) && beat_ok(f, t, n) && !t.matched[f]) begin
      old_beat_hits++;
      return;
    end
  endfunction

  function automatic void touch(int c);
    if (!expect_q.exists(c)) begin
      exp_t e;
      foreach (e.cnt[f]) e.cnt[f] = 0;
      e.lost = 0;
      e.beat = 0;
      e.cplw_v = 0;
      e.cplw = '0;
      e.cplr_v = 0;
      e.cplr = '0;
      e.untr = 0;
      e.fnrst_v = 0;
      e.fnrst = 0;
      expect_q[c] = e;
    end
  endfunction

  // AXI4 beat address: aligned start plus beat number times size, wrapped at
  // the wrap boundary
  function automatic bit [31:0] beat_addr(Txn t, int n);
    longint nb = 1 << t.size;
    longint bl = t.len + 1;
    longint aligned = (t.addr / nb) * nb;
    longint lower, upper, a;
    if (t.burst == ND_BURST_FIXED || n == 0) return t.addr;
    a = aligned + n * nb;
    if (t.burst == ND_BURST_WRAP) begin
      lower = (t.addr / (nb * bl)) * (nb * bl);
      upper = lower + nb * bl;
      if (a >= upper) a = a - nb * bl;
    end
    return 32'(a);
  endfunction

  function automatic bit attrs_ok(int f, Txn t, int c);
    bit secure = ~t.prot[1];
    if (!f_en[f] || !dbg_hist[c]) return 0;
    if (f_id_en[f] && ((t.id & f_id_mask[f]) != (f_id_val[f] & f_id_mask[f]))) return 0;
    if (f_dir_en[f] && (f_dir[f] != t.write)) return 0;
    if (f_prot_en[f] && ((t.prot & f_prot_mask[f]) != (f_prot_val[f] & f_prot_mask[f]))) return 0;
    if (secure && !sec_hist[c] && (f_addr_en[f] || f_data_en[f])) return 0;
    return 1;
  endfunction

  function automatic bit in_range(int f, bit [31:0] a);
    return (a >= f_lo[f]) && (a <= f_hi[f]);
  endfunction

  function automatic bit data_ok(int f, bit [63:0] d);
    return (d & f_dmask[f]) == (f_dval[f] & f_dmask[f]);
  endfunction

  function automatic bit beat_ok(int f, Txn t, int n);
    return (!f_addr_en[f] || in_range(f, beat_addr(t, n))) && data_ok(f, t.data[n]);
  endfunction

  bit debug_on = 1'b0;

  function automatic void note_match(Txn t, int f, int c);
    if (debug_on) $display("model: cycle %0d txn %0d filter %0d match", c, t.uid, f);
    if (t.tracked && t.matched[f]) return;
    touch(c);
    expect_q[c].cnt[f]++;
    total_matches[f]++;
    if (t.tracked) begin
      t.matched[f] = 1'b1;
      if (f_trace[f] && t.traced_cycle < 0) t.traced_cycle = c;
    end
  endfunction

  function automatic void command_matches(Txn t, int c);
    bit any;
    bit lost = 0;
    for (int f = 0; f < F; f++) begin
      if (f_data_en[f] || !attrs_ok(f, t, c)) continue;
      any = !f_addr_en[f];
      for (int n = 0; n <= t.len && !any; n++) any = in_range(f, beat_addr(t, n));
      if (any) begin
        note_match(t, f, c);
        if (!t.tracked && f_trace[f]) lost = 1;
      end
    end
    if (lost) begin
      touch(c);
      expect_q[c].lost++;
    end
  endfunction

  function automatic int held_count(int c);
    int n = 0;
    foreach (held[i]) if (!(held[i].done_cycle >= 0 && held[i].done_cycle <= c - 2)) n++;
    return n;
  endfunction

  function automatic void prune(int c);
    Txn keep[$];
    foreach (held[i])
    if (!(held[i].done_cycle >= 0 && held[i].done_cycle <= c - 2)) keep.push_back(held[i]);
    held = keep;
    keep = {};
    foreach (stored_q[i])
    if (!(stored_q[i].claim_cycle >= 0 && stored_q[i].claim_cycle < c)) keep.push_back(stored_q[i]);
    stored_q = keep;
  endfunction

  function automatic bit [ND_CPL_W-1:0] bundle(Txn t, int c);
    bit [ND_CPL_W-1:0] v = '0;
    bit tracked = t.tracked && !is_old(t, c);
    v[ND_CPL_TRACKED] = tracked;
    v[ND_CPL_WRITE] = t.write;
    v[ND_CPL_ID_LSB+:6] = t.id;
    v[ND_CPL_RESP_LSB+:2] = t.write ? t.bresp : t.rresp[t.len];
    if (tracked) begin
      v[ND_CPL_SECURE] = ~t.prot[1];
      v[ND_CPL_DATA_VALID] = 1'b1;
      v[ND_CPL_MATCH_LSB+:F] = t.matched;
      v[ND_CPL_LEN_LSB+:8] = t.len;
      v[ND_CPL_SIZE_LSB+:3] = t.size;
      v[ND_CPL_BURST_LSB+:2] = t.burst;
      v[ND_CPL_PROT_LSB+:3] = t.prot;
      v[ND_CPL_ADDR_LSB+:32] = t.addr;
      v[ND_CPL_DATA_LSB+:64] = t.data[0];
      v[ND_CPL_ISSUE_LSB+:T] = t.issue_time;
      v[ND_CPL_DONE_LSB+:T] = time_hist[c];
    end
    return v;
  endfunction

  function automatic void complete(Txn t, int c);
    t.done_cycle = c;
    model_open--;
    if (t.tracked) model_tracked_done++;
    else model_untracked_done++;
    if (dbg_hist[c]) begin
      touch(c);
      if (t.write) begin
        expect_q[c].cplw_v = 1;
        expect_q[c].cplw   = bundle(t, c);
      end else begin
        expect_q[c].cplr_v = 1;
        expect_q[c].cplr   = bundle(t, c);
      end
    end
  endfunction

  // table entry, then the filters on the command
  function automatic void model_command(Txn t, int c, bit entry_ok);
    t.tracked = entry_ok && (held_count(c) < ENTRIES);
    if (t.tracked) held.push_back(t);
    else begin
      model_untracked++;
      touch(c);
      expect_q[c].untr++;
    end
    command_matches(t, c);
  endfunction

  // filters on a data beat
  function automatic void model_beat(Txn t, int n, int c);
    if (t.tracked && !is_old(t, c)) begin
      for (int f = 0; f < F; f++)
      if (f_data_en[f] && attrs_ok(f, t, c) && beat_ok(f, t, n)) note_match(t, f, c);
    end else if (t.tracked) begin
      count_old_beat(t, n, c);
    end
  endfunction

  // one cycle of handshakes, in the order the rules give: AW before AR for
  // entries, AW before a W beat of the same cycle
  function automatic void model_cycle(int c, Txn aw_t, Txn ar_t, Txn w_t, int w_n, Txn b_t, Txn r_t,
                                      int r_n);
    if (debug_on)
      $display(
          "model: cycle %0d aw %0d ar %0d w %0d/%0d b %0d r %0d/%0d",
          c,
          aw_t ? aw_t.uid : -1,
          ar_t ? ar_t.uid : -1,
          w_t ? w_t.uid : -1,
          w_n,
          b_t ? b_t.uid : -1,
          r_t ? r_t.uid : -1,
          r_n
      );
    prune(c);
    if (aw_t != null || ar_t != null || w_t != null || b_t != null || r_t != null) begin
      hs_any[c] = 1;
      last_hs   = c;
      ni_step(c + 1);
    end
    if (w_t != null) ni_w_hs[c] = 1;
    if ((w_t != null || r_t != null || b_t != null) && dbg_hist[c]) hs_out[c] = 1;
    if ((w_t != null || r_t != null) && dbg_hist[c]) begin
      touch(c);
      expect_q[c].beat = 1;
    end

    // responses
    if (r_t != null) begin
      model_beat(r_t, r_n, c);
      if (r_n == r_t.len) complete(r_t, c);
    end
    if (b_t != null) complete(b_t, c);

    // AW
    if (aw_t != null) begin
      bit ok = 1;
      bit claimed = 0;
      model_open++;
      if (early_q.size() != 0) begin
        if (early_q[0] != aw_t) $display("MODEL: early order broken");
        void'(early_q.pop_front());
        aw_t.claim_cycle = c;
        claimed = 1;
        ok = aw_t.e_stored && !aw_t.e_dropped;
        model_open--;  // counted open since its first early beat
      end
      model_command(aw_t, c, ok);
      if (aw_t.tracked && claimed && !is_old(aw_t, c))
        for (int f = 0; f < F; f++) begin
          bit hit = 0;
          if (!f_data_en[f] || !attrs_ok(f, aw_t, c)) continue;
          for (int n = 0; n < aw_t.e_count; n++) if (beat_ok(f, aw_t, n)) hit = 1;
          if (hit) note_match(aw_t, f, c);
        end
    end

    // AR
    if (ar_t != null) begin
      model_open++;
      model_command(ar_t, c, 1'b1);
    end

    // W beat
    if (w_t != null) begin
      if (w_t.cmd_cycle < 0) begin
        int used = 0;
        int slots = 0;
        foreach (stored_q[i]) begin
          used += stored_q[i].e_count;
          if (stored_q[i].claim_cycle < 0) slots++;
        end
        if (w_n == 0) begin
          early_q.push_back(w_t);
          model_open++;
          if (slots < EARLY_SLOTS && used < WAHEAD) begin
            w_t.e_stored = 1;
            w_t.e_count  = 1;
            w_t.e_cycles.push_back(c);
            stored_q.push_back(w_t);
          end
        end else if (w_t.e_stored && !w_t.e_dropped) begin
          if (used < WAHEAD) begin
            w_t.e_count++;
            w_t.e_cycles.push_back(c);
          end else w_t.e_dropped = 1;
        end
      end else model_beat(w_t, w_n, c);
    end
  endfunction

  // Functional reset whose clocked net falls just after edge c+1 (c+2 when
  // the synchronizer is late). Handshakes up to cycle c-1 (c when late) leave
  // the pipeline, later ones never do, and the traced transactions still open
  // after the last one that leaves are reported lost in the lost count of
  // cycle c (c+1 when late).
  function automatic void model_fn_reset(int c, bit late);
    int last = c - 1 + int'(late);
    int lost = 0;
    int keys[$];
    foreach (all_txns[i]) begin
      Txn t = all_txns[i];
      if (t.cmd_cycle < 0 || !t.tracked || is_old(t, c)) continue;
      if (t.traced_cycle >= 0 && t.traced_cycle <= last && !(t.done_cycle >= 0 && t.done_cycle <= last))
        lost++;
    end
    foreach (expect_q[k]) if (k > last) keys.push_back(k);
    foreach (keys[i]) expect_q.delete(keys[i]);
    if (lost != 0) begin
      touch(last + 1);
      expect_q[last+1].fnrst_v = 1;
      expect_q[last+1].fnrst   = lost;
    end
    held = {};
    early_q = {};
    stored_q = {};
    model_open = 0;
    ni_fn_reset(c, late);
    aw_q = {};
    w_q = {};
    ar_q = {};
    foreach (rd_open[i]) rd_open[i] = {};
    foreach (wr_open[i]) wr_open[i] = {};
    all_txns = {};
    outstanding = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of the outputs visible now, from handshakes three cycles back

  int fnrst_pulses = 0;
  int fnrst_seen = 0;

  task automatic check_outputs();
    int   h = cyc - 2;
    exp_t e;
    bit   want_idle;
    touch(h);
    e = expect_q[h];
    if (!dbg_out_live) begin
      untr_count = 0;
      if (mon_match_count !== '0 || mon_beat || mon_cplw_valid || mon_cplr_valid ||
          mon_untracked_lost != 0 || mon_untracked_count != 0 || mon_fnrst_lost_valid)
        fail("outputs active during debug reset");
    end else begin
      for (int f = 0; f < F; f++)
      if (mon_match_count[f*3+:3] != 3'(e.cnt[f]))
        fail($sformatf(
             "filter %0d match count expected %0d seen %0d (handshake cycle %0d)",
             f,
             e.cnt[f],
             mon_match_count[f*3+:3],
             h
             ));
      if (mon_beat != e.beat) fail($sformatf("mon_beat expected %0d seen %0d", e.beat, mon_beat));
      if (mon_cplw_valid != e.cplw_v)
        fail($sformatf("write completion valid expected %0d seen %0d", e.cplw_v, mon_cplw_valid));
      if (e.cplw_v && mon_cplw != e.cplw)
        fail($sformatf("write completion expected %h seen %h", e.cplw, mon_cplw));
      if (mon_cplr_valid != e.cplr_v)
        fail($sformatf("read completion valid expected %0d seen %0d", e.cplr_v, mon_cplr_valid));
      if (e.cplr_v && mon_cplr != e.cplr)
        fail($sformatf("read completion expected %h seen %h", e.cplr, mon_cplr));
      if (mon_untracked_lost != 2'(e.lost))
        fail($sformatf("untracked lost expected %0d seen %0d", e.lost, mon_untracked_lost));
      untr_count += e.untr;
      if (mon_untracked_count != 32'(untr_count))
        fail($sformatf("untracked count expected %0d seen %0d", untr_count, mon_untracked_count));
      if (mon_fnrst_lost_valid != e.fnrst_v || (e.fnrst_v && mon_fnrst_lost_count != 7'(e.fnrst)))
        fail($sformatf(
             "fn reset lost expected %0d/%0d seen %0d/%0d",
             e.fnrst_v,
             e.fnrst,
             mon_fnrst_lost_valid,
             mon_fnrst_lost_count
             ));
      if (mon_fnrst_lost_valid) begin
        fnrst_pulses++;
        fnrst_seen = mon_fnrst_lost_count;
      end
    end

    // idle: nothing open, no handshake in the last two cycles, no output busy
    want_idle = (model_open == 0) && (last_hs <= cyc - 2) && !hs_any.exists(cyc) &&
        !hs_any.exists(cyc - 1) && !(hs_out.exists(h) && dbg_out_live);
    foreach (held[i]) if (held[i].done_cycle < 0 || held[i].done_cycle > h) want_idle = 0;
    if (fn_rst_n && mon_idle != want_idle)
      fail($sformatf("mon_idle expected %0d seen %0d", want_idle, mon_idle));
    expect_q.delete(h);
    hs_any.delete(h - 8);
    hs_out.delete(h - 8);
  endtask

  // --------------------------------------------------------------------------
  // Port driver: decides this cycle's handshakes, then drives them

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  int traced_done_cycle = -1;  // last cycle with a traced completion

  // next command of one channel, taken in cycle c when it is due and the master has room
  function automatic Txn take_command(bit write, int c);
    Txn t;
    if (write ? aw_q.size() == 0 : ar_q.size() == 0) return null;
    t = write ? aw_q[0] : ar_q[0];
    if (t.issue_at > c || outstanding >= out_limit || !chance(p_cmd)) return null;
    if (write) void'(aw_q.pop_front());
    else void'(ar_q.pop_front());
    t.cmd_cycle = c;
    t.issue_time = time_hist[c];
    outstanding++;
    if (write) wr_open[t.id].push_back(t);
    else rd_open[t.id].push_back(t);
    return t;
  endfunction

  // pins of one command channel
  task automatic drive_command(Txn t, output logic valid, output logic ready, output logic [5:0] id,
                               output logic [31:0] addr, output logic [7:0] len,
                               output logic [2:0] size, output logic [1:0] burst,
                               output logic [2:0] prot);
    {valid, ready} = (t != null) ? 2'b11 : 2'($urandom_range(0, 2));
    id = (t != null) ? t.id : 6'($urandom);
    addr = (t != null) ? t.addr : $urandom;
    len = (t != null) ? t.len : 8'($urandom);
    size = (t != null) ? t.size : 3'($urandom);
    burst = (t != null) ? t.burst : 2'($urandom);
    prot = (t != null) ? t.prot : 3'($urandom);
  endtask

  task automatic drive_cycle(int c);
    Txn aw_t = null, ar_t = null, w_t = null, b_t = null, r_t = null;
    int w_n = 0, r_n = 0;
    int ids[$];
    int early_beats = 0, early_bursts = 0;

    // commands use the count from before this cycle's responses
    aw_t = take_command(1'b1, c);
    ar_t = take_command(1'b0, c);

    // W follows AW order and may lead it within the allowed window
    foreach (w_q[i]) begin
      if (w_q[i].cmd_cycle >= 0) continue;
      early_beats += w_q[i].w_sent;
      if (w_q[i].w_sent != 0) early_bursts++;
    end
    if (w_q.size() != 0 && chance(p_w)) begin
      Txn t = w_q[0];
      bit ok = (t.cmd_cycle >= 0);
      if (!ok) ok = (early_beats < lead_beats) && (t.w_sent != 0 || early_bursts < lead_bursts);
      if (ok) begin
        w_t = t;
        w_n = t.w_sent;
        t.w_sent++;
        t.w_cycles.push_back(c);
        if (w_n == t.len) begin
          t.last_w_cycle = c;
          void'(w_q.pop_front());
        end
      end
    end

    // B for the oldest write of an ID once its data is complete
    for (int i = 0; i < 64; i++)
      if (wr_open[i].size() != 0 && wr_open[i][0].cmd_cycle >= 0 && wr_open[i][0].cmd_cycle < c &&
        wr_open[i][0].last_w_cycle >= 0 && wr_open[i][0].last_w_cycle < c && wr_open[i][0].resp_at <= c)
        ids.push_back(i);
    if (ids.size() != 0 && chance(p_b)) begin
      b_t = wr_open[ids[$urandom_range(0, ids.size()-1)]].pop_front();
    end

    // R beats interleave across IDs, in order within one
    ids = {};
    for (int i = 0; i < 64; i++)
      if (rd_open[i].size() != 0 && rd_open[i][0].cmd_cycle < c && rd_open[i][0].resp_at <= c)
        ids.push_back(i);
    if (ids.size() != 0 && chance(p_r)) begin
      int k = ids[$urandom_range(0, ids.size()-1)];
      r_t = rd_open[k][0];
      r_n = r_t.r_sent;
      r_t.r_sent++;
      r_t.r_cycles.push_back(c);
      if (r_n == r_t.len) void'(rd_open[k].pop_front());
    end
    if (b_t != null) outstanding--;
    if (r_t != null && r_n == r_t.len) outstanding--;

    // pins: a handshake, or VALID and READY not both high
    drive_command(aw_t, aw_valid, aw_ready, aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_prot);
    drive_command(ar_t, ar_valid, ar_ready, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_prot);
    {w_valid, w_ready} = (w_t != null) ? 2'b11 : 2'($urandom_range(0, 2));
    w_data = (w_t != null) ? w_t.data[w_n] : {$urandom, $urandom};
    w_last = (w_t != null) ? (w_n == w_t.len) : 1'($urandom);
    {b_valid, b_ready} = (b_t != null) ? 2'b11 : 2'($urandom_range(0, 2));
    b_id = (b_t != null) ? b_t.id : 6'($urandom);
    b_resp = (b_t != null) ? b_t.bresp : 2'($urandom);
    {r_valid, r_ready} = (r_t != null) ? 2'b11 : 2'($urandom_range(0, 2));
    r_id = (r_t != null) ? r_t.id : 6'($urandom);
    r_data = (r_t != null) ? r_t.data[r_n] : {$urandom, $urandom};
    r_resp = (r_t != null) ? r_t.rresp[r_n] : 2'($urandom);
    r_last = (r_t != null) ? (r_n == r_t.len) : 1'($urandom);

    model_cycle(c, aw_t, ar_t, w_t, w_n, b_t, r_t, r_n);
    if ((b_t != null && b_t.tracked && b_t.traced_cycle >= 0) ||
        (r_t != null && r_n == r_t.len && r_t.tracked && r_t.traced_cycle >= 0))
      traced_done_cycle = c;
  endtask

  task automatic drive_idle();
    {aw_valid, aw_ready} = 2'b00;
    {w_valid, w_ready}   = 2'b00;
    {b_valid, b_ready}   = 2'b00;
    {ar_valid, ar_ready} = 2'b00;
    {r_valid, r_ready}   = 2'b00;
  endtask

  // random traffic generation, a few transactions ahead
  task automatic gen_traffic(int c);
    if (!gen_on || c > gen_until) return;
    while (aw_q.size() + ar_q.size() < 6) begin
      Txn t = new_txn(chance(p_write));
      t.resp_at = c + $urandom_range(0, resp_delay_max);
      queue_txn(t);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main loop

  bit run_on = 1'b0;
  bit issue_watch = 1'b0;

  always @(negedge clk) begin
    if (run_on) begin
      int c;
      c = cyc + 1;  // cycle whose handshakes are driven now
      if (issue_watch) watch_issue();
      check_outputs();
      ni_negedge();
      time_hist[c] = ts_time;
      time_hist.delete(c - 400000);
      // enables of cycle c
      if (toggle_enables && chance(2)) dbg_en = ~dbg_en;
      if (toggle_enables && chance(2)) sec_dbg_en = ~sec_dbg_en;
      dbg_hist[c] = dbg_en;
      sec_hist[c] = sec_dbg_en;
      dbg_hist.delete(c - 400000);
      if (!fn_gate_q || ni_hold) begin
        drive_idle();
        prune(c);
      end else begin
        gen_traffic(c);
        drive_cycle(c);
      end
    end
  end

  task automatic random_filters(bit broad);
    for (int f = 0; f < F; f++) begin
      bit [31:0] a = addr_base + $urandom_range(0, addr_span - 1);
      f_en[f] = broad ? 1 : chance(90);
      f_addr_en[f] = chance(60);
      f_data_en[f] = chance(50);
      f_id_en[f] = chance(30);
      f_dir_en[f] = chance(30);
      f_prot_en[f] = chance(25);
      f_dir[f] = 1'($urandom);
      f_trace[f] = broad ? 1 : chance(60);
      f_prot_val[f] = 3'($urandom);
      f_prot_mask[f] = 3'($urandom);
      f_id_val[f] = 6'($urandom);
      f_id_mask[f] = 6'($urandom) & 6'h03;
      f_lo[f] = a;
      f_hi[f] = a + $urandom_range(0, chance(50) ? 64 : 4096);
      if (chance(5)) f_hi[f] = a - 1;  // empty range
      if (chance(10)) begin
        f_lo[f] = 0;
        f_hi[f] = 32'hFFFF_FFFF;
      end
      f_dval[f]  = {$urandom, $urandom};
      f_dmask[f] = 64'(1) << $urandom_range(0, 63);
      if (chance(50)) f_dmask[f] |= 64'(1) << $urandom_range(0, 63);
      if (chance(10)) f_dmask[f] = 0;
    end
    pack_filters();
  endtask

  task automatic wait_drained();
    while (model_open != 0 || aw_q.size() != 0 || ar_q.size() != 0 || w_q.size() != 0) begin
      @(posedge clk);
      if (cyc > WATCHDOG) fail("watchdog: traffic did not drain");
    end
    repeat (12) @(posedge clk);
    if (!mon_idle) fail("monitor not idle after the port drained");
  endtask

  // run until the generator stops and everything has drained
  task automatic run_until_drained(int traffic_cycles);
    gen_on = 1;
    gen_until = cyc + traffic_cycles;
    while (cyc < gen_until) @(posedge clk);
    wait_drained();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Directed helpers

  function automatic Txn make(bit write, bit [5:0] id, bit [31:0] addr, int len, int size,
                              bit [1:0] burst, int issue_at, int resp_at);
    Txn t = new();
    t.uid = uid_next++;
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.len = 8'(len);
    t.size = 3'(size);
    t.burst = burst;
    t.prot = 3'b010;
    for (int i = 0; i <= len; i++) begin
      t.data.push_back({$urandom, $urandom});
      t.rresp.push_back(2'b00);
    end
    t.bresp = 2'b00;
    t.issue_at = issue_at;
    t.resp_at = resp_at;
    return t;
  endfunction

  task automatic clear_filters();
    for (int f = 0; f < F; f++) begin
      f_en[f] = 0;
      f_addr_en[f] = 0;
      f_data_en[f] = 0;
      f_id_en[f] = 0;
      f_dir_en[f] = 0;
      f_prot_en[f] = 0;
      f_dir[f] = 0;
      f_trace[f] = 0;
      f_prot_val[f] = 0;
      f_prot_mask[f] = 0;
      f_id_val[f] = 0;
      f_id_mask[f] = 0;
      f_lo[f] = 0;
      f_hi[f] = 0;
      f_dval[f] = 0;
      f_dmask[f] = 0;
    end
  endtask

  // Each helper turns its filter on and adds one condition, so a filter given both keeps both.
  task automatic data_filter(int f, bit [63:0] value, bit [63:0] mask);
    f_en[f] = 1;
    f_data_en[f] = 1;
    f_dval[f] = value;
    f_dmask[f] = mask;
  endtask

  task automatic addr_filter(int f, bit [31:0] lo, bit [31:0] hi);
    f_en[f] = 1;
    f_addr_en[f] = 1;
    f_lo[f] = lo;
    f_hi[f] = hi;
  endtask

  task automatic handshake_rates(int cmd, int w, int r, int b);
    p_cmd = cmd;
    p_w = w;
    p_r = r;
    p_b = b;
  endtask

  task automatic expect_true(bit cond, string msg);
    if (!cond) fail(msg);
  endtask

  // --------------------------------------------------------------------------
  // Tests

  task automatic test_b2b();
    Txn tw, tr;
    clear_filters();
    // data filter on a constant pattern
    data_filter(0, 64'hA5A5_0000_0000_5A5A, 64'hFFFF_0000_0000_FFFF);
    // address filter with data, middle beats only
    data_filter(1, 0, 0);
    addr_filter(1, 32'h1000_0108, 32'h1000_0110);
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    out_limit = 8;
    for (int k = 0; k < 6; k++) begin
      tw = make(1, 6'(k), 32'h1000_0100, 7, 3, ND_BURST_INCR, 0, 0);
      tr = make(0, 6'(k), 32'h1000_0100, 7, 3, ND_BURST_INCR, 0, 0);
      foreach (tw.data[i]) tw.data[i] = 64'hA5A5_1234_5678_5A5A;
      foreach (tr.data[i]) tr.data[i] = 64'hA5A5_8765_4321_5A5A;
      queue_txn(tw);
      queue_txn(tr);
    end
    wait_drained();
    expect_true(total_matches[0] == 12, $sformatf(
                "filter 0 expected 12 matches, model has %0d", total_matches[0]));
    expect_true(total_matches[1] == 12, $sformatf(
                "filter 1 expected 12 matches, model has %0d", total_matches[1]));
  endtask

  task automatic test_single_read();
    Txn t;
    clear_filters();
    data_filter(0, 64'h0000_0000_CAFE_F00D, 64'h0000_0000_FFFF_FFFF);
    f_trace[0] = 1;
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    for (int k = 0; k < 20; k++) begin
      t = make(0, 6'(k % 3), 32'h1000_0200 + 8 * k, 0, 3, ND_BURST_INCR, 0, 0);
      t.data[0] = (k % 2 == 0) ? 64'h1111_2222_CAFE_F00D : 64'h1111_2222_0BAD_F00D;
      queue_txn(t);
    end
    wait_drained();
    expect_true(total_matches[0] == 10, $sformatf(
                "expected 10 single-beat matches, model has %0d", total_matches[0]));
  endtask

  task automatic test_reuse();
    Txn t;
    clear_filters();
    data_filter(0, 64'h1, 64'h1);
    addr_filter(1, 32'h1000_0000, 32'h1000_0FFF);
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    out_limit = 1;
    for (int k = 0; k < 40; k++) begin
      t = make(k % 2, 6'(k % 4), 32'h1000_0000 + 16 * k, k % 3, 3, ND_BURST_INCR, 0, 0);
      foreach (t.data[i]) t.data[i] = {63'($urandom), 1'(k % 4 == 1)};
      queue_txn(t);
    end
    wait_drained();
    expect_true(total_matches[1] == 40, "address filter should match every transaction");
  endtask

  task automatic test_full32();
    handshake_rates(100, 100, 80, 80);
    out_limit = 32;
    resp_delay_max = 2;
    max_len = 2;
    long_pct = 0;
    id_range = 64;
    random_filters(1);
    run_until_drained(4000);
    expect_true(model_untracked == 0, "model saw untracked commands at 32 outstanding");
    expect_true(model_tracked_done > 1000, "too few transactions");
  endtask

  task automatic test_overflow();
    p_cmd = 100;
    p_r = 40;
    p_b = 40;
    out_limit = 70;
    resp_delay_max = 60;
    id_range = 4;
    random_filters(1);
    run_until_drained(6000);
    expect_true(model_untracked > 50, "no overflow happened");
    expect_true(model_tracked_done > 200, "tracking did not resume");
  endtask

  // reads on IDs 10 and up that fill all but one table entry, the first answered early
  task automatic queue_fillers(int issue_at, int first_resp_at, int resp_at);
    for (int k = 0; k < ENTRIES - 1; k++) begin
      queue_txn(make(0, 6'(10 + k), 32'h1000_1000 + 64 * k, 0, 3, ND_BURST_INCR, issue_at,
                     (k == 0) ? first_resp_at : resp_at));
    end
  endtask

  task automatic test_id_reuse();
    Txn a, b, cc, aw, bw, cw;
    clear_filters();
    f_en[0] = 1;
    f_trace[0] = 1;
    f_id_en[0] = 1;
    f_id_val[0] = 6'd5;
    f_id_mask[0] = 6'h3F;
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    out_limit = 100;
    // reads: A tracked, 37 fillers fill the table, B untracked, one filler
    // frees an entry, C tracked; A, B and C answer in order
    a = make(0, 6'd5, 32'h1000_0000, 1, 3, ND_BURST_INCR, 10, 200);
    queue_txn(a);
    queue_fillers(11, 120, 400);
    b = make(0, 6'd5, 32'h1000_2000, 2, 3, ND_BURST_INCR, 100, 200);
    queue_txn(b);
    cc = make(0, 6'd5, 32'h1000_3000, 0, 3, ND_BURST_INCR, 140, 200);
    queue_txn(cc);
    wait_drained();
    // writes: the same with AW and W order, W data after all three AWs
    p_w = 0;
    aw  = make(1, 6'd5, 32'h1000_0400, 1, 3, ND_BURST_INCR, 0, cyc + 200);
    queue_txn(aw);
    queue_fillers(0, cyc + 80, cyc + 300);
    bw = make(1, 6'd5, 32'h1000_2400, 2, 3, ND_BURST_INCR, cyc + 60, cyc + 200);
    cw = make(1, 6'd5, 32'h1000_3400, 0, 3, ND_BURST_INCR, cyc + 120, cyc + 200);
    queue_txn(bw);
    queue_txn(cw);
    wait_cycles(130);
    p_w = 100;
    wait_drained();
    expect_true(a.tracked && !b.tracked && cc.tracked,
                "read scenario A tracked, B untracked, C tracked not reached");
    expect_true(aw.tracked && !bw.tracked && cw.tracked,
                "write scenario A tracked, B untracked, C tracked not reached");
  endtask

  task automatic test_wlead256();
    Txn t, r;
    clear_filters();
    // data filter hitting beat 200 only, inside the address range
    data_filter(0, 64'hDEAD_BEEF_0000_0000, 64'hFFFF_FFFF_0000_0000);
    addr_filter(0, 32'h1000_0000 + 8 * 190, 32'h1000_0000 + 8 * 210);
    f_trace[0] = 1;
    // same data, address range that excludes beat 200
    data_filter(1, f_dval[0], f_dmask[0]);
    addr_filter(1, 32'h1000_0000, 32'h1000_0000 + 8 * 199);
    // address only
    addr_filter(2, 32'h1000_07F8, 32'h1000_07F8);
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    lead_beats = 256;
    lead_bursts = 1;
    t = make(1, 6'd1, 32'h1000_0000, 255, 3, ND_BURST_INCR, 300, 0);
    foreach (t.data[i]) t.data[i] = 64'h0123_4567_89AB_CDEF;
    t.data[200] = 64'hDEAD_BEEF_1234_5678;
    queue_txn(t);
    r = make(0, 6'd1, 32'h1000_0000, 255, 3, ND_BURST_INCR, 0, 0);
    foreach (r.data[i]) r.data[i] = 64'h0123_4567_89AB_CDEF;
    r.data[200] = 64'hDEAD_BEEF_1234_5678;
    queue_txn(r);
    wait_drained();
    expect_true(t.e_count == 256 && t.tracked, "write data did not fully lead its address");
    expect_true(
        total_matches[0] == 2 && total_matches[1] == 0 && total_matches[2] == 2, $sformatf(
        "unexpected model matches %0d %0d %0d", total_matches[0], total_matches[1], total_matches[2]
        ));
  endtask

  // Functional reset pulse. The fall comes early in a cycle, so the gates are
  // closed at the next edge, or with gate_late just after that edge's
  // handshakes are driven, so they are still taken. With at_done the fall
  // waits for a traced completion, which is then the last handshake before
  // edge 0, or with gate_late the one at edge 0. The lost count the model
  // expects for this reset is returned.
  task automatic fn_reset_pulse(bit gate_late, bit late, bit at_done, output int model_lost);
    int c;
    if (at_done) begin
      do begin
        @(negedge clk);
        #1;
        if (cyc > WATCHDOG) fail("watchdog: no traced completion");
      end while (traced_done_cycle != cyc + 1);
      if (!gate_late) @(posedge clk);
    end else if (gate_late) @(negedge clk);
    else @(posedge clk);
    #1;
    c = cyc + 1;
    sync_late = late;
    fn_rst_n = 0;
    model_fn_reset(c, late);
    model_lost = expect_q.exists(c + int'(late)) ? expect_q[c+int'(late)].fnrst : 0;
    @(posedge clk);
    #1;
    sync_late = 0;
    wait_cycles(5);
    @(negedge clk);
    #1;
    fn_rst_n = 1;
  endtask

  // one reset, with the lost count reported once exactly when the model has one
  task automatic fn_reset_check(string round, bit gate_late, bit late, bit at_done,
                                output int model_lost);
    int pulses_before = fnrst_pulses;
    fnrst_seen = -1;
    fn_reset_pulse(gate_late, late, at_done, model_lost);
    wait_cycles(8);
    if (model_lost == 0 && fnrst_pulses != pulses_before)
      fail($sformatf(
           "%s: lost count expected no report seen %0d reports, last count %0d",
           round,
           fnrst_pulses - pulses_before,
           fnrst_seen
           ));
    if (model_lost != 0 && (fnrst_pulses != pulses_before + 1 || fnrst_seen != model_lost))
      fail($sformatf(
           "%s: lost count expected one report of %0d seen %0d reports, last count %0d",
           round,
           model_lost,
           fnrst_pulses - pulses_before,
           fnrst_seen
           ));
  endtask

  // Resets in mid-traffic, twice for each way the fall can resolve at edge 0,
  // once at a random cycle and once next to a traced completion.
  task automatic test_fnrst();
    int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int lost;
    p_cmd = 80;
    out_limit = 30;
    resp_delay_max = 40;
    id_range = 16;
    random_filters(1);
    for (int f = 0; f < F; f++) begin
      f_data_en[f] = (f == 3);
      f_dmask[f]   = 0;
      f_addr_en[f] = 0;
      f_id_en[f]   = 0;
      f_dir_en[f]  = 0;
      f_prot_en[f] = 0;
    end
    pack_filters();
    order.shuffle();
    gen_on = 1;
    gen_until = 1000000;
    foreach (order[i]) begin
      string round = $sformatf("gate %s, clocked net %s%s", order[i][0] ? "late" : "on time",
                               order[i][1] ? "late" : "on time", order[i][2] ? ", at a completion" : "");
      wait_cycles($urandom_range(300, 500));
      fn_reset_check(round, order[i][0], order[i][1], order[i][2], lost);
      expect_true(lost > 0, $sformatf("%s: no traced transaction was open at the reset", round));
    end
    wait_cycles(400);
    gen_until = cyc;
    wait_drained();
    expect_true(fnrst_pulses == 8, $sformatf("lost count reported %0d times", fnrst_pulses));
  endtask

  // Functional reset with open transactions of which only some matched a
  // filter with TRACE_EN. The expected loss count is the number of open,
  // tracked transactions built to hit a traced filter, counted here as the
  // traffic is made up and cross-checked against the model.

  localparam bit [31:0] TRACED_BASE = 32'h3000_0000;
  localparam bit [31:0] PLAIN_BASE = 32'h1000_0000;
  localparam bit [5:0] TRACED_ID = 6'd63;

  int ut_slot = 0;

  // open transaction, traced through the address range or the ID filter
  task automatic ut_open(bit write, bit traced, bit by_id, output Txn t);
    bit [31:0] base = (traced && !by_id) ? TRACED_BASE : PLAIN_BASE;
    bit [ 5:0] id = (traced && by_id) ? TRACED_ID : 6'($urandom_range(0, 15));
    t = make(write, id, base + 64 * ut_slot, $urandom_range(0, 7), 3, ND_BURST_INCR, 0, WATCHDOG);
    ut_slot++;
    queue_txn(t);
  endtask

  task automatic ut_settle(Txn closing[$]);
    bit busy = 1;
    while (busy) begin
      @(posedge clk);
      if (cyc > WATCHDOG) fail("watchdog: commands did not settle");
      busy = (aw_q.size() != 0) || (ar_q.size() != 0) || (w_q.size() != 0);
      foreach (closing[i]) if (closing[i].done_cycle < 0) busy = 1;
    end
    wait_cycles(8);
  endtask

  task automatic ut_reset_check(string round, int want);
    int model_lost;
    fn_reset_check(round, 1'($urandom), 1'($urandom), 1'b0, model_lost);
    if (model_lost != want)
      fail($sformatf(
           "%s: model counts %0d lost, traffic was built with %0d", round, model_lost, want));
  endtask

  task automatic test_fnrst_untraced();
    Txn t;
    Txn closing[$];
    Txn tracked_traced[$];
    Txn late[$];
    int want;
    int reads, writes;

    clear_filters();
    // traced, address range that only TRACED_BASE traffic hits
    addr_filter(0, TRACED_BASE, TRACED_BASE + 32'hFFFF);
    f_trace[0] = 1;
    // untraced, every transaction
    f_en[1] = 1;
    // untraced, the plain traffic
    addr_filter(2, PLAIN_BASE, PLAIN_BASE + 32'hFFFF);
    // traced, one ID only
    f_en[3] = 1;
    f_id_en[3] = 1;
    f_id_val[3] = TRACED_ID;
    f_id_mask[3] = 6'h3F;
    f_trace[3] = 1;
    pack_filters();
    handshake_rates(100, 100, 100, 100);
    out_limit = 200;

    // reads and writes open that match untraced filters only
    reads = $urandom_range(3, 10);
    writes = $urandom_range(2, 8);
    for (int n = 0; n < reads + writes; n++) ut_open(n >= reads, 0, 0, t);
    ut_settle(closing);
    ut_reset_check("untraced only", 0);

    // a mix, with some traced ones completing before the reset
    want = 0;
    for (int n = 0; n < 3; n++) begin
      t = make(n == 2, 6'(40 + n), TRACED_BASE + 64 * ut_slot, n, 3, ND_BURST_INCR, 0, 0);
      ut_slot++;
      queue_txn(t);
      closing.push_back(t);
    end
    for (int n = 0; n < 16; n++) begin
      bit traced = chance(50);
      bit by_id = traced && chance(30);
      ut_open(chance(40), traced, by_id, t);
      if (traced) want++;
    end
    ut_settle(closing);
    ut_reset_check("mixed", want);
    closing = {};

    // table full of untraced reads, traced reads beyond it untracked
    want = $urandom_range(1, 6);
    for (int n = 0; n < want; n++) begin
      ut_open(0, 1, chance(30), t);
      tracked_traced.push_back(t);
    end
    for (int n = want; n < ENTRIES; n++) ut_open(0, 0, 0, t);
    for (int n = 0; n < 4; n++) begin
      ut_open(0, 1, n % 2 == 1, t);
      late.push_back(t);
    end
    ut_settle(closing);
    foreach (tracked_traced[i])
      expect_true(tracked_traced[i].tracked, "a traced read inside the table was not tracked");
    foreach (late[i])
      expect_true(!late[i].tracked, "a traced read past the full table was tracked");
    ut_reset_check("table full", want);

    // traffic is accepted again afterwards
    for (int n = 0; n < 4; n++) begin
      t = make(n % 2, 6'(n), PLAIN_BASE + 64 * n, 1, 3, ND_BURST_INCR, 0, 0);
      queue_txn(t);
    end
    wait_drained();
  endtask

  task automatic test_dbgrst();
    int done_before;
    p_cmd = 80;
    out_limit = 40;
    resp_delay_max = 30;
    id_range = 8;
    lead_beats = 20;
    lead_bursts = 2;
    random_filters(1);
    gen_on = 1;
    gen_until = 1000000;
    wait_cycles(500);
    @(negedge clk);
    #1;
    dbg_rst_n = 0;
    note_dbg_fall(1'b0);
    wait_cycles(10);
    @(negedge clk);
    #1;
    dbg_rst_n = 1;
    note_dbg_release();
    done_before = model_tracked_done;
    wait_cycles(800);
    gen_until = cyc;
    wait_drained();
    expect_true(model_tracked_done > done_before + 100, "too little traffic after the debug reset");
  endtask

  // Debug resets around command handshakes. Each reset has an AW and an AR
  // handshake in every cycle from -4 to L+4, all still open at the release,
  // and debug is enabled again after the release as software would do it.
  // The filters stay programmed through the reset, so the matches taken
  // before it are known. A command up to cycle L+1 is old and must complete
  // untracked, with the clocked net late or not. For the others the ISSUE and
  // DONE fields of every completion seen are checked against the time the
  // reset rules give, not the bench's own time source, and that source is
  // checked against the same rule.

  localparam int DR_FIRST = -4;
  localparam int DR_LAST = 4;
  localparam int DR_RESETS = 8;

  bit dr_on = 1'b0;
  int dr_from;
  int dr_edge0;
  int dr_hold;
  bit dr_late;
  int dr_origin;
  int dr_enable;
  Txn dr_txns[$];
  int dr_seen[int];
  int dr_checked[2][DR_LAST-DR_FIRST+1];

  // Bench cycles count the edge that ends them, reset cycles the edge that
  // starts them, so the handshake taken at edge 0 is in cycle -1.
  function automatic int dr_cycle(int c);
    return c - dr_edge0 - 1;
  endfunction

  function automatic bit [T-1:0] dr_running(int c);
    return T'(c - dr_origin);
  endfunction

  function automatic bit [T-1:0] dr_time(int c);
    int k = dr_cycle(c);
    if (k < (dr_late ? 2 : 1)) return dr_running(c);
    if (k <= dr_hold + 2) return '0;
    return T'(k - dr_hold - 2);
  endfunction

  function automatic bit dr_enabled(int c);
    return (dr_cycle(c) < (dr_late ? 2 : 1)) || (c >= dr_enable);
  endfunction

  function automatic string dr_round();
    if (dr_late) return $sformatf("L=%0d, clocked net late", dr_hold);
    return $sformatf("L=%0d, clocked net on time", dr_hold);
  endfunction

  // inside the reset only the running time and 0 are possible
  function automatic string dr_kind(bit [T-1:0] value, int c);
    if (dr_cycle(c) > dr_hold + 2) return "";
    if (value == dr_running(c)) return " (the running time)";
    if (value == 0) return " (0)";
    return $sformatf(" (neither the running time %0d nor 0)", dr_running(c));
  endfunction

  function automatic bit [ND_CPL_W-1:0] untracked_fields();
    bit [ND_CPL_W-1:0] keep = '0;
    keep[ND_CPL_WRITE] = 1'b1;
    keep[ND_CPL_ID_LSB+:6] = '1;
    keep[ND_CPL_RESP_LSB+:2] = '1;
    return keep;
  endfunction

  // completion of the command taken in reset cycle k
  function automatic void dr_note_seen(Txn t, int k);
    dr_seen[t.uid] = dr_seen.exists(t.uid) ? dr_seen[t.uid] + 1 : 1;
    if (k >= DR_FIRST && k <= DR_LAST) dr_checked[t.write][k-DR_FIRST]++;
  endfunction

  task automatic watch_completion(bit write, bit [ND_CPL_W-1:0] cpl, int h);
    bit [T-1:0] issue = cpl[ND_CPL_ISSUE_LSB+:T];
    bit [T-1:0] done = cpl[ND_CPL_DONE_LSB+:T];
    foreach (dr_txns[i]) begin
      Txn t = dr_txns[i];
      int k = dr_cycle(t.cmd_cycle);
      if (t.write != write || t.id != cpl[ND_CPL_ID_LSB+:6] || t.done_cycle != h) continue;

      if (k <= dr_hold + 1) begin
        if (cpl[ND_CPL_TRACKED] || (cpl & ~untracked_fields()) != '0)
          fail($sformatf(
               "%s handshake in cycle %0d of a debug reset (%s) is old: completion expected untracked with only WRITE, ID and RESP, seen %h",
               write ? "AW" : "AR",
               k,
               dr_round(),
               cpl
               ));
        dr_note_seen(t, k);
        return;
      end

      // an untracked bundle of a new command is left to the model compare
      if (!cpl[ND_CPL_TRACKED]) return;
      if (issue != dr_time(t.cmd_cycle))
        fail($sformatf(
             "%s handshake in cycle %0d of a debug reset (%s): ISSUE expected %0d seen %0d%s",
             write ? "AW" : "AR",
             k,
             dr_round(),
             dr_time(t.cmd_cycle),
             issue,
             dr_kind(issue, t.cmd_cycle)
             ));
      // filter 0 has no condition, so only dbg_en at the command decides it
      if (cpl[ND_CPL_MATCH_LSB] != dr_enabled(t.cmd_cycle))
        fail($sformatf(
             "%s handshake in cycle %0d of a debug reset (%s): filter 0 match expected %0d seen %0d",
             write ? "AW" : "AR",
             k,
             dr_round(),
             dr_enabled(t.cmd_cycle),
             cpl[ND_CPL_MATCH_LSB]
             ));
      if (done != dr_time(h))
        fail($sformatf(
             "%s completion in cycle %0d of a debug reset (%s): DONE expected %0d seen %0d",
             write ? "B" : "R",
             dr_cycle(h),
             dr_round(),
             dr_time(h),
             done
             ));
      dr_note_seen(t, k);
      return;
    end
  endtask

  // Runs at every falling edge before the model compare. The time base and
  // the enables of the cycle that has just ended are checked first, so a
  // fault of the bench is never reported as one of the monitor.
  task automatic watch_issue();
    int h = cyc - 2;
    int k = dr_cycle(cyc);
    if (!dr_on || cyc < dr_from) return;
    if (time_hist[cyc] != dr_time(cyc))
      fail($sformatf(
           "bench time base in cycle %0d of a debug reset (%s) expected %0d seen %0d",
           k,
           dr_round(),
           dr_time(cyc),
           time_hist[cyc]
           ));
    if (dbg_hist[cyc] != dr_enabled(cyc))
      fail($sformatf(
           "bench dbg_en in cycle %0d of a debug reset (%s) expected %0d seen %0d",
           k,
           dr_round(),
           dr_enabled(cyc),
           dbg_hist[cyc]
           ));
    if (!dbg_out_live) return;
    if (mon_cplw_valid) watch_completion(1'b1, mon_cplw, h);
    if (mon_cplr_valid) watch_completion(1'b0, mon_cplr, h);
  endtask


  // reset and enable cycles, and the running time before the reset
  task automatic dr_plan(int hold, bit late);
    dr_edge0 = cyc + $urandom_range(20, 40) + 1;
    dr_hold = hold;
    dr_late = late;
    dr_origin = cyc - int'(time_hist[cyc]);
    dr_enable = dr_edge0 + 1 + hold + 3 + $urandom_range(0, 12);
    dr_from = cyc;
    dr_seen.delete();
    dr_txns = {};
    dr_on = 1;
  endtask

  // One command per slot and direction, writes on IDs from 0 and reads from 32.
  // A mark other than 0 draws the data beats again with the mark's bits set.
  task automatic dr_command(bit write, int slot, int len, int at, int resp_at, bit [63:0] mark);
    Txn t = make(write, 6'(write ? slot : 32 + slot), 32'h1000_0000 + 64 * (2 * slot + write), len,
                 3, ND_BURST_INCR, at, resp_at);
    if (mark != 0) foreach (t.data[n]) t.data[n] = mark | 64'($urandom);
    if (chance(30)) t.prot[1] = 1'b0;
    queue_txn(t);
    dr_txns.push_back(t);
  endtask

  // planned command taken on time and given a table entry
  task automatic dr_check_command(Txn t, output int k, output int seen);
    k = dr_cycle(t.issue_at);
    seen = dr_seen.exists(t.uid) ? dr_seen[t.uid] : 0;
    if (t.cmd_cycle != t.issue_at)
      fail($sformatf("%s planned for cycle %0d of a debug reset (%s) came in cycle %0d",
                     t.write ? "AW" : "AR", k, dr_round(), dr_cycle(t.cmd_cycle)));
    if (!t.tracked)
      fail($sformatf("%s in cycle %0d of a debug reset (%s) found no table entry",
                     t.write ? "AW" : "AR", k, dr_round()));
  endtask

  // A debug reset that falls in cycle -1 and whose input is high again at
  // edge L, then debug enabled again in cycle dr_enable.
  task automatic dr_reset_and_enable();
    do @(negedge clk); while (cyc != dr_edge0 - 1);
    #1;
    dbg_sync_late = dr_late;
    dbg_rst_n = 0;
    note_dbg_fall(dr_late);
    @(posedge clk);
    #1;
    dbg_sync_late = 0;
    do @(negedge clk); while (cyc != dr_edge0 + dr_hold - 1);
    #1;
    dbg_rst_n = 1;
    note_dbg_release();
    do begin
      @(posedge clk);
      #1;
    end while (cyc != dr_enable - 1);
    dbg_en = 1;
    sec_dbg_en = 1;
  endtask

  // half of the resets with the clocked net late, in random order
  task automatic half_late(int resets, output int late_order[$]);
    for (int i = 0; i < resets; i++) late_order.push_back(i % 2);
    late_order.shuffle();
  endtask

  // one round per entry of late_order, L of at least 3 for dbg_reset_open
  task automatic dbg_reset_rounds(int late_order[$], bit open_rounds);
    handshake_rates(100, 100, 100, 100);
    out_limit = 64;
    enables_follow_reset = 1;
    issue_watch = 1;
    foreach (late_order[i]) begin
      wait_cycles($urandom_range(5, 30));
      if (open_rounds) dbg_reset_open_round($urandom_range(3, 6), late_order[i]);
      else dbgrst_issue_round($urandom_range(1, 6), late_order[i]);
    end
  endtask

  task automatic dbgrst_issue_round(int hold, bit late);
    int slot = 0;
    Txn t;

    dr_plan(hold, late);

    // one AW and one AR in every cycle from -4 to L+4
    for (int k = DR_FIRST; k <= hold + 4; k++) begin
      int at = dr_edge0 + 1 + k;
      for (int write = 1; write >= 0; write--) begin
        int resp = dr_enable + $urandom_range(1, 24);
        if (k > DR_LAST && at + 1 < dr_enable && chance(40))
          resp = $urandom_range(at + 1, dr_enable - 1);
        dr_command(write, slot, $urandom_range(0, 3), at, resp, 64'd0);
      end
      slot++;
    end

    // fall in cycle -1, input high again at edge L, DBG_CTRL written again
    dr_reset_and_enable();
    wait_drained();

    foreach (dr_txns[i]) begin
      int k;
      int seen;
      t = dr_txns[i];
      dr_check_command(t, k, seen);
      if (seen != int'(dbg_hist[t.done_cycle]))
        fail($sformatf(
             "%s from cycle %0d of a debug reset (%s) done in cycle %0d with dbg_en %0d: %0d completions seen",
             t.write ? "AW" : "AR",
             k,
             dr_round(),
             dr_cycle(t.done_cycle),
             dbg_hist[t.done_cycle],
             seen
             ));
    end
    dr_on = 0;
  endtask

  task automatic test_dbgrst_issue();
    int late_order[$];
    half_late(DR_RESETS, late_order);

    // every command, part of the addresses, some data beats, a quarter of the IDs
    clear_filters();
    f_en[0] = 1;
    f_trace[0] = 1;
    addr_filter(1, 32'h1000_0000, 32'h1000_0000 + 64 * 20);
    data_filter(2, {$urandom, $urandom}, 64'(1) << $urandom_range(0, 63));
    f_trace[2] = 1;
    f_en[3] = 1;
    f_id_en[3] = 1;
    f_id_val[3] = 6'($urandom);
    f_id_mask[3] = 6'h03;
    pack_filters();
    dbg_reset_rounds(late_order, 1'b0);

    // every offset seen once per reset in both directions
    for (int write = 0; write < 2; write++)
    for (int k = DR_FIRST; k <= DR_LAST; k++)
    if (dr_checked[write][k-DR_FIRST] != DR_RESETS)
      fail($sformatf(
           "ISSUE of an %s in cycle %0d checked %0d times over %0d resets",
           write ? "AW" : "AR",
           k,
           dr_checked[write][k-DR_FIRST],
           DR_RESETS
           ));
  endtask

  // Reads and writes open across a debug reset, with their commands in cycles
  // -3 to 3, L+1 (the last old one) and L+2 (the first new one) of the reset.
  // Their responses and W data wait until debug is enabled again, and every
  // data beat carries a pattern that filters 1 to 3 take, so a beat of an old
  // transaction that was still judged would show in the match counts. L is at
  // least 3, so cycles L+1 and L+2 come after the others.

  localparam int DO_FIRST = -3;
  localparam int DO_LAST = 3;
  localparam int DO_OFFSETS = DO_LAST - DO_FIRST + 3;
  localparam int DO_RESETS = 8;
  localparam bit [63:0] DO_MARK = 64'hD0D0_0000_0000_0000;
  localparam bit [63:0] DO_MARK_MASK = 64'hFFFF_0000_0000_0000;

  int do_checked[2][DO_OFFSETS];
  int do_old = 0;
  int do_new = 0;

  task automatic dbg_reset_open_round(int hold, bit late);
    int offsets[$];
    int hits_before = old_beat_hits;
    Txn t;

    dr_plan(hold, late);

    // one AW and one AR in each chosen cycle, answered after the enable
    for (int k = DO_FIRST; k <= DO_LAST; k++) offsets.push_back(k);
    offsets.push_back(hold + 1);
    offsets.push_back(hold + 2);
    foreach (offsets[slot]) begin
      int at = dr_edge0 + 1 + offsets[slot];
      for (int write = 1; write >= 0; write--) begin
        dr_command(write, slot, $urandom_range(1, 3), at, dr_enable + $urandom_range(1, 24),
                   DO_MARK);
      end
    end
    p_w = 0;

    // fall in cycle -1, input high again at edge L, debug enabled again before the data and the responses
    dr_reset_and_enable();
    p_w = 100;
    wait_drained();

    foreach (dr_txns[i]) begin
      int k;
      int index;
      int seen;
      t = dr_txns[i];
      dr_check_command(t, k, seen);
      index = (k > DO_LAST) ? DO_OFFSETS - 2 + k - hold - 1 : k - DO_FIRST;
      if (seen != 1)
        fail($sformatf("%s from cycle %0d of a debug reset (%s) done in cycle %0d: %0d completions seen, expected 1",
                       t.write ? "AW" : "AR", k, dr_round(), dr_cycle(t.done_cycle), seen));
      do_checked[t.write][index] += seen;
      if (k <= hold + 1) do_old += seen;
      else do_new += seen;
    end
    if (old_beat_hits == hits_before)
      fail($sformatf("no beat of an old transaction after the debug reset (%s) hit a data filter", dr_round()));
    dr_on = 0;
  endtask

  task automatic test_dbg_reset_open();
    int late_order[$];
    half_late(DO_RESETS, late_order);

    // every command, and the marked data in three ways
    clear_filters();
    f_en[0] = 1;
    f_trace[0] = 1;
    data_filter(1, DO_MARK, DO_MARK_MASK);
    f_trace[1] = 1;
    data_filter(2, DO_MARK, DO_MARK_MASK);
    addr_filter(2, 32'h1000_0000, 32'h1000_0000 + 64 * 2 * DO_OFFSETS);
    data_filter(3, DO_MARK, DO_MARK_MASK);
    f_dir_en[3] = 1;
    f_dir[3] = 1;
    f_trace[3] = 1;
    pack_filters();
    dbg_reset_rounds(late_order, 1'b1);

    for (int write = 0; write < 2; write++)
    for (int index = 0; index < DO_OFFSETS; index++)
    if (do_checked[write][index] != DO_RESETS)
      fail($sformatf(
           "%s completions from %s of a debug reset checked %0d times over %0d resets",
           write ? "write" : "read",
           index == DO_OFFSETS - 1 ? "cycle L+2" : index == DO_OFFSETS - 2 ? "cycle L+1" :
               $sformatf("cycle %0d", index + DO_FIRST),
           do_checked[write][index],
           DO_RESETS
           ));
    $display("dbg_reset_open: %0d old and %0d new completions, %0d beats of old transactions left unmatched",
             do_old, do_new, old_beat_hits);
  endtask

  task automatic test_random();
    p_cmd = $urandom_range(30, 100);
    p_w = $urandom_range(30, 100);
    p_b = $urandom_range(20, 100);
    p_r = $urandom_range(20, 100);
    out_limit = $urandom_range(4, 36);
    lead_beats = $urandom_range(0, 64);
    lead_bursts = $urandom_range(0, 3);
    resp_delay_max = $urandom_range(0, 30);
    id_range = $urandom_range(1, 64);
    random_filters(0);
    run_until_drained(8000);
  endtask

  task automatic test_random_lead();
    p_cmd = $urandom_range(20, 60);
    p_w = 100;
    out_limit = 36;
    lead_beats = $urandom_range(200, 700);
    lead_bursts = $urandom_range(3, 8);
    max_len = 64;
    long_pct = 10;
    resp_delay_max = 20;
    random_filters(0);
    run_until_drained(8000);
  endtask

  task automatic test_random_overflow();
    p_cmd = 100;
    p_w = 90;
    p_b = $urandom_range(20, 60);
    p_r = $urandom_range(20, 60);
    out_limit = $urandom_range(40, 120);
    lead_beats = $urandom_range(0, 300);
    lead_bursts = $urandom_range(0, 6);
    resp_delay_max = $urandom_range(20, 100);
    id_range = $urandom_range(1, 8);
    random_filters(1);
    run_until_drained(8000);
    expect_true(model_untracked > 0, "no overflow happened");
  endtask

  // Read-out captures under random traffic. Each phase draws its own rates: slow B
  // responses leave writes with all their data, a slow AW lets W data lead, and a high
  // limit overflows the table. Three phases end in a walk over every entry, two in a
  // functional reset.
  task automatic test_readout();
    int lost;
    int walk_at[$] = '{0, 1, 2, 3, 4, 5};
    int kinds[$] = '{0, 0, 1, 1, 2, 2};
    walk_at.shuffle();
    kinds.shuffle();
    lead_beats = 24;
    lead_bursts = 2;
    id_range = 4;
    random_filters(0);
    ni_on = 1;
    gen_on = 1;
    gen_until = 1000000;
    for (int phase = 0; phase < 6; phase++) begin
      case (kinds[phase])
        0: handshake_rates($urandom_range(40, 100), $urandom_range(70, 100), $urandom_range(40, 80), 3);
        1: handshake_rates($urandom_range(5, 20), 100, $urandom_range(30, 70), $urandom_range(30, 70));
        default: handshake_rates(100, $urandom_range(40, 100), $urandom_range(10, 40), $urandom_range(10, 40));
      endcase
      out_limit = (kinds[phase] == 2) ? $urandom_range(44, 60) : $urandom_range(8, 40);
      resp_delay_max = $urandom_range(0, 40);
      wait_cycles($urandom_range(300, 500));
      if (walk_at[phase] < 3) ni_walk();
      if (walk_at[phase] >= 4)
        fn_reset_check($sformatf("read-out phase %0d", phase), 1'($urandom), 1'($urandom), 1'b0, lost);
    end
    handshake_rates(60, 70, 60, 50);
    gen_until = cyc;
    wait_drained();
    $display("read-out: %0d captures, %0d valid entries (%0d data done, %0d with a same-ID successor), %0d index fields, %0d with early beats, %0d with untracked open, %0d W owners non-secure, %0d walks",
             ni_captures, ni_valid_entries, ni_done_entries, ni_linked_entries, ni_index_checks, ni_early_seen,
             ni_untr_seen, ni_nonsecure_seen, ni_walks);
    expect_true(ni_captures > 500 && ni_valid_entries > 100 && ni_done_entries > 10 && ni_linked_entries > 10 &&
                ni_index_checks > 50 && ni_early_seen > 5 && ni_untr_seen > 5 && ni_nonsecure_seen > 10,
                "read-out cases not all reached");
  endtask

  task automatic test_random_enables();
    toggle_enables = 1;
    secure_pct = 50;
    out_limit = 30;
    lead_beats = 32;
    lead_bursts = 2;
    random_filters(1);
    run_until_drained(8000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug_on = $test$plusargs("debug");
    void'($urandom(seed));
    process::self().srandom(seed);
    clear_filters();
    pack_filters();
    dbg_en = 1;
    sec_dbg_en = 1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #1;
    fn_rst_n = 1;
    dbg_rst_n = 1;
    run_on = 1;
    @(posedge clk);
    case (test_name)
      "b2b_beats": test_b2b();
      "single_read": test_single_read();
      "reuse": test_reuse();
      "full32": test_full32();
      "overflow": test_overflow();
      "id_reuse": test_id_reuse();
      "wlead256": test_wlead256();
      "fnrst": test_fnrst();
      "fnrst_untraced": test_fnrst_untraced();
      "dbgrst": test_dbgrst();
      "dbgrst_issue": test_dbgrst_issue();
      "dbg_reset_open": test_dbg_reset_open();
      "random": test_random();
      "random_lead": test_random_lead();
      "random_overflow": test_random_overflow();
      "random_enables": test_random_enables();
      "readout": test_readout();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) if (cyc > WATCHDOG) fail("watchdog");

endmodule
