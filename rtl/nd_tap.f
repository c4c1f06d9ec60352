+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_rst_sync.v
rtl/nd_tap.v
