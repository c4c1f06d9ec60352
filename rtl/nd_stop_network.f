+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_stop_network.v
