+incdir+rtl/include
rtl/nd_trace_funnel.v
dv/checkers/nd_trace_funnel_checker.sv
dv/tb/tb_funnel.sv
