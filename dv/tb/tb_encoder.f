+incdir+rtl/include
rtl/nd_rst_sync.v
rtl/nd_trace_encoder_queue.v
rtl/nd_trace_encoder.v
dv/checkers/nd_trace_encoder_checker.sv
dv/tb/tb_encoder.sv
