// OpenOCD over remote_bitbang against the TAP of nd_fabric_debug
`timescale 1ps / 1ps

// AXI4 master with one write and one read in flight. The address carries the
// transaction's fields so a trace decoder can check them: bits 5:3 ID, bit 7
// write, bits 11:8 AxLEN, bits 23:12 sequence number per direction.
module tb_openocd_master #(
    parameter logic [31:0] BASE = 32'h1000_0000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    output logic        awvalid,
    input  logic        awready,
    output logic [ 5:0] awid,
    output logic [31:0] awaddr,
    output logic [ 7:0] awlen,
    output logic        wvalid,
    input  logic        wready,
    output logic [63:0] wdata,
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
    input  logic        rvalid,
    output logic        rready,
    input  logic [ 5:0] rid,
    input  logic [63:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rlast,
    output int          writes,
    output int          reads,
    output int          errors
);

  typedef enum logic [1:0] {
    IDLE,
    BUSY,
    RESP
  } state_t;

  state_t wr_state;
  state_t rd_state;
  logic [3:0] wr_gap;
  logic [3:0] rd_gap;
  logic [11:0] wr_seq;
  logic [11:0] rd_seq;
  logic [7:0] wr_beat;
  logic [7:0] rd_beat;
  logic aw_done;
  logic w_done;
  int wr_errors;
  int rd_errors;

  assign errors = wr_errors + rd_errors;

  function automatic logic [31:0] make_addr(logic [11:0] seq, logic write, logic [2:0] id,
                                            logic [1:0] len);
    return BASE | {8'd0, seq, 2'd0, len, write, 1'b0, id, 3'd0};
  endfunction

  // writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state <= IDLE;
      wr_gap <= 4'd0;
      wr_seq <= 12'd0;
      wr_beat <= 8'd0;
      aw_done <= 1'b0;
      w_done <= 1'b0;
      awvalid <= 1'b0;
      awid <= 6'd0;
      awaddr <= 32'd0;
      awlen <= 8'd0;
      wvalid <= 1'b0;
      wdata <= 64'd0;
      wlast <= 1'b0;
      bready <= 1'b0;
      writes <= 0;
      wr_errors <= 0;
    end else begin
      case (wr_state)
        IDLE: begin
          if (enable && wr_gap != 0) begin
            wr_gap <= wr_gap - 4'd1;
          end else if (enable) begin
            logic [ 2:0] id;
            logic [ 1:0] len;
            logic [31:0] addr;
            id   = 3'($urandom);
            len  = 2'($urandom);
            addr = make_addr(wr_seq, 1'b1, id, len);
            awvalid <= 1'b1;
            awid <= {3'd0, id};
            awaddr <= addr;
            awlen <= {6'd0, len};
            wvalid <= 1'b1;
            wdata <= {addr, 32'd0};
            wlast <= len == 2'd0;
            wr_beat <= 8'd0;
            aw_done <= 1'b0;
            w_done <= 1'b0;
            wr_state <= BUSY;
          end
        end
        BUSY: begin
          logic aw_now;
          logic w_now;
          aw_now = aw_done | (awvalid & awready);
          w_now  = w_done;
          if (awvalid && awready) awvalid <= 1'b0;
          if (wvalid && wready) begin
            if (wlast) begin
              wvalid <= 1'b0;
              w_now = 1'b1;
            end else begin
              wr_beat <= wr_beat + 8'd1;
              wdata   <= {awaddr, 24'd0, wr_beat + 8'd1};
              wlast   <= wr_beat + 8'd1 == awlen;
            end
          end
          aw_done <= aw_now;
          w_done  <= w_now;
          if (aw_now && w_now) wr_state <= RESP;
        end
        default: begin
          bready <= 1'($urandom);
          if (bvalid && bready) begin
            if (bid !== awid || bresp !== 2'd0) begin
              $display("bench: port %h B id %0d resp %0d, expected id %0d OKAY", BASE, bid, bresp,
                       awid);
              wr_errors <= wr_errors + 1;
            end
            bready   <= 1'b0;
            wr_seq   <= wr_seq + 12'd1;
            wr_gap   <= 4'($urandom);
            writes   <= writes + 1;
            wr_state <= IDLE;
          end
        end
      endcase
    end
  end

  // reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state <= IDLE;
      rd_gap <= 4'd3;
      rd_seq <= 12'd0;
      rd_beat <= 8'd0;
      arvalid <= 1'b0;
      arid <= 6'd0;
      araddr <= 32'd0;
      arlen <= 8'd0;
      rready <= 1'b0;
      reads <= 0;
      rd_errors <= 0;
    end else begin
      case (rd_state)
        IDLE: begin
          if (enable && rd_gap != 0) begin
            rd_gap <= rd_gap - 4'd1;
          end else if (enable) begin
            logic [2:0] id;
            logic [1:0] len;
            id  = 3'($urandom);
            len = 2'($urandom);
            arvalid <= 1'b1;
            arid <= {3'd0, id};
            araddr <= make_addr(rd_seq, 1'b0, id, len);
            arlen <= {6'd0, len};
            rd_beat <= 8'd0;
            rd_state <= BUSY;
          end
        end
        BUSY: begin
          if (arvalid && arready) begin
            arvalid  <= 1'b0;
            rd_state <= RESP;
          end
        end
        default: begin
          rready <= 1'($urandom);
          if (rvalid && rready) begin
            if (rid !== arid || rresp !== 2'd0 || rdata !== {araddr, 24'h5A5A00, rd_beat} ||
                rlast !== (rd_beat == arlen)) begin
              $display("bench: port %h R beat %0d id %0d resp %0d last %0d data %h for %h", BASE,
                       rd_beat, rid, rresp, rlast, rdata, araddr);
              rd_errors <= rd_errors + 1;
            end
            rd_beat <= rd_beat + 8'd1;
            if (rlast) begin
              rready <= 1'b0;
              rd_seq <= rd_seq + 12'd1;
              rd_gap <= 4'($urandom);
              reads <= reads + 1;
              rd_state <= IDLE;
            end
          end
        end
      endcase
    end
  end

endmodule

// AXI4 slave with one write and one read at a time and random READY
module tb_openocd_slave (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [ 5:0] awid,
    input  logic [ 7:0] awlen,
    input  logic        wvalid,
    output logic        wready,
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
    output logic        rvalid,
    input  logic        rready,
    output logic [ 5:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output int          errors
);

  typedef enum logic [1:0] {
    S_ADDR,
    S_DATA,
    S_RESP
  } state_t;

  state_t ws;
  state_t rs;
  logic aw_coin;
  logic w_coin;
  logic ar_coin;
  logic [7:0] w_beats;
  logic [7:0] w_len;
  logic [7:0] r_beat;
  logic [7:0] r_len;
  logic [31:0] r_addr;

  assign awready = ws == S_ADDR && aw_coin;
  assign wready  = ws == S_DATA && w_coin;
  assign arready = rs == S_ADDR && ar_coin;
  assign bresp   = 2'd0;
  assign rresp   = 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws <= S_ADDR;
      aw_coin <= 1'b0;
      w_coin <= 1'b0;
      w_beats <= 8'd0;
      w_len <= 8'd0;
      bvalid <= 1'b0;
      bid <= 6'd0;
      errors <= 0;
    end else begin
      aw_coin <= 1'($urandom);
      w_coin  <= ($urandom % 4) != 0;
      case (ws)
        S_ADDR: begin
          if (awvalid && awready) begin
            bid <= awid;
            w_len <= awlen;
            w_beats <= 8'd0;
            ws <= S_DATA;
          end
        end
        S_DATA: begin
          if (wvalid && wready) begin
            if (wlast !== (w_beats == w_len)) begin
              $display("bench: slave W beat %0d of %0d with WLAST %0d", w_beats, w_len, wlast);
              errors <= errors + 1;
            end
            w_beats <= w_beats + 8'd1;
            if (wlast) begin
              bvalid <= 1'b1;
              ws <= S_RESP;
            end
          end
        end
        default: begin
          if (bvalid && bready) begin
            bvalid <= 1'b0;
            ws <= S_ADDR;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs <= S_ADDR;
      ar_coin <= 1'b0;
      r_beat <= 8'd0;
      r_len <= 8'd0;
      r_addr <= 32'd0;
      rvalid <= 1'b0;
      rid <= 6'd0;
      rdata <= 64'd0;
      rlast <= 1'b0;
    end else begin
      ar_coin <= 1'($urandom);
      case (rs)
        S_ADDR: begin
          if (arvalid && arready) begin
            rid <= arid;
            r_len <= arlen;
            r_addr <= araddr;
            r_beat <= 8'd0;
            rs <= S_DATA;
          end
        end
        S_DATA: begin
          // first beat after a random wait
          if (($urandom % 3) == 0) begin
            rvalid <= 1'b1;
            rdata <= {r_addr, 24'h5A5A00, 8'd0};
            rlast <= r_len == 8'd0;
            rs <= S_RESP;
          end
        end
        default: begin
          if (rvalid && rready) begin
            if (rlast) begin
              rvalid <= 1'b0;
              rlast <= 1'b0;
              rs <= S_ADDR;
            end else begin
              r_beat <= r_beat + 8'd1;
              rdata  <= {r_addr, 24'h5A5A00, r_beat + 8'd1};
              rlast  <= r_beat + 8'd1 == r_len;
            end
          end
        end
      endcase
    end
  end

endmodule

module tb_openocd;

  localparam int P = 2;
  localparam int CLUSTERS = 4;
  localparam int CLK_HALF_PS = 5208;
  // just under 24 MHz
  localparam int TCK_HALF_PS_DEFAULT = 20834;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  // a stop is a gap of request handshakes far longer than the traffic's own gaps
  localparam int STOP_GAP_CYCLES = 1000;

  import "DPI-C" function int nd_rb_start(
    input string cfg,
    input string script
  );
  import "DPI-C" function int nd_rb_next();
  import "DPI-C" function void nd_rb_tdo(input int value);
  import "DPI-C" function void nd_rb_pins(input int tck);
  import "DPI-C" function int nd_rb_finish();
  import "DPI-C" function void nd_rb_abort();

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  string test_name = "flow";
  int unsigned seed = 1;
  string case_dir = "dv/tests/cases/openocd";
  int tck_half_ps = TCK_HALF_PS_DEFAULT;
  bit finished = 1'b0;

  task automatic fail(input string msg);
    if (!finished) begin
      finished = 1'b1;
      nd_rb_abort();
      $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cyc, msg);
      $fatal(1, "test failed");
    end
  endtask

  // pins
  logic dbg_rst_n = 1'b0;
  logic fn_rst_n = 1'b0;
  logic tck = 1'b0;
  logic trst_n = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  wire tdo;
  wire tdo_en;
  logic traffic_en = 1'b0;
  wire [CLUSTERS-1:0] halt_req;
  wire irq;
  wire fn_rst_req;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // per-port AXI, upstream (s) and downstream (m)
  logic [P-1:0] s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  logic [P-1:0] s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [P*6-1:0] s_awid, s_bid, s_arid, s_rid;
  logic [P*32-1:0] s_awaddr, s_araddr;
  logic [P*8-1:0] s_awlen, s_arlen;
  logic [P*64-1:0] s_wdata, s_rdata;
  logic [P*2-1:0] s_bresp, s_rresp;

  logic [P-1:0] m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic [P-1:0] m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [P*6-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [P*32-1:0] m_awaddr, m_araddr;
  logic [P*8-1:0] m_awlen, m_arlen;
  logic [P*64-1:0] m_wdata, m_rdata;
  logic [P*2-1:0] m_bresp, m_rresp;

  int writes[P];
  int reads[P];
  int master_errors[P];
  int slave_errors[P];

  for (genvar p = 0; p < P; p++) begin : g_port
    tb_openocd_master #(
        .BASE(32'h1000_0000 * (p + 1))
    ) u_master (
        .clk    (clk),
        .rst_n  (fn_rst_n),
        .enable (traffic_en),
        .awvalid(s_awvalid[p]),
        .awready(s_awready[p]),
        .awid   (s_awid[p*6+:6]),
        .awaddr (s_awaddr[p*32+:32]),
        .awlen  (s_awlen[p*8+:8]),
        .wvalid (s_wvalid[p]),
        .wready (s_wready[p]),
        .wdata  (s_wdata[p*64+:64]),
        .wlast  (s_wlast[p]),
        .bvalid (s_bvalid[p]),
        .bready (s_bready[p]),
        .bid    (s_bid[p*6+:6]),
        .bresp  (s_bresp[p*2+:2]),
        .arvalid(s_arvalid[p]),
        .arready(s_arready[p]),
        .arid   (s_arid[p*6+:6]),
        .araddr (s_araddr[p*32+:32]),
        .arlen  (s_arlen[p*8+:8]),
        .rvalid (s_rvalid[p]),
        .rready (s_rready[p]),
        .rid    (s_rid[p*6+:6]),
        .rdata  (s_rdata[p*64+:64]),
        .rresp  (s_rresp[p*2+:2]),
        .rlast  (s_rlast[p]),
        .writes (writes[p]),
        .reads  (reads[p]),
        .errors (master_errors[p])
    );

    tb_openocd_slave u_slave (
        .clk    (clk),
        .rst_n  (fn_rst_n),
        .awvalid(m_awvalid[p]),
        .awready(m_awready[p]),
        .awid   (m_awid[p*6+:6]),
        .awlen  (m_awlen[p*8+:8]),
        .wvalid (m_wvalid[p]),
        .wready (m_wready[p]),
        .wlast  (m_wlast[p]),
        .bvalid (m_bvalid[p]),
        .bready (m_bready[p]),
        .bid    (m_bid[p*6+:6]),
        .bresp  (m_bresp[p*2+:2]),
        .arvalid(m_arvalid[p]),
        .arready(m_arready[p]),
        .arid   (m_arid[p*6+:6]),
        .araddr (m_araddr[p*32+:32]),
        .arlen  (m_arlen[p*8+:8]),
        .rvalid (m_rvalid[p]),
        .rready (m_rready[p]),
        .rid    (m_rid[p*6+:6]),
        .rdata  (m_rdata[p*64+:64]),
        .rresp  (m_rresp[p*2+:2]),
        .rlast  (m_rlast[p]),
        .errors (slave_errors[p])
    );
  end

  // fixed AXI fields: INCR bursts of 8-byte beats, non-secure data accesses
  wire [P*3-1:0] axi_size = {P{3'd3}};
  wire [P*2-1:0] axi_burst = {P{2'd1}};
  wire [P*3-1:0] axi_prot = {P{3'b010}};

  nd_fabric_debug #(
      .NUM_PORTS      (P),
      .NUM_OUTSTANDING(4)
  ) u_dut (
      .clk        (clk),
      .dbg_rst_n  (dbg_rst_n),
      .fn_rst_n   (fn_rst_n),
      .s_awvalid  (s_awvalid),
      .s_awready  (s_awready),
      .s_awid     (s_awid),
      .s_awaddr   (s_awaddr),
      .s_awlen    (s_awlen),
      .s_awsize   (axi_size),
      .s_awburst  (axi_burst),
      .s_awlock   ('0),
      .s_awcache  ('0),
      .s_awprot   (axi_prot),
      .s_awqos    ('0),
      .s_wvalid   (s_wvalid),
      .s_wready   (s_wready),
      .s_wdata    (s_wdata),
      .s_wstrb    ({P{8'hFF}}),
      .s_wlast    (s_wlast),
      .s_bvalid   (s_bvalid),
      .s_bready   (s_bready),
      .s_bid      (s_bid),
      .s_bresp    (s_bresp),
      .s_arvalid  (s_arvalid),
      .s_arready  (s_arready),
      .s_arid     (s_arid),
      .s_araddr   (s_araddr),
      .s_arlen    (s_arlen),
      .s_arsize   (axi_size),
      .s_arburst  (axi_burst),
      .s_arlock   ('0),
      .s_arcache  ('0),
      .s_arprot   (axi_prot),
      .s_arqos    ('0),
      .s_rvalid   (s_rvalid),
      .s_rready   (s_rready),
      .s_rid      (s_rid),
      .s_rdata    (s_rdata),
      .s_rresp    (s_rresp),
      .s_rlast    (s_rlast),
      .m_awvalid  (m_awvalid),
      .m_awready  (m_awready),
      .m_awid     (m_awid),
      .m_awaddr   (m_awaddr),
      .m_awlen    (m_awlen),
      .m_awsize   (),
      .m_awburst  (),
      .m_awlock   (),
      .m_awcache  (),
      .m_awprot   (),
      .m_awqos    (),
      .m_wvalid   (m_wvalid),
      .m_wready   (m_wready),
      .m_wdata    (m_wdata),
      .m_wstrb    (),
      .m_wlast    (m_wlast),
      .m_bvalid   (m_bvalid),
      .m_bready   (m_bready),
      .m_bid      (m_bid),
      .m_bresp    (m_bresp),
      .m_arvalid  (m_arvalid),
      .m_arready  (m_arready),
      .m_arid     (m_arid),
      .m_araddr   (m_araddr),
      .m_arlen    (m_arlen),
      .m_arsize   (),
      .m_arburst  (),
      .m_arlock   (),
      .m_arcache  (),
      .m_arprot   (),
      .m_arqos    (),
      .m_rvalid   (m_rvalid),
      .m_rready   (m_rready),
      .m_rid      (m_rid),
      .m_rdata    (m_rdata),
      .m_rresp    (m_rresp),
      .m_rlast    (m_rlast),
      .snk_awvalid(),
      .snk_awready(1'b0),
      .snk_awid   (),
      .snk_awaddr (),
      .snk_awlen  (),
      .snk_awsize (),
      .snk_awburst(),
      .snk_awcache(),
      .snk_awprot (),
      .snk_wvalid (),
      .snk_wready (1'b0),
      .snk_wdata  (),
      .snk_wstrb  (),
      .snk_wlast  (),
      .snk_bvalid (1'b0),
      .snk_bready (),
      .snk_bid    (6'd0),
      .snk_bresp  (2'd0),
      .snk_rst_n  (),
      .trc_clk    (clk),
      .trc_clk_out(),
      .trc_data   (),
      .trc_valid  (),
      .trc_start  (),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (16'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .halt_in    ('0),
      .halt_req   (halt_req),
      .dbg_req    (1'b0),
      .irq        (irq),
      .dbgen      (1'b1),
      .spiden     (1'b1),
      .fn_rst_req (fn_rst_req)
  );

  // Downstream request channels: a raised VALID stays until READY with its
  // payload unchanged, whatever the shell does.
  logic [P-1:0] aw_wait_q, w_wait_q, ar_wait_q;
  logic [P*32-1:0] awaddr_q, araddr_q;
  logic [P*64-1:0] wdata_q;

  always @(posedge clk) begin
    if (fn_rst_n) begin
      for (int p = 0; p < P; p++) begin
        if (aw_wait_q[p] && (!m_awvalid[p] || m_awaddr[p*32+:32] !== awaddr_q[p*32+:32]))
          fail($sformatf("port %0d AW dropped or changed before its handshake", p));
        if (w_wait_q[p] && (!m_wvalid[p] || m_wdata[p*64+:64] !== wdata_q[p*64+:64]))
          fail($sformatf("port %0d W dropped or changed before its handshake", p));
        if (ar_wait_q[p] && (!m_arvalid[p] || m_araddr[p*32+:32] !== araddr_q[p*32+:32]))
          fail($sformatf("port %0d AR dropped or changed before its handshake", p));
        if (master_errors[p] != 0 || slave_errors[p] != 0)
          fail($sformatf("port %0d AXI traffic corrupted (see bench lines)", p));
      end
    end
    aw_wait_q <= m_awvalid & ~m_awready;
    w_wait_q  <= m_wvalid & ~m_wready;
    ar_wait_q <= m_arvalid & ~m_arready;
    awaddr_q  <= m_awaddr;
    araddr_q  <= m_araddr;
    wdata_q   <= m_wdata;
  end

  // Longest closed gap between downstream request handshakes while the master
  // had a request raised, per port. A stop shows as one long gap that ends.
  int gap[P];
  int longest_gap[P];
  int requests[P];
  int requests_after_gap[P];

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      logic handshake;
      handshake = (m_awvalid[p] & m_awready[p]) | (m_wvalid[p] & m_wready[p]) | (m_arvalid[p] & m_arready[p]);
      if (handshake) begin
        requests[p] <= requests[p] + 1;
        if (gap[p] > longest_gap[p]) longest_gap[p] <= gap[p];
        if (gap[p] >= STOP_GAP_CYCLES || requests_after_gap[p] > 0)
          requests_after_gap[p] <= requests_after_gap[p] + 1;
        gap[p] <= 0;
      end else if (s_awvalid[p] | s_wvalid[p] | s_arvalid[p]) begin
        gap[p] <= gap[p] + 1;
      end
    end
  end

  // No halt request, interrupt or reset request is enabled by any test
  always @(posedge clk) begin
    if (dbg_rst_n && (halt_req !== '0 || irq !== 1'b0 || fn_rst_req !== 1'b0))
      fail($sformatf("halt_req %b irq %b fn_rst_req %b raised", halt_req, irq, fn_rst_req));
  end

  int trst_pulses = 0;
  always @(negedge trst_n) if (dbg_rst_n) trst_pulses++;

  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) fail($sformatf("watchdog: more than %0d cycles", WATCHDOG_CYCLES));
  end

  initial begin
    int port;
    int verdict;
    int c;
    string cfg;
    string script;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("casedir=%s", case_dir));
    void'($value$plusargs("tck_half_ps=%d", tck_half_ps));
    void'($urandom(seed));
    for (int p = 0; p < P; p++) begin
      gap[p] = 0;
      longest_gap[p] = 0;
      requests[p] = 0;
      requests_after_gap[p] = 0;
    end
    if (test_name != "flow" && test_name != "reset_values" && test_name != "trst_phantom")
      fail({"unknown test ", test_name});

    // resets, TAP reset with them
    repeat (8) @(posedge clk);
    trst_n = 1'b1;
    dbg_rst_n = 1'b1;
    fn_rst_n = 1'b1;
    repeat (8) @(posedge clk);
    traffic_en = test_name == "flow";

    // seed-dependent phase of TCK against clk
    #($urandom % (2 * CLK_HALF_PS));

    cfg = {case_dir, "/nd_fabric_debug.cfg"};
    script = {case_dir, "/", test_name, ".tcl"};
    port = nd_rb_start(cfg, script);
    if (port < 0) fail($sformatf("openocd did not start or connect (code %0d)", port));

    // serve the remote_bitbang stream, one half TCK period per pin write
    forever begin
      c = nd_rb_next();
      if (c < 0 || c == "Q") break;
      if (c >= "0" && c <= "7") begin
        tck = c[2];
        tms = c[1];
        tdi = c[0];
        nd_rb_pins(c[2]);
        #(tck_half_ps);
      end else if (c == "R") begin
        nd_rb_tdo(tdo_en ? int'(tdo) : 1);
      end else if (c >= "r" && c <= "u") begin
        // 'r' + {trst, srst}, srst not connected
        trst_n = ((c - "r") & 2) == 0;
        #(tck_half_ps);
      end
    end
    if (c == -2) fail("openocd stopped talking (wall-clock time-out)");
    if (c == -3) fail("remote_bitbang connection error");

    verdict = nd_rb_finish();
    $display("tb_openocd: TCK %.2f MHz in simulated time, %0d clk cycles, %0d TRST pulses",
             1.0e6 / (2.0 * tck_half_ps), cyc, trst_pulses);
    for (int p = 0; p < P; p++)
    $display(
        "tb_openocd: port %0d %0d writes %0d reads, %0d request handshakes, longest gap %0d cycles",
        p,
        writes[p],
        reads[p],
        requests[p],
        longest_gap[p]
    );
    case (verdict)
      0: ;
      1: fail("OpenOCD script reported a failed check (ND FAIL)");
      2: fail("OpenOCD script ended without ND DONE");
      default: fail("OpenOCD exited nonzero or was killed");
    endcase

    if (test_name == "flow") begin
      for (int p = 0; p < P; p++) begin
        if (longest_gap[p] < STOP_GAP_CYCLES)
          fail($sformatf("port %0d never stopped: longest request gap %0d cycles", p, longest_gap[p]
               ));
        if (requests_after_gap[p] < 10)
          fail(
              $sformatf(
              "port %0d did not run again after the stop (%0d handshakes)", p, requests_after_gap[p]
              ));
      end
    end else if (test_name == "trst_phantom") begin
      if (trst_pulses < 4) fail($sformatf("expected 4 TRST pulses, saw %0d", trst_pulses));
    end

    finished = 1'b1;
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
