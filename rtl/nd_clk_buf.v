// Clock buffer wrapper, behavioural model or IHP SG13G2 buffer cell.
module nd_clk_buf (
    clk_in,
    clk_out
);

  input clk_in;
  output clk_out;

`ifdef ND_SG13G2_MACRO

  // The strongest buffer of the library, because the output drives a pad
  // and the board trace to the capture device.
  sg13g2_buf_16 u_cell (
      .A(clk_in),
      .X(clk_out)
  );

`else

  assign clk_out = clk_in;

`endif

endmodule
