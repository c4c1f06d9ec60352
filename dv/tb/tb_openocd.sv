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

// AXI4 master for the read-out walk, with many transactions in flight over
// four IDs. The address carries a sequence number per direction (bits 23:12),
// AxLEN (11:8), write (7) and hold (6), so no two open transactions share one.
module tb_openocd_ni_master #(
    parameter logic [31:0] BASE = 32'h1000_0000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic [23:0] ids,
    input  int          hold_percent,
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
    output int          errors
);

  typedef struct packed {
    logic [5:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [7:0]  beats;
  } job_t;

  job_t w_plan[$];
  job_t writes[$];
  job_t reads[$];
  logic [11:0] wr_seq;
  logic [11:0] rd_seq;
  logic [2:0] aw_gap;
  logic [2:0] ar_gap;
  logic [1:0] w_gap;
  logic [7:0] w_beat;

  function automatic logic [31:0] make_addr(logic [11:0] seq, logic write, logic hold,
                                            logic [1:0] len);
    return BASE | {8'd0, seq, 2'd0, len, write, hold, 6'd0};
  endfunction

  function automatic int oldest(ref job_t list[$], input logic [5:0] id);
    foreach (list[i]) if (list[i].id == id) return i;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awid <= 6'd0;
      awaddr <= 32'd0;
      awlen <= 8'd0;
      wvalid <= 1'b0;
      wdata <= 64'd0;
      wlast <= 1'b0;
      arvalid <= 1'b0;
      arid <= 6'd0;
      araddr <= 32'd0;
      arlen <= 8'd0;
      bready <= 1'b0;
      rready <= 1'b0;
      wr_seq <= 12'd0;
      rd_seq <= 12'd0;
      aw_gap <= 3'd0;
      ar_gap <= 3'd1;
      w_gap <= 2'd0;
      w_beat <= 8'd0;
      errors <= 0;
      w_plan.delete();
      writes.delete();
      reads.delete();
    end else if (enable) begin
      int k;

      // AW
      if (awvalid && awready) begin
        writes.push_back('{awid, awaddr, awlen, 8'd0});
        awvalid <= 1'b0;
        aw_gap  <= 3'($urandom);
      end else if (!awvalid && aw_gap != 0) begin
        aw_gap <= aw_gap - 3'd1;
      end else if (!awvalid) begin
        logic [ 5:0] id;
        logic [ 1:0] len;
        logic [31:0] addr;
        id   = ids[6*($urandom%4)+:6];
        len  = 2'($urandom);
        addr = make_addr(wr_seq, 1'b1, ($urandom % 100) < hold_percent, len);
        awvalid <= 1'b1;
        awid <= id;
        awaddr <= addr;
        awlen <= {6'd0, len};
        w_plan.push_back('{id, addr, {6'd0, len}, 8'd0});
        wr_seq <= wr_seq + 12'd1;
      end

      // W, bursts in AW order, each may start once its AW is raised
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_gap  <= 2'($urandom);
        if (wlast) begin
          void'(w_plan.pop_front());
          w_beat <= 8'd0;
        end else begin
          w_beat <= w_beat + 8'd1;
        end
      end else if (!wvalid && w_plan.size() != 0 && w_gap != 0) begin
        w_gap <= w_gap - 2'd1;
      end else if (!wvalid && w_plan.size() != 0) begin
        wvalid <= 1'b1;
        wdata  <= {w_plan[0].addr, 24'hC0DE00, w_beat};
        wlast  <= w_beat == w_plan[0].len;
      end

      // AR
      if (arvalid && arready) begin
        reads.push_back('{arid, araddr, arlen, 8'd0});
        arvalid <= 1'b0;
        ar_gap  <= 3'($urandom);
      end else if (!arvalid && ar_gap != 0) begin
        ar_gap <= ar_gap - 3'd1;
      end else if (!arvalid) begin
        logic [1:0] len;
        len = 2'($urandom);
        arvalid <= 1'b1;
        arid <= ids[6*($urandom%4)+:6];
        araddr <= make_addr(rd_seq, 1'b0, ($urandom % 100) < hold_percent, len);
        arlen <= {6'd0, len};
        rd_seq <= rd_seq + 12'd1;
      end

      // B
      if (bvalid && bready) begin
        k = oldest(writes, bid);
        if (k < 0 || bresp !== 2'd0) begin
          $display("bench: port %h B id %0d resp %0d, no open write of that ID or not OKAY", BASE,
                   bid, bresp);
          errors <= errors + 1;
        end else begin
          writes.delete(k);
        end
      end
      bready <= 1'($urandom);

      // R, each beat against the oldest open read of its ID
      if (rvalid && rready) begin
        k = oldest(reads, rid);
        if (k < 0) begin
          $display("bench: port %h R id %0d with no open read of that ID", BASE, rid);
          errors <= errors + 1;
        end else if (rresp !== 2'd0 || rdata !== {reads[k].addr, 24'h5A5A00, reads[k].beats} ||
                     rlast !== (reads[k].beats == reads[k].len)) begin
          $display("bench: port %h R beat %0d id %0d resp %0d last %0d data %h for %h", BASE,
                   reads[k].beats, rid, rresp, rlast, rdata, reads[k].addr);
          errors <= errors + 1;
        end else if (rlast) begin
          reads.delete(k);
        end else begin
          reads[k].beats = reads[k].beats + 8'd1;
        end
      end
      rready <= 1'($urandom);
    end
  end

endmodule

// AXI4 slave for the read-out walk. It takes up to a given number of reads
// and of writes, and answers each ID in order after a short random wait. A
// command with the hold bit set gets no response until it is released.
module tb_openocd_ni_slave (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  int          read_slots,
    input  int          write_slots,
    input  int          release_window,
    input  logic        release_one,
    input  logic        release_many,
    input  logic        awvalid,
    output logic        awready,
    input  logic [ 5:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic        wvalid,
    output logic        wready,
    input  logic [63:0] wdata,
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
    output int          errors,
    output int          held
);

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef struct packed {
    logic [5:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [7:0]  beats;
    logic [63:0] due;
  } job_t;

  job_t wq[$];
  job_t rq[$];
  longint now;
  int write_count;
  int read_count;
  int writes_owed;
  logic aw_coin;
  logic w_coin;
  logic ar_coin;
  logic serving;
  logic [7:0] r_beat;

  assign awready = enable && aw_coin && write_count < write_slots;
  assign wready  = enable && w_coin && writes_owed != 0;
  assign arready = enable && ar_coin && read_count < read_slots;
  assign bresp   = 2'd0;
  assign rresp   = 2'd0;

  function automatic logic first_of_id(ref job_t list[$], input int k);
    for (int i = 0; i < k; i++) if (list[i].id == list[k].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int oldest(ref job_t list[$], input logic [5:0] id);
    foreach (list[i]) if (list[i].id == id) return i;
    return -1;
  endfunction

  function automatic longint due_at(logic [31:0] addr);
    return addr[6] ? NEVER : now + 1 + longint'($urandom % 24);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq.delete();
      rq.delete();
      now <= 0;
      write_count <= 0;
      read_count <= 0;
      writes_owed <= 0;
      aw_coin <= 1'b0;
      w_coin <= 1'b0;
      ar_coin <= 1'b0;
      serving <= 1'b0;
      r_beat <= 8'd0;
      bvalid <= 1'b0;
      bid <= 6'd0;
      rvalid <= 1'b0;
      rid <= 6'd0;
      rdata <= 64'd0;
      rlast <= 1'b0;
      errors <= 0;
      held <= 0;
    end else if (enable) begin
      int eligible[$];
      int k;
      int count;
      int owed;
      int holds;

      now <= now + 1;
      aw_coin <= 1'($urandom);
      w_coin <= ($urandom % 4) != 0;
      ar_coin <= 1'($urandom);

      // commands
      if (awvalid && awready) wq.push_back('{awid, awaddr, awlen, 8'd0, due_at(awaddr)});
      if (arvalid && arready) rq.push_back('{arid, araddr, arlen, 8'd0, due_at(araddr)});

      // W beats fill the writes in AW order
      if (wvalid && wready) begin
        k = -1;
        foreach (wq[i]) if (k < 0 && wq[i].beats <= wq[i].len) k = i;
        if (k < 0 || wdata[63:32] !== wq[k].addr || wdata[7:0] !== wq[k].beats ||
            wlast !== (wq[k].beats == wq[k].len)) begin
          $display("bench: slave W beat %h last %0d not expected", wdata, wlast);
          errors <= errors + 1;
        end else begin
          wq[k].beats = wq[k].beats + 8'd1;
        end
      end

      // Releases of held responses. Only the oldest command of an ID is
      // released, because the others wait for it anyway, and one held read
      // and one held write always stay, so the walk has both to show. A
      // release of many lets each go with even odds, and at least one.
      if (release_one || release_many) begin
        int held_reads;
        int held_writes;
        longint due;
        held_reads  = 0;
        held_writes = 0;
        foreach (wq[i]) if (wq[i].due == NEVER) held_writes++;
        foreach (rq[i]) if (rq[i].due == NEVER) held_reads++;
        foreach (wq[i])
        if (wq[i].due == NEVER && first_of_id(wq, i) && held_writes > 1) eligible.push_back(i);
        foreach (rq[i])
        if (rq[i].due == NEVER && first_of_id(rq, i) && held_reads > 1)
          eligible.push_back(1000 + i);
        eligible.shuffle();
        count = 0;
        foreach (eligible[i]) begin
          logic go;
          k   = eligible[i];
          go  = count == 0 || (release_many && ($urandom % 2) != 0);
          due = release_one ? now : now + longint'($urandom % release_window);
          if (go && k >= 1000 && held_reads > 1) begin
            rq[k-1000].due = due;
            held_reads--;
            count++;
          end else if (go && k < 1000 && held_writes > 1) begin
            wq[k].due = due;
            held_writes--;
            count++;
          end
        end
        eligible.delete();
      end

      // B
      if (bvalid && bready) begin
        wq.delete(oldest(wq, bid));
        bvalid <= 1'b0;
      end else if (!bvalid) begin
        foreach (wq[i])
        if (wq[i].beats > wq[i].len && wq[i].due <= now && first_of_id(wq, i))
          eligible.push_back(i);
        if (eligible.size() != 0) begin
          k = eligible[$urandom%eligible.size()];
          bvalid <= 1'b1;
          bid <= wq[k].id;
        end
        eligible.delete();
      end

      // R, one read at a time
      if (rvalid && rready) begin
        k = oldest(rq, rid);
        if (rlast) begin
          rq.delete(k);
          rvalid  <= 1'b0;
          rlast   <= 1'b0;
          serving <= 1'b0;
        end else begin
          r_beat <= r_beat + 8'd1;
          rdata  <= {rq[k].addr, 24'h5A5A00, r_beat + 8'd1};
          rlast  <= r_beat + 8'd1 == rq[k].len;
        end
      end else if (!serving) begin
        foreach (rq[i]) if (rq[i].due <= now && first_of_id(rq, i)) eligible.push_back(i);
        if (eligible.size() != 0) begin
          k = eligible[$urandom%eligible.size()];
          serving <= 1'b1;
          r_beat <= 8'd0;
          rvalid <= 1'b1;
          rid <= rq[k].id;
          rdata <= {rq[k].addr, 24'h5A5A00, 8'd0};
          rlast <= rq[k].len == 8'd0;
        end
        eligible.delete();
      end

      owed  = 0;
      holds = 0;
      foreach (wq[i]) begin
        if (wq[i].beats <= wq[i].len) owed++;
        if (wq[i].due == NEVER) holds++;
      end
      foreach (rq[i]) if (rq[i].due == NEVER) holds++;
      write_count <= wq.size();
      read_count <= rq.size();
      writes_owed <= owed;
      held <= holds;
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
  string log_dir = ".";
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

  // What each master and slave drives. The flow masters serve the existing
  // tests and the read-out masters the walk, chosen once per run.
  typedef struct packed {
    logic        awvalid;
    logic [5:0]  awid;
    logic [31:0] awaddr;
    logic [7:0]  awlen;
    logic        wvalid;
    logic [63:0] wdata;
    logic        wlast;
    logic        bready;
    logic        arvalid;
    logic [5:0]  arid;
    logic [31:0] araddr;
    logic [7:0]  arlen;
    logic        rready;
  } master_drive_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic        bvalid;
    logic [5:0]  bid;
    logic [1:0]  bresp;
    logic        arready;
    logic        rvalid;
    logic [5:0]  rid;
    logic [63:0] rdata;
    logic [1:0]  rresp;
    logic        rlast;
  } slave_drive_t;

  logic ni_mode = 1'b0;
  logic ni_traffic = 1'b0;
  logic ni_release_one = 1'b0;
  logic ni_release_many = 1'b0;
  int ni_port = 0;
  logic ni_port_only = 1'b0;
  int ni_gran = 0;
  logic [23:0] ni_ids = 24'd0;
  logic [5:0] ni_spare_id = 6'd0;
  int ni_hold_percent = 0;
  int ni_read_slots = 0;
  int ni_write_slots = 0;
  int ni_release_window = 1;
  int ni_master_errors[P];
  int ni_slave_errors[P];
  int ni_held[P];

  for (genvar p = 0; p < P; p++) begin : g_port
    master_drive_t flow_m;
    master_drive_t ni_m;
    master_drive_t up;
    slave_drive_t  flow_s;
    slave_drive_t  ni_s;
    slave_drive_t  down;

    tb_openocd_master #(
        .BASE(32'h1000_0000 * (p + 1))
    ) u_master (
        .clk    (clk),
        .rst_n  (fn_rst_n),
        .enable (traffic_en),
        .awvalid(flow_m.awvalid),
        .awready(s_awready[p]),
        .awid   (flow_m.awid),
        .awaddr (flow_m.awaddr),
        .awlen  (flow_m.awlen),
        .wvalid (flow_m.wvalid),
        .wready (s_wready[p]),
        .wdata  (flow_m.wdata),
        .wlast  (flow_m.wlast),
        .bvalid (s_bvalid[p]),
        .bready (flow_m.bready),
        .bid    (s_bid[p*6+:6]),
        .bresp  (s_bresp[p*2+:2]),
        .arvalid(flow_m.arvalid),
        .arready(s_arready[p]),
        .arid   (flow_m.arid),
        .araddr (flow_m.araddr),
        .arlen  (flow_m.arlen),
        .rvalid (s_rvalid[p]),
        .rready (flow_m.rready),
        .rid    (s_rid[p*6+:6]),
        .rdata  (s_rdata[p*64+:64]),
        .rresp  (s_rresp[p*2+:2]),
        .rlast  (s_rlast[p]),
        .writes (writes[p]),
        .reads  (reads[p]),
        .errors (master_errors[p])
    );

    // held in reset during the walk, whose traffic it would judge by its own rules
    tb_openocd_slave u_slave (
        .clk    (clk),
        .rst_n  (fn_rst_n & ~ni_mode),
        .awvalid(m_awvalid[p]),
        .awready(flow_s.awready),
        .awid   (m_awid[p*6+:6]),
        .awlen  (m_awlen[p*8+:8]),
        .wvalid (m_wvalid[p]),
        .wready (flow_s.wready),
        .wlast  (m_wlast[p]),
        .bvalid (flow_s.bvalid),
        .bready (m_bready[p]),
        .bid    (flow_s.bid),
        .bresp  (flow_s.bresp),
        .arvalid(m_arvalid[p]),
        .arready(flow_s.arready),
        .arid   (m_arid[p*6+:6]),
        .araddr (m_araddr[p*32+:32]),
        .arlen  (m_arlen[p*8+:8]),
        .rvalid (flow_s.rvalid),
        .rready (m_rready[p]),
        .rid    (flow_s.rid),
        .rdata  (flow_s.rdata),
        .rresp  (flow_s.rresp),
        .rlast  (flow_s.rlast),
        .errors (slave_errors[p])
    );

    tb_openocd_ni_master #(
        .BASE(32'h1000_0000 * (p + 1))
    ) u_ni_master (
        .clk         (clk),
        .rst_n       (fn_rst_n),
        .enable      (ni_traffic),
        .ids         (ni_ids),
        .hold_percent(ni_hold_percent),
        .awvalid     (ni_m.awvalid),
        .awready     (s_awready[p]),
        .awid        (ni_m.awid),
        .awaddr      (ni_m.awaddr),
        .awlen       (ni_m.awlen),
        .wvalid      (ni_m.wvalid),
        .wready      (s_wready[p]),
        .wdata       (ni_m.wdata),
        .wlast       (ni_m.wlast),
        .bvalid      (s_bvalid[p]),
        .bready      (ni_m.bready),
        .bid         (s_bid[p*6+:6]),
        .bresp       (s_bresp[p*2+:2]),
        .arvalid     (ni_m.arvalid),
        .arready     (s_arready[p]),
        .arid        (ni_m.arid),
        .araddr      (ni_m.araddr),
        .arlen       (ni_m.arlen),
        .rvalid      (s_rvalid[p]),
        .rready      (ni_m.rready),
        .rid         (s_rid[p*6+:6]),
        .rdata       (s_rdata[p*64+:64]),
        .rresp       (s_rresp[p*2+:2]),
        .rlast       (s_rlast[p]),
        .errors      (ni_master_errors[p])
    );

    tb_openocd_ni_slave u_ni_slave (
        .clk           (clk),
        .rst_n         (fn_rst_n),
        .enable        (ni_traffic),
        .read_slots    (ni_read_slots),
        .write_slots   (ni_write_slots),
        .release_window(ni_release_window),
        .release_one   (ni_release_one),
        .release_many  (ni_release_many),
        .awvalid       (m_awvalid[p]),
        .awready       (ni_s.awready),
        .awid          (m_awid[p*6+:6]),
        .awaddr        (m_awaddr[p*32+:32]),
        .awlen         (m_awlen[p*8+:8]),
        .wvalid        (m_wvalid[p]),
        .wready        (ni_s.wready),
        .wdata         (m_wdata[p*64+:64]),
        .wlast         (m_wlast[p]),
        .bvalid        (ni_s.bvalid),
        .bready        (m_bready[p]),
        .bid           (ni_s.bid),
        .bresp         (ni_s.bresp),
        .arvalid       (m_arvalid[p]),
        .arready       (ni_s.arready),
        .arid          (m_arid[p*6+:6]),
        .araddr        (m_araddr[p*32+:32]),
        .arlen         (m_arlen[p*8+:8]),
        .rvalid        (ni_s.rvalid),
        .rready        (m_rready[p]),
        .rid           (ni_s.rid),
        .rdata         (ni_s.rdata),
        .rresp         (ni_s.rresp),
        .rlast         (ni_s.rlast),
        .errors        (ni_slave_errors[p]),
        .held          (ni_held[p])
    );

    assign up = ni_mode ? ni_m : flow_m;
    assign down = ni_mode ? ni_s : flow_s;

    assign s_awvalid[p] = up.awvalid;
    assign s_awid[p*6+:6] = up.awid;
    assign s_awaddr[p*32+:32] = up.awaddr;
    assign s_awlen[p*8+:8] = up.awlen;
    assign s_wvalid[p] = up.wvalid;
    assign s_wdata[p*64+:64] = up.wdata;
    assign s_wlast[p] = up.wlast;
    assign s_bready[p] = up.bready;
    assign s_arvalid[p] = up.arvalid;
    assign s_arid[p*6+:6] = up.arid;
    assign s_araddr[p*32+:32] = up.araddr;
    assign s_arlen[p*8+:8] = up.arlen;
    assign s_rready[p] = up.rready;

    assign m_awready[p] = down.awready;
    assign m_wready[p] = down.wready;
    assign m_bvalid[p] = down.bvalid;
    assign m_bid[p*6+:6] = down.bid;
    assign m_bresp[p*2+:2] = down.bresp;
    assign m_arready[p] = down.arready;
    assign m_rvalid[p] = down.rvalid;
    assign m_rid[p*6+:6] = down.rid;
    assign m_rdata[p*64+:64] = down.rdata;
    assign m_rresp[p*2+:2] = down.rresp;
    assign m_rlast[p] = down.rlast;
  end

  // fixed AXI fields: INCR bursts of 8-byte beats, non-secure data accesses
  wire [P*3-1:0] axi_size = {P{3'd3}};
  wire [P*2-1:0] axi_burst = {P{2'd1}};
  wire [P*3-1:0] axi_prot = {P{3'b010}};

  nd_fabric_debug #(
      .NUM_PORTS(P)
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
        if (master_errors[p] != 0 || slave_errors[p] != 0 || ni_master_errors[p] != 0 ||
            ni_slave_errors[p] != 0)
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

  // Read-out walk. Before the first TAP reset a held response is released
  // every few thousand cycles, so the stop meets a moving port. The TAP reset
  // that the script gives after the stop releases more of them at random
  // times within the release window, so the first walk usually sees the port
  // move.
  int ni_trickle = 0;
  int trst_seen = 0;

  always @(posedge clk) begin
    ni_release_one  <= 1'b0;
    ni_release_many <= 1'b0;
    if (ni_traffic && fn_rst_n) begin
      if (trst_pulses != trst_seen) begin
        if (trst_seen == 0) ni_release_many <= 1'b1;
        trst_seen <= trst_pulses;
      end else if (trst_seen == 0 && ni_trickle == 0) begin
        ni_release_one <= 1'b1;
        ni_trickle <= 2000 + int'($urandom % 6000);
      end else if (trst_seen == 0) begin
        ni_trickle <= ni_trickle - 1;
      end
    end
  end

  // The walked port as its own master sees it: open transactions in command
  // order, and the requests it holds upstream. A new picture is kept in every
  // cycle in which either changes, with the count of cycles that had a
  // handshake at the port.
  typedef struct packed {
    logic        write;
    logic [5:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [63:0] issue;
    logic [7:0]  beats;
    logic        data_done;
  } ni_txn_t;

  class ni_picture;
    int changes;
    longint cycle;
    ni_txn_t open[$];
    logic [31:0] aw_ctrl;
    logic [31:0] aw_addr;
    logic [31:0] ar_ctrl;
    logic [31:0] ar_addr;
    logic [31:0] w_ctrl;
    logic [63:0] w_data;
  endclass

  ni_picture history[$];
  ni_txn_t ni_open[$];
  int ni_changes = 0;
  logic ni_w_taken = 1'b0;

  // AW and AR read-out word, with the fixed size, burst and protection
  function automatic logic [31:0] ni_command_word(logic valid, logic waiting, logic [5:0] id,
                                                  logic [7:0] len);
    if (!valid) return {30'd0, waiting, 1'b0};
    return {len, 2'd0, id, 1'b0, 3'd3, 2'd0, 2'd1, 1'b0, 3'b010, 2'd0, waiting, 1'b1};
  endfunction

  // entry word: the command fields, with WRITE in bit 1 and DATA_DONE in bit 3
  function automatic logic [31:0] ni_entry_word(ni_txn_t t);
    return ni_command_word(1'b1, t.write, t.id, t.len) | {28'd0, t.write & t.data_done, 3'd0};
  endfunction

  function automatic int ni_oldest(logic write, logic [5:0] id);
    foreach (ni_open[i]) if (ni_open[i].write == write && ni_open[i].id == id) return i;
    return -1;
  endfunction

  function automatic int ni_w_head();
    foreach (ni_open[i]) if (ni_open[i].write && !ni_open[i].data_done) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (ni_traffic && fn_rst_n) begin
      int p;
      int k;
      logic aw_taken, w_taken, b_taken, ar_taken, r_taken;
      logic aw_held, w_held, ar_held;
      logic nonsecure;
      logic [31:0] aw_ctrl, ar_ctrl, w_ctrl;
      logic [31:0] aw_addr, ar_addr;
      logic [63:0] w_data;
      ni_picture last;
      ni_picture now;

      p = ni_port;
      aw_taken = s_awvalid[p] & s_awready[p];
      w_taken = s_wvalid[p] & s_wready[p];
      b_taken = s_bvalid[p] & s_bready[p];
      ar_taken = s_arvalid[p] & s_arready[p];
      r_taken = s_rvalid[p] & s_rready[p];

      // commands first, so a beat of the same cycle finds its write
      if (aw_taken)
        ni_open.push_back('{1'b1, s_awid[p*6+:6], s_awaddr[p*32+:32], s_awlen[p*8+:8], 64'(cyc),
                          8'd0, 1'b0});
      if (ar_taken)
        ni_open.push_back('{1'b0, s_arid[p*6+:6], s_araddr[p*32+:32], s_arlen[p*8+:8], 64'(cyc),
                          8'd0, 1'b0});
      if (w_taken) begin
        k = ni_w_head();
        if (k < 0) begin
          fail($sformatf("port %0d W beat taken with no write owed data", p));
        end else begin
          ni_open[k].beats = ni_open[k].beats + 8'd1;
          ni_open[k].data_done = s_wlast[p];
        end
      end
      if (b_taken) begin
        k = ni_oldest(1'b1, s_bid[p*6+:6]);
        if (k < 0 || !ni_open[k].data_done)
          fail($sformatf("port %0d B id %0d with no finished write", p, s_bid[p*6+:6]));
        else ni_open.delete(k);
      end
      if (r_taken) begin
        k = ni_oldest(1'b0, s_rid[p*6+:6]);
        if (k < 0) fail($sformatf("port %0d R id %0d with no open read", p, s_rid[p*6+:6]));
        else if (s_rlast[p]) ni_open.delete(k);
        else ni_open[k].beats = ni_open[k].beats + 8'd1;
      end
      if (aw_taken | w_taken | b_taken | ar_taken | r_taken) ni_changes++;

      // Requests raised and not taken in this cycle. W data is shown only
      // while a tracked write owes data and no W beat is still in the
      // monitor's input stage, because the TAP never has secure debug.
      aw_held = s_awvalid[p] & ~aw_taken;
      w_held = s_wvalid[p] & ~w_taken;
      ar_held = s_arvalid[p] & ~ar_taken;
      nonsecure = ni_w_head() >= 0 && !ni_w_taken;
      aw_ctrl = ni_command_word(aw_held, aw_wait_q[p], s_awid[p*6+:6], s_awlen[p*8+:8]);
      ar_ctrl = ni_command_word(ar_held, ar_wait_q[p], s_arid[p*6+:6], s_arlen[p*8+:8]);
      aw_addr = aw_held ? s_awaddr[p*32+:32] : 32'd0;
      ar_addr = ar_held ? s_araddr[p*32+:32] : 32'd0;
      if (w_held)
        w_ctrl = {16'd0, nonsecure ? 8'hFF : 8'h00, 4'd0, nonsecure, s_wlast[p], w_wait_q[p], 1'b1};
      else w_ctrl = {28'd0, nonsecure, 1'b0, w_wait_q[p], 1'b0};
      w_data = w_held && nonsecure ? s_wdata[p*64+:64] : 64'd0;
      ni_w_taken <= w_taken;

      last = history.size() != 0 ? history[history.size()-1] : null;
      if (last == null || last.changes != ni_changes || last.aw_ctrl != aw_ctrl ||
          last.aw_addr != aw_addr || last.ar_ctrl != ar_ctrl || last.ar_addr != ar_addr ||
          last.w_ctrl != w_ctrl || last.w_data != w_data) begin
        now = new;
        now.changes = ni_changes;
        now.cycle = cyc;
        now.open = ni_open;
        now.aw_ctrl = aw_ctrl;
        now.aw_addr = aw_addr;
        now.ar_ctrl = ar_ctrl;
        now.ar_addr = ar_addr;
        now.w_ctrl = w_ctrl;
        now.w_data = w_data;
        history.push_back(now);
      end
    end
  end

  int ni_mismatches = 0;
  bit ni_thin = 1'b1;

  function automatic void ni_mismatch(string msg);
    $display("ni: %s", msg);
    ni_mismatches++;
  endfunction

  function automatic void ni_expect(string what, longint seen, longint want);
    if (seen != want) ni_mismatch($sformatf("%s 0x%0h, expected 0x%0h", what, seen, want));
  endfunction

  function automatic string ni_describe(ni_txn_t t);
    return $sformatf("%s id %0d addr %h len %0d", t.write ? "write" : "read", t.id, t.addr, t.len);
  endfunction

  // Compares the walk that the script wrote with the picture of the same
  // change count. The script stops at the first walk whose change count did
  // not move.
  task automatic ni_check(input string path);
    localparam int ENTRIES = 38;
    // far fewer cycles than a walk's accesses take
    localparam longint WALK_CYCLES = 10000;
    int fd;
    int e;
    int k;
    int n;
    int pairs;
    string line;
    string word;
    string what;
    logic [31:0] start_count;
    logic [31:0] end_count;
    logic [31:0] cap[ENTRIES];
    logic [31:0] ctrl[ENTRIES];
    logic [31:0] addr[ENTRIES];
    logic [31:0] issue_lo[ENTRIES];
    logic [31:0] issue_hi[ENTRIES];
    logic [31:0] links[ENTRIES];
    bit read_back[ENTRIES];
    int head_id[$];
    logic [31:0] head_cap[$];
    logic [31:0] head_word[$];
    logic [31:0] sum_cap, sum_open, sum_untracked;
    logic [31:0] aw_ctrl, aw_addr, ar_ctrl, ar_addr, w_ctrl, w_lo, w_hi;
    logic [31:0] v[6];
    bit steady;
    ni_picture pic;
    int entry_of[$];
    int reads_open;
    int writes_open;
    longint issue_base;
    longint cycle_base;
    longint longest;

    // the walk file
    steady = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      ni_mismatch({"the script wrote no walk to ", path});
      return;
    end
    while (!steady && $fgets(
        line, fd
    ) > 0) begin
      void'($sscanf(line, "%s", word));
      case (word)
        "walk": begin
          void'($sscanf(line, "walk %d %h", n, start_count));
          foreach (read_back[i]) read_back[i] = 0;
          head_id.delete();
          head_cap.delete();
          head_word.delete();
        end
        "entry": begin
          void'($sscanf(line, "entry %d %h %h %h %h %h %h", e, v[0], v[1], v[2], v[3], v[4], v[5]));
          if (e >= 0 && e < ENTRIES) begin
            cap[e] = v[0];
            ctrl[e] = v[1];
            addr[e] = v[2];
            issue_lo[e] = v[3];
            issue_hi[e] = v[4];
            links[e] = v[5];
            read_back[e] = 1;
          end
        end
        "heads": begin
          void'($sscanf(line, "heads %d %h %h", k, v[0], v[1]));
          head_id.push_back(k);
          head_cap.push_back(v[0]);
          head_word.push_back(v[1]);
        end
        "sum": void'($sscanf(line, "sum %h %h %h", sum_cap, sum_open, sum_untracked));
        "aw": void'($sscanf(line, "aw %h %h", aw_ctrl, aw_addr));
        "ar": void'($sscanf(line, "ar %h %h", ar_ctrl, ar_addr));
        "w": void'($sscanf(line, "w %h %h %h", w_ctrl, w_lo, w_hi));
        "end": begin
          void'($sscanf(line, "end %h", end_count));
          steady = start_count == end_count;
        end
        default: ;
      endcase
    end
    $fclose(fd);
    if (!steady) begin
      ni_mismatch("no walk with a steady change count was written");
      return;
    end

    // The bench's picture at that count. Requests can change without a
    // handshake only just after one and after the continue, so the picture
    // that held longest at that count is the one the walk saw.
    pic = null;
    longest = 0;
    foreach (history[i]) begin
      longint lasted;
      lasted = (i + 1 < history.size() ? history[i+1].cycle : cyc) - history[i].cycle;
      if (history[i].changes == int'(start_count) && lasted > longest) begin
        pic = history[i];
        longest = lasted;
      end
    end
    if (pic == null) begin
      ni_mismatch(
          $sformatf(
          "NI_CHANGE %0d is no handshake count of the port (bench at %0d)", start_count, ni_changes
          ));
      return;
    end
    if (longest < WALK_CYCLES)
      ni_mismatch($sformatf(
                  "port still for only %0d cycles at change count %0d", longest, start_count));
    reads_open = 0;
    writes_open = 0;
    pairs = 0;
    foreach (pic.open[i]) begin
      if (pic.open[i].write) writes_open++;
      else reads_open++;
      for (int j = i + 1; j < pic.open.size(); j++)
      if (pic.open[j].write == pic.open[i].write && pic.open[j].id == pic.open[i].id) pairs++;
      entry_of.push_back(-1);
    end
    ni_thin = reads_open == 0 || writes_open == 0 || pairs == 0;
    $display("ni: walk %0d at change count %0d, picture from cycle %0d for %0d cycles", n,
             start_count, pic.cycle, longest);
    foreach (pic.open[i]) begin
      what = ni_describe(pic.open[i]);
      $display("ni: open %0d: %s beats %0d%s", i, what, pic.open[i].beats,
               pic.open[i].data_done ? " data done" : "");
    end

    // entries against open transactions, matched by address
    for (e = 0; e < ENTRIES; e++) begin
      what = $sformatf("entry %0d", e);
      if (!read_back[e]) begin
        ni_mismatch({what, " missing from the walk"});
        continue;
      end
      ni_expect({what, " NI_CAP_CHANGE"}, cap[e], start_count);
      if (!ctrl[e][0]) begin
        ni_expect({what, " not valid, NI_ENT_CTRL"}, ctrl[e], 0);
        ni_expect({what, " not valid, NI_ENT_ADDR"}, addr[e], 0);
        continue;
      end
      k = -1;
      foreach (pic.open[i])
      if (pic.open[i].addr == addr[e] && pic.open[i].write == ctrl[e][1]) k = i;
      if (k < 0) begin
        ni_mismatch(
            $sformatf(
            "%s valid with NI_ENT_CTRL %h, address %h not open at the port", what, ctrl[e], addr[e]
            ));
      end else if (entry_of[k] >= 0) begin
        ni_mismatch($sformatf(
                    "%s holds %s, as does entry %0d", what, ni_describe(pic.open[k]), entry_of[k]));
      end else begin
        ni_txn_t t;
        t = pic.open[k];
        entry_of[k] = e;
        what = {what, " (", ni_describe(t), ")"};
        ni_expect({what, " NI_ENT_CTRL"}, ctrl[e], ni_entry_word(t));
        ni_expect({what, " BEATS"}, links[e][7:0], t.beats);
        ni_expect({what, " NI_ENT_ISSUE_HI unlisted bits"}, issue_hi[e][31:16], 0);
        ni_expect({what, " NI_ENT_LINKS unlisted bits"}, links[e] & 32'hFF40_4000, 0);
      end
    end

    // every open transaction has an entry, in one list per ID and direction
    // and in the W order
    issue_base = -1;
    foreach (pic.open[i]) begin
      ni_txn_t t;
      longint  issue;
      t = pic.open[i];
      e = entry_of[i];
      what = $sformatf("entry %0d (%s)", e, ni_describe(t));
      if (e < 0) begin
        ni_mismatch($sformatf("%s open at the port, in no valid entry", ni_describe(t)));
        continue;
      end

      n = -1;
      for (int j = i + 1; j < pic.open.size() && n < 0; j++)
      if (pic.open[j].write == t.write && pic.open[j].id == t.id) n = j;
      ni_expect({what, " NEXT_ID_VALID"}, links[e][15], n >= 0);
      if (n >= 0) ni_expect({what, " NEXT_ID"}, links[e][13:8], entry_of[n]);

      n = -1;
      if (t.write && !t.data_done)
        for (int j = i + 1; j < pic.open.size() && n < 0; j++)
        if (pic.open[j].write && !pic.open[j].data_done) n = j;
      ni_expect({what, " NEXT_W_VALID"}, links[e][23], n >= 0);
      if (n >= 0) ni_expect({what, " NEXT_W"}, links[e][21:16], entry_of[n]);

      // ISSUE times differ as the command cycles do
      issue = longint'({issue_hi[e][15:0], issue_lo[e]});
      if (issue_base < 0) begin
        issue_base = issue;
        cycle_base = longint'(t.issue);
      end else begin
        ni_expect({what, " ISSUE after the first entry's"}, issue - issue_base,
                  longint'(t.issue) - cycle_base);
      end
    end

    // summary and list heads
    ni_expect("summary NI_CAP_CHANGE", sum_cap, start_count);
    ni_expect("NI_SUM_OPEN", sum_open, {16'd0, 2'd0, 6'(writes_open), 2'd0, 6'(reads_open)});
    ni_expect("NI_SUM_UNTR", sum_untracked, 0);
    foreach (head_id[h]) begin
      int rd_head;
      int wr_head;
      int w_head;
      logic [31:0] heads;
      heads   = head_word[h];
      rd_head = -1;
      wr_head = -1;
      w_head  = -1;
      foreach (pic.open[i]) begin
        if (rd_head < 0 && !pic.open[i].write && pic.open[i].id == head_id[h]) rd_head = i;
        if (wr_head < 0 && pic.open[i].write && pic.open[i].id == head_id[h]) wr_head = i;
        if (w_head < 0 && pic.open[i].write && !pic.open[i].data_done) w_head = i;
      end
      what = $sformatf("ID %0d", head_id[h]);
      ni_expect({what, " NI_CAP_CHANGE"}, head_cap[h], start_count);
      ni_expect({what, " RD_BUSY"}, heads[7], rd_head >= 0);
      if (rd_head >= 0) ni_expect({what, " RD_HEAD"}, heads[5:0], entry_of[rd_head]);
      ni_expect({what, " WR_BUSY"}, heads[15], wr_head >= 0);
      if (wr_head >= 0) ni_expect({what, " WR_HEAD"}, heads[13:8], entry_of[wr_head]);
      ni_expect({what, " W_BUSY"}, heads[23], w_head >= 0);
      if (w_head >= 0) ni_expect({what, " W_HEAD"}, heads[21:16], entry_of[w_head]);
    end

    // requests held upstream
    ni_expect("NI_AW_CTRL", aw_ctrl, pic.aw_ctrl);
    ni_expect("NI_AW_ADDR", aw_addr, pic.aw_addr);
    ni_expect("NI_AR_CTRL", ar_ctrl, pic.ar_ctrl);
    ni_expect("NI_AR_ADDR", ar_addr, pic.ar_addr);
    ni_expect("NI_W_CTRL", w_ctrl, pic.w_ctrl);
    ni_expect("NI_W_DATA", {w_hi, w_lo}, pic.w_data);
  endtask

  initial begin
    int port;
    int verdict;
    int c;
    int fd;
    string cfg;
    string script;
    string walk_file;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("casedir=%s", case_dir));
    void'($value$plusargs("tck_half_ps=%d", tck_half_ps));
    void'($value$plusargs("logdir=%s", log_dir));
    void'($urandom(seed));
    for (int p = 0; p < P; p++) begin
      gap[p] = 0;
      longest_gap[p] = 0;
      requests[p] = 0;
      requests_after_gap[p] = 0;
    end
    if (test_name != "flow" && test_name != "reset_values" && test_name != "trst_phantom" &&
        test_name != "ni_walk")
      fail({"unknown test ", test_name});

    // walk setup: port, stop scope, granularity, four IDs and a spare, traffic
    ni_mode = test_name == "ni_walk";
    if (ni_mode) begin
      logic [5:0] id;
      logic taken;
      int used;
      ni_port = $urandom % P;
      ni_port_only = 1'($urandom);
      ni_gran = $urandom % 3;
      used = 0;
      while (used < 5) begin
        id = 6'($urandom);
        taken = 1'b0;
        for (int i = 0; i < used; i++) if (ni_ids[6*i+:6] == id) taken = 1'b1;
        if (!taken && used < 4) ni_ids[6*used+:6] = id;
        else if (!taken) ni_spare_id = id;
        if (!taken) used++;
      end
      ni_hold_percent = 20 + $urandom % 31;
      ni_read_slots = 5 + $urandom % 8;
      ni_write_slots = 5 + $urandom % 8;
      ni_release_window = 10000 + $urandom % 50000;
      $display("tb_openocd: walk of port %0d, %0s stop, granularity %0d, IDs %0d %0d %0d %0d",
               ni_port, ni_port_only ? "port" : "fabric", ni_gran, ni_ids[5:0], ni_ids[11:6],
               ni_ids[17:12], ni_ids[23:18]);
      $display("tb_openocd: %0d%% held, %0d read and %0d write slots, release window %0d cycles",
               ni_hold_percent, ni_read_slots, ni_write_slots, ni_release_window);
    end

    // resets, TAP reset with them
    repeat (8) @(posedge clk);
    trst_n = 1'b1;
    dbg_rst_n = 1'b1;
    fn_rst_n = 1'b1;
    repeat (8) @(posedge clk);
    traffic_en = test_name == "flow";
    ni_traffic = ni_mode;

    // seed-dependent phase of TCK against clk
    #($urandom % (2 * CLK_HALF_PS));

    cfg = {case_dir, "/nd_fabric_debug.cfg"};
    script = {case_dir, "/", test_name, ".tcl"};

    // The walk script gets its setup from a file written here, and writes
    // its walk back to the log folder.
    walk_file = {log_dir, "/ni_walk.txt"};
    if (ni_mode) begin
      script = {log_dir, "/ni_walk_setup.tcl"};
      fd = $fopen(walk_file, "w");
      if (fd != 0) $fclose(fd);
      fd = $fopen(script, "w");
      if (fd == 0) fail({"cannot write ", script});
      $fdisplay(fd, "set ni_port %0d", ni_port);
      $fdisplay(fd, "set ni_port_only %0d", ni_port_only);
      $fdisplay(fd, "set ni_gran %0d", ni_gran);
      $fdisplay(fd, "set ni_ids {%0d %0d %0d %0d %0d}", ni_ids[5:0], ni_ids[11:6], ni_ids[17:12],
                ni_ids[23:18], ni_spare_id);
      $fdisplay(fd, "set ni_out {%s}", walk_file);
      $fdisplay(fd, "source {%s/ni_walk.tcl}", case_dir);
      $fclose(fd);
    end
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
    if (ni_mode) begin
      for (int p = 0; p < P; p++)
      $display("tb_openocd: port %0d has %0d held responses", p, ni_held[p]);
      ni_check(walk_file);
      $display("tb_openocd: %0d pictures of the walked port, %0d read-out mismatches",
               history.size(), ni_mismatches);
    end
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
    end else if (test_name == "ni_walk") begin
      if (ni_mismatches != 0)
        fail($sformatf(
             "read-out walk differs from the bench in %0d places (see ni lines)", ni_mismatches));
      if (ni_thin) fail("the walk found no open read, no open write or no ID with two open");
    end

    finished = 1'b1;
    $display("RESULT PASS %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
