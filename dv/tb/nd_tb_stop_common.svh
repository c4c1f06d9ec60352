// Test plumbing and sequencer register helpers (included in both stop network benches)

  string test_name;
  int unsigned seed;
  int cycle;

  task automatic fail(string msg);
    $display("RESULT FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, msg);
    $fatal(1);
  endtask

  // Time base as nd_timestamp makes it, on the clocked reset net
  always @(posedge clk or negedge dbg_rst_n_clk) begin
    if (!dbg_rst_n_clk) ts_time <= '0;
    else ts_time <= ts_time + 1;
  end

  // dbg_en from nd_config_regs is low from the cycle in which the clocked net falls
  always @(negedge dbg_rst_n_clk) dbg_en = 1'b0;

  function automatic void bus_idle();
    rb_valid = 0;
    rb_write = 0;
    rb_addr  = 0;
    rb_wdata = 0;
    rb_wstrb = 0;
  endfunction

  function automatic bit [31:0] lanes_of(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Sequencer stage fields in register order
  localparam int SEQ_FIELDS = 6;
  localparam bit [15:0] SEQ_FIELD_OFFSET[SEQ_FIELDS] = '{
      ND_REG_SEQ_MASK_LO,
      ND_REG_SEQ_MASK_HI,
      ND_REG_SEQ_MASK_EXT,
      ND_REG_SEQ_COUNT,
      ND_REG_SEQ_TIMEOUT,
      ND_REG_SEQ_ACTION
  };

  function automatic bit [15:0] seq_reg(int stage, bit [15:0] offset);
    return ND_REG_SEQ_STAGE_BASE + 16'(stage) * ND_REG_SEQ_STAGE_STRIDE + offset;
  endfunction

  function automatic bit [31:0] ctrl_word(bit en, bit arm, int last);
    return (32'(last) << ND_SEQ_CTRL_LAST_LSB) | (32'(arm) << ND_SEQ_CTRL_ARM) | 32'(en);
  endfunction

  function automatic bit [31:0] status_word(int stage, int count, bit done);
    return (32'(count) << ND_SEQ_STATUS_COUNT_LSB) | (32'(done) << ND_SEQ_STATUS_DONE) |
        32'(stage);
  endfunction
