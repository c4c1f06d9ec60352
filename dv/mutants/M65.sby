# M65: the width copy's clamp, which gives 4 for a code of 4 either way, proven with the pin side alone
# run.py --prove links gold/ to the repository and gate/ to the mutated copy.

[options]
mode prove

[engines]
abc pdr

[script]
script nd_trace_port_out_miter.ys

[files]
nd_trace_port_out_miter.ys gold/dv/mutants/nd_trace_port_out_miter.ys
gold/nd_rst_sync.v gold/rtl/nd_rst_sync.v
gold/nd_trace_port_out.v gold/rtl/nd_trace_port_out.v
gold/include/nd_defs.vh gold/rtl/include/nd_defs.vh
gate/nd_rst_sync.v gate/rtl/nd_rst_sync.v
gate/nd_trace_port_out.v gate/rtl/nd_trace_port_out.v
gate/include/nd_defs.vh gate/rtl/include/nd_defs.vh
