// APB4 slave and the only master of the internal register bus. APB and the
// TAP window share the bus access by access: a new access is granted only when
// the bus is empty, and when both wait, the side that was not served last goes
// first. The global registers answer on the bus with the same two-cycle
// latency as every other target, and the ORed response is registered once.
//
// Flops that other units sample outside the debug reset's pin net (the
// request side of the bus, the debug enables and everything they load from)
// take the clocked reset net, so they change only just after clock edges. The
// responses stay on the pin net, so PREADY is low from the fall.
module nd_config_regs #(
    parameter integer NUM_PORTS    = 16,
    parameter integer NUM_TARGETS  = NUM_PORTS + 3,
    parameter integer NUM_CLUSTERS = 4
) (
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    tap_req_valid,
    tap_req_write,
    tap_req_addr,
    tap_req_wdata,
    tap_rsp_valid,
    tap_rsp_rdata,
    tap_rsp_err,
    dbgen,
    spiden,
    fn_rst_active,
    dbg_en,
    sec_dbg_en,
    fn_rst_req,
    commit,
    commit_pending,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit_all,
    rb_rdata_all
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n;
  input dbg_rst_n_clk;

  // APB4 slave
  input psel;
  /* verilator lint_off UNUSEDSIGNAL */
  // An access starts on PSEL alone, so PENABLE, the byte address bits and
  // PPROT[0]/[2] carry no information here.
  input penable;
  input pwrite;
  input [ND_RB_ADDR_W-1:0] paddr;
  input [ND_RB_DATA_W-1:0] pwdata;
  input [ND_RB_STRB_W-1:0] pstrb;
  input [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output [ND_RB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // TAP window
  input tap_req_valid;
  input tap_req_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // byte address bits, ignored
  input [ND_RB_ADDR_W-1:0] tap_req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ND_RB_DATA_W-1:0] tap_req_wdata;
  output tap_rsp_valid;
  output [ND_RB_DATA_W-1:0] tap_rsp_rdata;
  output tap_rsp_err;

  // Debug enables and resets
  input dbgen;
  input spiden;
  input fn_rst_active;
  output dbg_en;
  output sec_dbg_en;
  output fn_rst_req;

  // Commit
  output [NUM_PORTS-1:0] commit;
  input [NUM_PORTS-1:0] commit_pending;

  // Register bus
  output rb_valid;
  output rb_write;
  output [ND_RB_ADDR_W-1:0] rb_addr;
  output [ND_RB_DATA_W-1:0] rb_wdata;
  output [ND_RB_STRB_W-1:0] rb_wstrb;
  output rb_secure;
  input [NUM_TARGETS-1:0] rb_hit_all;
  input [NUM_TARGETS*ND_RB_DATA_W-1:0] rb_rdata_all;

  localparam [7:0] CFG_REGION = ND_REGION_GLOBAL[15:8];
  localparam [31:0] CFG_PARAMS_VALUE = (ND_TIME_W << 16) | (NUM_CLUSTERS << 12) |
      (ND_NUM_FILTERS << 8) | NUM_PORTS;

  // Synchronized authentication pins
  wire dbgen_sync;
  wire spiden_sync;
  wire fn_rst_active_sync;

  nd_sync #(
      .WIDTH (3),
      .STAGES(2)
  ) u_pin_sync (
      .clk  (clk),
      .rst_n(dbg_rst_n_clk),
      .d    ({fn_rst_active, spiden, dbgen}),
      .q    ({fn_rst_active_sync, spiden_sync, dbgen_sync})
  );

  // Bus pipeline state
  reg cfg_rb_valid_q;
  reg cfg_rb_write_q;
  reg [ND_RB_ADDR_W-1:0] cfg_rb_addr_q;
  reg [ND_RB_DATA_W-1:0] cfg_rb_wdata_q;
  reg [ND_RB_STRB_W-1:0] cfg_rb_wstrb_q;
  reg cfg_rb_secure_q;
  reg cfg_bus_s1_q;
  reg cfg_bus_s2_q;
  reg cfg_owner_tap_q;
  reg cfg_last_tap_q;
  reg cfg_apb_active_q;
  reg cfg_tap_active_q;
  reg cfg_apb_done_q;

  // Responses
  reg cfg_pready_q;
  reg cfg_pslverr_q;
  reg [ND_RB_DATA_W-1:0] cfg_prdata_q;
  reg cfg_tap_rsp_valid_q;
  reg cfg_tap_rsp_err_q;
  reg [ND_RB_DATA_W-1:0] cfg_tap_rsp_rdata_q;

  // Arbitration
  wire cfg_apb_wait = psel & ~cfg_apb_active_q;
  wire cfg_tap_wait = tap_req_valid & ~cfg_tap_active_q;
  wire cfg_bus_free = ~(cfg_rb_valid_q | cfg_bus_s1_q | cfg_bus_s2_q);
  wire cfg_grant_tap = cfg_bus_free & cfg_tap_wait & (~cfg_apb_wait | ~cfg_last_tap_q);
  wire cfg_grant_apb = cfg_bus_free & cfg_apb_wait & ~cfg_grant_tap;

  // Combined response of every target
  reg cfg_own_hit_s1_q;
  reg cfg_own_hit_s2_q;
  reg [ND_RB_DATA_W-1:0] cfg_own_rdata_s1_q;
  reg [ND_RB_DATA_W-1:0] cfg_own_rdata_s2_q;
  reg cfg_rsp_hit;
  reg [ND_RB_DATA_W-1:0] cfg_rsp_rdata;
  integer target;

  always @(*) begin
    cfg_rsp_hit   = cfg_own_hit_s2_q;
    cfg_rsp_rdata = cfg_own_rdata_s2_q;
    for (target = 0; target < NUM_TARGETS; target = target + 1) begin
      cfg_rsp_hit   = cfg_rsp_hit | rb_hit_all[target];
      cfg_rsp_rdata = cfg_rsp_rdata | rb_rdata_all[target*ND_RB_DATA_W+:ND_RB_DATA_W];
    end
  end

  // Request launch
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      cfg_rb_valid_q      <= 1'b0;
      cfg_rb_write_q      <= 1'b0;
      cfg_rb_addr_q       <= {ND_RB_ADDR_W{1'b0}};
      cfg_rb_wdata_q      <= {ND_RB_DATA_W{1'b0}};
      cfg_rb_wstrb_q      <= {ND_RB_STRB_W{1'b0}};
      cfg_rb_secure_q     <= 1'b0;
      cfg_bus_s1_q        <= 1'b0;
      cfg_bus_s2_q        <= 1'b0;
      cfg_owner_tap_q     <= 1'b0;
      cfg_last_tap_q      <= 1'b0;
      cfg_apb_active_q    <= 1'b0;
      cfg_tap_active_q    <= 1'b0;
      cfg_apb_done_q      <= 1'b0;
      cfg_tap_rsp_valid_q <= 1'b0;
    end else begin
      cfg_rb_valid_q <= cfg_grant_apb | cfg_grant_tap;
      cfg_bus_s1_q   <= cfg_rb_valid_q;
      cfg_bus_s2_q   <= cfg_bus_s1_q;

      if (cfg_grant_apb) begin
        cfg_rb_write_q   <= pwrite;
        cfg_rb_addr_q    <= {paddr[ND_RB_ADDR_W-1:2], 2'b00};
        cfg_rb_wdata_q   <= pwdata;
        cfg_rb_wstrb_q   <= pwrite ? pstrb : {ND_RB_STRB_W{1'b0}};
        cfg_rb_secure_q  <= ~pprot[ND_PROT_NONSECURE_BIT];
        cfg_owner_tap_q  <= 1'b0;
        cfg_last_tap_q   <= 1'b0;
        cfg_apb_active_q <= 1'b1;
      end else if (cfg_grant_tap) begin
        cfg_rb_write_q   <= tap_req_write;
        cfg_rb_addr_q    <= {tap_req_addr[ND_RB_ADDR_W-1:2], 2'b00};
        cfg_rb_wdata_q   <= tap_req_wdata;
        cfg_rb_wstrb_q   <= tap_req_write ? {ND_RB_STRB_W{1'b1}} : {ND_RB_STRB_W{1'b0}};
        cfg_rb_secure_q  <= 1'b0;
        cfg_owner_tap_q  <= 1'b1;
        cfg_last_tap_q   <= 1'b1;
        cfg_tap_active_q <= 1'b1;
      end

      // Bus cycle 2: the access ends
      cfg_apb_done_q      <= cfg_bus_s2_q & ~cfg_owner_tap_q;
      cfg_tap_rsp_valid_q <= cfg_bus_s2_q & cfg_owner_tap_q;
      if (cfg_apb_done_q) begin
        cfg_apb_active_q <= 1'b0;
      end
      if (cfg_tap_rsp_valid_q) begin
        cfg_tap_active_q <= 1'b0;
      end
    end
  end

  // Response capture. PREADY has its own flop on the pin net, a copy of
  // cfg_apb_done_q, because the active flag must not sample the pin net.
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      cfg_pready_q        <= 1'b0;
      cfg_pslverr_q       <= 1'b0;
      cfg_prdata_q        <= {ND_RB_DATA_W{1'b0}};
      cfg_tap_rsp_err_q   <= 1'b1;
      cfg_tap_rsp_rdata_q <= {ND_RB_DATA_W{1'b0}};
    end else begin
      cfg_pready_q  <= cfg_bus_s2_q & ~cfg_owner_tap_q;
      cfg_pslverr_q <= cfg_bus_s2_q & ~cfg_owner_tap_q & ~cfg_rsp_hit;
      if (cfg_bus_s2_q) begin
        if (cfg_owner_tap_q) begin
          cfg_tap_rsp_err_q   <= ~cfg_rsp_hit;
          cfg_tap_rsp_rdata_q <= cfg_rsp_rdata;
        end else begin
          cfg_prdata_q <= cfg_rsp_rdata;
        end
      end
    end
  end

  assign rb_valid      = cfg_rb_valid_q;
  assign rb_write      = cfg_rb_write_q;
  assign rb_addr       = cfg_rb_addr_q;
  assign rb_wdata      = cfg_rb_wdata_q;
  assign rb_wstrb      = cfg_rb_wstrb_q;
  assign rb_secure     = cfg_rb_secure_q;
  assign prdata        = cfg_prdata_q;
  assign pready        = cfg_pready_q;
  assign pslverr       = cfg_pslverr_q;
  assign tap_rsp_valid = cfg_tap_rsp_valid_q;
  assign tap_rsp_err   = cfg_tap_rsp_err_q;
  assign tap_rsp_rdata = cfg_tap_rsp_rdata_q;

  // Global registers
  reg                     cfg_ctrl_dbg_en_q;
  reg                     cfg_ctrl_sec_en_q;
  reg                     cfg_ctrl_fn_rst_req_q;
  reg                     cfg_dbg_en_q;
  reg                     cfg_sec_dbg_en_q;
  reg     [NUM_PORTS-1:0] cfg_commit_q;

  wire                    cfg_own_sel = cfg_rb_valid_q & (cfg_rb_addr_q[15:8] == CFG_REGION);
  wire                    cfg_own_write = cfg_own_sel & cfg_rb_write_q;
  wire    [          7:0] cfg_own_offset = cfg_rb_addr_q[7:0];
  wire cfg_ctrl_write = cfg_own_write && cfg_own_offset == ND_REG_DBG_CTRL[7:0] && cfg_rb_wstrb_q[0];
  reg     [NUM_PORTS-1:0] cfg_commit_bits;
  integer                 bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < NUM_PORTS; bit_index = bit_index + 1) begin
      cfg_commit_bits[bit_index] = cfg_rb_wdata_q[bit_index] & cfg_rb_wstrb_q[bit_index>>3];
    end
  end

  wire [ND_RB_DATA_W-1:0] cfg_dbg_ctrl_value = {
    29'd0, cfg_ctrl_fn_rst_req_q, cfg_ctrl_sec_en_q, cfg_ctrl_dbg_en_q
  };
  wire [ND_RB_DATA_W-1:0] cfg_dbg_status_value = {
    27'd0, fn_rst_active_sync, cfg_sec_dbg_en_q, cfg_dbg_en_q, spiden_sync, dbgen_sync
  };

  reg [ND_RB_DATA_W-1:0] cfg_own_rdata;

  always @(*) begin
    case (cfg_own_offset)
      ND_REG_ID[7:0]: cfg_own_rdata = ND_ID_VALUE;
      ND_REG_PARAMS[7:0]: cfg_own_rdata = CFG_PARAMS_VALUE;
      ND_REG_DBG_CTRL[7:0]: cfg_own_rdata = cfg_dbg_ctrl_value;
      ND_REG_DBG_STATUS[7:0]: cfg_own_rdata = cfg_dbg_status_value;
      ND_REG_COMMIT_PENDING[7:0]: begin
        cfg_own_rdata = {ND_RB_DATA_W{1'b0}};
        cfg_own_rdata[NUM_PORTS-1:0] = commit_pending;
      end
      default: cfg_own_rdata = {ND_RB_DATA_W{1'b0}};
    endcase
  end

  // Debug control and enables
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      cfg_ctrl_dbg_en_q <= 1'b0;
      cfg_ctrl_sec_en_q <= 1'b0;
      cfg_dbg_en_q      <= 1'b0;
      cfg_sec_dbg_en_q  <= 1'b0;
    end else begin
      // only a secure write reaches SEC_EN
      if (cfg_ctrl_write) begin
        cfg_ctrl_dbg_en_q <= cfg_rb_wdata_q[ND_DBG_CTRL_DBG_EN];
        if (cfg_rb_secure_q) begin
          cfg_ctrl_sec_en_q <= cfg_rb_wdata_q[ND_DBG_CTRL_SEC_EN];
        end
      end
      cfg_dbg_en_q     <= cfg_ctrl_dbg_en_q & dbgen_sync;
      cfg_sec_dbg_en_q <= cfg_ctrl_sec_en_q & spiden_sync & cfg_ctrl_dbg_en_q & dbgen_sync;
    end
  end

  // FN_RST_REQ leaves the block, so it is cleared at a clock edge rather than
  // just after one, which would give a pulse if it loaded at edge 1.
  always @(posedge clk) begin
    if (!dbg_rst_n_clk) begin
      cfg_ctrl_fn_rst_req_q <= 1'b0;
    end else if (cfg_ctrl_write) begin
      cfg_ctrl_fn_rst_req_q <= cfg_rb_wdata_q[ND_DBG_CTRL_FN_RST_REQ];
    end
  end

  // Commit pulses and read response, bus cycles 1 and 2
  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      cfg_commit_q       <= {NUM_PORTS{1'b0}};
      cfg_own_hit_s1_q   <= 1'b0;
      cfg_own_hit_s2_q   <= 1'b0;
      cfg_own_rdata_s1_q <= {ND_RB_DATA_W{1'b0}};
      cfg_own_rdata_s2_q <= {ND_RB_DATA_W{1'b0}};
    end else begin
      if (cfg_own_write && cfg_own_offset == ND_REG_COMMIT[7:0]) begin
        cfg_commit_q <= cfg_commit_bits;
      end else begin
        cfg_commit_q <= {NUM_PORTS{1'b0}};
      end
      cfg_own_hit_s1_q   <= cfg_own_sel;
      cfg_own_rdata_s1_q <= (cfg_own_sel && !cfg_rb_write_q) ? cfg_own_rdata : {ND_RB_DATA_W{1'b0}};
      cfg_own_hit_s2_q   <= cfg_own_hit_s1_q;
      cfg_own_rdata_s2_q <= cfg_own_rdata_s1_q;
    end
  end

  assign dbg_en     = cfg_dbg_en_q;
  assign sec_dbg_en = cfg_sec_dbg_en_q;
  assign fn_rst_req = cfg_ctrl_fn_rst_req_q;
  assign commit     = cfg_commit_q;

endmodule
