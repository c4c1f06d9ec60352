+incdir+rtl/include
rtl/nd_ram_sp.v
rtl/nd_trace_sink_regulator.v
rtl/nd_trace_sink_axi.v
rtl/nd_trace_sink.v
dv/checkers/nd_trace_sink_checker.sv
dv/checkers/nd_snk_port_checker.sv
dv/tb/tb_sink.sv
