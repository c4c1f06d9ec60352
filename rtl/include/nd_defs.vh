// Shared widths, encodings, bundles and register map of nd_fabric_debug.
// Included inside a module body, so every name is a localparam.

// Every module takes the whole map and uses a few names of it.
/* verilator lint_off UNUSEDPARAM */

// AXI4 port widths
localparam integer ND_ADDR_W = 32;
localparam integer ND_DATA_W = 64;
localparam integer ND_STRB_W = 8;
localparam integer ND_ID_W = 6;
localparam integer ND_LEN_W = 8;
localparam integer ND_SIZE_W = 3;
localparam integer ND_BURST_W = 2;
localparam integer ND_CACHE_W = 4;
localparam integer ND_PROT_W = 3;
localparam integer ND_QOS_W = 4;
localparam integer ND_RESP_W = 2;

localparam [1:0] ND_BURST_FIXED = 2'd0;
localparam [1:0] ND_BURST_INCR = 2'd1;
localparam [1:0] ND_BURST_WRAP = 2'd2;

localparam [1:0] ND_RESP_OKAY = 2'd0;
localparam [1:0] ND_RESP_EXOKAY = 2'd1;
localparam [1:0] ND_RESP_SLVERR = 2'd2;
localparam [1:0] ND_RESP_DECERR = 2'd3;

// AxPROT[1] low marks a secure transaction
localparam integer ND_PROT_NONSECURE_BIT = 1;

// Global sizes
localparam integer ND_NUM_INITIATORS = 8;
localparam integer ND_NUM_FILTERS = 4;
localparam integer ND_TIME_W = 48;
localparam integer ND_PORT_IDX_W = 4;

// Run-control granularity
localparam integer ND_GRAN_W = 2;
localparam [1:0] ND_GRAN_BEAT = 2'd0;
localparam [1:0] ND_GRAN_BURST = 2'd1;
localparam [1:0] ND_GRAN_TXN = 2'd2;

// Shell wait bits (PORT_STATUS[9:4] and sh_wait)
localparam integer ND_SH_WAIT_W = 6;
localparam integer ND_SH_WAIT_AW = 0;
localparam integer ND_SH_WAIT_W_PEND = 1;
localparam integer ND_SH_WAIT_AR = 2;
localparam integer ND_SH_WAIT_BURST = 3;
localparam integer ND_SH_WAIT_WRITES = 4;
localparam integer ND_SH_WAIT_READS = 5;

// Trigger actions (FLT_ACTION)
localparam integer ND_ACT_W = 4;
localparam integer ND_ACT_STOP = 0;
localparam integer ND_ACT_HALT = 1;
localparam integer ND_ACT_IRQ = 2;
localparam integer ND_ACT_TRACE = 3;

// Filter configuration bundle, one per filter in cfg_filter
localparam integer ND_FLT_EN = 0;
localparam integer ND_FLT_ADDR_EN = 1;
localparam integer ND_FLT_DATA_EN = 2;
localparam integer ND_FLT_ID_EN = 3;
localparam integer ND_FLT_DIR_EN = 4;
localparam integer ND_FLT_PROT_EN = 5;
localparam integer ND_FLT_DIR = 6;
localparam integer ND_FLT_PROT_VAL_LSB = 7;
localparam integer ND_FLT_PROT_MASK_LSB = 10;
localparam integer ND_FLT_ID_VAL_LSB = 13;
localparam integer ND_FLT_ID_MASK_LSB = 19;
localparam integer ND_FLT_ADDR_LO_LSB = 25;
localparam integer ND_FLT_ADDR_HI_LSB = 57;
localparam integer ND_FLT_DATA_VAL_LSB = 89;
localparam integer ND_FLT_DATA_MASK_LSB = 153;
localparam integer ND_FLT_ACTION_LSB = 217;
localparam integer ND_FLT_THRESH_LSB = 221;
localparam integer ND_FLT_TRACE_EN = 253;
localparam integer ND_FLT_W = 254;
localparam integer ND_THRESH_W = 32;

