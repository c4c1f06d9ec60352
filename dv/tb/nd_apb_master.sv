// APB4 master tasks; every completed access goes to the command log
module nd_apb_master
  import nd_tb_pkg::*;
(
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int TIMEOUT = 2000;

  // default PPROT for accesses that give none: non-secure, privileged
  logic [2:0] default_prot = 3'b011;
  semaphore lock = new(1);

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // The task is inlined at every call, and each nonblocking assignment in it then gets a flag of its
  // own, which the simulator tests in every scheduling pass (several thousand in the system bench).
  // So the task sets the next pin values and fires drive_pins, and the one assignment below updates
  // the pins in the same time step and region as an assignment in the task would.
  typedef struct packed {
    logic sel;
    logic enable;
    logic write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
  } pins_t;

  pins_t next_pins = '0;
  event drive_pins;

  always @(drive_pins) {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} <= next_pins;

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                        input logic [2:0] prot, output logic [31:0] rdata, output bit err);
    int waited;
    lock.get(1);
    @(posedge clk);
    next_pins = '{sel: 1'b1, enable: 1'b0, write: write, addr: addr, wdata: write ? wdata : 32'h0,
                  strb: write ? strb : 4'h0, prot: prot};
    ->drive_pins;
    @(posedge clk);
    next_pins.enable = 1'b1;
    ->drive_pins;
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
      if (waited > TIMEOUT) begin
        fail($sformatf("APB access to %04h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    if (write) log_cmd($sformatf("APBW %04h %08h %1h %1h %0d", addr, wdata, strb, prot, err));
    else log_cmd($sformatf("APBR %04h %08h %1h %0d", addr, rdata, prot, err));
    next_pins.sel = 1'b0;
    next_pins.enable = 1'b0;
    ->drive_pins;
    lock.put(1);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    access(1'b1, addr, data, 4'hF, default_prot, unused, err);
    if (err) fail($sformatf("APB write %04h got PSLVERR", addr));
  endtask

  task automatic write_prot(input logic [15:0] addr, input logic [31:0] data, input logic [2:0] prot,
                            output bit err);
    logic [31:0] unused;
    access(1'b1, addr, data, 4'hF, prot, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    access(1'b0, addr, 32'h0, 4'h0, default_prot, data, err);
    if (err) fail($sformatf("APB read %04h got PSLVERR", addr));
  endtask

  task automatic read_prot(input logic [15:0] addr, input logic [2:0] prot, output logic [31:0] data,
                           output bit err);
    access(1'b0, addr, 32'h0, 4'h0, prot, data, err);
  endtask

endmodule
