// Decode of a read-out access at the port registers' bus, shared by the bound
// checker and the proof harness of nd_port_regs. The includer declares
// rb_valid, rb_write, rb_addr, port_index, sh_stopped and dbg_en.

logic [15:0] block;
logic [7:0] offset;
logic in_block, readout, open, index_write;

function automatic logic readout_offset(input logic [7:0] value);
  case (value)
    ND_REG_NI_INDEX[7:0], ND_REG_NI_CHANGE[7:0], ND_REG_NI_CAP_CHANGE[7:0],
    ND_REG_NI_ENT_CTRL[7:0], ND_REG_NI_ENT_ADDR[7:0], ND_REG_NI_ENT_ISSUE_LO[7:0],
    ND_REG_NI_ENT_ISSUE_HI[7:0], ND_REG_NI_ENT_LINKS[7:0], ND_REG_NI_SUM_OPEN[7:0],
    ND_REG_NI_SUM_UNTR[7:0], ND_REG_NI_SUM_HEADS[7:0], ND_REG_NI_AW_CTRL[7:0],
    ND_REG_NI_AW_ADDR[7:0], ND_REG_NI_AR_CTRL[7:0], ND_REG_NI_AR_ADDR[7:0],
    ND_REG_NI_W_CTRL[7:0], ND_REG_NI_W_DATA_LO[7:0], ND_REG_NI_W_DATA_HI[7:0]:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic logic reads(input logic [15:0] register);
  return in_block && !rb_write && offset == register[7:0];
endfunction

assign block = ND_REGION_PORT + 16'(port_index) * ND_PORT_STRIDE;
assign offset = rb_addr[7:0];
assign in_block = rb_valid && rb_addr[15:8] == block[15:8];
assign readout = in_block && readout_offset(offset);
assign open = sh_stopped && dbg_en;
assign index_write = in_block && rb_write && offset == ND_REG_NI_INDEX[7:0];
