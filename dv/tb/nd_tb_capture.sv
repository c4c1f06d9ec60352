// Capture device on the trace port pins
module nd_tb_capture (
    input logic        trc_clk_out,
    input logic [15:0] trc_data,
    input logic        trc_valid,
    input logic        trc_start,
    input logic        active,
    input logic [31:0] cycle
);

  localparam int PINS = 16;
  localparam int BLOCK_WORDS = 64;

  // The bench watches faults and stops the test with fault_text.
  int unsigned faults = 0;
  string fault_text = "";

  // Width of the words launched up to width_from, and of those after it. A test sets the next
  // width before a CLEAR, and port_reset_end() takes it into use for the words that follow.
  int unsigned width_old = PINS;
  int unsigned width_new = PINS;
  int unsigned width_next = PINS;
  time width_from = 0;

  // port reset windows declared by the test
  bit window_open = 1'b0;
  int unsigned windows = 0;
  time window_end = 0;
  bit start_due = 1'b1;

  // word on the pins
  int unsigned transfers = 0;
  int unsigned word_width = PINS;
  logic [63:0] word_value = '0;
  bit word_start = 1'b0;
  time word_launch = 0;
  time last_rise = 0;
  int unsigned block_words = 0;
  longint unsigned idle_run = 0;

  // what was captured
  longint unsigned edges = 0;
  longint unsigned idle_transfers = 0;
  int unsigned cuts = 0;
  logic [63:0] word_values[$];
  bit word_starts[$];
  int unsigned word_cycles[$];
  longint unsigned word_edges[$];
  longint unsigned word_idle_before[$];

  // trc_words.log, opened at the first line
  string log_path = "";
  int fd = 0;

  function automatic void fault(string text);
    if (faults == 0) fault_text = $sformatf("%s (trace port edge %0d, clk cycle %0d)", text, edges, cycle);
    faults++;
  endfunction

  function automatic void log_line(string text);
    if (log_path == "") return;
    if (fd == 0) fd = $fopen(log_path, "w");
    if (fd != 0) $fdisplay(fd, "%s", text);
  endfunction

  // ------------------------------------------------------------------
  // test interface

  function automatic void log_to(string path);
    log_path = path;
  endfunction

  function automatic void set_width(int unsigned pins);
    width_next = pins;
  endfunction

  // Opens a window for a CLEAR or a debug reset. A word launched before the window closes may be
  // cut from now on.
  function automatic void port_reset_begin();
    window_open = 1'b1;
  endfunction

  // Called once the port reset has certainly fallen, at the PREADY of the CLEAR or at the release
  // of a debug reset. No word can be launched between the fall and the end of the window, so the
  // first word launched after it must start a block, at the width set before.
  function automatic void port_reset_end();
    window_open = 1'b0;
    windows++;
    window_end = $time;
    start_due = 1'b1;
    width_old = width_new;
    width_new = width_next;
    width_from = $time;
  endfunction

  function automatic int unsigned words();
    return word_values.size();
  endfunction

  final if (fd != 0) $fclose(fd);

  // ------------------------------------------------------------------
  // pins

  always @(posedge trc_clk_out) last_rise = $time;

  // every pin comes straight from a flop on the rising edge
  always @(trc_data or trc_valid or trc_start) begin
    if (active && $time != last_rise)
      fault($sformatf("pins changed at %0t, the last rising edge of trc_clk_out was at %0t", $time, last_rise));
  end

  function automatic void begin_word();
    word_launch = last_rise;
    word_width = (word_launch > width_from) ? width_new : width_old;
    word_value = '0;
    word_start = trc_start;
    if (start_due && word_launch > window_end) begin
      if (!trc_start) fault("first word after a port reset without trc_start");
      start_due = 1'b0;
      block_words = 0;
    end else if (trc_start && block_words != BLOCK_WORDS && block_words != 0) begin
      fault($sformatf("trc_start after %0d words of a block", block_words));
    end else if (!trc_start && (block_words == BLOCK_WORDS || block_words == 0)) begin
      fault($sformatf("no trc_start on word %0d of a block", block_words));
    end
    if (trc_start) block_words = 0;
    word_edges.push_back(edges);
    word_idle_before.push_back(idle_run);
    idle_run = 0;
  endfunction

  function automatic void end_word();
    word_values.push_back(word_value);
    word_starts.push_back(word_start);
    word_cycles.push_back(cycle);
    block_words++;
    transfers = 0;
    log_line($sformatf("%0d %0d %016h", cycle, word_start, word_value));
  endfunction

  // A word cut short is dropped with its edge and idle records, so the lists stay aligned.
  function automatic void cut_word();
    if (!(window_open || (windows != 0 && word_launch < window_end)))
      fault($sformatf("word cut after %0d of %0d transfers outside a port reset", transfers, 64 / word_width));
    void'(word_edges.pop_back());
    void'(word_idle_before.pop_back());
    cuts++;
    log_line($sformatf("CUT %0d %0d", cycle, transfers));
    transfers = 0;
  endfunction

  always @(negedge trc_clk_out) begin
    if (!active) begin
      transfers = 0;
      idle_run = 0;
    end else begin
      edges++;
      if (!trc_valid) begin
        if (trc_start || trc_data != '0) fault($sformatf("idle transfer with trc_start %b trc_data %04h", trc_start, trc_data));
        if (transfers != 0) cut_word();
        idle_transfers++;
        idle_run++;
      end else begin
        if (transfers == 0) begin_word();
        else if (trc_start) fault($sformatf("trc_start on transfer %0d of a word", transfers));
        if ((32'(trc_data) >> word_width) != 0)
          fault($sformatf("trc_data %04h with %0d active pins", trc_data, word_width));
        word_value = word_value | ((64'(trc_data) & ((64'd1 << word_width) - 1)) << (word_width * transfers));
        transfers++;
        if (transfers == 64 / word_width) end_word();
      end
    end
  end

endmodule
