[tasks]
access
entry_addr
command_addr
w_beat
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
# The port registers are proven on their own with every input free, the
# debug reset included, and word aligned bus addresses.
access: read_slang -D CHECK_ACCESS nd_port_regs.v nd_port_regs_formal.sv --top nd_port_regs_formal
entry_addr: read_slang -D CHECK_ENTRY_ADDR nd_port_regs.v nd_port_regs_formal.sv --top nd_port_regs_formal
command_addr: read_slang -D CHECK_COMMAND_ADDR nd_port_regs.v nd_port_regs_formal.sv --top nd_port_regs_formal
w_beat: read_slang -D CHECK_W_BEAT nd_port_regs.v nd_port_regs_formal.sv --top nd_port_regs_formal
cover: read_slang -D COVER nd_port_regs.v nd_port_regs_formal.sv --top nd_port_regs_formal
prep -top nd_port_regs_formal
flatten

[files]
../../rtl/include/nd_defs.vh
../../rtl/nd_port_regs.v
../../dv/tb/nd_ni_decode.svh
nd_port_regs_formal.sv
