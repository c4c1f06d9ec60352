+incdir+rtl/include
rtl/nd_trace_funnel.v
