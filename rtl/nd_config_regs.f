+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_config_regs.v
