+incdir+rtl/include
rtl/nd_port_regs.v
