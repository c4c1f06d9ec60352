// Behavioural model of the SG13G2 buffer cell behind nd_clk_buf, for RTL runs with ND_SG13G2_MACRO
module sg13g2_buf_16 (
    A,
    X
);

  input A;
  output X;

  assign X = A;

endmodule
