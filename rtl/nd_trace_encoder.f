rtl/nd_trace_encoder_queue.v
rtl/nd_trace_encoder.v
