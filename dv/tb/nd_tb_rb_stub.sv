// Register bus target for the unit benches: a small register file on one region
module nd_tb_rb_stub #(
    parameter logic [7:0] REGION_FIRST = 8'h01,
    parameter logic [7:0] REGION_LAST  = 8'h01
) (
    input               clk,
    input               dbg_rst_n,
    input               rb_valid,
    input               rb_write,
    input        [15:0] rb_addr,
    input        [31:0] rb_wdata,
    input        [ 3:0] rb_wstrb,
    output logic        rb_hit,
    output logic [31:0] rb_rdata
);

  logic [31:0] mem[int];
  logic hit_s1;
  logic [31:0] rdata_s1;

  wire sel = rb_valid && rb_addr[15:8] >= REGION_FIRST && rb_addr[15:8] <= REGION_LAST;

  always @(posedge clk or negedge dbg_rst_n) begin
    if (!dbg_rst_n) begin
      mem.delete();
      hit_s1   <= 1'b0;
      rdata_s1 <= '0;
      rb_hit   <= 1'b0;
      rb_rdata <= '0;
    end else begin
      hit_s1   <= sel;
      rdata_s1 <= '0;
      if (sel && rb_write) begin
        logic [31:0] old_value;
        old_value = mem.exists(rb_addr) ? mem[rb_addr] : 32'h0;
        for (int lane = 0; lane < 4; lane++) begin
          if (rb_wstrb[lane]) old_value[lane*8+:8] = rb_wdata[lane*8+:8];
        end
        mem[rb_addr] = old_value;
      end else if (sel) begin
        rdata_s1 <= mem.exists(rb_addr) ? mem[rb_addr] : 32'h0;
      end
      rb_hit   <= hit_s1;
      rb_rdata <= rdata_s1;
    end
  end

endmodule