// Completion bundle from the monitor, one for writes and one for reads
localparam integer ND_CPL_TRACKED = 0;
localparam integer ND_CPL_WRITE = 1;
localparam integer ND_CPL_SECURE = 2;
localparam integer ND_CPL_DATA_VALID = 3;
localparam integer ND_CPL_MATCH_LSB = 4;
localparam integer ND_CPL_ID_LSB = 8;
localparam integer ND_CPL_LEN_LSB = 14;
localparam integer ND_CPL_SIZE_LSB = 22;
localparam integer ND_CPL_BURST_LSB = 25;
localparam integer ND_CPL_PROT_LSB = 27;
localparam integer ND_CPL_RESP_LSB = 30;
localparam integer ND_CPL_ADDR_LSB = 32;
localparam integer ND_CPL_DATA_LSB = 64;
localparam integer ND_CPL_ISSUE_LSB = 128;
localparam integer ND_CPL_DONE_LSB = 176;
localparam integer ND_CPL_W = 224;

// Trace records, header word fields common to every type
localparam integer ND_REC_WORD_W = 64;
localparam integer ND_REC_MAX_WORDS = 4;
localparam integer ND_REC_BUS_W = 256;
localparam integer ND_REC_TYPE_LSB = 0;
localparam integer ND_REC_TYPE_W = 4;
localparam integer ND_REC_PORT_LSB = 4;
localparam integer ND_REC_NWORDS_LSB = 8;
localparam integer ND_REC_SECURE = 10;
localparam [3:0] ND_REC_PAD = 4'd0;
localparam [3:0] ND_REC_COMPACT = 4'd1;
localparam [3:0] ND_REC_FULL = 4'd2;
localparam [3:0] ND_REC_LOSS = 4'd3;

// Transaction record header (compact and full)
localparam integer ND_REC_WRITE = 11;
localparam integer ND_REC_DATA = 12;
localparam integer ND_REC_REDACTED = 13;
localparam integer ND_REC_RESP_LSB = 14;
localparam integer ND_REC_LEN_LSB = 16;
localparam integer ND_REC_SIZE_LSB = 24;
localparam integer ND_REC_BURST_LSB = 27;
localparam integer ND_REC_ID_LSB = 29;
localparam integer ND_REC_TAIL_LSB = 35;
localparam integer ND_REC_TAIL_W = 29;

// Records and blocks
localparam integer ND_SYNC_PERIOD = 256;
localparam integer ND_BLOCK_WORDS = 64;

// Funnel FIFO per source
localparam integer ND_FIFO_WORDS = 16;
localparam integer ND_FIFO_FREE_W = 5;
localparam integer ND_LOSS_INC_W = 4;
// Loss counts (TAIL) of the full and loss records a source holds, summed: its FIFO holds at most
// ND_FIFO_WORDS records (one word each), each with a count of at most 2^ND_REC_TAIL_W - 1
localparam integer ND_FN_CARRY_W = ND_REC_TAIL_W + $clog2(ND_FIFO_WORDS);
localparam integer ND_WEIGHT_W = 8;

// Trace buffer
localparam integer ND_BUF_WORDS = 4096;
localparam integer ND_BUF_ADDR_W = 12;
localparam integer ND_RAM_WORDS = 2048;
localparam integer ND_RAM_ADDR_W = 11;

// Sink memory port
localparam integer ND_SINK_BURST_BEATS = 16;
localparam integer ND_SINK_WINDOW = 1024;
localparam integer ND_SINK_SHARE_W = 11;
localparam [10:0] ND_SINK_SHARE_DEFAULT = 11'd256;

// Trace port
localparam integer ND_TRC_PINS = 16;
localparam integer ND_TRC_WIDTH_W = 3;
localparam [2:0] ND_TRC_WIDTH_DEFAULT = 3'd4;
localparam integer ND_TRC_FIFO_DEPTH_W = 2;

// Register bus
localparam integer ND_RB_ADDR_W = 16;
localparam integer ND_RB_DATA_W = 32;
localparam integer ND_RB_STRB_W = 4;
localparam integer ND_RB_LATENCY = 2;

