// AXI4 write-master rules of the sink's memory port, seen from the memory side
module nd_snk_port_checker (
    input logic        clk,
    input logic        mem_rst_n,
    input logic        snk_awvalid,
    input logic        snk_awready,
    input logic [ 5:0] snk_awid,
    input logic [31:0] snk_awaddr,
    input logic [ 7:0] snk_awlen,
    input logic [ 2:0] snk_awsize,
    input logic [ 1:0] snk_awburst,
    input logic [ 3:0] snk_awcache,
    input logic [ 2:0] snk_awprot,
    input logic        snk_wvalid,
    input logic        snk_wready,
    input logic [63:0] snk_wdata,
    input logic [ 7:0] snk_wstrb,
    input logic        snk_wlast,
    input logic        snk_bvalid,
    input logic        snk_bready
);

  localparam int BURST_BEATS = 16;

  // The bench watches faults and stops the test with fault_text.
  int unsigned faults = 0;
  string fault_text = "";
  longint unsigned edges = 0;

  // what was checked, for the benches' own reports
  longint unsigned aw_checked = 0;
  longint unsigned w_checked = 0;
  longint unsigned b_checked = 0;
  longint unsigned held_checked = 0;
  longint unsigned output_changes = 0;
  longint unsigned reset_checked = 0;

  function automatic void fault(string text);
    if (faults == 0) fault_text = $sformatf("%s (memory-port edge %0d)", text, edges);
    faults++;
  endfunction

  // previous edge, as sampled
  logic prev_live = 1'b0;
  logic prev_aw_wait = 1'b0;
  logic prev_w_wait = 1'b0;
  logic prev_aw_taken = 1'b0;
  logic [57:0] prev_aw_payload = '0;
  logic [72:0] prev_w_payload = '0;

  // bursts since the memory side left reset
  int unsigned aw_taken = 0;
  int unsigned w_bursts = 0;
  int unsigned w_beat = 0;
  int unsigned b_taken = 0;

  wire [57:0] aw_payload = {snk_awid, snk_awaddr, snk_awlen, snk_awsize, snk_awburst, snk_awcache, snk_awprot};
  wire [72:0] w_payload = {snk_wdata, snk_wstrb, snk_wlast};

  // VALIDs low while the memory side is in reset
  assert property (@(posedge clk) !mem_rst_n |-> !snk_awvalid && !snk_wvalid)
  else fault($sformatf("AWVALID %b WVALID %b while the memory side is in reset", $sampled(snk_awvalid),
                       $sampled(snk_wvalid)));

  always @(posedge clk) begin
    edges++;
    if (!mem_rst_n) begin
      reset_checked++;
      aw_taken = 0;
      w_bursts = 0;
      w_beat = 0;
      b_taken = 0;
    end else begin
      // raised VALIDs wait with their payload
      if (prev_live && prev_aw_wait) begin
        held_checked++;
        if (snk_awvalid !== 1'b1) fault("AWVALID dropped before its handshake");
        else if (aw_payload !== prev_aw_payload) fault("AW payload changed while AWVALID waited");
      end
      if (prev_live && prev_w_wait) begin
        held_checked++;
        if (snk_wvalid !== 1'b1) fault("WVALID dropped before its handshake");
        else if (w_payload !== prev_w_payload) fault("W payload changed while WVALID waited");
      end

      // W follows the raise of its burst's AW
      if (snk_wvalid && w_bursts >= aw_taken + int'(snk_awvalid)) begin
        fault($sformatf("WVALID for burst %0d with %0d AW raised", w_bursts + 1, aw_taken + int'(snk_awvalid)));
      end

      // a new AW is raised only while AWVALID is low
      if (prev_aw_taken && snk_awvalid) fault("AWVALID high in the cycle after an AW handshake");

      if (snk_awvalid && snk_awready) begin
        aw_checked++;
        if (snk_awlen != 8'(BURST_BEATS - 1) || snk_awsize != 3'd3 || snk_awburst != 2'b01) begin
          fault($sformatf("AW at %08h with AWLEN %0d AWSIZE %0d AWBURST %0d", snk_awaddr, snk_awlen, snk_awsize,
                          snk_awburst));
        end
        aw_taken++;
      end

      // exactly 16 beats, WLAST on the last
      if (snk_wvalid && snk_wready) begin
        w_checked++;
        if (snk_wlast !== (w_beat == BURST_BEATS - 1)) begin
          fault($sformatf("WLAST %b on beat %0d of burst %0d", snk_wlast, w_beat + 1, w_bursts + 1));
        end
        if (w_beat == BURST_BEATS - 1) begin
          w_beat = 0;
          w_bursts++;
        end else begin
          w_beat++;
        end
      end

      // one response per burst whose beats are all in
      if (snk_bvalid && snk_bready) begin
        b_checked++;
        if (b_taken >= w_bursts) fault($sformatf("B with %0d bursts written and %0d answered", w_bursts, b_taken));
        else b_taken++;
      end
    end
    prev_live = mem_rst_n;
    prev_aw_wait = snk_awvalid && !snk_awready;
    prev_aw_taken = mem_rst_n && snk_awvalid && snk_awready;
    prev_w_wait = snk_wvalid && !snk_wready;
    prev_aw_payload = aw_payload;
    prev_w_payload = w_payload;
  end

  // Outputs change only in the time step of a rising edge. A change is judged one clock
  // transition later, so that the order of processes inside the edge's time step cannot matter.
  time edge_times[$];
  time change_times[$];
  string change_values[$];
  bit edge_seen = 1'b0;

  always @(snk_awvalid or aw_payload or snk_wvalid or w_payload or snk_bready) begin
    if (edge_seen) begin
      change_times.push_back($time);
      change_values.push_back($sformatf("AWVALID %b WVALID %b BREADY %b", snk_awvalid, snk_wvalid, snk_bready));
    end
  end

  always @(clk) begin
    if (clk === 1'b1) begin
      edge_seen = 1'b1;
      edge_times.push_back($time);
      if (edge_times.size() > 4) void'(edge_times.pop_front());
    end
    while (change_times.size() > 0 && change_times[0] < $time) begin
      time t;
      string values;
      t = change_times.pop_front();
      values = change_values.pop_front();
      output_changes++;
      if (!(t inside {edge_times})) fault($sformatf("port changed between clock edges at time %0t (%s)", t, values));
    end
  end

endmodule
