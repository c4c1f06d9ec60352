// Unit testbench of nd_shell with random AXI master and slave models

module tb_shell;

  localparam int GRAN_BEAT = 0;
  localparam int GRAN_BURST = 1;
  localparam int GRAN_TXN = 2;
  localparam int MAX_TXN = 4096;
  localparam int NUM_IDS = 4;

  // ---------------------------------------------------------------------
  // clock, resets, control
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // raw resets, synchronized as at the top level
  logic dbg_rst_n_in;
  logic fn_rst_n_in;
  logic fn_rst_n;
  logic fn_rst_n_gate;
  logic fn_rst_n_clk;
  logic dbg_rst_n_clk;
  logic dbg_rst_n_sync;
  logic dbg_rst_n_gate;
  logic dbg_en;
  logic cfg_stop_en;
  logic [1:0] cfg_gran;
  logic rc_stop;
  logic rc_continue;
  logic rc_step;

  // upstream side, driven by the master model
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast;
  logic s_bvalid, s_bready, s_arvalid, s_arready, s_rvalid, s_rready;
  // downstream side, driven by the slave model
  logic m_awvalid, m_awready, m_wvalid, m_wready;
  logic m_bvalid, m_bready, m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;

  // payload stays on the testbench side, as in the port slice
  int aw_tag, aw_id, aw_len, w_tag, ar_tag, ar_id, ar_len, b_id, r_id;

  logic sh_stopped, sh_settled, sh_quiescent, sh_step_pending;
  logic [5:0] sh_wait;
  logic [2:0] sh_held;

  nd_rst_sync u_dbg_rst_sync (
      .clk           (clk),
      .rst_n_in      (dbg_rst_n_in),
      .rst_n_out     (dbg_rst_n_sync),
      .rst_n_gate_out(dbg_rst_n_gate),
      .rst_n_clk_out (dbg_rst_n_clk)
  );

  nd_rst_sync u_fn_rst_sync (
      .clk           (clk),
      .rst_n_in      (fn_rst_n_in),
      .rst_n_out     (fn_rst_n),
      .rst_n_gate_out(fn_rst_n_gate),
      .rst_n_clk_out (fn_rst_n_clk)
  );

  nd_shell u_dut (
      .clk(clk),
      .fn_rst_n_gate(fn_rst_n_gate),
      .fn_rst_n_clk(fn_rst_n_clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rlast(m_rlast),
      .dbg_en(dbg_en),
      .cfg_stop_en(cfg_stop_en),
      .cfg_gran(cfg_gran),
      .rc_stop(rc_stop),
      .rc_continue(rc_continue),
      .rc_step(rc_step),
      .sh_stopped(sh_stopped),
      .sh_settled(sh_settled),
      .sh_quiescent(sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .sh_wait(sh_wait),
      .sh_held(sh_held)
  );

  // Reset nets as the interface tables give them, from the raw inputs. Bit 0
  // holds the input at the last rising edge, bits 1 and 2 at the two before.
  logic [2:0] dbg_rst_seen = 3'b000;
  logic [2:0] fn_rst_seen = 3'b000;
  logic ref_dbg_rst_n, ref_dbg_rst_n_gate, ref_dbg_rst_n_clk;
  logic ref_fn_rst_n, ref_fn_rst_n_gate, ref_fn_rst_n_clk;

  always @(posedge clk) begin
    dbg_rst_seen <= {dbg_rst_seen[1:0], dbg_rst_n_in};
    fn_rst_seen <= {fn_rst_seen[1:0], fn_rst_n_in};
  end

  // pins low from the fall until cycle L, gates until cycle L+1, clocked copy in cycles 1 to L+1
  assign ref_dbg_rst_n = dbg_rst_n_in && dbg_rst_seen[0] && dbg_rst_seen[1];
  assign ref_dbg_rst_n_gate = ref_dbg_rst_n && dbg_rst_seen[2];
  assign ref_dbg_rst_n_clk = dbg_rst_seen[1] && dbg_rst_seen[2];
  assign ref_fn_rst_n = fn_rst_n_in && fn_rst_seen[0] && fn_rst_seen[1];
  assign ref_fn_rst_n_gate = ref_fn_rst_n && fn_rst_seen[2];
  assign ref_fn_rst_n_clk = fn_rst_seen[1] && fn_rst_seen[2];

  // ---------------------------------------------------------------------
  // test knobs
  bit port_noise = 0;  // every VALID and READY into the shell high, while both neighbours are in reset
  string test_name;
  int unsigned seed;
  longint cycle = 0;
  int watchdog = 200000;
  int n_writes = 200;
  int n_reads = 200;
  int max_len = 7;
  int w_lead = 1;  // writes the W channel may run ahead of raised AWs
  bit joint = 0;  // slave takes AW only with WVALID, early W only with its AW
  int slv_max_open = 15;  // writes and reads the slave holds, each
  bit slv_hold_resp = 0;  // slave sends no B and no R
  int p_aw = 50, p_w = 60, p_ar = 50, p_bready = 70, p_rready = 70;
  int p_awready = 60, p_wready = 70, p_arready = 60, p_bvalid = 50, p_rvalid = 60;

  // directed stimulus: the master raises no more than the limits (W in beats)
  // and the slave takes its READY from the directed rules below
  localparam int NO_HOLD = 1 << 30;
  bit directed = 0;
  int aw_limit = MAX_TXN;
  int w_limit = MAX_TXN * 8;
  int ar_limit = MAX_TXN;
  bit dir_aw_ready = 1'b1;
  bit dir_w_ready = 1'b1;
  bit dir_ar_ready = 1'b1;
  bit slv_aw_pair[MAX_TXN];  // AW taken only with or after its own first W beat
  int slv_w_hold[MAX_TXN];  // beats from this one on taken only with or after their own AW

  // per-component random streams
  int unsigned rng_master, rng_slave, rng_ctrl;
  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction
  function automatic bit chance_m(int percent);
    return (next_rand(rng_master) % 100) < percent;
  endfunction
  function automatic bit chance_s(int percent);
    return (next_rand(rng_slave) % 100) < percent;
  endfunction
  function automatic bit chance_c(int percent);
    return (next_rand(rng_ctrl) % 100) < percent;
  endfunction

  // failure reporting
  task automatic fail(string what);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, what);
    $fatal(1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail("watchdog expired");
  end

  // synchronizer nets against the tables, once the power-up reset has reached them
  always @(negedge clk) begin
    logic [5:0] nets, expected;
    nets = {dbg_rst_n_sync, dbg_rst_n_gate, dbg_rst_n_clk, fn_rst_n, fn_rst_n_gate, fn_rst_n_clk};
    expected = {ref_dbg_rst_n, ref_dbg_rst_n_gate, ref_dbg_rst_n_clk, ref_fn_rst_n, ref_fn_rst_n_gate,
                ref_fn_rst_n_clk};
    if (cycle > 3 && nets !== expected) begin
      fail($sformatf("reset nets (debug pin, gate, clocked, functional pin, gate, clocked) expected %b seen %b",
                     expected, nets));
    end
  end

  // ---------------------------------------------------------------------
  // master model, drives at the clock edge
  logic mst_awvalid, mst_wvalid, mst_arvalid, mst_bready, mst_rready;
  assign s_awvalid = mst_awvalid | port_noise;
  assign s_wvalid = mst_wvalid | port_noise;
  assign s_arvalid = mst_arvalid | port_noise;
  assign s_bready = mst_bready | port_noise;
  assign s_rready = mst_rready | port_noise;

  int wr_len[MAX_TXN];
  int wr_id[MAX_TXN];
  int rd_len[MAX_TXN];
  int rd_id[MAX_TXN];

  int mst_aw_next, mst_w_next, mst_w_beat, mst_ar_next, mst_w_beats;
  bit traffic_on = 0;
  bit toggle_enables = 0;

  assign aw_tag = mst_aw_next;
  assign aw_id = wr_id[mst_aw_next];
  assign aw_len = wr_len[mst_aw_next];
  assign w_tag = mst_w_next;
  assign s_wlast = (mst_w_beat == wr_len[mst_w_next]);
  assign ar_tag = mst_ar_next;
  assign ar_id = rd_id[mst_ar_next];
  assign ar_len = rd_len[mst_ar_next];

  // burst and beat counts after one W handshake
  function automatic void count_w_beat(inout int bursts, inout int beat);
    if (s_wlast) begin
      bursts++;
      beat = 0;
    end else begin
      beat++;
    end
  endfunction

  always @(posedge clk) begin
    int aw_next, w_next, w_beat, ar_next, aw_raised, w_beats;
    if (!ref_fn_rst_n) begin
      mst_awvalid <= 1'b0;
      mst_wvalid <= 1'b0;
      mst_arvalid <= 1'b0;
      mst_bready <= 1'b0;
      mst_rready <= 1'b0;
      mst_aw_next <= 0;
      mst_w_next <= 0;
      mst_w_beat <= 0;
      mst_ar_next <= 0;
      mst_w_beats <= 0;
    end else begin
      aw_next = mst_aw_next;
      w_beats = mst_w_beats;
      w_next = mst_w_next;
      w_beat = mst_w_beat;
      ar_next = mst_ar_next;

      // AW
      if (s_awvalid && s_awready) aw_next++;
      if (!(s_awvalid && !s_awready)) begin
        mst_awvalid <= traffic_on && aw_next < n_writes && aw_next < aw_limit && chance_m(p_aw);
      end
      aw_raised = aw_next + ((s_awvalid && !s_awready) ? 1 : 0);

      // W in AW order, leading the raised AWs by at most w_lead writes
      if (s_wvalid && s_wready) begin
        w_beats++;
        count_w_beat(w_next, w_beat);
      end
      if (!(s_wvalid && !s_wready)) begin
        mst_wvalid <= traffic_on && w_next < n_writes && w_next < aw_raised + w_lead
            && w_beats < w_limit && chance_m(p_w);
      end

      // AR
      if (s_arvalid && s_arready) ar_next++;
      if (!(s_arvalid && !s_arready)) begin
        mst_arvalid <= traffic_on && ar_next < n_reads && ar_next < ar_limit && chance_m(p_ar);
      end

      mst_bready <= chance_m(p_bready);
      mst_rready <= chance_m(p_rready);
      mst_aw_next <= aw_next;
      mst_w_next <= w_next;
      mst_w_beat <= w_beat;
      mst_ar_next <= ar_next;
      mst_w_beats <= w_beats;
    end
  end

  // master side completion checks, sampled mid-cycle
  int mst_b_done, mst_r_done, mst_aw_done, mst_ar_done, mst_wl_done;
  int mst_wr_state[MAX_TXN];  // bit 0 AW, bit 1 whole burst, bit 2 B
  int mst_rd_beats[MAX_TXN];
  bit mst_rd_fin[MAX_TXN];
  int r_prev_id, interleaves;

  task automatic master_clear();
    mst_b_done = 0;
    mst_r_done = 0;
    mst_aw_done = 0;
    mst_ar_done = 0;
    mst_wl_done = 0;
    r_prev_id = -1;
    for (int i = 0; i < MAX_TXN; i++) begin
      mst_wr_state[i] = 0;
      mst_rd_beats[i] = 0;
      mst_rd_fin[i] = 0;
    end
  endtask

  always @(negedge clk) begin
    if (!ref_fn_rst_n) begin
      if (mst_aw_done + mst_ar_done + mst_wl_done > 0) master_clear();
    end else begin
      if (s_awvalid && s_awready) begin
        if (aw_tag != mst_aw_done) fail("master AW order");
        mst_wr_state[mst_aw_done] |= 1;
        mst_aw_done++;
      end
      if (s_wvalid && s_wready && s_wlast) begin
        mst_wr_state[mst_wl_done] |= 2;
        mst_wl_done++;
      end
      if (s_arvalid && s_arready) mst_ar_done++;
      if (s_bvalid && s_bready) begin
        int k;
        k = -1;
        for (int i = 0; i < mst_aw_done; i++) begin
          if (k < 0 && mst_wr_state[i] == 3 && wr_id[i] == b_id) k = i;
        end
        if (k < 0) fail($sformatf("B id %0d with no write waiting", b_id));
        mst_wr_state[k] |= 4;
        mst_b_done++;
      end
      if (s_rvalid && s_rready) begin
        int k;
        k = -1;
        for (int i = 0; i < mst_ar_done; i++) begin
          if (k < 0 && !mst_rd_fin[i] && rd_id[i] == r_id) k = i;
        end
        if (k < 0) fail($sformatf("R id %0d with no read waiting", r_id));
        if (r_prev_id >= 0 && r_prev_id != r_id) interleaves++;
        r_prev_id = m_rlast ? -1 : r_id;
        mst_rd_beats[k]++;
        if (m_rlast != (mst_rd_beats[k] == rd_len[k] + 1)) begin
          fail($sformatf("read %0d rlast at beat %0d of %0d", k, mst_rd_beats[k], rd_len[k] + 1));
        end
        if (m_rlast) begin
          mst_rd_fin[k] = 1;
          mst_r_done++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // slave model, drives at the clock edge
  logic slv_awready_q, slv_wready_q, slv_arready_q, slv_bvalid_q, slv_rvalid_q;
  assign m_bvalid = slv_bvalid_q | port_noise;
  assign m_rvalid = slv_rvalid_q | port_noise;
  int slv_aw_count, slv_wl_count, slv_w_beat, slv_b_next, slv_b_tag, slv_r_index, slv_r_id;
  typedef struct {
    int id;
    int len;
    int sent;
  } read_t;
  read_t slv_reads[$];
  logic [1:0] slv_write_seen[MAX_TXN];  // bit 0 AW, bit 1 whole burst

  // Directed slave. A held AW or W beat waits only for a partner that has not
  // arrived, otherwise a legal master could hang it without any shell.
  logic dir_together, dir_w_started, dir_awready, dir_wready;
  assign dir_together = m_awvalid && m_wvalid && slv_aw_count == slv_wl_count && dir_aw_ready
      && dir_w_ready;
  assign dir_w_started = slv_wl_count > slv_aw_count
      || (slv_wl_count == slv_aw_count && slv_w_beat > 0);
  assign dir_awready = dir_aw_ready && (!slv_aw_pair[slv_aw_count] || dir_w_started
      || (dir_together && slv_w_beat == 0));
  assign dir_wready = dir_w_ready && (slv_w_beat < slv_w_hold[slv_wl_count]
      || slv_aw_count > slv_wl_count || dir_together);

  assign m_awready = port_noise || (directed ? dir_awready : slv_awready_q && (!joint || m_wvalid));
  assign m_wready = port_noise || (directed ? dir_wready : slv_wready_q && (!joint
      || slv_wl_count < slv_aw_count || (slv_wl_count == slv_aw_count && m_awvalid && m_awready)));
  assign m_arready = port_noise || (directed ? dir_ar_ready : slv_arready_q);
  assign b_id = wr_id[slv_b_tag];
  assign r_id = slv_r_id;

  always @(posedge clk) begin
    int aw_count, wl_count, w_beat, b_next, r_index;
    if (!ref_fn_rst_n) begin
      slv_awready_q <= 1'b0;
      slv_wready_q <= 1'b0;
      slv_arready_q <= 1'b0;
      slv_bvalid_q <= 1'b0;
      slv_rvalid_q <= 1'b0;
      m_rlast <= 1'b0;
      slv_aw_count <= 0;
      slv_wl_count <= 0;
      slv_w_beat <= 0;
      slv_b_next <= 0;
      slv_b_tag <= 0;
      slv_r_index <= -1;
      slv_r_id <= 0;
      slv_reads.delete();
      for (int i = 0; i < MAX_TXN; i++) slv_write_seen[i] = 0;
    end else begin
      aw_count = slv_aw_count;
      wl_count = slv_wl_count;
      w_beat = slv_w_beat;
      b_next = slv_b_next;
      r_index = slv_r_index;
      if (m_awvalid && m_awready) begin
        if (aw_tag != aw_count) fail($sformatf("AW tag %0d, expected %0d", aw_tag, aw_count));
        slv_write_seen[aw_count][0] = 1'b1;
        aw_count++;
      end
      if (m_wvalid && m_wready) begin
        if (w_tag != wl_count) fail($sformatf("W tag %0d, expected %0d", w_tag, wl_count));
        if (s_wlast) slv_write_seen[wl_count][1] = 1'b1;
        count_w_beat(wl_count, w_beat);
      end
      if (m_arvalid && m_arready) begin
        slv_reads.push_back('{id: ar_id, len: ar_len, sent: 0});
      end

      // B in write order once address and whole burst are in
      if (m_bvalid && m_bready) b_next++;
      if (!(m_bvalid && !m_bready)) begin
        if (slv_write_seen[b_next] == 2'b11 && !slv_hold_resp && chance_s(p_bvalid)) begin
          slv_bvalid_q <= 1'b1;
          slv_b_tag <= b_next;
        end else begin
          slv_bvalid_q <= 1'b0;
        end
      end

      // R beats interleaved across IDs, in order within one ID
      if (m_rvalid && m_rready) begin
        slv_reads[r_index].sent++;
        if (slv_reads[r_index].sent == slv_reads[r_index].len + 1) slv_reads.delete(r_index);
        r_index = -1;
      end
      if (!(m_rvalid && !m_rready)) begin
        int choice[$];
        choice.delete();
        for (int i = 0; i < slv_reads.size(); i++) begin
          bit older;
          older = 0;
          for (int j = 0; j < i; j++) if (slv_reads[j].id == slv_reads[i].id) older = 1;
          if (!older) choice.push_back(i);
        end
        if (choice.size() > 0 && !slv_hold_resp && chance_s(p_rvalid)) begin
          r_index = choice[next_rand(rng_slave) % choice.size()];
          slv_rvalid_q <= 1'b1;
          m_rlast <= (slv_reads[r_index].sent == slv_reads[r_index].len);
          slv_r_id <= slv_reads[r_index].id;
        end else begin
          r_index = -1;
          slv_rvalid_q <= 1'b0;
          m_rlast <= 1'b0;
        end
      end

      slv_aw_count <= aw_count;
      slv_wl_count <= wl_count;
      slv_w_beat <= w_beat;
      slv_b_next <= b_next;
      slv_r_index <= r_index;
      slv_awready_q <= chance_s(p_awready) && aw_count - b_next < slv_max_open;
      slv_wready_q <= chance_s(p_wready);
      slv_arready_q <= chance_s(p_arready) && slv_reads.size() < slv_max_open;
    end
  end

  // ---------------------------------------------------------------------
  // Reference model of the run-control rules, written from the interface
  // rules rather than from the RTL. It predicts the block bit of every
  // request channel in every cycle and the status outputs.
  int ref_en, ref_gran_cfg, ref_stopped, ref_gran, ref_gran_after;
  int ref_read_turn;
  int held_first_w = 0;  // step picks that passed over a W beat of data ahead of its address
  int held_unsent_w = 0;  // and over a first W beat with no write open, whose AW had not passed
  int ref_step, ref_close, ref_armed, ref_adm_aw, ref_adm_w, ref_adm_ar;
  int ref_pend_aw, ref_pend_w, ref_pend_ar;
  int ref_aw_count, ref_w_write, ref_w_beat, ref_wr_out, ref_rd_out;
  bit ref_blk_aw, ref_blk_w, ref_blk_ar;
  bit ref_check_on = 1;

  function automatic int norm_gran(logic [1:0] g);
    return (g == 2'd0) ? GRAN_BEAT : (g == 2'd1) ? GRAN_BURST : GRAN_TXN;
  endfunction

  // write pairing as the model tracks it
  function automatic bit ref_ahead();
    return ref_w_write > ref_aw_count || (ref_w_write == ref_aw_count && ref_w_beat > 0);
  endfunction

  function automatic bit ref_open_write();
    return (ref_w_write != ref_aw_count) || ref_w_beat > 0;
  endfunction

  function automatic bit ref_quiet();
    return !ref_open_write() && ref_wr_out == 0 && ref_rd_out == 0;
  endfunction

  function automatic bit ref_settled(int g);
    if (ref_pend_aw || ref_pend_w || ref_pend_ar) return 0;
    if (g == GRAN_BEAT) return 1;
    if (ref_open_write()) return 0;
    return (g == GRAN_BURST) || ref_quiet();
  endfunction

  task automatic ref_end_step();
    ref_step = 0;
    ref_armed = 0;
    ref_adm_aw = 0;
    ref_adm_w = 0;
    ref_adm_ar = 0;
  endtask

  task automatic ref_reset_run();
    ref_en = 0;
    ref_gran_cfg = GRAN_BEAT;
    ref_stopped = 0;
    ref_gran = GRAN_BEAT;
    ref_gran_after = GRAN_BEAT;
    ref_end_step();
    ref_close = 0;
    ref_read_turn = 0;
  endtask

  task automatic ref_reset_fn();
    ref_pend_aw = 0;
    ref_pend_w = 0;
    ref_pend_ar = 0;
    ref_aw_count = 0;
    ref_w_write = 0;
    ref_w_beat = 0;
    ref_wr_out = 0;
    ref_rd_out = 0;
  endtask

  // Step pick among the withheld candidates, from the granularity table of
  // the interface rules. At beat granularity the write side tries a W beat
  // whose own AW has passed (W owed), then an AW if no W is owed, with its
  // first W beat unless data is ahead. A W beat whose AW has not passed is
  // neither. Above beat granularity the write side is the AW. The sides take
  // turns.
  task automatic ref_pick(bit cand_aw, bit cand_w, bit cand_ar, bit beat, bit owed, bit ahead);
    bit pick_aw, pick_w, pick_ar;
    pick_w = beat && cand_w && owed;
    if (beat && cand_w && ahead) held_first_w++;
    if (beat && cand_w && !owed && !ahead) held_unsent_w++;
    pick_aw = !pick_w && cand_aw && !(beat && owed);
    pick_ar = cand_ar && (ref_read_turn || !(pick_w || pick_aw));
    if (pick_ar) begin
      pick_w = 0;
      pick_aw = 0;
    end
    ref_armed = !(pick_w || pick_aw || pick_ar);
    if (!ref_armed) ref_read_turn = !pick_ar;
    if (pick_w) ref_adm_w = 1;
    if (pick_aw) begin
      ref_adm_aw = 1;
      if (beat && !ahead) ref_adm_w = 1;
    end
    if (pick_ar) ref_adm_ar = 1;
  endtask

  // cycles with a withheld request per channel (AW, W, AR), and with upstream VALID while
  // tracking was in reset
  int held_cycles[3];
  int held_in_reset = 0;

  task automatic expect_bit(string name, logic seen, bit expected);
    if (seen !== expected) fail($sformatf("%s expected %0d seen %0d", name, expected, seen));
  endtask

  // Tracking follows the clocked copy of the functional reset. Tracking and
  // run control count handshakes as if the gates were open, because the
  // shell never samples the gate, so a reset that falls between this sample
  // and the edge changes nothing they decide.
  always @(negedge clk) begin
    bit stop_now, new_stop, step_acc, beat, owed, ahead, open_write, quiet;
    bit pass_aw, pass_w, pass_ar, track, gate, step_pend, settled_now;
    bit aw_hs, w_hs, ar_hs, b_hs, rl_hs, done;
    int g_now;
    logic [5:0] wait_exp;
    logic [2:0] held_exp;

    track = ref_fn_rst_n_clk;
    gate = ref_fn_rst_n_gate;
    if (!track) ref_reset_fn();
    owed = ref_w_write < ref_aw_count;
    ahead = ref_ahead();
    open_write = ref_open_write();
    quiet = ref_quiet();

    // rules of the current cycle
    stop_now = ref_en && (rc_stop || (ref_stopped && !rc_continue));
    new_stop = ref_en && rc_stop && !ref_stopped;
    step_acc = ref_en && ref_stopped && rc_step && !rc_stop && !rc_continue && !ref_step;
    g_now = new_stop ? ref_gran_cfg : ref_gran;
    beat = (g_now == GRAN_BEAT);
    pass_aw = ref_pend_aw || (ref_pend_w && !owed) || ref_adm_aw || (!beat && ahead);
    pass_w = ref_pend_w || (ref_pend_aw && !ahead) || ref_adm_w || (!beat && (owed || ref_w_beat > 0));
    pass_ar = ref_pend_ar || ref_adm_ar;
    ref_blk_aw = stop_now && !pass_aw;
    ref_blk_w = stop_now && !pass_w;
    ref_blk_ar = stop_now && !pass_ar;

    if (ref_check_on) begin
      expect_bit("m_awvalid", m_awvalid, s_awvalid && !ref_blk_aw && gate);
      expect_bit("s_awready", s_awready, m_awready && !ref_blk_aw && gate);
      expect_bit("m_wvalid", m_wvalid, s_wvalid && !ref_blk_w && gate);
      expect_bit("s_wready", s_wready, m_wready && !ref_blk_w && gate);
      expect_bit("m_arvalid", m_arvalid, s_arvalid && !ref_blk_ar && gate);
      expect_bit("s_arready", s_arready, m_arready && !ref_blk_ar && gate);
      expect_bit("s_bvalid", s_bvalid, m_bvalid && gate);
      expect_bit("m_bready", m_bready, s_bready && gate);
      expect_bit("s_rvalid", s_rvalid, m_rvalid && gate);
      expect_bit("m_rready", m_rready, s_rready && gate);

      step_pend = stop_now && (ref_step || step_acc);
      settled_now = stop_now && !step_pend && ref_settled(g_now);
      wait_exp = {ref_rd_out != 0, ref_wr_out != 0, open_write, ref_pend_ar != 0, ref_pend_w != 0,
                  ref_pend_aw != 0};
      expect_bit("sh_stopped", sh_stopped, stop_now);
      expect_bit("sh_step_pending", sh_step_pending, step_pend);
      expect_bit("sh_settled", sh_settled, settled_now);
      expect_bit("sh_quiescent", sh_quiescent, quiet);
      if (sh_wait !== wait_exp) fail($sformatf("sh_wait expected %b seen %b", wait_exp, sh_wait));

      // withheld requests: upstream VALID with no handshake this cycle, none from the gate's fall
      // to the end of the tracking reset
      held_exp = {s_arvalid && !(m_arready && !ref_blk_ar), s_wvalid && !(m_wready && !ref_blk_w),
                  s_awvalid && !(m_awready && !ref_blk_aw)} & {3{track && gate}};
      if (sh_held !== held_exp)
        fail($sformatf("sh_held (AR W AW) expected %b seen %b, gate %b, tracking %b, READY %b%b%b", held_exp,
                       sh_held, gate, track, m_arready, m_wready, m_awready));
      for (int k = 0; k < 3; k++) held_cycles[k] += held_exp[k];
      if (!track && {s_arvalid, s_wvalid, s_awvalid} != 0) held_in_reset++;
    end

    if ($test$plusargs("trace")) begin
      $display("%0d en=%b%b sh=%b rc=%b%b%b st=%0d step=%0d arm=%0d adm=%0d%0d%0d g=%0d gc=%0d cl=%0d s_v=%b%b%b m_v=%b%b%b m_r=%b%b%b wl=%b awc=%0d ww=%0d wb=%0d pend=%0d%0d%0d",
               cycle, dbg_en, cfg_stop_en, sh_stopped, rc_stop, rc_continue, rc_step, ref_stopped, ref_step, ref_armed, ref_adm_aw, ref_adm_w, ref_adm_ar,
               ref_gran, ref_gran_cfg, ref_close, s_awvalid, s_wvalid, s_arvalid, m_awvalid, m_wvalid, m_arvalid,
               m_awready, m_wready, m_arready, s_wlast, ref_aw_count, ref_w_write, ref_w_beat, ref_pend_aw, ref_pend_w, ref_pend_ar);
    end
    aw_hs = s_awvalid && !ref_blk_aw && m_awready;
    w_hs = s_wvalid && !ref_blk_w && m_wready;
    ar_hs = s_arvalid && !ref_blk_ar && m_arready;
    b_hs = m_bvalid && s_bready;
    rl_hs = m_rvalid && s_rready && m_rlast;

    // run-control update
    if (!ref_dbg_rst_n_clk) begin
      ref_reset_run();
    end else begin
      int en_next, gcfg_next;
      en_next = dbg_en && cfg_stop_en;
      gcfg_next = norm_gran(cfg_gran);
      if (!stop_now) begin
        ref_stopped = 0;
        ref_end_step();
        ref_close = 0;
      end else if (new_stop) begin
        ref_stopped = 1;
        ref_gran = ref_gran_cfg;
        ref_read_turn = 0;
      end else begin
        done = ref_step && !ref_armed && !ref_adm_aw && !ref_adm_w && !ref_adm_ar
            && ref_settled(ref_gran);
        if (!ref_fn_rst_n_clk || done) begin
          ref_end_step();
          if (ref_close) ref_gran = ref_gran_after;
          ref_close = 0;
        end else if (step_acc && (ref_gran_cfg != ref_gran || !ref_settled(ref_gran))) begin
          ref_step = 1;
          ref_close = 1;
          ref_gran_after = ref_gran_cfg;
          if (ref_gran_cfg > ref_gran) ref_gran = ref_gran_cfg;
        end else begin
          if (step_acc) ref_step = 1;
          if (ref_adm_aw && aw_hs) ref_adm_aw = 0;
          if (ref_adm_w && w_hs) ref_adm_w = 0;
          if (ref_adm_ar && ar_hs) ref_adm_ar = 0;
          if (ref_armed || step_acc) begin
            ref_pick(s_awvalid && ref_blk_aw, s_wvalid && ref_blk_w, s_arvalid && ref_blk_ar, beat, owed, ahead);
          end
        end
      end
      ref_en = en_next;
      ref_gran_cfg = gcfg_next;
    end

    // transfer tracking
    if (!track) begin
      ref_reset_fn();
    end else begin
      ref_pend_aw = s_awvalid && !ref_blk_aw && !m_awready;
      ref_pend_w = s_wvalid && !ref_blk_w && !m_wready;
      ref_pend_ar = s_arvalid && !ref_blk_ar && !m_arready;
      if (aw_hs) begin
        ref_aw_count++;
        ref_wr_out++;
      end
      if (b_hs) ref_wr_out--;
      if (ar_hs) ref_rd_out++;
      if (rl_hs) ref_rd_out--;
      if (w_hs) begin
        if (s_wlast != (ref_w_beat == wr_len[ref_w_write])) fail("wlast out of step with burst length");
        count_w_beat(ref_w_write, ref_w_beat);
      end
      if (ref_wr_out < 0 || ref_rd_out < 0) fail("response without a request");
    end
  end

  // ---------------------------------------------------------------------
  // handshake counters for unit checks, sampled mid-cycle
  int cnt_aw, cnt_w, cnt_ar;
  int cnt_aw_tag, cnt_w_first_tag, cnt_w_last_tag, cnt_w_first_beat;
  always @(negedge clk) begin
    if (m_awvalid && m_awready) begin
      cnt_aw++;
      cnt_aw_tag = aw_tag;
    end
    if (m_wvalid && m_wready) begin
      if (cnt_w == 0) begin
        cnt_w_first_tag = w_tag;
        cnt_w_first_beat = mst_w_beat;
      end
      cnt_w_last_tag = w_tag;
      cnt_w++;
    end
    if (m_arvalid && m_arready) cnt_ar++;
  end

  // A VALID raised downstream stays high until its handshake
  bit dn_aw_wait = 0, dn_w_wait = 0, dn_ar_wait = 0;
  always @(negedge clk) begin
    if (ref_fn_rst_n) begin
      if (dn_aw_wait && !m_awvalid) fail("m_awvalid dropped before its handshake");
      if (dn_w_wait && !m_wvalid) fail("m_wvalid dropped before its handshake");
      if (dn_ar_wait && !m_arvalid) fail("m_arvalid dropped before its handshake");
    end
    dn_aw_wait = ref_fn_rst_n && m_awvalid && !m_awready;
    dn_w_wait = ref_fn_rst_n && m_wvalid && !m_wready;
    dn_ar_wait = ref_fn_rst_n && m_arvalid && !m_arready;
  end

  // Handshake log of the directed tests. Writes are named A, B, C in AW order
  // and their beats A1, A2, reads R0, R1; handshakes of one cycle are joined
  // by "+" and cycles by a space.
  string hs_log = "";

  function automatic string write_name(int k);
    return $sformatf("%c", 8'd65 + 8'(k));
  endfunction

  always @(negedge clk) begin
    string entry;
    entry = "";
    if (directed && ref_fn_rst_n) begin
      if (m_awvalid && m_awready) entry = {entry, "+AW", write_name(aw_tag)};
      if (m_wvalid && m_wready) entry = {entry, "+", write_name(w_tag), $sformatf("%0d", mst_w_beat + 1)};
      if (m_arvalid && m_arready) entry = {entry, "+R", $sformatf("%0d", ar_tag)};
      if (entry.len() > 0) begin
        entry = entry.substr(1, entry.len() - 1);
        hs_log = (hs_log.len() == 0) ? entry : {hs_log, " ", entry};
      end
    end
  end

  // ---------------------------------------------------------------------
  // Control runs one time unit after the clock edge, like a flop output.
  // Status is sampled at the same point.
  task automatic sync();
    @(posedge clk);
    #1;
  endtask

  task automatic tick(int n);
    repeat (n) sync();
  endtask

  task automatic clear_counts();
    cnt_aw = 0;
    cnt_w = 0;
    cnt_ar = 0;
  endtask

  task automatic release_commands();
    rc_stop = 1'b0;
    rc_continue = 1'b0;
    rc_step = 1'b0;
  endtask

  // one-cycle command, counters cleared at its start
  task automatic pulse(bit stop, bit cont, bit step);
    clear_counts();
    rc_stop = stop;
    rc_continue = cont;
    rc_step = step;
    sync();
    release_commands();
    #1;
  endtask

  task automatic wait_settled(int limit);
    int n;
    n = 0;
    while (sh_settled !== 1'b1) begin
      sync();
      n++;
      if (n > limit) fail($sformatf("not settled in %0d cycles", limit));
    end
  endtask

  task automatic wait_step_done(int limit);
    int n;
    n = 0;
    while (sh_step_pending === 1'b1) begin
      sync();
      n++;
      if (n > limit) fail($sformatf("step still pending after %0d cycles", limit));
    end
  endtask

  // every write and read of the master finished, in at most limit cycles
  task automatic wait_done(int writes, int reads, int limit, string what);
    int n;
    n = 0;
    while (!(mst_aw_done == writes && mst_wl_done == writes && mst_b_done == writes
             && mst_ar_done == reads && mst_r_done == reads)) begin
      sync();
      n++;
      if (n > limit) begin
        fail($sformatf("%s: writes %0d/%0d/%0d reads %0d/%0d, expected %0d writes %0d reads", what,
                       mst_aw_done, mst_wl_done, mst_b_done, mst_ar_done, mst_r_done, writes, reads));
      end
    end
  endtask

  task automatic drain_and_check();
    pulse(0, 1, 0);
    wait_done(n_writes, n_reads, 100000, "drain stuck");
    tick(4);
    if (sh_quiescent !== 1'b1) fail("not quiescent after drain");
  endtask

  task automatic pass_test();
    $display("withheld cycles AW %0d W %0d AR %0d, upstream VALID in tracking reset %0d cycles", held_cycles[0],
             held_cycles[1], held_cycles[2], held_in_reset);
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  endtask

  // Unit passed by one step from a settled port, from the handshake counts
  task automatic check_unit(int gran);
    if (gran == GRAN_BEAT) begin
      if (cnt_aw + cnt_w + cnt_ar == 0) fail("beat step passed nothing");
      if (cnt_aw > 1 || cnt_w > 1 || cnt_ar > 1) fail("beat step passed more than one beat");
      if (cnt_ar == 1 && cnt_aw + cnt_w != 0) fail("beat step passed AR with a write");
      if (cnt_aw == 1 && cnt_w == 1 && (cnt_w_first_tag != cnt_aw_tag || cnt_w_first_beat != 0)) begin
        fail("beat step passed AW with a W beat that is not its first");
      end
    end else begin
      if (cnt_aw + cnt_ar != 1) fail($sformatf("step passed %0d AW and %0d AR", cnt_aw, cnt_ar));
      if (cnt_aw == 1) begin
        if (cnt_w != wr_len[cnt_aw_tag] + 1 || cnt_w_first_tag != cnt_aw_tag
            || cnt_w_last_tag != cnt_aw_tag) begin
          fail($sformatf("step of write %0d passed %0d W beats", cnt_aw_tag, cnt_w));
        end
      end else if (cnt_w != 0) begin
        fail("step of a read passed W beats");
      end
      if (gran == GRAN_TXN && sh_quiescent !== 1'b1) fail("transaction step ended busy");
    end
  endtask

  task automatic expect_run(bit stopped, bit pending, string what);
    if (sh_stopped !== stopped || sh_step_pending !== pending) begin
      fail($sformatf("%s: stopped, step pending expected %b%b seen %b%b", what, stopped, pending, sh_stopped,
                     sh_step_pending));
    end
  endtask

  task automatic expect_nothing_passed(string what);
    if (cnt_aw + cnt_w + cnt_ar != 0) begin
      fail($sformatf("%s passed AW %0d W %0d AR %0d, expected none", what, cnt_aw, cnt_w, cnt_ar));
    end
  endtask

  task automatic step_and_check(int gran, int limit);
    pulse(0, 0, 1);
    wait_step_done(limit);
    check_unit(gran);
  endtask

  // ---------------------------------------------------------------------
  // tests

  // Stops disabled: the port is a wire in every cycle
  task automatic test_pass_disabled();
    int compared;
    compared = 0;
    n_writes = 400;
    n_reads = 400;
    // the enables are sampled, so start disabled
    dbg_en = 1'b0;
    sync();
    for (int i = 0; i < 20000; i++) begin
      if (i % 2000 == 0) begin
        case (next_rand(rng_ctrl) % 3)
          0: begin
            dbg_en = 1'b0;
            cfg_stop_en = 1'b1;
          end
          1: begin
            dbg_en = 1'b1;
            cfg_stop_en = 1'b0;
          end
          default: begin
            dbg_en = 1'b0;
            cfg_stop_en = 1'b0;
          end
        endcase
        cfg_gran = next_rand(rng_ctrl) % 4;
      end
      rc_stop = chance_c(10);
      rc_continue = chance_c(5);
      rc_step = chance_c(5);
      @(negedge clk);
      if (m_awvalid !== s_awvalid || s_awready !== m_awready || m_wvalid !== s_wvalid
          || s_wready !== m_wready || m_arvalid !== s_arvalid || s_arready !== m_arready
          || s_bvalid !== m_bvalid || m_bready !== s_bready || s_rvalid !== m_rvalid
          || m_rready !== s_rready || sh_stopped !== 1'b0 || sh_step_pending !== 1'b0) begin
        fail("disabled shell is not a wire");
      end
      compared++;
      sync();
    end
    release_commands();
    drain_and_check();
    if (compared != 20000) fail("compared cycles missing");
  endtask

  task automatic do_fn_reset(int cycles);
    // asserted between edges, as the reset synchronizer may
    #2;
    fn_rst_n_in = 1'b0;
    #1;
    repeat (cycles) begin
      if (|port_bits()) fail("VALID or READY high during functional reset");
      sync();
    end
    fn_rst_n_in = 1'b1;
  endtask

  // Random stop, continue and step commands under random traffic
  task automatic random_commands(int cycles, int gran, bit change_gran, int fn_reset_per_mille);
    int stopped_cycles, steps;
    stopped_cycles = 0;
    steps = 0;
    cfg_gran = gran;
    for (int i = 0; i < cycles; i++) begin
      bit s, c, t;
      s = chance_c(1);
      c = sh_stopped && chance_c(2);
      t = chance_c(sh_stopped ? 4 : 1);
      if (chance_c(1)) begin
        s = 1;
        c = chance_c(50);
        t = chance_c(50);
      end
      if (sh_stopped && !sh_step_pending && t && !s && !c) steps++;
      rc_stop = s;
      rc_continue = c;
      rc_step = t;
      if (change_gran && chance_c(1)) cfg_gran = next_rand(rng_ctrl) % 4;
      if (toggle_enables && dbg_en && cfg_stop_en && chance_c(1)) begin
        if (chance_c(50)) cfg_stop_en = 1'b0;
        else dbg_en = 1'b0;
      end else if (toggle_enables && chance_c(10)) begin
        dbg_en = 1'b1;
        cfg_stop_en = 1'b1;
      end
      sync();
      release_commands();
      if (sh_stopped) stopped_cycles++;
      if (fn_reset_per_mille > 0 && (next_rand(rng_ctrl) % 1000) < fn_reset_per_mille) begin
        do_fn_reset(2 + next_rand(rng_ctrl) % 4);
      end
    end
    dbg_en = 1'b1;
    cfg_stop_en = 1'b1;
    if (stopped_cycles < cycles / 10) fail($sformatf("only %0d stopped cycles", stopped_cycles));
    if (steps < 20) fail($sformatf("only %0d steps", steps));
  endtask

  task automatic test_stop_random(int gran);
    n_writes = 300;
    n_reads = 300;
    random_commands(30000, gran, 0, 0);
    drain_and_check();
  endtask

  // One step at a time from a settled port, counting the unit that passes
  task automatic step_units(int gran, int steps, bit reads_only);
    int units_aw, units_ar;
    units_aw = 0;
    units_ar = 0;
    cfg_gran = gran;
    tick(50);
    pulse(1, 0, 0);
    for (int i = 0; i < steps; i++) begin
      wait_settled(5000);
      step_and_check(gran, 5000);
      if ($test$plusargs("trace")) $display("STEP aw=%0d w=%0d ar=%0d", cnt_aw, cnt_w, cnt_ar);
      if (reads_only && cnt_aw + cnt_w != 0) fail("write passed in a read test");
      units_aw += cnt_aw;
      units_ar += cnt_ar;
    end
    if (!reads_only && units_aw == 0) fail("no AW was stepped");
    if (units_ar == 0) fail("no read was stepped");
    pulse(0, 1, 0);
  endtask

  task automatic test_step(int gran);
    n_writes = 1000;
    n_reads = 1000;
    step_units(gran, (gran == GRAN_BEAT) ? 200 : 60, 0);
    drain_and_check();
  endtask

  // Interleaved read IDs, beat steps
  task automatic test_read_interleave();
    n_writes = 0;
    n_reads = 300;
    p_rvalid = 80;
    tick(300);
    step_units(GRAN_BEAT, 80, 1);
    drain_and_check();
    if (interleaves < 10) fail($sformatf("only %0d interleaved R beats", interleaves));
  endtask

  // Granularity changed while stopped: the first step only closes open units
  task automatic test_gran_change();
    int half_open;
    half_open = 0;
    n_writes = 400;
    n_reads = 200;
    for (int round = 0; round < 18; round++) begin
      int from_gran, to_gran, exp_aw, exp_w;
      from_gran = round % 3;
      to_gran = (from_gran + 1 + (round / 3) % 2) % 3;
      cfg_gran = from_gran;
      tick(2);
      // stop while a W burst is half passed, when one comes along
      for (int n = 0; n < 2000; n++) begin
        if (ref_w_beat > 0 && chance_c(30)) break;
        sync();
      end
      pulse(1, 0, 0);
      cfg_gran = to_gran;
      tick(2);
      wait_settled(5000);
      if (ref_w_beat > 0) half_open++;

      // what closes the open units, from the model's pairing view
      exp_aw = 0;
      exp_w = 0;
      if (ref_aw_count > ref_w_write) begin
        for (int k = ref_w_write; k < ref_aw_count; k++) exp_w += wr_len[k] + 1;
        exp_w -= ref_w_beat;
      end else begin
        exp_aw = ref_w_write - ref_aw_count + ((ref_w_beat > 0) ? 1 : 0);
        if (ref_w_beat > 0) exp_w = wr_len[ref_w_write] + 1 - ref_w_beat;
      end
      pulse(0, 0, 1);
      wait_step_done(5000);
      if (cnt_ar != 0 || cnt_aw != exp_aw || cnt_w != exp_w) begin
        fail($sformatf("closing step %0d->%0d passed AW %0d W %0d AR %0d, expected AW %0d W %0d",
                       from_gran, to_gran, cnt_aw, cnt_w, cnt_ar, exp_aw, exp_w));
      end

      // the next step is a unit of the new granularity
      wait_settled(5000);
      step_and_check(to_gran, 5000);
      pulse(0, 1, 0);
      tick(20 + next_rand(rng_ctrl) % 50);
    end
    if (half_open < 3) fail($sformatf("only %0d changes with a half-passed burst", half_open));
    drain_and_check();
  endtask

  // Slave that takes AW only together with WVALID
  task automatic test_joint_slave();
    joint = 1;
    w_lead = 0;
    n_writes = 3000;
    n_reads = 3000;
    random_commands(10000, GRAN_BEAT, 1, 0);
    pulse(0, 1, 0);
    step_units(GRAN_BEAT, 400, 0);
    step_units(GRAN_BURST, 20, 0);
    step_units(GRAN_TXN, 20, 0);
    drain_and_check();
  endtask

  // Slave that takes a first W beat only with its AW, and data may lead AW
  task automatic test_joint_early();
    joint = 1;
    w_lead = 1;
    n_writes = 3000;
    n_reads = 3000;
    // slow AW so first W beats wait downstream for their address
    p_aw = 10;
    random_commands(6000, GRAN_BEAT, 0, 0);
    random_commands(6000, GRAN_BURST, 1, 0);
    p_aw = 50;
    pulse(0, 1, 0);
    step_units(GRAN_BEAT, 300, 0);
    step_units(GRAN_BURST, 20, 0);
    drain_and_check();
  endtask

  // Write data ahead of its address, burst granularity stops
  task automatic test_early_write();
    int forced;
    w_lead = 3;
    p_aw = 15;
    p_w = 90;
    n_writes = 3500;
    n_reads = 3500;
    forced = 0;
    cfg_gran = GRAN_BURST;
    for (int round = 0; round < 40; round++) begin
      bit ahead;
      // stop while the data passed leads its address
      for (int n = 0; n < 3000; n++) begin
        ahead = ref_ahead();
        if (ahead) break;
        sync();
      end
      pulse(1, 0, 0);
      wait_settled(5000);
      if (ahead) begin
        if (cnt_aw == 0) fail("no AW let through for early write data");
        forced++;
      end
      step_and_check(GRAN_BURST, 5000);
      pulse(0, 1, 0);
      tick(next_rand(rng_ctrl) % 40);
    end
    if (forced < 10) fail($sformatf("only %0d stops with early data", forced));

    // beat steps while whole bursts lead their addresses
    pulse(0, 1, 0);
    cfg_gran = GRAN_BEAT;
    for (int round = 0; round < 150; round++) begin
      tick(20 + next_rand(rng_ctrl) % 40);
      pulse(1, 0, 0);
      for (int i = 0; i < 4; i++) begin
        wait_settled(5000);
        step_and_check(GRAN_BEAT, 5000);
      end
      pulse(0, 1, 0);
    end
    if (held_first_w < 5) fail($sformatf("only %0d picks that passed over data ahead of its address", held_first_w));
    drain_and_check();
  endtask

  // Commands meeting in one cycle
  task automatic test_same_cycle();
    n_writes = 300;
    n_reads = 300;
    cfg_gran = GRAN_BEAT;
    tick(30);
    pulse(1, 1, 0);
    if (sh_stopped !== 1'b1) fail("stop with continue did not stop");
    tick(20);
    pulse(1, 1, 1);
    expect_run(1, 0, "stop did not beat continue and step");
    pulse(0, 1, 1);
    expect_run(0, 0, "continue with step misbehaved");
    tick(20);
    pulse(0, 0, 1);
    expect_run(0, 0, "step while running was taken");
    pulse(1, 0, 1);
    if (sh_step_pending !== 1'b0) fail("step in the stop cycle was taken");
    wait_settled(5000);
    pulse(0, 0, 1);
    if (sh_step_pending !== 1'b1) fail("step while stopped was not taken");
    step_and_check(GRAN_BEAT, 5000);

    // enables are sampled: a release shows one cycle later
    cfg_stop_en = 1'b0;
    #1;
    if (sh_stopped !== 1'b1) fail("stop enable acted in its own cycle");
    sync();
    if (sh_stopped !== 1'b0) fail("stop enable low did not release");
    // a stop in the cycle the enable rises is not taken
    cfg_stop_en = 1'b1;
    pulse(1, 0, 0);
    if (sh_stopped !== 1'b0) fail("stop taken with the enable just raised");
    pulse(1, 0, 0);
    if (sh_stopped !== 1'b1) fail("stop not taken");
    pulse(0, 1, 0);
    random_commands(15000, GRAN_BURST, 1, 0);
    drain_and_check();
  endtask

  // Functional reset in mid-traffic, the stop survives it
  task automatic test_fn_reset();
    n_writes = 500;
    n_reads = 500;
    cfg_gran = GRAN_BURST;
    tick(200);
    do_fn_reset(5);
    tick(100);
    pulse(1, 0, 0);
    tick(3);
    do_fn_reset(4);
    if (sh_stopped !== 1'b1) fail("stop lost in functional reset");
    clear_counts();
    tick(100);
    expect_nothing_passed("stopped port after functional reset");
    if (!(s_awvalid || s_arvalid)) fail("no request waiting at the stopped port");
    step_and_check(GRAN_BURST, 5000);
    pulse(0, 1, 0);
    random_commands(20000, GRAN_TXN, 1, 2);
    drain_and_check();
  endtask

  // Debug reset alone, asserted between clock edges
  task automatic dbg_reset_once(bit stopped);
    logic [9:0] port_before, port_after;
    int hs;
    if (stopped) begin
      pulse(1, 0, 0);
      tick(5 + next_rand(rng_ctrl) % 10);
    end
    port_before = port_bits();
    #2;
    // configuration and command flops upstream clear with it
    dbg_rst_n_in = 1'b0;
    dbg_en = 1'b0;
    cfg_stop_en = 1'b0;
    cfg_gran = 2'd0;
    #1;
    port_after = port_bits();
    if (port_before !== port_after) begin
      fail($sformatf("debug reset changed the port mid-cycle %b -> %b", port_before, port_after));
    end
    // let the slave drain while in reset, then offer AR and AW at the release
    p_aw = 0;
    p_ar = 0;
    p_rvalid = 100;
    p_rready = 100;
    p_bvalid = 100;
    p_bready = 100;
    p_w = 100;
    sync();
    tick(40);
    if (sh_stopped !== 1'b0) fail("stopped during debug reset");
    p_awready = 100;
    p_arready = 100;
    p_aw = 100;
    p_ar = 100;
    dbg_rst_n_in = 1'b1;
    sync();
    dbg_en = 1'b1;
    cfg_stop_en = 1'b1;
    #1;
    // first cycle after release
    hs = int'(m_awvalid && m_awready) + int'(m_arvalid && m_arready);
    if (hs == 0) fail("no handshake in the first cycle after debug reset");
    p_aw = 50;
    p_w = 60;
    p_ar = 50;
    p_awready = 60;
    p_arready = 60;
    p_rvalid = 60;
    p_rready = 70;
    p_bvalid = 50;
    p_bready = 70;
  endtask

  task automatic test_dbg_reset();
    n_writes = 1000;
    n_reads = 1000;
    cfg_gran = GRAN_BEAT;
    for (int i = 0; i < 12; i++) begin
      tick(50 + next_rand(rng_ctrl) % 100);
      cfg_gran = i % 3;
      dbg_reset_once(i % 2);
    end
    random_commands(10000, GRAN_BURST, 1, 0);
    drain_and_check();
  endtask

  // Everything at once
  task automatic test_random_all();
    joint = next_rand(rng_ctrl) % 2;
    w_lead = next_rand(rng_ctrl) % (joint ? 2 : 3);
    toggle_enables = 1;
    n_writes = 500;
    n_reads = 500;
    random_commands(40000, next_rand(rng_ctrl) % 3, 1, 1);
    drain_and_check();
  endtask

  // Target port with every initiator's transactions open. The counts reach
  // 256 writes, 256 owed W bursts and 256 reads, and a transaction step there
  // must first wait for all of them.
  localparam int TARGET_OPEN = 256;

  task automatic wait_open(int writes, int bursts, int reads);
    int n;
    n = 0;
    while (!(mst_aw_done == writes && mst_wl_done == bursts && mst_ar_done == reads)) begin
      sync();
      n++;
      if (n > 20000) begin
        fail($sformatf("opened aw=%0d w=%0d ar=%0d, expected %0d %0d %0d", mst_aw_done,
                       mst_wl_done, mst_ar_done, writes, bursts, reads));
      end
    end
    tick(4);
  endtask

  task automatic expect_busy(bit burst_open, string what);
    if (sh_quiescent !== 1'b0) fail($sformatf("%s: quiescent", what));
    if (sh_wait[4] !== 1'b1 || sh_wait[5] !== 1'b1 || sh_wait[3] !== burst_open) begin
      fail($sformatf("%s: wait bits %b", what, sh_wait));
    end
  endtask

  task automatic test_target_open();
    int open_beats;
    open_beats = 0;
    for (int i = 0; i < TARGET_OPEN; i++) open_beats += wr_len[i] + 1;
    n_writes = TARGET_OPEN + 20;
    n_reads = TARGET_OPEN + 20;
    slv_max_open = TARGET_OPEN + 20;
    slv_hold_resp = 1;
    p_aw = 90;
    p_ar = 90;
    p_awready = 90;
    p_arready = 90;
    cfg_gran = GRAN_TXN;

    // every AW owes its W burst, then exactly those bursts are sent
    allow(TARGET_OPEN, 0, TARGET_OPEN);
    wait_open(TARGET_OPEN, 0, TARGET_OPEN);
    expect_busy(1, "256 writes owing data");
    allow(TARGET_OPEN, open_beats, TARGET_OPEN);
    wait_open(TARGET_OPEN, TARGET_OPEN, TARGET_OPEN);
    expect_busy(0, "256 writes and 256 reads open");

    // stop with more requests behind it, then step while nothing can settle
    pulse(1, 0, 0);
    allow(MAX_TXN, MAX_TXN * 8, MAX_TXN);
    tick(20);
    expect_held(1, 0, 1, "stopped at 256 open");
    expect_state(1, 0, 0, "stopped at 256 open");
    pulse(0, 0, 1);
    tick(200);
    expect_nothing_passed("step at 256 open");
    expect_state(1, 1, 0, "step at 256 open");
    expect_busy(0, "step at 256 open");

    // responses drain, the step ends without a new unit, and the next step takes one
    slv_hold_resp = 0;
    wait_step_done(20000);
    expect_nothing_passed("closing step at 256 open");
    if (mst_b_done != TARGET_OPEN || mst_r_done != TARGET_OPEN) fail("step ended before the drain");
    wait_settled(100);
    step_and_check(GRAN_TXN, 5000);
    drain_and_check();
  endtask

  // ---------------------------------------------------------------------
  // Directed tests, one per counterexample of the Murphi model of the shell.
  // Each replays the model's trace with the master limits and the directed
  // slave, and checks the handshakes against the stopping and step rules.

  task automatic mc_setup(int writes, int reads);
    n_writes = writes;
    n_reads = reads;
    w_lead = 4;
    p_aw = 100;
    p_w = 100;
    p_ar = 100;
    p_bvalid = 100;
    p_bready = 100;
    p_rvalid = 100;
    p_rready = 100;
  endtask

  // writes A, B, C and on with these burst lengths
  task automatic mc_writes(int lengths[$], int reads);
    mc_setup(lengths.size(), reads);
    foreach (lengths[k]) wr_len[k] = lengths[k];
  endtask

  task automatic allow(int aw, int w, int ar);
    aw_limit = aw;
    w_limit = w;
    ar_limit = ar;
  endtask

  task automatic gap();
    tick(1 + next_rand(rng_ctrl) % 4);
  endtask

  // one branch of the protocol model's counterexample, drawn from the control stream
  function automatic bit mc_choice(string what);
    bit choice;
    choice = next_rand(rng_ctrl) % 2;
    if ($test$plusargs("trace")) $display("CHOICE %s %0d", what, choice);
    return choice;
  endfunction

  task automatic log_clear();
    hs_log = "";
  endtask

  task automatic expect_log(string expected, string what);
    if (hs_log != expected) begin
      fail($sformatf("%s: handshakes '%s', expected '%s'", what, hs_log, expected));
    end
  endtask

  task automatic expect_state(bit stopped, bit pending, bit settled, string what);
    if (sh_stopped !== stopped || sh_step_pending !== pending || sh_settled !== settled) begin
      fail($sformatf("%s: stopped, step pending, settled %b%b%b, expected %b%b%b", what, sh_stopped,
                     sh_step_pending, sh_settled, stopped, pending, settled));
    end
  endtask

  // raised upstream and withheld from the slave
  task automatic expect_held(bit aw, bit w, bit ar, string what);
    if (aw && !(s_awvalid && !m_awvalid)) fail($sformatf("%s: AW not withheld", what));
    if (w && !(s_wvalid && !m_wvalid)) fail($sformatf("%s: W not withheld", what));
    if (ar && !(s_arvalid && !m_arvalid)) fail($sformatf("%s: AR not withheld", what));
  endtask

  task automatic slave_ready();
    dir_aw_ready = 1'b1;
    dir_w_ready = 1'b1;
    dir_ar_ready = 1'b1;
  endtask

  task automatic mc_drain();
    allow(MAX_TXN, MAX_TXN * 8, MAX_TXN);
    slave_ready();
    drain_and_check();
  endtask

  // F1: a beat step never picks a W beat whose own AW has not passed
  task automatic test_mc_f1();
    bit aw_first;
    mc_writes({0, 0, 1}, 0);
    slv_w_hold[1] = 0;
    slv_w_hold[2] = 1;
    cfg_gran = GRAN_BEAT;

    // write A (1 beat) sends its data ahead of AW_A
    allow(0, 1, 0);
    tick(4);
    expect_log("A1", "F1 data ahead");
    gap();
    pulse(1, 0, 0);
    wait_settled(20);

    // B1 raised, the step may only take AW_A, and waits for it
    log_clear();
    aw_first = mc_choice("AW_A raised before the step");
    allow(aw_first ? 1 : 0, 2, 0);
    tick(4);
    expect_held(aw_first, 1, 0, "F1 before the step");
    pulse(0, 0, 1);
    tick(6);
    if (!aw_first) begin
      expect_log("", "F1 step with only B1 raised");
      expect_state(1, 1, 0, "F1 step waiting for AW_A");
      expect_held(0, 1, 0, "F1 step waiting for AW_A");
      allow(1, 2, 0);
      tick(6);
    end
    expect_log("AWA", "F1 step");
    expect_state(1, 0, 1, "F1 after the step");
    expect_held(0, 1, 0, "F1 after the step");

    // With no write open B1 is no candidate of the next step, which waits
    // for AW_B and takes it with B1
    log_clear();
    pulse(0, 0, 1);
    tick(4);
    expect_log("", "F1 step of write B before AW_B");
    expect_state(1, 1, 0, "F1 step of write B waiting for AW_B");
    expect_held(0, 1, 0, "F1 step of write B waiting for AW_B");
    allow(2, 2, 0);
    tick(6);
    expect_log("AWB+B1", "F1 step of write B");
    expect_state(1, 0, 1, "F1 after the step of write B");

    // second form: C1 (of 2) goes ahead, the slave holds C2 for AW_C
    pulse(0, 1, 0);
    log_clear();
    allow(2, 3, 0);
    tick(4);
    expect_log("C1", "F1 second form, data ahead");
    gap();
    pulse(1, 0, 0);
    wait_settled(20);
    log_clear();
    aw_first = mc_choice("AW_C raised before the step");
    allow(aw_first ? 3 : 2, 4, 0);
    tick(4);
    pulse(0, 0, 1);
    tick(6);
    if (!aw_first) begin
      expect_log("", "F1 second form, step with only C2 raised");
      allow(3, 4, 0);
    end
    tick(6);
    expect_log("AWC", "F1 second form step");
    expect_state(1, 0, 1, "F1 second form after the step");
    log_clear();
    pulse(0, 0, 1);
    tick(6);
    expect_log("C2", "F1 second form, step of the owed beat");
    expect_state(1, 0, 1, "F1 second form after the owed beat");
    mc_drain();
  endtask

  // F2: a beat step never picks AW while a W beat is owed
  task automatic test_mc_f2();
    bit b1_first;
    mc_writes({1, 0, 0}, 0);
    for (int i = 0; i < 3; i++) slv_aw_pair[i] = 1'b1;
    cfg_gran = GRAN_BEAT;
    tick(2);
    pulse(1, 0, 0);
    wait_settled(20);

    // AW_A with A1 is one unit
    log_clear();
    allow(1, 1, 0);
    tick(4);
    expect_log("", "F2 write A raised");
    expect_held(1, 1, 0, "F2 write A raised");
    pulse(0, 0, 1);
    tick(6);
    expect_log("AWA+A1", "F2 step of write A");
    expect_state(1, 0, 1, "F2 after the step of write A");

    // AW_B raised before A2: the step waits for A2 and takes only A2
    log_clear();
    allow(2, 1, 0);
    gap();
    expect_held(1, 0, 0, "F2 AW_B raised");
    pulse(0, 0, 1);
    tick(6);
    expect_log("", "F2 step with only AW_B raised");
    expect_state(1, 1, 0, "F2 step waiting for A2");
    expect_held(1, 0, 0, "F2 step waiting for A2");
    allow(2, 2, 0);
    tick(6);
    expect_log("A2", "F2 step of the owed beat");
    expect_state(1, 0, 1, "F2 after the owed beat");
    expect_held(1, 0, 0, "F2 after the owed beat");

    // then AW_B with B1
    log_clear();
    b1_first = mc_choice("B1 raised before the step");
    allow(2, b1_first ? 3 : 2, 0);
    tick(3);
    pulse(0, 0, 1);
    tick(4);
    if (!b1_first) begin
      expect_log("", "F2 step of write B before B1");
      allow(2, 3, 0);
      tick(6);
    end
    expect_log("AWB+B1", "F2 step of write B");
    expect_state(1, 0, 1, "F2 after the step of write B");
    mc_drain();
  endtask

  // F3: a beat stop lets the owed W beats through while an AW waits for its data
  task automatic test_mc_f3();
    bit together;
    mc_writes({1, 1, 0}, 1);
    for (int i = 0; i < 3; i++) slv_aw_pair[i] = 1'b1;
    cfg_gran = GRAN_BEAT;
    allow(1, 1, 0);
    tick(4);
    expect_log("AWA+A1", "F3 write A opens");

    // AW_B waits downstream for B1, behind A2
    allow(2, 1, 0);
    tick(3);
    if (m_awvalid !== 1'b1) fail("F3 AW_B not raised downstream");
    log_clear();
    pulse(1, 0, 0);
    allow(2, 1, 1);
    gap();
    expect_log("", "F3 stopped, nothing raised");
    expect_held(0, 0, 1, "F3 stopped");
    if (m_awvalid !== 1'b1) fail("F3 AW_B not waiting after the stop");
    expect_state(1, 0, 0, "F3 stopped with AW_B waiting");

    // A2, then B1 with AW_B, and nothing more
    together = mc_choice("A2 and B1 raised together");
    allow(2, together ? 3 : 2, 1);
    tick(6);
    if (!together) begin
      expect_log("A2", "F3 owed beat after the stop");
      if (m_awvalid !== 1'b1) fail("F3 AW_B not waiting after A2");
      allow(2, 3, 1);
      tick(6);
    end
    expect_log("A2 AWB+B1", "F3 after the stop");
    allow(3, 5, 1);
    tick(8);
    expect_log("A2 AWB+B1", "F3 nothing else after the stop");
    expect_held(1, 1, 1, "F3 settled");
    expect_state(1, 0, 1, "F3 settled");
    mc_drain();
  endtask

  // F4: a W beat waiting for its own AW keeps AW open, also with data ahead
  task automatic test_mc_f4();
    mc_writes({0, 0, 0, 1}, 1);
    slv_w_hold[1] = 0;
    slv_w_hold[3] = 1;
    cfg_gran = GRAN_BEAT;

    // A1 taken alone, B1 waits downstream for AW_B
    allow(0, 1, 0);
    tick(4);
    expect_log("A1", "F4 data ahead");
    allow(0, 2, 0);
    tick(4);
    expect_log("A1", "F4 B1 held by the slave");
    if (m_wvalid !== 1'b1) fail("F4 B1 not waiting downstream");
    log_clear();
    pulse(1, 0, 0);
    gap();
    expect_log("", "F4 stopped");
    expect_state(1, 0, 0, "F4 stopped with B1 waiting");

    // AW_A and AW_B must pass, then the port settles
    allow(2, 2, 1);
    tick(8);
    expect_log("AWA AWB+B1", "F4 after the stop");
    expect_state(1, 0, 1, "F4 settled");
    expect_held(0, 0, 1, "F4 settled");
    allow(3, 3, 1);
    tick(6);
    expect_log("AWA AWB+B1", "F4 nothing else after the stop");
    expect_held(1, 1, 1, "F4 nothing else after the stop");

    // second form: D1 (of 2) taken alone, D2 waits downstream for AW_D
    pulse(0, 1, 0);
    tick(6);
    log_clear();
    allow(3, 4, 1);
    tick(4);
    expect_log("D1", "F4 second form, data ahead");
    allow(3, 5, 1);
    tick(3);
    if (m_wvalid !== 1'b1) fail("F4 second form, D2 not waiting downstream");
    log_clear();
    pulse(1, 0, 0);
    gap();
    allow(4, 5, 1);
    tick(8);
    expect_log("AWD+D2", "F4 second form after the stop");
    expect_state(1, 0, 1, "F4 second form settled");
    mc_drain();
  endtask

  // F5: W stays open for a waiting AW at burst granularity too
  task automatic test_mc_f5();
    mc_writes({0, 1, next_rand(rng_ctrl) % 3}, 1);
    for (int i = 0; i < 3; i++) slv_aw_pair[i] = 1'b1;
    cfg_gran = GRAN_BEAT;
    allow(1, 1, 0);
    tick(4);
    expect_log("AWA+A1", "F5 write A");

    // AW_B waits downstream, stop at beat, switch to burst
    dir_aw_ready = 1'b0;
    allow(2, 1, 0);
    tick(3);
    if (m_awvalid !== 1'b1) fail("F5 AW_B not raised downstream");
    log_clear();
    pulse(1, 0, 0);
    cfg_gran = GRAN_BURST;
    for (int n = 0; mst_b_done < 1; n++) begin
      if (n > 20) fail("F5 no B for write A");
      sync();
    end
    gap();
    expect_state(1, 0, 0, "F5 stopped with AW_B waiting");

    // closing step, then the port is left alone
    pulse(0, 0, 1);
    expect_state(1, 1, 0, "F5 closing step");
    dir_aw_ready = 1'b1;
    gap();
    allow(2, 3, 1);
    tick(10);
    expect_log("AWB+B1 B2", "F5 closing step");
    expect_state(1, 0, 1, "F5 after the closing step");
    expect_held(0, 0, 1, "F5 after the closing step");

    // burst granularity now applies
    allow(3, 3 + wr_len[2] + 1, 1);
    tick(3);
    expect_held(1, 1, 1, "F5 write C raised");
    step_and_check(GRAN_BURST, 50);
    expect_state(1, 0, 1, "F5 after a burst step");
    mc_drain();
  endtask

  // F6: a burst stop lets the W burst owed to a passed AW through
  task automatic test_mc_f6();
    mc_writes({1, next_rand(rng_ctrl) % 3}, 1);
    cfg_gran = GRAN_BURST;
    allow(1, 0, 0);
    tick(4);
    expect_log("AWA", "F6 AW_A alone");
    log_clear();
    pulse(1, 0, 0);
    tick(2);
    expect_state(1, 0, 0, "F6 stopped with W owed");

    // A1 and A2 pass, write B and the read are withheld
    gap();
    allow(2, 2 + wr_len[1] + 1, 1);
    tick(10);
    expect_log("A1 A2", "F6 after the stop");
    expect_state(1, 0, 1, "F6 settled");
    expect_held(1, 1, 1, "F6 settled");
    step_and_check(GRAN_BURST, 50);
    mc_drain();
  endtask

  // ---------------------------------------------------------------------
  // A step on a settled port with a first W beat raised ahead of its AW and
  // no write open. That beat is no candidate of the write side at any
  // granularity (at beat granularity the write side takes a W beat only
  // while W is owed, and an AW with its first beat, above it only an AW), so
  // the step takes the read raised after the beat, and the beat and its AW
  // stay withheld until the next step. In the second form nothing else is
  // raised, and the step waits for the AW and takes it with its beat, or at
  // burst and transaction granularity with its whole burst. The slave is
  // ready on every channel.

  // write k's unit of one step: AW and first beat together at beat
  // granularity, AW then the whole burst above it
  function automatic string write_unit(int k, int gran);
    string unit;
    unit = $sformatf("AW%s+%s1", write_name(k), write_name(k));
    if (gran == GRAN_BEAT) return unit;
    unit = $sformatf("AW%s", write_name(k));
    for (int b = 0; b <= wr_len[k]; b++) unit = {unit, " ", write_name(k), $sformatf("%0d", b + 1)};
    return unit;
  endfunction

  // the beats of write k that beat steps still owe after its first, one step each
  task automatic step_owed_beats(int k, string what);
    for (int b = 1; b <= wr_len[k]; b++) begin
      log_clear();
      expect_held(0, 1, 0, $sformatf("%s, %s%0d raised", what, write_name(k), b + 1));
      pulse(0, 0, 1);
      wait_step_done(20);
      expect_log($sformatf("%s%0d", write_name(k), b + 1), $sformatf("%s, step of an owed beat", what));
      expect_state(1, 0, 1, $sformatf("%s, after the step of an owed beat", what));
    end
  endtask

  task automatic test_step_w_before_aw(int gran);
    string what;
    longint w_raised;
    int window;
    what = $sformatf("granularity %0d", gran);
    directed = 1;
    mc_writes({1, next_rand(rng_ctrl) % 3}, 1);
    allow(0, 0, 0);
    cfg_gran = gran;
    tick(2);
    pulse(1, 0, 0);
    tick(10);
    expect_state(1, 0, 1, {what, ", stopped with no write open"});

    // A1 (AWLEN 1) raised and held, the read two cycles later, the step ten after that
    log_clear();
    allow(0, 1, 0);
    sync();
    w_raised = cycle;
    tick(1);
    allow(0, 1, 1);
    tick(11);
    expect_held(0, 1, 1, {what, ", A1 and the read raised"});
    expect_log("", {what, ", A1 and the read raised"});
    pulse(0, 0, 1);
    wait_step_done(40);
    expect_log("R0", {what, ", step with A1 ahead of AW_A and the read raised"});
    expect_state(1, 0, 1, {what, ", after the step of the read"});
    expect_held(0, 1, 0, {what, ", after the step of the read"});
    if (gran == GRAN_BEAT && held_unsent_w == 0) fail({what, ": no pick passed over A1"});

    // AW_A about 200 cycles after A1, both stay withheld
    while (cycle < w_raised + 200) sync();
    allow(1, 2, 1);
    tick(10);
    expect_log("R0", {what, ", AW_A raised after the step"});
    expect_held(1, 1, 0, {what, ", AW_A raised after the step"});
    expect_state(1, 0, 1, {what, ", AW_A raised after the step"});

    // the next step takes write A's unit
    log_clear();
    pulse(0, 0, 1);
    wait_step_done(40);
    expect_log(write_unit(0, gran), {what, ", step of write A"});
    expect_state(1, 0, 1, {what, ", after the step of write A"});
    if (gran == GRAN_BEAT) step_owed_beats(0, what);

    // second form: B1 alone, the AW comes inside the step window
    pulse(0, 1, 0);
    tick(10);
    pulse(1, 0, 0);
    tick(10);
    expect_state(1, 0, 1, {what, ", second form, stopped"});
    log_clear();
    allow(1, 3, 1);
    tick(2 + next_rand(rng_ctrl) % 4);
    expect_held(0, 1, 0, {what, ", second form, B1 raised"});
    pulse(0, 0, 1);
    window = 2 + next_rand(rng_ctrl) % 8;
    tick(window);
    expect_log("", $sformatf("%s, second form, %0d cycles into the step with only B1 raised", what, window));
    expect_state(1, 1, 0, {what, ", second form, step waiting for AW_B"});
    expect_held(0, 1, 0, {what, ", second form, step waiting for AW_B"});
    allow(2, 2 + wr_len[1] + 1, 1);
    wait_step_done(40);
    expect_log(write_unit(1, gran), {what, ", second form, step of write B"});
    expect_state(1, 0, 1, {what, ", second form, after the step of write B"});
    if (gran == GRAN_BEAT) step_owed_beats(1, {what, ", second form"});
    mc_drain();
  endtask

  // ---------------------------------------------------------------------
  // Resets asserted and released between clock edges

  // Offsets from the rising edge, from just after one edge (1) to just before
  // the next (8). The falling edge at 5 is left out because the model and the
  // counters sample there, and 9 because a check one unit after the reset
  // would meet the edge.
  function automatic int reset_offset(int index);
    case (index % 7)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return 4;
      4: return 6;
      5: return 7;
      default: return 8;
    endcase
  endfunction

  function automatic logic [9:0] port_bits();
    return {m_awvalid, s_awready, m_wvalid, s_wready, m_arvalid, s_arready, s_bvalid, m_bready,
            s_rvalid, m_rready};
  endfunction

  function automatic int beats_of(int writes);
    int beats;
    beats = 0;
    for (int k = 0; k < writes; k++) beats += wr_len[k] + 1;
    return beats;
  endfunction

  // every-cycle checks with own transfer counts
  bit watch_on = 0;
  bit watch_open = 0;
  logic [2:0] watch_up_held, watch_down_held, watch_wait;
  int watch_aw, watch_bursts, watch_beat, watch_b, watch_ar, watch_rlast;
  int watch_open_cycles = 0;
  int watch_joint_tag = -1;
  longint watch_joint_aw, watch_joint_w;

  task automatic watch_start();
    watch_up_held = 0;
    watch_down_held = 0;
    watch_wait = 0;
    watch_aw = 0;
    watch_bursts = 0;
    watch_beat = 0;
    watch_b = 0;
    watch_ar = 0;
    watch_rlast = 0;
    watch_joint_tag = -1;
    watch_joint_aw = -1;
    watch_joint_w = -2;
    watch_on = 1;
  endtask

  // run control held in reset, cycles 2 to L+2
  always @(posedge clk) watch_open <= watch_on && !ref_dbg_rst_n_clk;

  always @(negedge clk) begin
    logic [2:0] up_valid, up_ready, down_valid, down_ready;
    logic [5:0] wait_expected;
    bit open_write;
    if (watch_on) begin
      up_valid = {s_arvalid, s_wvalid, s_awvalid};
      up_ready = {s_arready, s_wready, s_awready};
      down_valid = {m_arvalid, m_wvalid, m_awvalid};
      down_ready = {m_arready, m_wready, m_awready};

      // raised VALIDs kept, handshakes seen on both sides
      if ((watch_up_held & ~up_valid) != 0) begin
        fail($sformatf("upstream VALID dropped before its handshake (AR W AW %b)", watch_up_held & ~up_valid));
      end
      if ((watch_down_held & ~down_valid) != 0) begin
        fail($sformatf("downstream VALID dropped before its handshake (AR W AW %b)",
                       watch_down_held & ~down_valid));
      end
      if ((up_valid & up_ready) !== (down_valid & down_ready) || (s_bvalid && s_bready) !== (m_bvalid && m_bready)
          || (s_rvalid && s_rready) !== (m_rvalid && m_rready)) begin
        fail("handshake seen on one side only");
      end

      // nothing blocked while run control is in reset
      if (watch_open) begin
        if (down_valid !== up_valid || up_ready !== down_ready) begin
          fail($sformatf("blocked in debug reset, AR W AW VALID expected %b seen %b, READY expected %b seen %b",
                         up_valid, down_valid, down_ready, up_ready));
        end
        if (sh_stopped !== 1'b0 || sh_step_pending !== 1'b0 || sh_settled !== 1'b0) begin
          fail($sformatf("in debug reset stopped, step pending, settled expected 000 seen %b%b%b", sh_stopped,
                         sh_step_pending, sh_settled));
        end
        watch_open_cycles++;
      end

      // wait bits and quiescence
      open_write = watch_aw != watch_bursts || watch_beat > 0;
      wait_expected = {watch_ar != watch_rlast, watch_aw != watch_b, open_write, watch_wait};
      if (sh_wait !== wait_expected) fail($sformatf("sh_wait expected %b seen %b", wait_expected, sh_wait));
      if (sh_quiescent !== (wait_expected[5:3] == 3'b000)) begin
        fail($sformatf("sh_quiescent expected %0d seen %b", wait_expected[5:3] == 3'b000, sh_quiescent));
      end

      // counts for the next cycle
      watch_up_held = up_valid & ~up_ready;
      watch_down_held = down_valid & ~down_ready;
      watch_wait = watch_down_held;
      if (m_awvalid && m_awready) begin
        watch_aw++;
        if (aw_tag == watch_joint_tag) watch_joint_aw = cycle;
      end
      if (m_wvalid && m_wready) begin
        if (w_tag == watch_joint_tag && mst_w_beat == 0) watch_joint_w = cycle;
        count_w_beat(watch_bursts, watch_beat);
      end
      if (m_bvalid && m_bready) watch_b++;
      if (m_arvalid && m_arready) watch_ar++;
      if (m_rvalid && m_rready && m_rlast) watch_rlast++;
    end
  end

  localparam int WAIT_AW = 0;
  localparam int WAIT_W = 1;
  localparam int WAIT_AR = 2;
  localparam int WAIT_JOINT = 3;

  function automatic string wait_name(int kind);
    case (kind)
      WAIT_AW: return "AW";
      WAIT_W: return "W";
      WAIT_AR: return "AR";
      default: return "AW and W";
    endcase
  endfunction

  int edge_writes = 0;
  int edge_reads = 0;
  int edge_released = 0;

  task automatic expect_port_kept(logic [9:0] expected, string what, string when);
    if (port_bits() !== expected || sh_stopped !== 1'b1) begin
      fail($sformatf("%s: port %b, stopped %b %s, expected %b, 1", what, port_bits(), sh_stopped, when,
                     expected));
    end
  endtask

  // up VALID, up READY, down VALID, down READY of one channel
  task automatic expect_first_handshake(string what, string channel, logic [3:0] handshake);
    if (!(&handshake)) begin
      fail($sformatf("%s: %s offered in the first cycle after release, handshake expected, seen %b%b up %b%b down",
                     what, channel, handshake[3], handshake[2], handshake[1], handshake[0]));
    end
  endtask

  // One debug reset on a stopped port with a VALID waiting downstream
  task automatic dbg_edge_round(int gran, int kind, int on_offset, int off_offset);
    string what;
    int target, hold, ready_at, writes, reads;
    logic [2:0] withheld;
    logic [9:0] port_start;
    bit waiting;
    what = $sformatf("granularity %0d, waiting %s, reset at +%0d, release at +%0d", gran, wait_name(kind),
                     on_offset, off_offset);
    target = edge_writes;
    cfg_gran = gran;
    watch_start();

    // VALID raised downstream and held by the slave
    case (kind)
      WAIT_AW: begin
        dir_aw_ready = 1'b0;
        allow(target + 1, beats_of(target), edge_reads);
      end
      WAIT_W: begin
        allow(target + 1, beats_of(target), edge_reads);
        for (int n = 0; mst_aw_done < target + 1; n++) begin
          if (n > 20) fail({what, ": AW ahead of the waiting W did not pass"});
          sync();
        end
        dir_w_ready = 1'b0;
        allow(target + 1, beats_of(target) + 1, edge_reads);
      end
      WAIT_AR: begin
        dir_ar_ready = 1'b0;
        allow(target, beats_of(target), edge_reads + 1);
      end
      default: begin
        slv_aw_pair[target] = 1'b1;
        slv_w_hold[target] = 0;
        watch_joint_tag = target;
        dir_aw_ready = 1'b0;
        dir_w_ready = 1'b0;
        allow(target + 1, beats_of(target) + 1, edge_reads);
      end
    endcase
    tick(4);

    // stop, then raise requests that the stop withholds
    pulse(1, 0, 0);
    case (kind)
      WAIT_AW: allow(target + 1, beats_of(target), edge_reads + 1);
      WAIT_W: allow(target + 2, beats_of(target) + 1, edge_reads + 1);
      WAIT_AR: allow(target + 1, beats_of(target + 1), edge_reads + 1);
      default: allow(target + 1, beats_of(target) + 1, edge_reads + 1);
    endcase
    tick(4);
    case (kind)
      WAIT_AW: waiting = m_awvalid && !m_awready;
      WAIT_W: waiting = m_wvalid && !m_wready;
      WAIT_AR: waiting = m_arvalid && !m_arready;
      default: waiting = m_awvalid && !m_awready && m_wvalid && !m_wready;
    endcase
    if (!waiting) fail({what, ": no VALID waiting downstream before the reset"});
    if (sh_stopped !== 1'b1) fail({what, ": not stopped before the reset"});
    withheld = {s_arvalid && !m_arvalid, s_wvalid && !m_wvalid, s_awvalid && !m_awvalid};
    if (withheld == 3'b000) fail({what, ": nothing withheld before the reset"});

    // assert between edges, nothing changes before the next edge
    @(posedge clk);
    #(on_offset);
    port_start = port_bits();
    dbg_rst_n_in = 1'b0;
    #1;
    expect_port_kept(port_start, what, "after the reset");
    if (on_offset < 8) begin
      #(8 - on_offset);
      expect_port_kept(port_start, what, "before the first edge in reset");
    end

    // The enables stay high here, so the stop holds until the clocked reset
    // reaches run control at edge 2.
    @(posedge clk);
    #1;
    for (int reset_cycle = 0; reset_cycle < 2; reset_cycle++) begin
      if ((withheld & {m_arvalid, m_wvalid, m_awvalid}) != 0 || sh_stopped !== 1'b1) begin
        fail($sformatf("%s: in cycle %0d of the reset AR W AW withheld %b, downstream %b, stopped %b, expected none downstream and stopped",
                       what, reset_cycle, withheld, {m_arvalid, m_wvalid, m_awvalid}, sh_stopped));
      end
      sync();
    end

    // the withheld requests go downstream from cycle 2
    if ((withheld & ~{m_arvalid, m_wvalid, m_awvalid}) != 0 || sh_stopped !== 1'b0) begin
      fail($sformatf("%s: in cycle 2 of the reset AR W AW withheld %b, downstream %b, stopped %b, expected all downstream and not stopped",
                     what, withheld, {m_arvalid, m_wvalid, m_awvalid}, sh_stopped));
    end
    edge_released += $countones(withheld);

    // Hold and release between edges (cycle L-1 is loop step hold). The
    // limit is raised at the start of cycle L, so the master raises the
    // transfer exactly in cycle L+1.
    hold = 2 + next_rand(rng_ctrl) % 5;
    // readies move at +1, so they stay clear of a release at +1
    ready_at = next_rand(rng_ctrl) % (hold + 3);
    if (ready_at >= hold) ready_at++;
    writes = (kind == WAIT_W || kind == WAIT_AR) ? target + 2 : target + 1;
    reads = (kind == WAIT_AR) ? edge_reads + 1 : edge_reads + 2;
    for (int i = 0; i <= hold + 4; i++) begin
      if (i == ready_at) slave_ready();
      if (i == hold) begin
        if (off_offset > 1) #(off_offset - 1);
        port_start = port_bits();
        dbg_rst_n_in = 1'b1;
        #1;
        if (port_bits() !== port_start) begin
          fail($sformatf("%s: release changed the port before the next edge, %b expected %b", what,
                         port_bits(), port_start));
        end
      end
      if (i == hold + 1) begin
        if (kind == WAIT_AR) allow(writes, beats_of(writes), reads);
        else ar_limit = reads;
      end
      if (i == hold + 2) begin
        if (kind == WAIT_AR) expect_first_handshake(what, "AW", {s_awvalid, s_awready, m_awvalid, m_awready});
        else expect_first_handshake(what, "AR", {s_arvalid, s_arready, m_arvalid, m_arready});
      end
      sync();
    end

    // everything completes and the counts agree
    allow(writes, beats_of(writes), reads);
    wait_done(writes, reads, 500, what);
    tick(3);
    if (sh_quiescent !== 1'b1 || sh_wait !== 6'b0) begin
      fail($sformatf("%s: after the drain quiescent %b wait %b, expected 1 000000", what, sh_quiescent, sh_wait));
    end
    if (kind == WAIT_JOINT && watch_joint_aw != watch_joint_w) begin
      fail($sformatf("%s: AW in cycle %0d, its first W beat in cycle %0d, expected the same cycle", what,
                     watch_joint_aw, watch_joint_w));
    end
    watch_on = 0;
    edge_writes = writes;
    edge_reads = reads;
  endtask

  // The enables stay high through the reset, so only the reset can open the port
  task automatic test_dbg_reset_edge();
    int round;
    directed = 1;
    mc_setup(MAX_TXN, MAX_TXN);
    allow(0, 0, 0);
    tick(2);
    round = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int gran = GRAN_BEAT; gran <= GRAN_TXN; gran++) begin
        for (int kind = WAIT_AW; kind <= WAIT_JOINT; kind++) begin
          dbg_edge_round(gran, kind, reset_offset(round + seed), reset_offset(3 * round + 2 * seed + 1));
          round++;
          tick(2 + next_rand(rng_ctrl) % 4);
        end
      end
    end
    if (watch_open_cycles < round * 2) fail($sformatf("only %0d cycles checked in debug reset", watch_open_cycles));
    if (edge_released < round) fail($sformatf("only %0d withheld requests at a debug reset", edge_released));
    n_writes = edge_writes;
    n_reads = edge_reads;
    mc_drain();
  endtask

  // VALID and READY of all five channels while the gates are closed, sampled
  // in every time unit and at every rising edge
  bit quiet_watch = 0;
  int quiet_samples = 0;
  int quiet_edge_samples = 0;

  task automatic check_quiet(string where);
    if (port_bits() !== 10'b0) begin
      fail($sformatf("in functional reset (%s) VALID and READY expected 0 seen %b", where, port_bits()));
    end
  endtask

  always begin
    #1;
    if (quiet_watch && !ref_fn_rst_n_gate) begin
      check_quiet("between edges");
      quiet_samples++;
    end
  end

  // handshakes that the shell counts at edge 0 although the gate closed first
  int stopped_by_gate = 0;

  always @(posedge clk) begin
    if (quiet_watch && !ref_fn_rst_n_gate) begin
      check_quiet("at the edge");
      quiet_edge_samples++;
      if (fn_rst_seen[0] && ((s_awvalid && !ref_blk_aw && m_awready) || (s_wvalid && !ref_blk_w && m_wready)
                             || (s_arvalid && !ref_blk_ar && m_arready) || (m_bvalid && s_bready)
                             || (m_rvalid && s_rready))) begin
        stopped_by_gate++;
      end
    end
  end

  // Functional reset between edges on a stopped port under random traffic.
  // A step command comes in the cycle before the fall (-2), in the cycle of
  // the fall (-1) or in cycles 0 to 2, and the fall lands just after or just
  // before a clock edge. Both neighbours drive every VALID and READY high
  // from cycle 1 to the end of cycle L+1, so the gates alone keep the port
  // quiet.
  task automatic test_fn_reset_edge();
    int taken, cut, dropped, changes, opened;
    taken = 0;
    cut = 0;
    dropped = 0;
    changes = 0;
    opened = 0;
    n_writes = 2000;
    n_reads = 2000;
    for (int round = 0; round < 30; round++) begin
      int gran, new_gran, step_at, on_offset, off_offset, hold, at;
      bit change_now, unit_open;
      string what;
      gran = round % 3;
      step_at = (round / 3) % 5 - 2;
      change_now = (round / 15) % 2;
      case ((round / 3 + seed) % 3)
        0: on_offset = 1;
        1: on_offset = 8;
        default: on_offset = reset_offset(round + seed);
      endcase
      off_offset = reset_offset(3 * round + 2 * seed + 1);
      hold = 3 + next_rand(rng_ctrl) % 3;
      new_gran = gran;
      what = $sformatf("granularity %0d, step in cycle %0d, reset at +%0d", gran, step_at, on_offset);
      cfg_gran = gran;
      tick(20 + next_rand(rng_ctrl) % 60);
      pulse(1, 0, 0);
      tick(1 + next_rand(rng_ctrl) % 6);

      // Half the steps start on a settled port, the others close open units
      if (step_at < 0 && (round / 6) % 2 == 1) wait_settled(500);
      clear_counts();
      if (step_at == -2) begin
        rc_step = 1'b1;
        sync();
        rc_step = 1'b0;
      end
      if (step_at == -1) rc_step = 1'b1;
      if (on_offset > 1) #(on_offset - 1);

      // VALID and READY fall at the assertion, run control waits for the edge
      fn_rst_n_in = 1'b0;
      #1;
      quiet_watch = 1;
      check_quiet("at the assertion");
      if (sh_stopped !== 1'b1) fail({what, ": stop lost at the assertion"});
      @(posedge clk);
      #1;
      rc_step = 1'b0;

      // Cycle 0 and on, released in cycle L-1. A step taken before cycle 1 is
      // over by edge 2, one sent later is dropped with pending high in its
      // own cycle only. Checks run at +2, after the last command has gone.
      for (int reset_cycle = 0; reset_cycle <= hold; reset_cycle++) begin
        if (reset_cycle == hold - 1 && off_offset == 1) fn_rst_n_in = 1'b1;
        #1;
        at = 2;
        if (reset_cycle == hold - 1 && off_offset == 2) fn_rst_n_in = 1'b1;
        if (sh_stopped !== 1'b1) fail($sformatf("%s: stop lost in cycle %0d", what, reset_cycle));
        if (reset_cycle == 0 && step_at < 0) begin
          taken += int'(sh_step_pending);
          unit_open = ref_step && (ref_armed || ref_adm_aw || ref_adm_w || ref_adm_ar);
          cut += int'(unit_open);
        end else if (reset_cycle == 1 && step_at < 0) begin
          if (unit_open && sh_step_pending !== 1'b1) begin
            fail($sformatf("%s: step with its unit open at edge 0 not pending in cycle 1", what));
          end
        end else if (sh_step_pending !== (step_at == 0 && reset_cycle == 1)) begin
          fail($sformatf("%s: step pending %b in cycle %0d before any command", what, sh_step_pending,
                         reset_cycle));
        end
        if (reset_cycle == 1) port_noise = 1'b1;
        if (reset_cycle == 0 && change_now) begin
          new_gran = (gran + 1 + next_rand(rng_ctrl) % 2) % 3;
          cfg_gran = new_gran;
          changes++;
        end
        if (reset_cycle == step_at) begin
          rc_step = 1'b1;
          #1;
          at = 3;
          if (sh_step_pending !== 1'b1) fail($sformatf("%s: step pending low in the cycle of its command", what));
          if (step_at > 0) dropped++;
        end
        if (reset_cycle == hold - 1 && off_offset > 2) begin
          if (off_offset > at) #(off_offset - at);
          fn_rst_n_in = 1'b1;
        end
        sync();
        rc_step = 1'b0;
      end

      // Cycle L+1 is the last one with the gates closed, and the neighbours
      // stop driving just before edge L+2.
      #1;
      expect_run(1, 0, {what, ": in cycle L+1"});
      #6;
      port_noise = 1'b0;
      @(posedge clk);
      #1;
      if (port_bits() != 10'b0) opened++;
      quiet_watch = 0;

      // the stopped port withholds the new commands
      clear_counts();
      tick(30);
      expect_nothing_passed({what, ": stopped port after functional reset"});
      if (!(s_awvalid || s_arvalid)) fail({what, ": no command raised after the functional reset"});
      expect_run(1, 0, {what, ": after functional reset"});

      // A granularity changed in reset first takes a closing step, which
      // also shows that no step in reset took the new granularity.
      wait_settled(500);
      if (change_now) begin
        pulse(0, 0, 1);
        wait_step_done(500);
        expect_nothing_passed({what, ": closing step"});
        wait_settled(500);
      end
      step_and_check(new_gran, 5000);
      pulse(0, 1, 0);
    end
    $display("fn_reset_edge: %0d steps pending at edge 0, %0d of them with the unit open, %0d dropped, %0d granularity changes, %0d handshakes stopped by the gate, %0d ports open in cycle L+2",
             taken, cut, dropped, changes, stopped_by_gate, opened);
    if (taken < 6) fail($sformatf("only %0d steps pending at edge 0", taken));
    if (cut < 2) fail($sformatf("only %0d steps cut by a functional reset", cut));
    if (stopped_by_gate < 3) fail($sformatf("only %0d handshakes stopped by the gate at edge 0", stopped_by_gate));
    if (opened < 10) fail($sformatf("only %0d ports with VALID or READY in cycle L+2", opened));
    if (quiet_samples < 30 * 30 || quiet_edge_samples < 30 * 4) begin
      fail($sformatf("only %0d samples between edges and %0d at edges in functional reset", quiet_samples,
                     quiet_edge_samples));
    end
    drain_and_check();
  endtask

  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass_disabled";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // +no_model leaves only the bound checker and the end-to-end checks
    if ($test$plusargs("no_model")) ref_check_on = 0;
    rng_master = seed * 32'h9E37_79B9 + 32'h1234_5677;
    rng_slave = seed * 32'h85EB_CA6B + 32'h0BAD_F00D;
    rng_ctrl = seed * 32'hC2B2_AE35 + 32'h600D_CAFE;
    for (int i = 0; i < MAX_TXN; i++) begin
      wr_len[i] = next_rand(rng_master) % (max_len + 1);
      wr_id[i] = next_rand(rng_master) % NUM_IDS;
      rd_len[i] = next_rand(rng_master) % (max_len + 1);
      rd_id[i] = next_rand(rng_master) % NUM_IDS;
    end
    for (int i = 0; i < MAX_TXN; i++) begin
      slv_aw_pair[i] = 1'b0;
      slv_w_hold[i] = NO_HOLD;
    end
    if (test_name.len() > 3 && test_name.substr(0, 2) == "mc_") begin
      directed = 1;
      allow(0, 0, 0);
    end
    ref_reset_run();
    ref_reset_fn();
    master_clear();
    clear_counts();
    interleaves = 0;

    dbg_rst_n_in = 1'b0;
    fn_rst_n_in = 1'b0;
    dbg_en = 1'b1;
    cfg_stop_en = 1'b1;
    cfg_gran = 2'd0;
    release_commands();
    tick(3);
    dbg_rst_n_in = 1'b1;
    fn_rst_n_in = 1'b1;
    tick(4);

    traffic_on = 1;
    case (test_name)
      "pass_disabled": test_pass_disabled();
      "stop_beat": test_stop_random(GRAN_BEAT);
      "stop_burst": test_stop_random(GRAN_BURST);
      "stop_txn": test_stop_random(GRAN_TXN);
      "step_beat": test_step(GRAN_BEAT);
      "step_burst": test_step(GRAN_BURST);
      "step_txn": test_step(GRAN_TXN);
      "read_interleave": test_read_interleave();
      "gran_change": test_gran_change();
      "joint_slave": test_joint_slave();
      "early_write": test_early_write();
      "joint_early": test_joint_early();
      "same_cycle": test_same_cycle();
      "fn_reset": test_fn_reset();
      "dbg_reset": test_dbg_reset();
      "random_all": test_random_all();
      "target_open": test_target_open();
      "mc_f1": test_mc_f1();
      "mc_f2": test_mc_f2();
      "mc_f3": test_mc_f3();
      "mc_f4": test_mc_f4();
      "mc_f5": test_mc_f5();
      "mc_f6": test_mc_f6();
      "beat_step_w_before_aw": test_step_w_before_aw(GRAN_BEAT);
      "burst_step_w_before_aw": test_step_w_before_aw(GRAN_BURST);
      "txn_step_w_before_aw": test_step_w_before_aw(GRAN_TXN);
      "dbg_reset_edge": test_dbg_reset_edge();
      "fn_reset_edge": test_fn_reset_edge();
      default: fail({"unknown test ", test_name});
    endcase
    pass_test();
  end

endmodule