// Register regions
localparam [15:0] ND_REGION_GLOBAL = 16'h0000;
localparam [15:0] ND_REGION_RC = 16'h0100;
localparam [15:0] ND_REGION_FUNNEL = 16'h0200;
localparam [15:0] ND_REGION_SINK = 16'h0400;
localparam [15:0] ND_REGION_SEQ = 16'h0500;
localparam [15:0] ND_REGION_PORT = 16'h1000;
localparam [15:0] ND_PORT_STRIDE = 16'h0200;
localparam [15:0] ND_PORT_EVENT_OFFSET = 16'h0100;

// Global registers
localparam [15:0] ND_REG_ID = 16'h0000;
localparam [15:0] ND_REG_PARAMS = 16'h0004;
localparam [15:0] ND_REG_DBG_CTRL = 16'h0008;
localparam [15:0] ND_REG_DBG_STATUS = 16'h000C;
localparam [15:0] ND_REG_COMMIT = 16'h0010;
localparam [15:0] ND_REG_COMMIT_PENDING = 16'h0014;
localparam [31:0] ND_ID_VALUE = 32'h4E44_0100;

localparam integer ND_DBG_CTRL_DBG_EN = 0;
localparam integer ND_DBG_CTRL_SEC_EN = 1;
localparam integer ND_DBG_CTRL_FN_RST_REQ = 2;

// Run-control registers
localparam [15:0] ND_REG_RC_CMD = 16'h0100;
localparam [15:0] ND_REG_RC_PORT_EN = 16'h0104;
localparam [15:0] ND_REG_RC_STEP_MASK = 16'h0108;
localparam [15:0] ND_REG_RC_SRC_EN = 16'h010C;
localparam [15:0] ND_REG_RC_HALT_CTRL = 16'h0110;
localparam [15:0] ND_REG_RC_STATUS = 16'h0114;
localparam [15:0] ND_REG_RC_STOP_SRC = 16'h0118;
localparam [15:0] ND_REG_RC_STOP_TIME_LO = 16'h011C;
localparam [15:0] ND_REG_RC_STOP_TIME_HI = 16'h0120;
localparam [15:0] ND_REG_RC_STOPPED = 16'h0124;
localparam [15:0] ND_REG_RC_SETTLED = 16'h0128;
localparam [15:0] ND_REG_RC_STEP_PENDING = 16'h012C;
localparam [15:0] ND_REG_RC_IRQ_STATUS = 16'h0130;
localparam [15:0] ND_REG_RC_IRQ_EN = 16'h0134;
localparam [15:0] ND_REG_TIME_LO = 16'h0138;
localparam [15:0] ND_REG_TIME_HI = 16'h013C;
localparam [15:0] ND_REG_RC_QUIESCENT = 16'h0140;

localparam integer ND_RC_CMD_STOP = 0;
localparam integer ND_RC_CMD_CONTINUE = 1;
localparam integer ND_RC_CMD_STEP = 2;

// RC_STOP_SRC bits above the ports, and RC_IRQ_STATUS / RC_IRQ_EN bits
localparam integer ND_STOP_SRC_HALT_LSB = 16;
localparam integer ND_STOP_SRC_PIN = 20;
localparam integer ND_STOP_SRC_CMD = 21;
localparam integer ND_STOP_SRC_SEQ = 22;
localparam integer ND_STOP_SRC_W = 23;
localparam integer ND_RC_IRQ_TRIG = 0;
localparam integer ND_RC_IRQ_STOP = 1;
localparam integer ND_RC_IRQ_SEQ_DONE = 2;
localparam integer ND_RC_IRQ_W = 3;

