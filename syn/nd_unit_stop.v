// Stop network and timestamp as one unit for synthesis and layout, with the
// debug reset synchronizer of the top level in front of them.
module nd_unit_stop #(
    parameter integer NUM_PORTS = 16,
    parameter integer NUM_CLUSTERS = 4
) (
    clk,
    dbg_rst_n,
    ev_trig_stop,
    ev_trig_halt,
    ev_trig_irq,
    ev_trig_trace,
    ev_seq_event,
    halt_in,
    dbg_req,
    dbg_en,
    sh_stopped,
    sh_settled,
    sh_quiescent,
    sh_step_pending,
    rc_stop,
    rc_continue,
    rc_step,
    rc_port_en,
    halt_req,
    irq,
    trace_trigger,
    ts_port,
    rb_valid,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_secure,
    rb_hit,
    rb_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input dbg_rst_n;

  // triggers and shell status
  input [NUM_PORTS-1:0] ev_trig_stop;
  input [NUM_PORTS-1:0] ev_trig_halt;
  input [NUM_PORTS-1:0] ev_trig_irq;
  input [NUM_PORTS-1:0] ev_trig_trace;
  input [NUM_PORTS*ND_NUM_FILTERS-1:0] ev_seq_event;
  input [NUM_CLUSTERS-1:0] halt_in;
  input dbg_req;
  input dbg_en;
  input [NUM_PORTS-1:0] sh_stopped;
  input [NUM_PORTS-1:0] sh_settled;
  input [NUM_PORTS-1:0] sh_quiescent;
  input [NUM_PORTS-1:0] sh_step_pending;

  // run control
  output [NUM_PORTS-1:0] rc_stop;
  output [NUM_PORTS-1:0] rc_continue;
  output [NUM_PORTS-1:0] rc_step;
  output [NUM_PORTS-1:0] rc_port_en;
  output [NUM_CLUSTERS-1:0] halt_req;
  output irq;
  output trace_trigger;
  output [NUM_PORTS*ND_TIME_W-1:0] ts_port;

  // register bus
  input rb_valid;
  input rb_write;
  input [ND_RB_ADDR_W-1:0] rb_addr;
  input [ND_RB_DATA_W-1:0] rb_wdata;
  input [ND_RB_STRB_W-1:0] rb_wstrb;
  input rb_secure;
  output rb_hit;
  output [ND_RB_DATA_W-1:0] rb_rdata;

  wire dbg_rst_n_sync;
  wire dbg_rst_n_clk;
  wire [ND_TIME_W-1:0] ts_global;
  /* verilator lint_off UNUSEDSIGNAL */
  wire dbg_rst_n_gate;
  /* verilator lint_on UNUSEDSIGNAL */

  nd_rst_sync u_dbg_rst_sync (
      .clk           (clk),
      .rst_n_in      (dbg_rst_n),
      .rst_n_out     (dbg_rst_n_sync),
      .rst_n_gate_out(dbg_rst_n_gate),
      .rst_n_clk_out (dbg_rst_n_clk)
  );

  nd_timestamp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_timestamp (
      .clk          (clk),
      .dbg_rst_n_clk(dbg_rst_n_clk),
      .ts_global    (ts_global),
      .ts_port      (ts_port)
  );

  nd_stop_network #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_stop_network (
      .clk            (clk),
      .dbg_rst_n      (dbg_rst_n_sync),
      .dbg_rst_n_clk  (dbg_rst_n_clk),
      .ev_trig_stop   (ev_trig_stop),
      .ev_trig_halt   (ev_trig_halt),
      .ev_trig_irq    (ev_trig_irq),
      .ev_trig_trace  (ev_trig_trace),
      .ev_seq_event   (ev_seq_event),
      .halt_in        (halt_in),
      .dbg_req        (dbg_req),
      .dbg_en         (dbg_en),
      .ts_time        (ts_global),
      .sh_stopped     (sh_stopped),
      .sh_settled     (sh_settled),
      .sh_quiescent   (sh_quiescent),
      .sh_step_pending(sh_step_pending),
      .rc_stop        (rc_stop),
      .rc_continue    (rc_continue),
      .rc_step        (rc_step),
      .rc_port_en     (rc_port_en),
      .halt_req       (halt_req),
      .irq            (irq),
      .trace_trigger  (trace_trigger),
      .rb_valid       (rb_valid),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_wstrb       (rb_wstrb),
      .rb_secure      (rb_secure),
      .rb_hit         (rb_hit),
      .rb_rdata       (rb_rdata)
  );

endmodule
