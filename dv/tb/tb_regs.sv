// Bench for nd_config_regs with sixteen nd_port_regs, an APB master and TAP-window requests
`timescale 1ns / 1ps

module tb_regs;

  `include "nd_defs.vh"

  localparam int NP = 16;
  localparam int NT = NP + 3;
  localparam int NF = ND_NUM_FILTERS;
  localparam int FW = ND_FLT_W;
  localparam int WATCHDOG = 200000;

  // Run control, funnel and sink stubs after the port blocks
  localparam int STUBS = 3;
  localparam int STUB_BASE = NP;
  localparam logic [7:0] STUB_FIRST[STUBS] = '{8'h01, 8'h02, 8'h04};
  localparam logic [7:0] STUB_LAST[STUBS] = '{8'h01, 8'h03, 8'h04};

  // TAP window
  logic tap_req_valid, tap_req_write;
  logic [15:0] tap_req_addr;
  logic [31:0] tap_req_wdata;
  wire tap_rsp_valid, tap_rsp_err;
  wire [31:0] tap_rsp_rdata;

  // Pins and port inputs
  logic dbgen, spiden, fn_rst_active;
  wire [NP-1:0] commit_pending;
  logic [NP-1:0] mon_idle, ev_idle, enc_idle;
  logic [NP-1:0] sh_stopped, sh_settled, sh_quiescent, sh_step_pending;
  logic [ND_SH_WAIT_W-1:0] sh_wait[NP];
  logic [31:0] untracked[NP];

  // Read-out inputs: withheld requests, change count and the monitor's captured words
  logic [2:0] sh_held[NP];
  logic [ND_NI_CMD_W-1:0] up_aw[NP], up_ar[NP];
  logic [ND_NI_WBEAT_W-1:0] up_w[NP];
  logic [31:0] ni_change[NP];
  logic [ND_NI_CAP_W-1:0] ni_captured[NP];
  logic ni_w_nonsecure[NP];
  wire [NP-1:0] ni_capture;
  wire [5:0] ni_index[NP], ni_list_id[NP];

  `include "nd_tb_regs_setup.sv"

  wire [1:0] cfg_gran[NP];
  wire [NF*FW-1:0] cfg_filter[NP];
  wire cfg_trace_data[NP], cfg_stat_filt_en[NP];
  wire [1:0] cfg_stat_filt_sel[NP];
  wire [15:0] cfg_hist_base[NP];
  wire [3:0] cfg_hist_shift[NP];

  for (genvar p = 0; p < NP; p++) begin : g_port
    nd_port_regs u_port_regs (
        .clk                (clk),
        .dbg_rst_n          (dbg_rst_n),
        .dbg_rst_n_clk      (dbg_rst_n_clk),
        .port_index         (4'(p)),
        .rb_valid           (rb_valid),
        .rb_write           (rb_write),
        .rb_addr            (rb_addr),
        .rb_wdata           (rb_wdata),
        .rb_wstrb           (rb_wstrb),
        .rb_secure          (rb_secure),
        .rb_hit             (rb_hit_all[p]),
        .rb_rdata           (rb_rdata_all[p*32+:32]),
        .commit             (commit[p]),
        .mon_idle           (mon_idle[p]),
        .ev_idle            (ev_idle[p]),
        .enc_idle           (enc_idle[p]),
        .sh_stopped         (sh_stopped[p]),
        .sh_settled         (sh_settled[p]),
        .sh_quiescent       (sh_quiescent[p]),
        .sh_step_pending    (sh_step_pending[p]),
        .sh_wait            (sh_wait[p]),
        .mon_untracked_count(untracked[p]),
        .cfg_gran           (cfg_gran[p]),
        .cfg_filter         (cfg_filter[p]),
        .cfg_trace_data     (cfg_trace_data[p]),
        .cfg_stat_filt_en   (cfg_stat_filt_en[p]),
        .cfg_stat_filt_sel  (cfg_stat_filt_sel[p]),
        .cfg_hist_base      (cfg_hist_base[p]),
        .cfg_hist_shift     (cfg_hist_shift[p]),
        .commit_pending     (commit_pending[p]),
        .dbg_en             (dbg_en),
        .sec_dbg_en         (sec_dbg_en),
        .sh_held            (sh_held[p]),
        .up_aw              (up_aw[p]),
        .up_w               (up_w[p]),
        .up_ar              (up_ar[p]),
        .ni_change          (ni_change[p]),
        .ni_captured        (ni_captured[p]),
        .ni_w_nonsecure     (ni_w_nonsecure[p]),
        .ni_capture         (ni_capture[p]),
        .ni_index           (ni_index[p]),
        .ni_list_id         (ni_list_id[p])
    );
  end

  // ---------------------------------------------------------------------
  // Reference model
  localparam logic [31:0] FLT_CTRL_MASK = 32'h3F3F_777F;
  localparam logic [31:0] PARAMS_EXPECT = {8'd0, 8'd48, 4'd4, 4'd4, 8'(NP)};

  typedef struct {
    bit        tap;
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    bit        secure;
    bit [31:0] rdata;
    bit        err;
    bit        sec_dbg;
  } access_t;

  access_t expect_q[$];

  bit [31:0] m_stub[int];
  bit m_ctrl_dbg, m_ctrl_sec, m_ctrl_fn;
  bit [31:0] m_rc[NP], m_trace[NP], m_hist[NP];
  bit [31:0] m_flt[NP][NF][9];
  bit [NP-1:0] m_pending, m_pulse;
  bit [NF*FW-1:0] m_act_filter[NP];
  bit [31:0] m_act_trace[NP], m_act_hist[NP];
  bit m_dbg_at[int], m_sec_at[int];
  bit [2:0] m_sync_first, m_sync_out;
  bit m_ctrl_dbg_prev, m_ctrl_sec_prev;
  int last_owner_tap;
  int completions;
  bit fill_port_read;

  // Read-out state of each port. A write to NI_INDEX in cycle r sets m_ni_take, which
  // becomes the capture pulse of cycle r+1.
  bit [5:0] m_ni_entry[NP], m_ni_list[NP];
  bit [NP-1:0] m_ni_take, m_ni_capture;
  bit [31:0] m_ni_aw_ctrl[NP], m_ni_aw_addr[NP], m_ni_ar_ctrl[NP], m_ni_ar_addr[NP];
  bit m_ni_w_valid[NP], m_ni_w_wait[NP], m_ni_w_last[NP];
  bit [7:0] m_ni_w_strb[NP];
  bit [63:0] m_ni_w_data[NP];

  function automatic bit [31:0] lanes(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] value, bit [3:0] strb,
                                      bit [31:0] mask);
    bit [31:0] m = lanes(strb) & mask;
    return (old_value & ~m) | (value & m);
  endfunction

  // State on the reset pin net. DBG_CTRL, the enables and the pin synchronizers take the
  // clocked net and are modelled in the cycle model.
  function automatic void model_reset();
    m_stub.delete();
    m_pending = '0;
    m_pulse = '0;
    m_ni_take = '0;
    m_ni_capture = '0;
    for (int p = 0; p < NP; p++) begin
      m_rc[p] = 0;
      m_trace[p] = 0;
      m_hist[p] = 0;
      m_act_filter[p] = '0;
      m_act_trace[p] = 0;
      m_act_hist[p] = 0;
      m_ni_entry[p] = 0;
      m_ni_list[p] = 0;
      m_ni_aw_ctrl[p] = 0;
      m_ni_aw_addr[p] = 0;
      m_ni_ar_ctrl[p] = 0;
      m_ni_ar_addr[p] = 0;
      m_ni_w_valid[p] = 0;
      m_ni_w_wait[p] = 0;
      m_ni_w_last[p] = 0;
      m_ni_w_strb[p] = 0;
      m_ni_w_data[p] = 0;
      for (int f = 0; f < NF; f++) for (int r = 0; r < 9; r++) m_flt[p][f][r] = 0;
    end
  endfunction

  function automatic bit [FW-1:0] model_bundle(int p, int f);
    bit [FW-1:0] b = '0;
    bit [  31:0] c = m_flt[p][f][0];
    b[ND_FLT_EN] = c[0];
    b[ND_FLT_ADDR_EN] = c[1];
    b[ND_FLT_DATA_EN] = c[2];
    b[ND_FLT_ID_EN] = c[3];
    b[ND_FLT_DIR_EN] = c[4];
    b[ND_FLT_PROT_EN] = c[5];
    b[ND_FLT_DIR] = c[6];
    b[ND_FLT_PROT_VAL_LSB+:3] = c[10:8];
    b[ND_FLT_PROT_MASK_LSB+:3] = c[14:12];
    b[ND_FLT_ID_VAL_LSB+:6] = c[21:16];
    b[ND_FLT_ID_MASK_LSB+:6] = c[29:24];
    b[ND_FLT_ADDR_LO_LSB+:32] = m_flt[p][f][1];
    b[ND_FLT_ADDR_HI_LSB+:32] = m_flt[p][f][2];
    b[ND_FLT_DATA_VAL_LSB+:64] = {m_flt[p][f][4], m_flt[p][f][3]};
    b[ND_FLT_DATA_MASK_LSB+:64] = {m_flt[p][f][6], m_flt[p][f][5]};
    b[ND_FLT_THRESH_LSB+:32] = m_flt[p][f][7];
    b[ND_FLT_ACTION_LSB+:4] = m_flt[p][f][8][3:0];
    b[ND_FLT_TRACE_EN] = m_trace[p][f];
    return b;
  endfunction

  // Port block decode: returns port or -1, and the offset
  function automatic int port_of(bit [15:0] a, output bit [7:0] off);
    off = a[7:0];
    if (a < 16'h1000) return -1;
    if (((a - 16'h1000) >> 9) >= NP) return -1;
    if (a[8]) return -1;
    return (a - 16'h1000) >> 9;
  endfunction

  function automatic int filter_reg(bit [7:0] off, output int f);
    int rel;
    f = -1;
    if (off < 8'h40) return -1;
    f   = (off - 8'h40) / 8'h30;
    rel = (off - 8'h40) % 8'h30;
    if (f >= NF || rel > 8'h20) begin
      f = -1;
      return -1;
    end
    return rel / 4;
  endfunction

  // Read-out offsets: 0x014 to 0x03C and the words behind filters 0 to 2 of a port block
  function automatic bit ni_offset(bit [7:0] off);
    return (off >= ND_REG_NI_INDEX[7:0] && off <= ND_REG_NI_SUM_HEADS[7:0]) ||
        off inside {ND_REG_NI_AW_CTRL[7:0], ND_REG_NI_AW_ADDR[7:0], ND_REG_NI_AR_CTRL[7:0],
                    ND_REG_NI_AR_ADDR[7:0], ND_REG_NI_W_CTRL[7:0], ND_REG_NI_W_DATA_LO[7:0],
                    ND_REG_NI_W_DATA_HI[7:0]};
  endfunction

  // Access refused by the port: stopped and dbg_en are those of the request cycle
  function automatic bit ni_refused(bit [15:0] a);
    bit [7:0] off;
    int p = port_of({a[15:2], 2'b00}, off);
    return p >= 0 && ni_offset(off) && !(sh_stopped[p] && dbg_en);
  endfunction

  function automatic bit [31:0] ni_word(int p, int k);
    return ni_captured[p][k*32+:32];
  endfunction

  // NI_AW_CTRL and NI_AR_CTRL from a withheld command
  function automatic bit [31:0] ni_command(bit held, bit wait_bit, bit [ND_NI_CMD_W-1:0] cmd);
    bit [31:0] v = '0;
    v[0] = held;
    v[1] = wait_bit;
    if (held) begin
      v[6:4]   = cmd[ND_NI_CMD_PROT_LSB+:3];
      v[9:8]   = cmd[ND_NI_CMD_BURST_LSB+:2];
      v[14:12] = cmd[ND_NI_CMD_SIZE_LSB+:3];
      v[21:16] = cmd[ND_NI_CMD_ID_LSB+:6];
      v[31:24] = cmd[ND_NI_CMD_LEN_LSB+:8];
    end
    return v;
  endfunction

  // Capture of the withheld requests in cycle C, from the inputs of that cycle
  function automatic void ni_take_capture(int p);
    bit [2:0] held = sh_held[p];
    m_ni_aw_ctrl[p] = ni_command(held[0], sh_wait[p][ND_SH_WAIT_AW], up_aw[p]);
    m_ni_aw_addr[p] = held[0] ? up_aw[p][ND_NI_CMD_ADDR_LSB+:32] : 32'd0;
    m_ni_ar_ctrl[p] = ni_command(held[2], sh_wait[p][ND_SH_WAIT_AR], up_ar[p]);
    m_ni_ar_addr[p] = held[2] ? up_ar[p][ND_NI_CMD_ADDR_LSB+:32] : 32'd0;
    m_ni_w_valid[p] = held[1];
    m_ni_w_wait[p] = sh_wait[p][ND_SH_WAIT_W_PEND];
    m_ni_w_last[p] = held[1] & up_w[p][ND_NI_WBEAT_LAST];
    m_ni_w_strb[p] = held[1] ? up_w[p][ND_NI_WBEAT_STRB_LSB+:8] : 8'd0;
    m_ni_w_data[p] = held[1] ? up_w[p][63:0] : 64'd0;
    if (held != 0) ni_held_captures++;
  endfunction

  // Read-out accesses seen at the bus, so a test can tell that it reached every case
  int ni_reads_taken, ni_reads_refused, ni_index_taken, ni_index_refused, ni_other_writes;
  int ni_reads_secure, ni_reads_nonsecure, ni_held_captures;

  function automatic void ni_count_access(bit [15:0] a, bit write, bit refused);
    bit [7:0] off;
    int p = port_of({a[15:2], 2'b00}, off);
    if (p < 0 || !ni_offset(off)) return;
    if (!write && refused) ni_reads_refused++;
    if (!write && !refused) begin
      ni_reads_taken++;
      if (sec_dbg_en) ni_reads_secure++;
      else ni_reads_nonsecure++;
    end
    if (write && off == ND_REG_NI_INDEX[7:0]) begin
      if (refused) ni_index_refused++;
      else ni_index_taken++;
    end else if (write && !refused) begin
      ni_other_writes++;
    end
  endfunction

  // Read-out register as read in cycle r+1, with sec_dbg_en of the request cycle
  function automatic bit [31:0] ni_read(int p, bit [7:0] off, bit sec);
    bit [31:0] ctrl = ni_word(p, ND_NI_WORD_CTRL);
    bit nonsecure = m_ni_w_valid[p] && ni_w_nonsecure[p];
    bit w_shown = sec || nonsecure;
    case (off)
      ND_REG_NI_INDEX[7:0]: return {18'd0, m_ni_list[p], 2'd0, m_ni_entry[p]};
      ND_REG_NI_CHANGE[7:0]: return ni_change[p];
      ND_REG_NI_CAP_CHANGE[7:0]: return ni_word(p, ND_NI_WORD_CHANGE);
      ND_REG_NI_ENT_CTRL[7:0]: return ctrl;
      ND_REG_NI_ENT_ADDR[7:0]: return (sec || ctrl[5]) ? ni_word(p, ND_NI_WORD_ADDR) : 32'd0;
      ND_REG_NI_ENT_ISSUE_LO[7:0]: return ni_word(p, ND_NI_WORD_ISSUE_LO);
      ND_REG_NI_ENT_ISSUE_HI[7:0]: return ni_word(p, ND_NI_WORD_ISSUE_HI);
      ND_REG_NI_ENT_LINKS[7:0]: return ni_word(p, ND_NI_WORD_LINKS);
      ND_REG_NI_SUM_OPEN[7:0]: return ni_word(p, ND_NI_WORD_OPEN);
      ND_REG_NI_SUM_UNTR[7:0]: return ni_word(p, ND_NI_WORD_UNTR);
      ND_REG_NI_SUM_HEADS[7:0]: return ni_word(p, ND_NI_WORD_HEADS);
      ND_REG_NI_AW_CTRL[7:0]: return m_ni_aw_ctrl[p];
      ND_REG_NI_AW_ADDR[7:0]: return (sec || m_ni_aw_ctrl[p][5]) ? m_ni_aw_addr[p] : 32'd0;
      ND_REG_NI_AR_CTRL[7:0]: return m_ni_ar_ctrl[p];
      ND_REG_NI_AR_ADDR[7:0]: return (sec || m_ni_ar_ctrl[p][5]) ? m_ni_ar_addr[p] : 32'd0;
      ND_REG_NI_W_CTRL[7:0]:
      return {
        16'd0, w_shown ? m_ni_w_strb[p] : 8'd0, 4'd0, nonsecure, m_ni_w_last[p], m_ni_w_wait[p], m_ni_w_valid[p]
      };
      ND_REG_NI_W_DATA_LO[7:0]: return w_shown ? m_ni_w_data[p][31:0] : 32'd0;
      ND_REG_NI_W_DATA_HI[7:0]: return w_shown ? m_ni_w_data[p][63:32] : 32'd0;
      default: return 32'd0;
    endcase
  endfunction

  function automatic void model_read(bit [15:0] a, int c, bit sec, output bit hit,
                                     output bit [31:0] d);
    bit [7:0] off;
    int p, f, r;
    hit = 0;
    d = 0;
    a[1:0] = 0;
    if (a[15:8] == 8'h00) begin
      hit = 1;
      case (a[7:0])
        8'h00: d = ND_ID_VALUE;
        8'h04: d = PARAMS_EXPECT;
        8'h08: d = {29'd0, m_ctrl_fn, m_ctrl_sec, m_ctrl_dbg};
        8'h0C: d = {27'd0, m_sync_out[2], m_sec_at[c], m_dbg_at[c], m_sync_out[1], m_sync_out[0]};
        8'h14: d = {{(32 - NP) {1'b0}}, m_pending};
        default: d = 0;
      endcase
    end else if (a[15:8] >= 8'h01 && a[15:8] <= 8'h04) begin
      hit = 1;
      d   = m_stub.exists(a) ? m_stub[a] : 0;
    end else begin
      p = port_of(a, off);
      if (p >= 0) begin
        hit = 1;
        r   = filter_reg(off, f);
        if (ni_offset(off)) d = ni_read(p, off, sec);
        else if (off == 8'h00) d = m_rc[p];
        else if (off == 8'h04)
          d = {
            16'd0,
            enc_idle[p],
            ev_idle[p],
            mon_idle[p],
            m_pending[p],
            2'd0,
            sh_wait[p],
            sh_step_pending[p],
            sh_quiescent[p],
            sh_settled[p],
            sh_stopped[p]
          };
        else if (off == 8'h08) d = m_trace[p];
        else if (off == 8'h0C) d = m_hist[p];
        else if (off == 8'h10) d = untracked[p];
        else if (f >= 0 && r >= 0 && off[1:0] == 0) d = m_flt[p][f][r];
      end
    end
  endfunction

  // With pin_reset set only DBG_CTRL, which runs on at edges 0 and 1, takes the write
  function automatic void model_write(bit [15:0] a, bit [31:0] wd, bit [3:0] ws, bit sec,
                                      bit pin_reset);
    bit [7:0] off;
    int p, f, r;
    a[1:0] = 0;
    if (a[15:8] == 8'h00) begin
      if (a[7:0] == 8'h08 && ws[0]) begin
        m_ctrl_dbg = wd[0];
        m_ctrl_fn  = wd[2];
        if (sec) m_ctrl_sec = wd[1];
      end
      if (pin_reset) return;
      if (a[7:0] == 8'h10) m_pulse = wd[NP-1:0] & lanes(ws);
    end else if (pin_reset) begin
      return;
    end else if (a[15:8] >= 8'h01 && a[15:8] <= 8'h04) begin
      m_stub[a] = merge(m_stub.exists(a) ? m_stub[a] : 0, wd, ws, 32'hFFFF_FFFF);
    end else begin
      p = port_of(a, off);
      if (p >= 0) begin
        r = filter_reg(off, f);
        if (ni_offset(off)) begin
          if (off == ND_REG_NI_INDEX[7:0]) begin
            if (ws[0]) m_ni_entry[p] = wd[5:0];
            if (ws[1]) m_ni_list[p] = wd[13:8];
            m_ni_take[p] = 1'b1;
          end
        end else if (off == 8'h00) m_rc[p] = merge(m_rc[p], wd, ws, 32'h3);
        else if (off == 8'h08) m_trace[p] = merge(m_trace[p], wd, ws, 32'hFF);
        else if (off == 8'h0C) m_hist[p] = merge(m_hist[p], wd, ws, 32'hF_FFFF);
        else if (f >= 0 && r >= 0)
          m_flt[p][f][r] = merge(
              m_flt[p][f][r], wd, ws, (r == 0) ? FLT_CTRL_MASK : (r == 8) ? 32'hF : 32'hFFFF_FFFF
          );
      end
    end
  endfunction

  always @(posedge clk)
    if ($test$plusargs("trace") && cycle < 60)
      $display(
          "c%0d psel=%b pen=%b prdy=%b rbv=%b act=%b tact=%b free=%b",
          cycle,
          psel,
          penable,
          pready,
          rb_valid,
          u_regs.cfg_apb_active_q,
          u_regs.cfg_tap_active_q,
          u_regs.cfg_bus_free
      );

  // Cycle model and per-cycle output checks. At edge e the clocked reset net is read as it
  // was in cycle e-1 (before) and as it will be in cycle e (after). A flop with the net on its
  // reset pin loads only when both are high, and a flop that samples it clears when the first
  // is low.
  always @(posedge clk) begin
    bit clk_before, clk_after, clk_keep;
    bit refused;
    cycle++;
    refused = 0;
    if (cycle > WATCHDOG) fail("watchdog");
    if (dbg_rst_mismatch) fail("bench copy of the clocked reset net differs from nd_rst_sync");
    clk_before = dbg_rst_n_clk;
    clk_after  = dbg_rst_n_clk_next;
    clk_keep   = clk_before && clk_after;

    // Clocked outputs, checked through the reset
    if (dbg_en !== m_dbg_at[cycle])
      fail($sformatf("dbg_en %b expected %b", dbg_en, m_dbg_at[cycle]));
    if (sec_dbg_en !== m_sec_at[cycle])
      fail($sformatf("sec_dbg_en %b expected %b", sec_dbg_en, m_sec_at[cycle]));
    if (fn_rst_req !== m_ctrl_fn) fail($sformatf("fn_rst_req %b expected %b", fn_rst_req, m_ctrl_fn));

    // Pin-net state is cleared from the fall
    if (!dbg_rst_n) begin
      model_reset();
      expect_q.delete();
      last_owner_tap = 0;
      fill_port_read = 0;
    end

    // Outputs of this cycle
    if (commit !== m_pulse) fail($sformatf("commit %b expected %b", commit, m_pulse));
    if (commit_pending !== m_pending)
      fail($sformatf("commit_pending %b expected %b", commit_pending, m_pending));
    for (int p = 0; p < NP; p++) begin
      if (cfg_gran[p] !== m_rc[p][1:0]) fail($sformatf("cfg_gran[%0d]", p));
      if (cfg_filter[p] !== m_act_filter[p]) fail($sformatf("cfg_filter[%0d] differs", p));
      if (cfg_trace_data[p] !== m_act_trace[p][4]) fail($sformatf("cfg_trace_data[%0d]", p));
      if (cfg_stat_filt_en[p] !== m_act_trace[p][5]) fail($sformatf("cfg_stat_filt_en[%0d]", p));
      if (cfg_stat_filt_sel[p] !== m_act_trace[p][7:6])
        fail($sformatf("cfg_stat_filt_sel[%0d]", p));
      if (cfg_hist_base[p] !== m_act_hist[p][15:0]) fail($sformatf("cfg_hist_base[%0d]", p));
      if (cfg_hist_shift[p] !== m_act_hist[p][19:16]) fail($sformatf("cfg_hist_shift[%0d]", p));
      if (ni_index[p] !== m_ni_entry[p] || ni_list_id[p] !== m_ni_list[p])
        fail($sformatf("port %0d ni_index %0d ni_list_id %0d expected %0d %0d", p, ni_index[p],
                       ni_list_id[p], m_ni_entry[p], m_ni_list[p]));
    end
    if (ni_capture !== m_ni_capture)
      fail($sformatf("ni_capture %b expected %b", ni_capture, m_ni_capture));

    if (dbg_rst_n) begin
      // Port registers sample their status inputs one cycle into the access
      if (fill_port_read) begin
        bit hit;
        bit [31:0] d;
        model_read(expect_q[$].addr, cycle, expect_q[$].sec_dbg, hit, d);
        expect_q[$].rdata = d;
        fill_port_read = 0;
      end

      // Capture cycle of each port
      for (int p = 0; p < NP; p++) if (m_ni_capture[p]) ni_take_capture(p);

      // Commit copies the shadow as it stands in the copy cycle
      for (int p = 0; p < NP; p++) begin
        if (m_pending[p] && mon_idle[p] && ev_idle[p] && enc_idle[p]) begin
          for (int f = 0; f < NF; f++) m_act_filter[p][f*FW+:FW] = model_bundle(p, f);
          m_act_trace[p] = m_trace[p];
          m_act_hist[p]  = m_hist[p];
          m_pending[p]   = 1'b0;
        end
        if (m_pulse[p]) m_pending[p] = 1'b1;
      end
      m_pulse = '0;
    end

    // Bus request of this cycle. During the pin reset no answer comes back, but DBG_CTRL
    // still takes a write up to edge 1.
    if (rb_valid) begin
      if (dbg_rst_n) begin
        access_t e;
        bit hit;
        bit [31:0] d;
        e.write  = rb_write;
        e.addr   = rb_addr;
        e.wdata  = rb_wdata;
        e.wstrb  = rb_wstrb;
        e.secure = rb_secure;
        e.sec_dbg = sec_dbg_en;
        model_read(rb_addr, cycle, sec_dbg_en, hit, d);
        refused = ni_refused(rb_addr);
        if (refused) begin
          hit = 0;
          d   = 0;
        end
        ni_count_access(rb_addr, rb_write, refused);
        e.rdata = d;
        e.err   = !hit;
        expect_q.push_back(e);
        fill_port_read = !rb_write && hit && rb_addr >= 16'h1000;
      end
      if (rb_write && !refused) model_write(rb_addr, rb_wdata, rb_wstrb, rb_secure, !dbg_rst_n);
    end
    m_ni_capture = dbg_rst_n ? m_ni_take : '0;
    m_ni_take = '0;

    // DBG_CTRL after this edge, FN_RST_REQ by a synchronous clear
    if (!clk_keep) begin
      m_ctrl_dbg = 0;
      m_ctrl_sec = 0;
    end
    if (!clk_before) m_ctrl_fn = 0;

    // Enables and the pin synchronizers after this edge
    m_dbg_at[cycle+1] = clk_keep && m_ctrl_dbg_prev && m_sync_out[0];
    m_sec_at[cycle+1] = clk_keep && m_ctrl_dbg_prev && m_sync_out[0] && m_ctrl_sec_prev &&
        m_sync_out[1];
    m_sync_out = clk_keep ? m_sync_first : 3'b000;
    m_sync_first = clk_keep ? {fn_rst_active, spiden, dbgen} : 3'b000;
    m_ctrl_dbg_prev = m_ctrl_dbg;
    m_ctrl_sec_prev = m_ctrl_sec;
  end

  // Clocked outputs change only at clock edges, never at the fall of the reset
  always @(dbg_en or sec_dbg_en or fn_rst_req)
    if (cycle > 2 && !at_rising_edge())
      fail($sformatf("dbg_en, sec_dbg_en or fn_rst_req changed between edges at %0t", $realtime));

  always @(rb_valid or rb_write or rb_addr or rb_wdata or rb_wstrb or rb_secure)
    if (cycle > 2 && !at_rising_edge())
      fail($sformatf("register bus request changed between edges at %0t", $realtime));

  // Mid-cycle samples, kept while a test asks for them
  bit record_mid;
  bit mid_dbg_en[int], mid_sec_dbg_en[int], mid_fn_rst_req[int], mid_rb_valid[int];
  bit [15:0] mid_rb_addr[int];

  always @(negedge clk)
    if (record_mid) begin
      mid_dbg_en[cycle] = dbg_en;
      mid_sec_dbg_en[cycle] = sec_dbg_en;
      mid_fn_rst_req[cycle] = fn_rst_req;
      mid_rb_valid[cycle] = rb_valid;
      mid_rb_addr[cycle] = rb_addr;
    end

  // Read-out stimulus. With ni_drive set every withheld request, wait bit and change count
  // is drawn again at every edge, so a capture one cycle early or late reads other values.
  // Each port stays stopped or running for a few cycles at a time.
  bit ni_drive;
  int ni_stop_pct = 70;

  function automatic bit [ND_NI_CMD_W-1:0] rand_command();
    bit [ND_NI_CMD_W-1:0] c = '0;
    c[ND_NI_CMD_ID_LSB+:6] = 6'($urandom);
    c[ND_NI_CMD_ADDR_LSB+:32] = $urandom;
    c[ND_NI_CMD_LEN_LSB+:8] = 8'($urandom);
    c[ND_NI_CMD_SIZE_LSB+:3] = 3'($urandom);
    c[ND_NI_CMD_BURST_LSB+:2] = 2'($urandom);
    c[ND_NI_CMD_PROT_LSB+:3] = 3'($urandom);
    return c;
  endfunction

  task automatic ni_random_inputs(int p);
    sh_held[p] <= 3'($urandom);
    sh_wait[p] <= 6'($urandom);
    up_aw[p] <= rand_command();
    up_ar[p] <= rand_command();
    up_w[p] <= {1'($urandom), 8'($urandom), $urandom, $urandom};
    ni_change[p] <= $urandom;
  endtask

  always @(posedge clk)
    if (ni_drive) begin
      bit [NP-1:0] stopped = sh_stopped;
      for (int p = 0; p < NP; p++) begin
        if ($urandom_range(0, 3) == 0) stopped[p] = $urandom_range(0, 99) < ni_stop_pct;
        ni_random_inputs(p);
      end
      sh_stopped <= stopped;
    end

  // Stand-in for the monitor's captured words: new legal field values at every capture pulse,
  // cleared by the debug reset like the monitor's own registers
  function automatic bit [ND_NI_CAP_W-1:0] rand_captured();
    bit [ND_NI_CAP_W-1:0] v;
    v[ND_NI_WORD_CHANGE*32+:32] = $urandom;
    v[ND_NI_WORD_CTRL*32+:32] = $urandom & 32'hFF3F_737F;
    v[ND_NI_WORD_ADDR*32+:32] = $urandom;
    v[ND_NI_WORD_ISSUE_LO*32+:32] = $urandom;
    v[ND_NI_WORD_ISSUE_HI*32+:32] = $urandom & 32'h0000_FFFF;
    v[ND_NI_WORD_LINKS*32+:32] = $urandom & 32'h00BF_BFFF;
    v[ND_NI_WORD_OPEN*32+:32] = $urandom & 32'h01FF_3F3F;
    v[ND_NI_WORD_UNTR*32+:32] = $urandom & 32'h0000_0FFF;
    v[ND_NI_WORD_HEADS*32+:32] = $urandom & 32'h00BF_BFBF;
    return v;
  endfunction

  always @(posedge clk or negedge dbg_rst_n)
    for (int p = 0; p < NP; p++) begin
      if (!dbg_rst_n) begin
        ni_captured[p] <= '0;
        ni_w_nonsecure[p] <= 1'b0;
      end else if (ni_capture[p]) begin
        ni_captured[p] <= rand_captured();
        ni_w_nonsecure[p] <= 1'($urandom);
      end
    end

  // Completion check against the access recorded at the bus
  task automatic check_completion(bit tap, bit write, bit [15:0] addr, bit [31:0] wdata,
                                  bit [3:0] strb, bit secure, bit [31:0] rdata, bit err);
    access_t e;
    if (expect_q.size() == 0) fail("completion without a bus access");
    e = expect_q.pop_front();
    if (e.addr !== {addr[15:2], 2'b00} || e.write !== write)
      fail($sformatf(
           "bus carried %s %h, master asked %s %h",
           e.write ? "W" : "R",
           e.addr,
           write ? "W" : "R",
           addr
           ));
    if (write && (e.wdata !== wdata || e.wstrb !== strb))
      fail($sformatf("write data %h/%b expected %h/%b", e.wdata, e.wstrb, wdata, strb));
    if (!write && e.wstrb !== 4'b0) fail("read with strobes");
    if (e.secure !== secure) fail($sformatf("rb_secure %b expected %b", e.secure, secure));
    if (err !== e.err)
      fail($sformatf("%s %h error %b expected %b", tap ? "TAP" : "APB", addr, err, e.err));
    if (!write && rdata !== e.rdata)
      fail($sformatf("%s read %h = %h expected %h", tap ? "TAP" : "APB", addr, rdata, e.rdata));
    last_owner_tap = tap;
    completions++;
  endtask

  // ---------------------------------------------------------------------
  // Masters. Each task is entered just after a rising edge.
  int apb_done_cycle, tap_done_cycle;

  // Edge number from simulation time, free of process order at the edge
  function automatic int edge_count();
    return int'($floor(($realtime - 5.208) / 10.416 + 0.01));
  endfunction

  task automatic apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            bit [2:0] prot, output bit [31:0] rdata, output bit err);
    // Inputs change 1 ps after the edge, outputs are sampled at the edge.
    #1ps;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0;
    pprot   = prot;
    @(posedge clk);
    #1ps;
    penable = 1'b1;
    do @(posedge clk); while (!(pready && dbg_rst_n));
    rdata = prdata;
    err   = pslverr;
    #1ps;
    psel    = 1'b0;
    penable = 1'b0;
    apb_done_cycle = edge_count();
    if ($test$plusargs("verbose"))
      $display(
          "%0d APB %s %h %h err=%b", cycle, write ? "W" : "R", addr, write ? wdata : rdata, err
      );
    check_completion(0, write, addr, wdata, write ? strb : 4'b0, ~prot[1], rdata, err);
  endtask

  // The master behaves as the TAP's clk side. It takes a response in cycles 0 and 1 of a debug
  // reset, which must be an error, and it drops the request when the clocked net falls. Either
  // way the access is lost, and tap_lost tells the test.
  bit tap_lost;

  task automatic tap_access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err);
    bit answered;
    #1ps;
    tap_req_valid = 1'b1;
    tap_req_write = write;
    tap_req_addr  = addr;
    tap_req_wdata = wdata;
    do begin
      @(posedge clk);
      answered = tap_rsp_valid;
    end while (!answered && dbg_rst_n_clk_next);
    rdata = answered ? tap_rsp_rdata : 32'h0;
    err   = answered ? tap_rsp_err : 1'b1;
    tap_lost = !dbg_rst_n;
    if (!answered && dbg_rst_n) fail("TAP request dropped outside a debug reset");
    if ($test$plusargs("verbose"))
      $display("%0d TAP %s %h %h err=%b%s", cycle, write ? "W" : "R", addr, write ? wdata : rdata,
               err, answered ? "" : " dropped");
    #1ps;
    tap_req_valid  = 1'b0;
    tap_done_cycle = edge_count();
    if (tap_lost) begin
      if (answered && (!err || rdata !== 0))
        fail($sformatf("TAP response during the debug reset: error %b data %h", err, rdata));
    end else begin
      check_completion(1, write, addr, wdata, write ? 4'hF : 4'h0, 1'b0, rdata, err);
    end
  endtask

  // Checked accesses with the expected outcome given by the test
  task automatic apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit secure = 1);
    bit [31:0] rdata;
    bit err;
    apb_access(1, addr, data, strb, {1'b0, ~secure, 1'b0}, rdata, err);
  endtask

  task automatic apb_read(bit [15:0] addr, output bit [31:0] rdata, input bit secure = 1);
    bit err;
    apb_access(0, addr, 0, 0, {1'b0, ~secure, 1'b0}, rdata, err);
  endtask

  // ---------------------------------------------------------------------
  // Address pools for random traffic
  bit [15:0] pool[$];
  bit [15:0] pool_other[$];

  function automatic bit [15:0] port_base(int p);
    return 16'h1000 + 16'(p) * 16'h200;
  endfunction

  function automatic bit [7:0] rand_filter_offset();
    return 8'h40 + 8'($urandom_range(0, NF - 1)) * 8'h30 + 8'($urandom_range(0, 8)) * 4;
  endfunction

  function automatic void build_pool();
    for (int a = 0; a < 8'h20; a += 4) pool_other.push_back(a);
    pool_other.push_back(16'h00FC);
    pool_other.push_back(16'h0100);
    pool_other.push_back(16'h0104);
    pool_other.push_back(16'h0200);
    pool_other.push_back(16'h03FC);
    pool_other.push_back(16'h0400);
    pool_other.push_back(16'h0500);
    pool_other.push_back(16'h0800);
    pool_other.push_back(16'h0FFC);
    pool_other.push_back(16'h1100);
    pool_other.push_back(16'h1300);
    pool_other.push_back(port_base(NP - 1) + 16'h100);
    pool_other.push_back(port_base(NP));
    pool_other.push_back(port_base(NP) + 16'h1FC);
    pool_other.push_back(16'h8000);
    pool_other.push_back(16'hFFFC);
    pool = pool_other;
    for (int p = 0; p < NP; p++) begin
      for (int off = 0; off < 'h40; off += 4) pool.push_back(port_base(p) + off);
      for (int off = 'h40; off < 'h100; off += 4) pool.push_back(port_base(p) + off);
    end
  endfunction

  // Half of the picks go to the global, stub and unmapped addresses, which the port blocks
  // would otherwise crowd out at sixteen ports.
  function automatic bit [15:0] pick_addr();
    if ($urandom_range(0, 1)) return pool_other[$urandom_range(0, pool_other.size() - 1)];
    return pool[$urandom_range(0, pool.size() - 1)];
  endfunction

  function automatic bit [31:0] rand_data();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'hFFFF_FFFF;
      1: return 32'h0;
      default: return $urandom;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic test_apb_basic();
    bit [31:0] d;
    bit err;
    int start;
    apb_read(ND_REG_ID, d);
    if (d !== ND_ID_VALUE) fail("ID");
    apb_read(ND_REG_PARAMS, d);
    // Bus free: setup plus exactly six access cycles
    start = edge_count();
    apb_access(1, 16'h0400, 32'hA5A5_0F0F, 4'hF, 3'b000, d, err);
    if (apb_done_cycle - start != 7)
      fail($sformatf("transfer took %0d cycles", apb_done_cycle - start));
    // Back-to-back transfers
    for (int i = 0; i < 20; i++) begin
      apb_access($urandom_range(0, 1), pick_addr(), rand_data(), 4'($urandom), 3'($urandom), d, err);
      if ($urandom_range(0, 1)) wait_cycles($urandom_range(1, 3));
    end
    // Unmapped addresses
    foreach (pool[i]) begin
      apb_access(0, pool[i], 0, 0, 3'b000, d, err);
    end
    apb_access(1, 16'h0800, 32'h1, 4'hF, 3'b000, d, err);
    if (!err) fail("unmapped write without PSLVERR");
    apb_access(0, 16'h1100, 0, 0, 3'b000, d, err);
    if (!err) fail("event unit region without a target gave no PSLVERR");
  endtask

  task automatic test_random(int count);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          bit [31:0] d;
          bit err;
          apb_access($urandom_range(0, 1), pick_addr() | 16'($urandom_range(0, 3)), rand_data(),
                     4'($urandom), 3'($urandom), d, err);
          if ($urandom_range(0, 2) == 0) wait_cycles($urandom_range(1, 6));
        end
      end
      begin
        for (int i = 0; i < count / 2; i++) begin
          bit [31:0] d;
          bit err;
          tap_access($urandom_range(0, 1), pick_addr(), rand_data(), d, err);
          wait_cycles($urandom_range(0, 10));
        end
      end
      begin
        for (int i = 0; i < count / 8; i++) begin
          wait_cycles($urandom_range(5, 60));
          dbgen <= $urandom_range(0, 3) != 0;
          spiden <= $urandom_range(0, 1);
          fn_rst_active <= $urandom_range(0, 1);
          for (int p = 0; p < NP; p++) begin
            sh_stopped[p] <= $urandom;
            sh_settled[p] <= $urandom;
            sh_quiescent[p] <= $urandom;
            sh_step_pending[p] <= $urandom;
            untracked[p] <= $urandom;
            ni_random_inputs(p);
          end
        end
      end
    join
  endtask

  task automatic test_secure();
    bit [31:0] d;
    for (int combo = 0; combo < 16; combo++) begin
      @(posedge clk);
      dbgen  <= combo[0];
      spiden <= combo[1];
      wait_cycles(4);
      // Non-secure write tries to set everything, then a secure one
      apb_write(ND_REG_DBG_CTRL, 32'h3, 4'hF, combo[2]);
      apb_read(ND_REG_DBG_CTRL, d);
      apb_read(ND_REG_DBG_STATUS, d);
      if (d[2] !== combo[0]) fail("effective dbg_en");
      if (d[3] !== (combo[0] & combo[1] & combo[2])) fail("effective sec_dbg_en");
      begin
        bit [31:0] rd;
        bit err;
        tap_access(1, ND_REG_DBG_CTRL, combo[3] ? 32'h1 : 32'h0, rd, err);
      end
      apb_read(ND_REG_DBG_CTRL, d);
      if (d[1] !== combo[2]) fail("TAP write changed SEC_EN");
      // Non-secure write of zero leaves SEC_EN
      apb_write(ND_REG_DBG_CTRL, 32'h1, 4'hF, 0);
      apb_read(ND_REG_DBG_STATUS, d);
      apb_write(ND_REG_DBG_CTRL, 32'h0, 4'hF, 1);
      // PSTRB without lane 0 changes nothing
      apb_write(ND_REG_DBG_CTRL, 32'h7, 4'hE, 1);
      apb_read(ND_REG_DBG_CTRL, d);
      if (d !== 0) fail("write without lane 0 changed DBG_CTRL");
    end
  endtask

  // Filter shadow writes, commits and idle inputs
  task automatic test_commit();
    bit [31:0] d;
    mon_idle <= '0;
    ev_idle  <= '0;
    enc_idle <= '0;
    for (int round = 0; round < 12; round++) begin
      int p = $urandom_range(0, NP - 1);
      for (int i = 0; i < 12; i++) begin
        bit [7:0] off = rand_filter_offset();
        if (i == 0) off = 8'h08;
        if (i == 1) off = 8'h0C;
        apb_write(port_base(p) + off, rand_data(), 4'($urandom));
      end
      apb_write(ND_REG_COMMIT, 32'h1 << p);
      apb_read(ND_REG_COMMIT_PENDING, d);
      if (d[p] !== 1'b1) fail("commit not pending while busy");
      // A shadow write while pending is part of the later copy
      apb_write(port_base(p) + 8'h40, rand_data());
      // Raise the idle inputs one by one at random times
      wait_cycles($urandom_range(0, 5));
      mon_idle[p] <= 1'b1;
      wait_cycles($urandom_range(0, 5));
      enc_idle[p] <= 1'b1;
      wait_cycles($urandom_range(0, 5));
      if (round % 3 == 2) begin
        // Copy in the very cycle a shadow write lands, which stays in the shadow
        fork
          apb_write(port_base(p) + 8'h44, rand_data());
          begin
            while (!(rb_valid === 1'b1)) @(negedge clk);
            ev_idle[p] = 1'b1;
          end
        join
      end else begin
        ev_idle[p] <= 1'b1;
      end
      wait_cycles(3);
      apb_read(ND_REG_COMMIT_PENDING, d);
      apb_read(port_base(p) + 8'h04, d);
      if (d[12] !== 1'b0) fail("PORT_STATUS shows pending after the copy");
      // A commit with everything idle copies at once
      if (round % 4 == 1) begin
        apb_write(ND_REG_COMMIT, 32'h3);
      end
      wait_cycles(2);
      mon_idle <= '0;
      ev_idle  <= '0;
      enc_idle <= '0;
      wait_cycles(1);
    end
  endtask

  // APB and TAP requests presented in the same cycle
  task automatic test_arb();
    for (int i = 0; i < 40; i++) begin
      int first_tap;
      // After reset the APB counts as served last
      int expect_first_tap = !last_owner_tap;
      bit [15:0] apb_addr = 16'h0400 + 16'(i * 4);
      bit [15:0] tap_addr = 16'h0100 + 16'(i * 4);
      fork
        begin
          bit [31:0] d;
          bit err;
          apb_access(1, apb_addr, $urandom, 4'hF, 3'b010, d, err);
        end
        begin
          bit [31:0] d;
          bit err;
          // the APB request reaches the arbiter two edges after PSEL
          wait_cycles(2);
          tap_access(1, tap_addr, $urandom, d, err);
        end
      join
      first_tap = tap_done_cycle < apb_done_cycle;
      if (first_tap != expect_first_tap)
        fail($sformatf("round %0d served %s first", i, first_tap ? "TAP" : "APB"));
      if ((first_tap ? apb_done_cycle - tap_done_cycle : tap_done_cycle - apb_done_cycle) != 4)
        fail("second access not served in the next slot");
      // Sometimes let one side go alone so the order alternates from both states
      if (i % 5 == 4) begin
        bit [31:0] d;
        bit err;
        if ($urandom_range(0, 1)) apb_access(0, ND_REG_ID, 0, 0, 3'b0, d, err);
        else tap_access(0, ND_REG_ID, 0, d, err);
      end
      @(posedge clk);
    end
  endtask

  // Every word of every port block, the event unit halves, which have no target here, and the
  // space below and past the port blocks
  task automatic test_port_map();
    bit [31:0] d;
    bit err;

    // distinct contents in every port, then a second pass under random strobes, read-only and
    // unused offsets included
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < NP; p++) begin
        for (int off = 0; off < 'h100; off += 4) begin
          bit [3:0] strb = pass ? 4'($urandom) : 4'hF;
          apb_write(port_base(p) + off, $urandom, strb);
        end
      end
    end

    // lower halves, one port in four through the TAP
    for (int p = 0; p < NP; p++) begin
      for (int off = 0; off < 'h100; off += 4) begin
        if (p % 4 == 3) tap_access(0, port_base(p) + off, 0, d, err);
        else apb_access(0, port_base(p) + off, 0, 0, 3'b000, d, err);
        if (err && !ni_offset(8'(off))) fail($sformatf("port %0d offset %02h gave an error", p, off));
      end
      apb_access($urandom_range(0, 1), port_base(p) + 16'h100 + 16'($urandom_range(0, 63)) * 4,
                 $urandom, 4'hF, 3'b000, d, err);
      if (!err) fail($sformatf("event unit half of port %0d answered without a target", p));
    end

    // no target below the port blocks or past the last one
    for (int a = 'h0500; a < 'h1000; a += 'h100) begin
      apb_access(0, 16'(a), 0, 0, 3'b000, d, err);
      if (!err) fail($sformatf("%04h answered", a));
      apb_access(1, 16'(a + 'hFC), $urandom, 4'hF, 3'b000, d, err);
      if (!err) fail($sformatf("write to %04h answered", a + 'hFC));
    end
    for (int a = port_base(NP); a < 'h10000; a += 'h200) begin
      bit [15:0] other = 16'(a) + 16'($urandom_range(0, 127)) * 4;
      apb_access(0, 16'(a), 0, 0, 3'b000, d, err);
      if (!err) fail($sformatf("%04h past the last port answered", a));
      apb_access(1, other, $urandom, 4'hF, 3'b000, d, err);
      if (!err) fail($sformatf("write to %04h past the last port answered", other));
      tap_access(0, 16'(a + 'h1FC), 0, d, err);
      if (!err) fail($sformatf("TAP read of %04h past the last port answered", a + 'h1FC));
    end

    // writes past the last port must not have landed in a port block
    for (int p = 0; p < NP; p++) begin
      apb_read(port_base(p), d);
      apb_read(port_base(p) + 8'h08, d);
      apb_read(port_base(p) + 8'h0C, d);
      apb_read(port_base(p) + rand_filter_offset(), d);
    end
  endtask

  task automatic write_shadow(int p);
    apb_write(port_base(p) + 8'h08, rand_data(), 4'($urandom));
    apb_write(port_base(p) + 8'h0C, rand_data(), 4'($urandom));
    repeat (4) apb_write(port_base(p) + rand_filter_offset(), $urandom);
  endtask

  // Commits of many ports at once, each port copying when its own idle inputs rise
  task automatic test_commit_all();
    bit [31:0] d;
    int order[$];
    for (int p = 0; p < NP; p++) order.push_back(p);
    mon_idle <= '0;
    ev_idle  <= '0;
    enc_idle <= '0;
    for (int round = 0; round < 6; round++) begin
      bit [NP-1:0] mask = (round == 0) ? '1 : NP'($urandom);
      for (int p = 0; p < NP; p++) write_shadow(p);

      // bits above the last port have no commit to pulse
      apb_write(ND_REG_COMMIT, {~16'($urandom), 16'(mask)});
      apb_read(ND_REG_COMMIT_PENDING, d);
      if (d !== 32'(mask)) fail($sformatf("COMMIT_PENDING %08h after a commit of %04h", d, mask));

      // shadow writes while pending go into the copy
      for (int i = 0; i < 4; i++) write_shadow($urandom_range(0, NP - 1));

      // Idle inputs rise port by port in random order, at least a cycle apart. When one
      // statement makes two nonblocking writes to bits of a vector in one time step, Verilator
      // 5.052 keeps only the last of them.
      order.shuffle();
      foreach (order[i]) begin
        int p = order[i];
        wait_cycles($urandom_range(1, 3));
        mon_idle[p] <= 1'b1;
        wait_cycles($urandom_range(0, 3));
        enc_idle[p] <= 1'b1;
        wait_cycles($urandom_range(0, 3));
        ev_idle[p] <= 1'b1;
      end
      wait_cycles(3);
      apb_read(ND_REG_COMMIT_PENDING, d);
      if (d !== 0) fail($sformatf("COMMIT_PENDING %08h with every port idle", d));
      mon_idle <= '0;
      ev_idle  <= '0;
      enc_idle <= '0;
      wait_cycles(1);
    end

    // with every port idle the copy follows the pulse, and lane 1 alone reaches ports 8 to 15
    mon_idle <= '1;
    ev_idle  <= '1;
    enc_idle <= '1;
    for (int p = 0; p < NP; p++) write_shadow(p);
    apb_write(ND_REG_COMMIT, 32'hFFFF_FFFF, 4'b0010);
    for (int p = 0; p < NP; p++) write_shadow(p);
    apb_write(ND_REG_COMMIT, 32'hFFFF_FFFF, 4'b1101);
    wait_cycles(3);
    apb_read(ND_REG_COMMIT_PENDING, d);
    if (d !== 0) fail($sformatf("COMMIT_PENDING %08h with every port idle", d));
  endtask

  // Debug reset alone, with accesses in flight and in the first cycle after it
  task automatic test_dbg_reset();
    for (int round = 0; round < 10; round++) begin
      bit [31:0] d;
      bit err;
      int reset_len = $urandom_range(1, 20);
      apb_write(ND_REG_DBG_CTRL, 32'h7);
      apb_write(16'h1000 + 8'h40, 32'hFFFF_FFFF);
      apb_write(ND_REG_COMMIT, 32'h1);
      apb_write(16'h0104, 32'h1234_5678);
      fork
        begin
          apb_access(1, 16'h1000 + 8'h44, $urandom, 4'hF, 3'b000, d, err);
        end
        begin
          tap_access(0, 16'h0104, 0, d, err);
          if (d !== 32'h0) fail("TAP read after debug reset sees old data");
        end
        begin
          wait_cycles($urandom_range(0, 4));
          #($urandom_range(1, 9000) * 1ps);
          dbg_rst_raw_n = 1'b0;
          #1ns;
          if (pready !== 1'b0) fail("PREADY during debug reset");
          repeat (reset_len) @(posedge clk);
          #($urandom_range(1, 9000) * 1ps);
          dbg_rst_raw_n = 1'b1;
        end
      join
      // Access whose setup is the first cycle after release
      dbg_rst_raw_n = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      dbg_rst_raw_n = 1'b1;
      while (dbg_rst_n !== 1'b1) @(posedge clk);
      fork
        apb_read(ND_REG_DBG_CTRL, d);
        begin
          bit [31:0] rd;
          bit e2;
          tap_access(0, 16'h1040, 0, rd, e2);
          if (rd !== 0) fail("filter not reset");
        end
      join
      if (d !== 0) fail("DBG_CTRL not reset");
    end
  endtask

  // Read-out tests

  localparam bit [15:0] NI_HELD_OFFSETS[7] = '{
      ND_REG_NI_AW_CTRL,
      ND_REG_NI_AW_ADDR,
      ND_REG_NI_AR_CTRL,
      ND_REG_NI_AR_ADDR,
      ND_REG_NI_W_CTRL,
      ND_REG_NI_W_DATA_LO,
      ND_REG_NI_W_DATA_HI
  };

  function automatic bit [7:0] rand_ni_offset();
    int k = $urandom_range(0, 17);
    if (k < 11) return ND_REG_NI_INDEX[7:0] + 8'(k * 4);
    return NI_HELD_OFFSETS[k-11][7:0];
  endfunction

  // An index write, a read, or a write to a read-only offset of port p
  task automatic ni_access(bit tap, int p);
    bit [31:0] d;
    bit err;
    int kind = $urandom_range(0, 9);
    bit write = kind < 3 || kind == 9;
    bit [15:0] addr = port_base(p) + 16'((kind < 3) ? ND_REG_NI_INDEX[7:0] : rand_ni_offset());
    bit [3:0] strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
    if (tap) tap_access(write, addr, $urandom, d, err);
    else apb_access(write, addr, $urandom, strb, {1'b0, 1'($urandom), 1'b0}, d, err);
  endtask

  // Index writes and reads on three ports while the stop bits, the withheld requests and the
  // debug and secure enables move under them
  task automatic test_ni_access(int count);
    int ports[3] = '{0, $urandom_range(1, NP - 2), NP - 1};
    bit accesses_done = 0;
    apb_write(ND_REG_DBG_CTRL, 32'h3);
    wait_cycles(4);
    ni_drive = 1;
    fork
      begin
        fork
          for (int i = 0; i < count; i++) begin
            ni_access(0, ports[$urandom_range(0, 2)]);
            if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 4));
          end
          for (int i = 0; i < count / 4; i++) begin
            ni_access(1, ports[$urandom_range(0, 2)]);
            wait_cycles($urandom_range(0, 8));
          end
        join
        accesses_done = 1;
      end
      while (!accesses_done) begin
        wait_cycles($urandom_range(4, 40));
        dbgen  <= $urandom_range(0, 6) != 0;
        spiden <= $urandom_range(0, 1);
      end
    join
    ni_drive = 0;
    $display("read-out: reads %0d taken (%0d with sec_dbg_en, %0d without), %0d refused; index writes %0d taken, %0d refused; %0d read-only writes; %0d captures with a withheld request",
             ni_reads_taken, ni_reads_secure, ni_reads_nonsecure, ni_reads_refused, ni_index_taken,
             ni_index_refused, ni_other_writes, ni_held_captures);
    if (ni_reads_refused < 20 || ni_index_refused < 5 || ni_reads_secure < 10 || ni_reads_nonsecure < 10 ||
        ni_index_taken < 20 || ni_held_captures < 10 || ni_other_writes < 3)
      fail("read-out cases not all reached");
  endtask

  // Debug resets after a capture, half of them falling in the capture cycle of an index write
  task automatic test_ni_dbg_reset(int rounds);
    bit [7:0] captured[7] = '{
        ND_REG_NI_AW_CTRL[7:0],
        ND_REG_NI_AW_ADDR[7:0],
        ND_REG_NI_AR_CTRL[7:0],
        ND_REG_NI_AR_ADDR[7:0],
        ND_REG_NI_W_CTRL[7:0],
        ND_REG_NI_W_DATA_LO[7:0],
        ND_REG_NI_W_DATA_HI[7:0]
    };
    ni_stop_pct = 100;
    sh_stopped <= '1;
    ni_drive = 1;
    for (int round = 0; round < rounds; round++) begin
      int p = $urandom_range(0, NP - 1);
      bit [15:0] index_addr = port_base(p) + 16'(ND_REG_NI_INDEX[7:0]);
      bit in_capture = round % 2;
      bit [31:0] d;
      bit err;

      apb_write(ND_REG_DBG_CTRL, 32'h3);
      wait_cycles(4);
      apb_write(index_addr, $urandom);
      apb_read(port_base(p) + 16'(ND_REG_NI_AW_CTRL[7:0]), d);
      apb_read(port_base(p) + 16'(ND_REG_NI_W_DATA_LO[7:0]), d);
      fork
        apb_access(1, index_addr, $urandom, 4'hF, 3'b000, d, err);
        begin
          if (in_capture) begin
            do @(negedge clk); while (!(rb_valid === 1'b1 && rb_write === 1'b1 && rb_addr === index_addr));
            @(posedge clk);
          end else begin
            wait_cycles($urandom_range(0, 8));
          end
          #($urandom_range(1, 9000) * 1ps);
          dbg_rst_raw_n = 1'b0;
          repeat ($urandom_range(1, 6)) @(posedge clk);
          #($urandom_range(1, 9000) * 1ps);
          dbg_rst_raw_n = 1'b1;
        end
      join
      while (dbg_rst_n !== 1'b1) @(posedge clk);
      wait_cycles(2);

      // refused until debug is enabled again, then the index and the captures read zero
      apb_access(0, index_addr, 0, 0, 3'b000, d, err);
      if (!err || d !== 0) fail("read-out answered before debug was enabled again");
      apb_write(ND_REG_DBG_CTRL, 32'h3);
      wait_cycles(4);
      apb_read(index_addr, d);
      if (d !== 0) fail($sformatf("NI_INDEX %h after the debug reset", d));
      foreach (captured[i]) begin
        apb_read(port_base(p) + 16'(captured[i]), d);
        if (d !== 0) fail($sformatf("read-out offset %02h reads %h after the debug reset", captured[i], d));
      end
    end
    ni_drive = 0;
  endtask

  function automatic logic [57:0] clocked_outputs();
    return {dbg_en, sec_dbg_en, fn_rst_req, rb_valid, rb_write, rb_secure, rb_wstrb, rb_addr, rb_wdata};
  endfunction

  // Debug resets that fall at points across cycle -1 while an APB transfer, and sometimes a TAP
  // access, waits. In every fourth round the fall comes in the bus cycle of a DBG_CTRL write, and
  // in the next one the write is on the bus in cycle 0. An APB transfer alone reaches the bus
  // three cycles after its setup cycle.
  task automatic test_dbg_reset_edge(int rounds);
    real offsets[8] = '{0.001, 0.1, 1.0, 2.6, 5.2, 7.8, 10.3, 10.414};
    int late_rounds = 0;
    int write_at_fall = 0;
    int tap_lost_rounds = 0;
    for (int round = 0; round < rounds; round++) begin
      int kind = (round % 4 < 2) ? 0 : $urandom_range(0, 4);
      int shift = (round % 4 == 0) ? 3 : (round % 4 == 1) ? 2 : int'($urandom_range(0, 8)) - 2;
      real fall_offset = offsets[$urandom_range(0, 7)];
      int length = $urandom_range(1, 6);
      bit with_tap = round % 4 >= 2 && shift <= 4 && $urandom_range(0, 2) == 0;
      bit late = fall_offset > 10.0 && $urandom_range(0, 1);
      bit [31:0] wdata = {29'd0, 3'($urandom)};
      bit [15:0] apb_addr;
      logic [57:0] before_fall, after_fall;
      int fall_cycle, first_low, first_bus;

      if ($test$plusargs("verbose"))
        $display("%0d round %0d kind %0d shift %0d fall %.3f late %b length %0d tap %b", cycle,
                 round, kind, shift, fall_offset, late, length, with_tap);
      case (kind)
        0: apb_addr = ND_REG_DBG_CTRL;
        1: apb_addr = ND_REG_DBG_STATUS;
        2: apb_addr = ND_REG_ID;
        3: apb_addr = 16'h0104;
        default: apb_addr = ND_REG_DBG_CTRL;
      endcase

      // enables and FN_RST_REQ settle from a random DBG_CTRL
      apb_write(ND_REG_DBG_CTRL, {29'd0, 3'($urandom)});
      wait_cycles(5);
      mid_dbg_en.delete();
      mid_sec_dbg_en.delete();
      mid_fn_rst_req.delete();
      mid_rb_valid.delete();
      mid_rb_addr.delete();
      record_mid = 1;

      fork
        begin
          bit [31:0] d;
          bit err;
          wait_cycles(3);
          apb_access(kind == 0 || kind == 3, apb_addr, wdata, 4'hF, 3'b000, d, err);
        end
        if (with_tap) begin
          bit [31:0] d;
          bit err;
          wait_cycles(3);
          tap_access(0, ND_REG_PARAMS, 0, d, err);
          if (!tap_lost) fail($sformatf("TAP read across the reset completed with %h", d));
        end
        begin
          wait_cycles(3 + shift);
          #(fall_offset * 1ns);
          before_fall = clocked_outputs();
          fall_cycle = cycle;
          if (round % 4 == 0 && before_fall[54] === 1'b1 && rb_addr === ND_REG_DBG_CTRL &&
              rb_write === 1'b1)
            write_at_fall++;
          dbg_rst_late  = late;
          dbg_rst_raw_n = 1'b0;
          #1ps;
          after_fall = clocked_outputs();
          if (after_fall !== before_fall)
            fail($sformatf("clocked outputs changed at the fall: %h before, %h after", before_fall,
                           after_fall));
          if (pready !== 1'b0) fail("PREADY high after the fall");
          @(posedge clk);
          #1ps dbg_rst_late = 1'b0;
          repeat (length - 1) @(posedge clk);
          #($urandom_range(1, 10000) * 1ps);
          dbg_rst_raw_n = 1'b1;
        end
      join
      wait_cycles(2);
      record_mid = 0;
      late_rounds += late;

      // Cycle k of the reset is bench cycle fall_cycle + 1 + k
      first_low = late ? 2 : 1;
      for (int k = first_low; k <= length + 2; k++) begin
        int c = fall_cycle + 1 + k;
        if (mid_dbg_en[c] !== 1'b0 || mid_sec_dbg_en[c] !== 1'b0)
          fail($sformatf("dbg_en %b sec_dbg_en %b in cycle %0d of the reset", mid_dbg_en[c],
                         mid_sec_dbg_en[c], k));
        if (mid_rb_valid[c] !== 1'b0) fail($sformatf("rb_valid in cycle %0d of the reset", k));
        if (k > first_low && mid_fn_rst_req[c] !== 1'b0)
          fail($sformatf("fn_rst_req in cycle %0d of the reset", k));
      end
      for (int k = 0; k < first_low; k++) begin
        if (kind != 0 && mid_dbg_en[fall_cycle+1+k] !== before_fall[57])
          fail($sformatf("dbg_en %b in cycle %0d of the reset, %b before the fall",
                         mid_dbg_en[fall_cycle+1+k], k, before_fall[57]));
      end
      if (round % 4 == 1 && !(mid_rb_valid[fall_cycle+1] === 1'b1 &&
                              mid_rb_addr[fall_cycle+1] === ND_REG_DBG_CTRL))
        fail("DBG_CTRL write was not on the bus in cycle 0, the case was missed");

      // The waiting APB transfer is taken again from edge L+3 and reaches the bus at L+5. A TAP
      // access never outlives the reset, because the TAP's clk side drops it.
      first_bus = 0;
      for (int k = first_low; k <= length + 12; k++) begin
        if (mid_rb_valid[fall_cycle+1+k] === 1'b1) begin
          first_bus = k;
          break;
        end
      end
      if (first_bus != length + 5)
        fail($sformatf("first access after the reset in cycle %0d, expected L+5 = %0d", first_bus,
                       length + 5));
      if (mid_rb_addr[fall_cycle+1+first_bus] !== apb_addr)
        fail($sformatf("%h granted first after the reset", mid_rb_addr[fall_cycle+1+first_bus]));
      tap_lost_rounds += with_tap;

      // registers read as reset, a stub write lands once
      begin
        bit [31:0] d;
        apb_read(ND_REG_DBG_CTRL, d);
        if (kind == 3) apb_read(16'h0104, d);
      end
    end
    $display("debug resets %0d, late at edge 0 %0d, with a DBG_CTRL write on the bus at the fall %0d, TAP access lost %0d",
             rounds, late_rounds, write_at_fall, tap_lost_rounds);
    if (write_at_fall != (rounds + 3) / 4)
      fail($sformatf("DBG_CTRL write on the bus at the fall in %0d of %0d rounds", write_at_fall,
                     (rounds + 3) / 4));
    if (late_rounds == 0) fail("no fall resolved late at edge 0");
  endtask

  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "apb_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($urandom(seed));
    last_owner_tap = 0;
    tap_req_valid = 0;
    tap_req_write = 0;
    tap_req_addr = 0;
    tap_req_wdata = 0;
    dbgen = 1;
    spiden = 1;
    fn_rst_active = 0;
    mon_idle = '1;
    ev_idle = '1;
    enc_idle = '1;
    sh_stopped = '0;
    sh_settled = '0;
    sh_quiescent = '1;
    sh_step_pending = '0;
    for (int p = 0; p < NP; p++) begin
      sh_wait[p]   = '0;
      untracked[p] = 32'h100 + p;
      sh_held[p]   = '0;
      up_aw[p]     = '0;
      up_ar[p]     = '0;
      up_w[p]      = '0;
      ni_change[p] = '0;
    end
    build_pool();
    dbg_rst_raw_n = 0;
    repeat (5) @(posedge clk);
    #1ps dbg_rst_raw_n = 1;
    while (dbg_rst_n !== 1'b1) @(posedge clk);
    @(posedge clk);
    case (test_name)
      "apb_basic": test_apb_basic();
      "random": test_random(600);
      "secure": test_secure();
      "commit": test_commit();
      "arb": test_arb();
      "dbg_reset": test_dbg_reset();
      "port_map": test_port_map();
      "commit_all": test_commit_all();
      "dbg_reset_edge": test_dbg_reset_edge(64);
      "ni_access": test_ni_access(400);
      "ni_dbg_reset": test_ni_dbg_reset(12);
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    if (expect_q.size() != 0) fail("bus access without completion");
    if (completions < 10) fail($sformatf("only %0d accesses completed", completions));
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