// Trigger sequencer registers
localparam [15:0] ND_REG_SEQ_CTRL = 16'h0500;
localparam [15:0] ND_REG_SEQ_STATUS = 16'h0504;
localparam [15:0] ND_REG_SEQ_DONE_TIME_LO = 16'h0508;
localparam [15:0] ND_REG_SEQ_DONE_TIME_HI = 16'h050C;
localparam [15:0] ND_REG_SEQ_STAGE_BASE = 16'h0540;
localparam [15:0] ND_REG_SEQ_STAGE_STRIDE = 16'h0020;
localparam [15:0] ND_REG_SEQ_MASK_LO = 16'h0000;
localparam [15:0] ND_REG_SEQ_MASK_HI = 16'h0004;
localparam [15:0] ND_REG_SEQ_MASK_EXT = 16'h0008;
localparam [15:0] ND_REG_SEQ_COUNT = 16'h000C;
localparam [15:0] ND_REG_SEQ_TIMEOUT = 16'h0010;
localparam [15:0] ND_REG_SEQ_ACTION = 16'h0014;

localparam integer ND_SEQ_STAGES = 4;
localparam integer ND_SEQ_STAGE_W = 2;
localparam integer ND_SEQ_COUNT_W = 16;
localparam integer ND_SEQ_TIMEOUT_W = 32;
localparam integer ND_SEQ_CTRL_EN = 0;
localparam integer ND_SEQ_CTRL_ARM = 1;
localparam integer ND_SEQ_CTRL_LAST_LSB = 8;
localparam integer ND_SEQ_STATUS_STAGE_LSB = 0;
localparam integer ND_SEQ_STATUS_DONE = 4;
localparam integer ND_SEQ_STATUS_COUNT_LSB = 16;
localparam integer ND_SEQ_ACTION_RESTART = 8;

// Sequencer event lines: filter f of port p is line 4p+f, then the halt inputs and the pin
localparam integer ND_SEQ_PORT_LINES = 64;
localparam integer ND_SEQ_LINE_HALT = 64;
localparam integer ND_SEQ_LINE_PIN = 68;
localparam integer ND_SEQ_LINES = 69;

// Funnel registers
localparam [15:0] ND_REG_FN_WEIGHT = 16'h0200;
localparam [15:0] ND_REG_FN_CTRL = 16'h0210;
localparam [15:0] ND_REG_FN_LOSS = 16'h0240;
localparam [15:0] ND_REG_FN_RECORDS = 16'h0280;
localparam [15:0] ND_REG_FN_SEC_DROP = 16'h02C0;

// Sink registers
localparam [15:0] ND_REG_SNK_CTRL = 16'h0400;
localparam [15:0] ND_REG_SNK_STATUS = 16'h0404;
localparam [15:0] ND_REG_SNK_POST_TRIG = 16'h0408;
localparam [15:0] ND_REG_SNK_WRPTR = 16'h040C;
localparam [15:0] ND_REG_SNK_RING_BASE = 16'h0410;
localparam [15:0] ND_REG_SNK_RING_SIZE = 16'h0414;
localparam [15:0] ND_REG_SNK_RING_RDPTR = 16'h0418;
localparam [15:0] ND_REG_SNK_SHARE = 16'h041C;
localparam [15:0] ND_REG_SNK_ERR_ADDR = 16'h0420;
localparam [15:0] ND_REG_SNK_BUF_ADDR = 16'h0424;
localparam [15:0] ND_REG_SNK_BUF_DATA_LO = 16'h0428;
localparam [15:0] ND_REG_SNK_BUF_DATA_HI = 16'h042C;
localparam [15:0] ND_REG_SNK_WORDS = 16'h0430;
localparam [15:0] ND_REG_SNK_PORT_WIDTH = 16'h0434;
localparam [15:0] ND_REG_SNK_PORT_HELD = 16'h0438;
localparam [15:0] ND_REG_SNK_PORT_LOST = 16'h043C;

// Port registers, offsets inside a port's block
localparam [15:0] ND_REG_PORT_RC = 16'h0000;
localparam [15:0] ND_REG_PORT_STATUS = 16'h0004;
localparam [15:0] ND_REG_PORT_TRACE = 16'h0008;
localparam [15:0] ND_REG_PORT_HIST = 16'h000C;
localparam [15:0] ND_REG_PORT_UNTRACKED = 16'h0010;

