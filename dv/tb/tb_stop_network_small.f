+incdir+rtl/include
+incdir+dv/tb
rtl/nd_sync.v
rtl/nd_rst_sync.v
dv/tb/nd_tb_dbg_reset.sv
rtl/nd_trigger_sequencer.v
rtl/nd_stop_network.v
dv/checkers/nd_stop_network_checker.sv
dv/checkers/nd_trigger_sequencer_checker.sv
dv/tb/tb_stop_network_small.sv
