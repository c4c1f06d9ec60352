// Second DDR port for the trace sink, write only, with programmable stalls
module nd_tb_ddr_port
  import nd_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [ 5:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic        wvalid,
    output logic        wready,
    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
    input  logic        wlast,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 5:0] bid,
    output logic [ 1:0] bresp
);

  typedef struct {
    cmd_t c;
    int unsigned beats;
    int unsigned ready_at;
  } burst_t;

  longint unsigned rng;

  // xorshift64*, on the model's own state
  function automatic longint unsigned next_random();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction
  burst_t bursts[$];
  wbeat_t early[$];  // W beats taken ahead of their AW, which the sink may raise together
  int unsigned w_index;
  int unsigned w_beat;
  int unsigned cycle_count;
  int unsigned w_count;

  function automatic bit chance(int unsigned pct);
    longint unsigned r;
    r = next_random();
    return (r[62:31] % 100) < pct;
  endfunction

  function automatic void write_beat(input logic [63:0] data, input logic [7:0] strb, input logic last);
    logic [31:0] a;
    a = bursts[w_index].c.addr + 32'(bursts[w_index].beats) * 8;
    if (ddr_mem.exists(a[31:3]) == 0) ddr_mem[a[31:3]] = '0;
    for (int b = 0; b < 8; b++) if (strb[b]) ddr_mem[a[31:3]][b*8+:8] = data[b*8+:8];
    bursts[w_index].beats++;
    if (last != (bursts[w_index].beats == bursts[w_index].c.len + 1))
      fail($sformatf("sink WLAST %0d at beat %0d of AWLEN %0d", last, bursts[w_index].beats, bursts[w_index].c.len));
    if (last) begin
      bursts[w_index].ready_at = cycle_count + 4;
      if (ddr_b_delay_max != 0) bursts[w_index].ready_at += int'(next_random() % (ddr_b_delay_max + 1));
      w_index++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng = mix_seed(4, 0);
      bursts.delete();
      early.delete();
      w_index = 0;
      w_beat = 0;
      cycle_count = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      cycle_count++;
      if (awvalid && awready) begin
        burst_t n;
        n.c = '0;
        n.c.id = awid;
        n.c.addr = awaddr;
        n.c.len = awlen;
        n.c.size = awsize;
        n.c.burst = awburst;
        n.beats = 0;
        n.ready_at = 0;
        bursts.push_back(n);
        if (awburst != 2'd1 || awsize != 3'd3)
          fail($sformatf("sink AW burst %0d size %0d, expected INCR of 8 bytes", awburst, awsize));
        if ((awaddr & 32'hFFF) + (32'(awlen) + 1) * 8 > 32'h1000) fail($sformatf("sink burst at %08h crosses 4 KiB", awaddr));
        while (early.size() != 0 && w_index < bursts.size()) begin
          wbeat_t e;
          e = early.pop_front();
          write_beat(e.data, e.strb, e.last);
        end
      end
      if (wvalid && wready) begin
        w_count++;
        if (w_index >= bursts.size()) early.push_back('{wdata, wstrb, wlast});
        else write_beat(wdata, wstrb, wlast);
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if (!ddr_b_hold && (!bvalid || bready) && bursts.size() > 0 && w_index > 0 && cycle_count >= bursts[0].ready_at) begin
        bvalid <= 1'b1;
        bid <= bursts[0].c.id;
        bresp <= ddr_bresp;
        void'(bursts.pop_front());
        w_index--;
      end
      awready <= !ddr_stall && chance(ddr_ready_pct);
      wready <= !ddr_stall && chance(ddr_ready_pct);
    end
  end

  initial w_count = 0;

endmodule