// Network interface read-out, offsets inside a port's block
localparam [15:0] ND_REG_NI_INDEX = 16'h0014;
localparam [15:0] ND_REG_NI_CHANGE = 16'h0018;
localparam [15:0] ND_REG_NI_CAP_CHANGE = 16'h001C;
localparam [15:0] ND_REG_NI_ENT_CTRL = 16'h0020;
localparam [15:0] ND_REG_NI_ENT_ADDR = 16'h0024;
localparam [15:0] ND_REG_NI_ENT_ISSUE_LO = 16'h0028;
localparam [15:0] ND_REG_NI_ENT_ISSUE_HI = 16'h002C;
localparam [15:0] ND_REG_NI_ENT_LINKS = 16'h0030;
localparam [15:0] ND_REG_NI_SUM_OPEN = 16'h0034;
localparam [15:0] ND_REG_NI_SUM_UNTR = 16'h0038;
localparam [15:0] ND_REG_NI_SUM_HEADS = 16'h003C;
// the withheld requests sit in the unused words behind filters 0, 1 and 2
localparam [15:0] ND_REG_NI_AW_CTRL = 16'h0064;
localparam [15:0] ND_REG_NI_AW_ADDR = 16'h0068;
localparam [15:0] ND_REG_NI_AR_CTRL = 16'h0094;
localparam [15:0] ND_REG_NI_AR_ADDR = 16'h0098;
localparam [15:0] ND_REG_NI_W_CTRL = 16'h00C4;
localparam [15:0] ND_REG_NI_W_DATA_LO = 16'h00C8;
localparam [15:0] ND_REG_NI_W_DATA_HI = 16'h00CC;

// Read-out word fields. NI_ENT_CTRL, NI_AW_CTRL and NI_AR_CTRL share the
// command fields, and bit 0 is VALID in every control word.
localparam integer ND_NI_VALID = 0;
localparam integer ND_NI_WAIT = 1;
localparam integer ND_NI_WRITE = 1;
localparam integer ND_NI_OLD = 2;
localparam integer ND_NI_DATA_DONE = 3;
localparam integer ND_NI_W_LAST = 2;
localparam integer ND_NI_W_NONSECURE = 3;
localparam integer ND_NI_W_STRB_LSB = 8;
localparam integer ND_NI_PROT_LSB = 4;
localparam integer ND_NI_BURST_LSB = 8;
localparam integer ND_NI_SIZE_LSB = 12;
localparam integer ND_NI_ID_LSB = 16;
localparam integer ND_NI_LEN_LSB = 24;
localparam integer ND_NI_BEATS_LSB = 0;
localparam integer ND_NI_NEXT_ID_LSB = 8;
localparam integer ND_NI_NEXT_ID_VALID = 15;
localparam integer ND_NI_NEXT_W_LSB = 16;
localparam integer ND_NI_NEXT_W_VALID = 23;
localparam integer ND_NI_READS_LSB = 0;
localparam integer ND_NI_WRITES_LSB = 8;
localparam integer ND_NI_EARLY_LSB = 16;
localparam integer ND_NI_RD_HEAD_LSB = 0;
localparam integer ND_NI_RD_BUSY = 7;
localparam integer ND_NI_WR_HEAD_LSB = 8;
localparam integer ND_NI_WR_BUSY = 15;
localparam integer ND_NI_W_HEAD_LSB = 16;
localparam integer ND_NI_W_BUSY = 23;
localparam integer ND_NI_LIST_LSB = 8;

// Captured words from the monitor to the port registers: change count, entry
// control, address, issue low and high, links, open counts, untracked, heads
localparam integer ND_NI_WORDS = 9;
localparam integer ND_NI_CAP_W = ND_NI_WORDS * 32;
localparam integer ND_NI_WORD_CHANGE = 0;
localparam integer ND_NI_WORD_CTRL = 1;
localparam integer ND_NI_WORD_ADDR = 2;
localparam integer ND_NI_WORD_ISSUE_LO = 3;
localparam integer ND_NI_WORD_ISSUE_HI = 4;
localparam integer ND_NI_WORD_LINKS = 5;
localparam integer ND_NI_WORD_OPEN = 6;
localparam integer ND_NI_WORD_UNTR = 7;
localparam integer ND_NI_WORD_HEADS = 8;

