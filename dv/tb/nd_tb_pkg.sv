// Shared types, traffic settings, logging and failure reporting of the top-level testbench
package nd_tb_pkg;

  localparam int NUM_PORTS = 16;
  localparam int NUM_INIT = 8;
  localparam int NUM_TARGETS = 8;

  // target order on ports 8..15, selected by address bits [30:28]
  localparam int TGT_SRAM0 = 0;
  localparam int TGT_SRAM1 = 1;
  localparam int TGT_DDR = 2;
  localparam int TGT_FLASH = 3;
  localparam int TGT_PERIPH0 = 4;

  typedef struct packed {
    logic [5:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } cmd_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } wbeat_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } rbeat_t;

  typedef struct packed {
    logic [5:0] id;
    logic [1:0] resp;
  } bresp_t;

  // Initiator traffic settings, percentages per cycle
  typedef struct {
    bit          enable;
    int unsigned gen_pct;        // new transaction per cycle
    int unsigned write_pct;
    int unsigned max_out;        // transactions open at once (1..32)
    int unsigned max_len;        // longest INCR burst, beats
    int unsigned early_bursts;   // W bursts allowed ahead of their AW
    int unsigned valid_pct;      // raise a queued VALID this cycle
    int unsigned bready_pct;
    int unsigned rready_pct;
    bit [7:0]    target_mask;    // targets this initiator addresses
    int unsigned window;         // bytes used inside each target region
    bit [5:0]    id_mask;        // random ID bits
    int unsigned secure_pct;     // AxPROT[1] low
  } init_cfg_t;

  typedef struct {
    int unsigned ready_pct;      // AWREADY, WREADY, ARREADY
    bit          coupled;        // AWREADY and first WREADY only together
    int unsigned rvalid_pct;
    int unsigned bvalid_pct;
    int unsigned max_reads;      // reads served interleaved
    int unsigned latency;        // minimum cycles before the first R beat or B
    int unsigned err_pct;        // SLVERR responses
  } tgt_cfg_t;

  init_cfg_t init_cfg[NUM_INIT];
  tgt_cfg_t tgt_cfg[NUM_TARGETS];
  int unsigned noc_ready_pct = 80;
  int unsigned noc_valid_pct = 85;

  // target response hold (B and R, or B alone) and write capacity, all off by default
  bit [NUM_TARGETS-1:0] tgt_hold = '0;
  bit [NUM_TARGETS-1:0] tgt_hold_b = '0;
  int unsigned tgt_max_writes = 8;

  // hot range: a share of the chosen initiators' commands goes there while hot_on is set
  bit hot_on = 1'b0;
  logic [31:0] hot_lo = '0;
  logic [31:0] hot_hi = '0;
  bit [7:0] hot_mask = '0;
  int unsigned hot_pct = 5;

  // sink memory port
  int unsigned ddr_ready_pct = 90;
  bit ddr_stall = 1'b0;
  bit ddr_b_hold = 1'b0;             // no new BVALID while set
  int unsigned ddr_b_delay_max = 0;  // extra random B delay, 0 keeps the fixed delay
  logic [1:0] ddr_bresp = 2'b00;
  logic [63:0] ddr_mem[logic [28:0]];

  int unsigned seed = 1;
  // rising clk edges so far; an event sampled at an edge belongs to cycle cyc + 1
  int unsigned cyc = 0;

  // failures
  bit fail_seen = 1'b0;
  string fail_text = "";
  int unsigned fail_cycle = 0;
  int unsigned error_count = 0;

  function automatic int unsigned now();
    return cyc + 1;
  endfunction

  function automatic void fail(string text);
    error_count++;
    if (!fail_seen) begin
      fail_seen = 1'b1;
      fail_text = text;
      fail_cycle = now();
    end
    $display("ERROR cycle=%0d %s", now(), text);
  endfunction

  // log files
  int fd_ports = 0;
  int fd_cmds = 0;
  int fd_trace = 0;

  function automatic void log_cmd(string text);
    if (fd_cmds != 0) $fdisplay(fd_cmds, "%0d %s", now(), text);
  endfunction

  function automatic void log_port(string text);
    if (fd_ports != 0) $fdisplay(fd_ports, "%0d %s", now(), text);
  endfunction

  // seed of one model, so the two system copies draw alike
  function automatic longint unsigned mix_seed(int unsigned kind, int unsigned index);
    longint unsigned s;
    s = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 20) ^ (longint'(kind) << 8) ^ longint'(index);
    s = (s ^ (s >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    s = (s ^ (s >> 27)) * 64'h94D0_49BB_1331_11EB;
    s = s ^ (s >> 31);
    if (s == 0) s = 64'h1;
    return s;
  endfunction


  // AXI beat address of beat n
  function automatic logic [31:0] beat_addr(cmd_t c, int n);
    logic [31:0] bytes;
    logic [31:0] aligned;
    logic [31:0] wrap_size;
    logic [31:0] wrap_lo;
    logic [31:0] a;
    bytes = 32'd1 << c.size;
    aligned = c.addr & ~(bytes - 1);
    if (c.burst == 2'd0) return c.addr;
    if (n == 0) return c.addr;
    if (c.burst == 2'd1) return aligned + n * bytes;
    wrap_size = bytes * (c.len + 1);
    wrap_lo = c.addr & ~(wrap_size - 1);
    a = c.addr + n * bytes;
    if (a >= wrap_lo + wrap_size) a = a - wrap_size;
    return a;
  endfunction

  // byte lanes a beat may use
  function automatic logic [7:0] beat_lanes(cmd_t c, int n);
    logic [31:0] a;
    logic [31:0] bytes;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [7:0] m;
    a = beat_addr(c, n);
    bytes = 32'd1 << c.size;
    lo = a & 32'h7;
    hi = (a & ~(bytes - 1)) + bytes - 1;
    hi = hi & 32'h7;
    m = 8'h0;
    for (int b = 0; b < 8; b++) if (b >= lo && b <= hi) m[b] = 1'b1;
    return m;
  endfunction

endpackage
