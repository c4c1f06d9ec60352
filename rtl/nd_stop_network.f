+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_trigger_sequencer.v
rtl/nd_stop_network.v
