// IEEE 1149.1 TAP with a 32-bit window onto the register bus. A DBG_ACCESS
// scan that finds the previous access finished flips a request toggle at
// Update-DR. The clk side sees the toggle through nd_sync, performs the access
// through nd_config_regs and flips its acknowledge toggle, which the tck side
// sees through nd_sync before the next Capture-DR. Both toggles and the request
// payload belong to the debug reset, never to trst_n, so a TAP reset alone
// cannot create a request.
module nd_tap #(
    parameter [31:0] IDCODE_VALUE = 32'h14E4_4001
) (
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    clk,
    dbg_rst_n,
    dbg_rst_n_clk,
    tap_req_valid,
    tap_req_write,
    tap_req_addr,
    tap_req_wdata,
    tap_rsp_valid,
    tap_rsp_rdata,
    tap_rsp_err
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, most of them unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input tck;
  input trst_n;
  input tms;
  input tdi;
  output tdo;
  output tdo_en;
  input clk;
  input dbg_rst_n;
  input dbg_rst_n_clk;
  output tap_req_valid;
  output tap_req_write;
  output [ND_RB_ADDR_W-1:0] tap_req_addr;
  output [ND_RB_DATA_W-1:0] tap_req_wdata;
  input tap_rsp_valid;
  input [ND_RB_DATA_W-1:0] tap_rsp_rdata;
  input tap_rsp_err;

  // Instructions, every other code selects BYPASS
  localparam integer IR_W = 4;
  localparam [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam [IR_W-1:0] IR_DBG_ACCESS = 4'b1000;
  localparam [IR_W-1:0] IR_CAPTURE = 4'b0001;

  // DBG_ACCESS data register
  localparam integer DR_W = 50;
  localparam integer DR_GO = 0;
  localparam integer DR_WRITE = 1;
  localparam integer DR_ADDR_LSB = 2;
  localparam integer DR_DATA_LSB = 18;

  // Controller states
  localparam [3:0] ST_RESET = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_SELECT_DR = 4'd2;
  localparam [3:0] ST_CAPTURE_DR = 4'd3;
  localparam [3:0] ST_SHIFT_DR = 4'd4;
  localparam [3:0] ST_EXIT1_DR = 4'd5;
  localparam [3:0] ST_PAUSE_DR = 4'd6;
  localparam [3:0] ST_EXIT2_DR = 4'd7;
  localparam [3:0] ST_UPDATE_DR = 4'd8;
  localparam [3:0] ST_SELECT_IR = 4'd9;
  localparam [3:0] ST_CAPTURE_IR = 4'd10;
  localparam [3:0] ST_SHIFT_IR = 4'd11;
  localparam [3:0] ST_EXIT1_IR = 4'd12;
  localparam [3:0] ST_PAUSE_IR = 4'd13;
  localparam [3:0] ST_EXIT2_IR = 4'd14;
  localparam [3:0] ST_UPDATE_IR = 4'd15;

  reg [3:0] tap_state_q;
  reg [3:0] tap_state_next;

  always @(*) begin
    case (tap_state_q)
      ST_RESET: tap_state_next = tms ? ST_RESET : ST_IDLE;
      ST_IDLE: tap_state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR: tap_state_next = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: tap_state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR: tap_state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR: tap_state_next = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR: tap_state_next = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR: tap_state_next = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR: tap_state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR: tap_state_next = tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: tap_state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR: tap_state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR: tap_state_next = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR: tap_state_next = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR: tap_state_next = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default: tap_state_next = tms ? ST_SELECT_DR : ST_IDLE;
    endcase
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state_q <= ST_RESET;
    end else begin
      tap_state_q <= tap_state_next;
    end
  end

  // Instruction register
  reg [IR_W-1:0] tap_ir_shift_q;
  reg [IR_W-1:0] tap_ir_q;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_ir_shift_q <= IR_CAPTURE;
      tap_ir_q       <= IR_IDCODE;
    end else begin
      case (tap_state_q)
        ST_RESET: tap_ir_q <= IR_IDCODE;
        ST_CAPTURE_IR: tap_ir_shift_q <= IR_CAPTURE;
        ST_SHIFT_IR: tap_ir_shift_q <= {tdi, tap_ir_shift_q[IR_W-1:1]};
        ST_UPDATE_IR: tap_ir_q <= tap_ir_shift_q;
        default: ;
      endcase
    end
  end

  wire tap_sel_idcode = tap_ir_q == IR_IDCODE;
  wire tap_sel_access = tap_ir_q == IR_DBG_ACCESS;

  // Debug reset released on tck
  wire tck_dbg_rst_n;
  // the tck side uses the debug reset on reset pins only
  /* verilator lint_off UNUSEDSIGNAL */
  wire tck_dbg_rst_n_gate;
  wire tck_dbg_rst_n_clk;
  /* verilator lint_on UNUSEDSIGNAL */

  nd_rst_sync u_tck_rst_sync (
      .clk           (tck),
      .rst_n_in      (dbg_rst_n),
      .rst_n_out     (tck_dbg_rst_n),
      .rst_n_gate_out(tck_dbg_rst_n_gate),
      .rst_n_clk_out (tck_dbg_rst_n_clk)
  );

  // Crossing, tck side
  reg                     tck_req_toggle_q;
  reg                     tck_req_write_q;
  reg  [ND_RB_ADDR_W-1:0] tck_req_addr_q;
  reg  [ND_RB_DATA_W-1:0] tck_req_wdata_q;
  wire                    tck_ack_toggle;

  // Response registers of the clk side, read only while no access is open
  reg                     clk_rsp_err_q;
  reg  [ND_RB_DATA_W-1:0] clk_rsp_rdata_q;
  reg                     clk_ack_toggle_q;

  nd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_sync (
      .clk  (tck),
      .rst_n(tck_dbg_rst_n),
      .d    (clk_ack_toggle_q),
      .q    (tck_ack_toggle)
  );

  // Out of debug reset, as data for the status bits
  reg tck_ready_q;

  always @(posedge tck or negedge tck_dbg_rst_n) begin
    if (!tck_dbg_rst_n) begin
      tck_ready_q <= 1'b0;
    end else begin
      tck_ready_q <= 1'b1;
    end
  end

  wire tck_busy = tck_req_toggle_q ^ tck_ack_toggle;
  wire tck_error = clk_rsp_err_q | ~tck_ready_q;

  // Data registers
  reg [DR_W-1:0] tap_dr_shift_q;
  reg tap_capture_ok_q;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_dr_shift_q   <= {DR_W{1'b0}};
      tap_capture_ok_q <= 1'b0;
    end else begin
      case (tap_state_q)
        ST_CAPTURE_DR: begin
          if (tap_sel_access) begin
            // Busy hides the response, which may be changing.
            if (tck_busy) begin
              tap_dr_shift_q <= {{(DR_W - 2) {1'b0}}, tck_error, 1'b1};
            end else begin
              tap_dr_shift_q <= {clk_rsp_rdata_q, {(DR_DATA_LSB - 2) {1'b0}}, tck_error, 1'b0};
            end
            tap_capture_ok_q <= ~tck_busy & tck_ready_q;
          end else if (tap_sel_idcode) begin
            tap_dr_shift_q <= {{(DR_W - 32) {1'b0}}, IDCODE_VALUE};
          end else begin
            tap_dr_shift_q <= {DR_W{1'b0}};
          end
        end
        ST_SHIFT_DR: begin
          if (tap_sel_access) begin
            tap_dr_shift_q <= {tdi, tap_dr_shift_q[DR_W-1:1]};
          end else if (tap_sel_idcode) begin
            tap_dr_shift_q[31:0] <= {tdi, tap_dr_shift_q[31:1]};
          end else begin
            tap_dr_shift_q[0] <= tdi;
          end
        end
        default: ;
      endcase
    end
  end

  // Request at Update-DR, only when this scan captured neither busy nor reset
  wire tap_issue = (tap_state_q == ST_UPDATE_DR) & tap_sel_access & tap_dr_shift_q[DR_GO] &
      tap_capture_ok_q;

  always @(posedge tck or negedge tck_dbg_rst_n) begin
    if (!tck_dbg_rst_n) begin
      tck_req_toggle_q <= 1'b0;
      tck_req_write_q  <= 1'b0;
      tck_req_addr_q   <= {ND_RB_ADDR_W{1'b0}};
      tck_req_wdata_q  <= {ND_RB_DATA_W{1'b0}};
    end else if (tap_issue) begin
      tck_req_toggle_q <= ~tck_req_toggle_q;
      tck_req_write_q  <= tap_dr_shift_q[DR_WRITE];
      tck_req_addr_q   <= tap_dr_shift_q[DR_ADDR_LSB+:ND_RB_ADDR_W];
      tck_req_wdata_q  <= tap_dr_shift_q[DR_DATA_LSB+:ND_RB_DATA_W];
    end
  end

  // Test data out on the falling edge
  reg tap_tdo_q;
  reg tap_tdo_en_q;

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_tdo_q    <= 1'b0;
      tap_tdo_en_q <= 1'b0;
    end else begin
      tap_tdo_q    <= (tap_state_q == ST_SHIFT_IR) ? tap_ir_shift_q[0] : tap_dr_shift_q[0];
      tap_tdo_en_q <= (tap_state_q == ST_SHIFT_IR) | (tap_state_q == ST_SHIFT_DR);
    end
  end

  assign tdo    = tap_tdo_q;
  assign tdo_en = tap_tdo_en_q;

  // Crossing, clk side
  wire                    clk_req_toggle;
  reg                     clk_req_valid_q;
  reg                     clk_req_write_q;
  reg  [ND_RB_ADDR_W-1:0] clk_req_addr_q;
  reg  [ND_RB_DATA_W-1:0] clk_req_wdata_q;

  nd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(dbg_rst_n_clk),
      .d    (tck_req_toggle_q),
      .q    (clk_req_toggle)
  );

  wire clk_req_start = (clk_req_toggle ^ clk_ack_toggle_q) & ~clk_req_valid_q;
  wire clk_req_done = clk_req_valid_q & tap_rsp_valid;

  // The payload has been stable since before the toggle left the tck side.
  // The register block samples the request, so the clk side takes the clocked
  // reset net and changes only just after clock edges.
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) begin
      clk_req_valid_q  <= 1'b0;
      clk_req_write_q  <= 1'b0;
      clk_req_addr_q   <= {ND_RB_ADDR_W{1'b0}};
      clk_req_wdata_q  <= {ND_RB_DATA_W{1'b0}};
      clk_ack_toggle_q <= 1'b0;
      clk_rsp_err_q    <= 1'b1;
      clk_rsp_rdata_q  <= {ND_RB_DATA_W{1'b0}};
    end else begin
      if (clk_req_start) begin
        clk_req_valid_q <= 1'b1;
        clk_req_write_q <= tck_req_write_q;
        clk_req_addr_q  <= tck_req_addr_q;
        clk_req_wdata_q <= tck_req_wdata_q;
      end else if (clk_req_done) begin
        clk_req_valid_q  <= 1'b0;
        clk_ack_toggle_q <= ~clk_ack_toggle_q;
        clk_rsp_err_q    <= tap_rsp_err;
        clk_rsp_rdata_q  <= tap_rsp_rdata;
      end
    end
  end

  assign tap_req_valid = clk_req_valid_q;
  assign tap_req_write = clk_req_write_q;
  assign tap_req_addr  = clk_req_addr_q;
  assign tap_req_wdata = clk_req_wdata_q;

endmodule
