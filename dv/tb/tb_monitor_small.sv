// Port monitor bench with a 16-beat early-write buffer
`timescale 1ns / 1ps

module tb_monitor_small;

  tb_monitor #(.WAHEAD(16)) u_bench ();

endmodule