// Upstream request bundles to the port registers: {PROT, BURST, SIZE, LEN,
// ADDR, ID} for AW and AR, {LAST, STRB, DATA} for W
localparam integer ND_NI_CMD_ID_LSB = 0;
localparam integer ND_NI_CMD_ADDR_LSB = 6;
localparam integer ND_NI_CMD_LEN_LSB = 38;
localparam integer ND_NI_CMD_SIZE_LSB = 46;
localparam integer ND_NI_CMD_BURST_LSB = 49;
localparam integer ND_NI_CMD_PROT_LSB = 51;
localparam integer ND_NI_CMD_W = 54;
localparam integer ND_NI_WBEAT_STRB_LSB = 64;
localparam integer ND_NI_WBEAT_LAST = 72;
localparam integer ND_NI_WBEAT_W = 73;
localparam [15:0] ND_REG_FLT_BASE = 16'h0040;
localparam [15:0] ND_REG_FLT_STRIDE = 16'h0030;
localparam [15:0] ND_REG_FLT_CTRL = 16'h0000;
localparam [15:0] ND_REG_FLT_ADDR_LO = 16'h0004;
localparam [15:0] ND_REG_FLT_ADDR_HI = 16'h0008;
localparam [15:0] ND_REG_FLT_DATA_LO = 16'h000C;
localparam [15:0] ND_REG_FLT_DATA_HI = 16'h0010;
localparam [15:0] ND_REG_FLT_MASK_LO = 16'h0014;
localparam [15:0] ND_REG_FLT_MASK_HI = 16'h0018;
localparam [15:0] ND_REG_FLT_THRESH = 16'h001C;
localparam [15:0] ND_REG_FLT_ACTION = 16'h0020;

// Event unit registers, offsets inside a port's block
localparam [15:0] ND_REG_EV_CTRL = 16'h0100;
localparam [15:0] ND_REG_EV_MATCH = 16'h0104;
localparam [15:0] ND_REG_EV_CYCLES_LO = 16'h0114;
localparam [15:0] ND_REG_EV_CYCLES_HI = 16'h0118;
localparam [15:0] ND_REG_EV_BUSY_LO = 16'h011C;
localparam [15:0] ND_REG_EV_BUSY_HI = 16'h0120;
localparam [15:0] ND_REG_EV_RLAT_MIN = 16'h0124;
localparam [15:0] ND_REG_EV_RLAT_MAX = 16'h0128;
localparam [15:0] ND_REG_EV_RLAT_SUM_LO = 16'h012C;
localparam [15:0] ND_REG_EV_RLAT_SUM_HI = 16'h0130;
localparam [15:0] ND_REG_EV_RLAT_COUNT = 16'h0134;
localparam [15:0] ND_REG_EV_WLAT_MIN = 16'h0138;
localparam [15:0] ND_REG_EV_WLAT_MAX = 16'h013C;
localparam [15:0] ND_REG_EV_WLAT_SUM_LO = 16'h0140;
localparam [15:0] ND_REG_EV_WLAT_SUM_HI = 16'h0144;
localparam [15:0] ND_REG_EV_WLAT_COUNT = 16'h0148;
localparam [15:0] ND_REG_EV_CRC = 16'h014C;
localparam [15:0] ND_REG_EV_TRIG_STATUS = 16'h0150;
localparam [15:0] ND_REG_EV_RHIST = 16'h0180;
localparam [15:0] ND_REG_EV_WHIST = 16'h01C0;

localparam integer ND_EV_CTRL_SNAPSHOT = 0;
localparam integer ND_EV_CTRL_CLEAR = 1;
localparam integer ND_HIST_BINS = 16;

/* verilator lint_on UNUSEDPARAM */
