// IEEE 1149.1 driver with a free-running TCK, asynchronous to clk
module nd_jtag_driver
  import nd_tb_pkg::*;
#(
    // just under 24 MHz, so the phase against the 96 MHz clk keeps drifting
    parameter int HALF_PERIOD_PS = 20861
) (
    output logic tck,
    output logic trst_n,
    output logic tms,
    output logic tdi,
    input  logic tdo,
    input  logic tdo_en
);

  semaphore lock = new(1);
  int unsigned tck_count = 0;

  initial begin
    tck = 1'b0;
    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    // random start phase against clk
    #1;
    #(1000 + (seed % 9973));
    forever begin
      #(HALF_PERIOD_PS) tck = 1'b1;
      tck_count++;
      #(HALF_PERIOD_PS) tck = 1'b0;
    end
  end

  // one TCK cycle: drive on the falling edge, sample on the rising edge
  task automatic clock_bit(input logic tms_value, input logic tdi_value, output logic tdo_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
  endtask

  task automatic idle(input int cycles);
    logic unused;
    for (int i = 0; i < cycles; i++) clock_bit(1'b0, 1'b0, unused);
  endtask

  // five TMS ones, then Run-Test/Idle
  task automatic logic_reset();
    logic unused;
    lock.get(1);
    for (int i = 0; i < 5; i++) clock_bit(1'b1, 1'b0, unused);
    clock_bit(1'b0, 1'b0, unused);
    lock.put(1);
  endtask

  task automatic set_trst(input logic level);
    @(negedge tck);
    trst_n = level;
    log_cmd($sformatf("RST TRST %0d", level));
  endtask

  // from Run-Test/Idle, shift LEN bits LSB first, back to Run-Test/Idle
  task automatic scan(input bit is_ir, input int len, input logic [63:0] din, output logic [63:0] dout);
    logic bit_out;
    lock.get(1);
    dout = '0;
    clock_bit(1'b1, 1'b0, bit_out);  // Select-DR-Scan
    if (is_ir) clock_bit(1'b1, 1'b0, bit_out);  // Select-IR-Scan
    clock_bit(1'b0, 1'b0, bit_out);  // Capture
    clock_bit(1'b0, 1'b0, bit_out);  // Shift
    for (int i = 0; i < len; i++) begin
      clock_bit(i == len - 1, din[i], bit_out);
      dout[i] = bit_out;
      if (!tdo_en) fail("TDO not enabled in Shift state");
    end
    clock_bit(1'b1, 1'b0, bit_out);  // Update
    clock_bit(1'b0, 1'b0, bit_out);  // Run-Test/Idle
    lock.put(1);
  endtask

endmodule
