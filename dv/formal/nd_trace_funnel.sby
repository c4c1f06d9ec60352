[tasks]
fair
count0 wide_sum
count1 wide_sum
loss
counter
cover
counter_cover

[options]
fair: mode prove
fair: depth 1
count0: mode prove
count0: depth 1
count1: mode prove
count1: depth 1
loss: mode prove
loss: depth 1
counter: mode prove
counter: depth 1
cover: mode cover
cover: depth 20
counter_cover: mode cover
counter_cover: depth 2

[engines]
# yices left the step of as_carry at 29 bits undecided
wide_sum: smtbmc bitwuzla
~wide_sum: smtbmc yices

[script]
fair: read_slang -D CHECK_FAIR nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
count0: read_slang -D CHECK_COUNT -D COUNT_SOURCE=0 nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
count1: read_slang -D CHECK_COUNT -D COUNT_SOURCE=1 nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
loss: read_slang -D CHECK_LOSS nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
counter: read_slang -D CHECK_COUNTER nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
cover: read_slang -D COVER nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
counter_cover: read_slang -D COVER_COUNTER nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
prep -top nd_trace_funnel_formal
flatten
# The arbiter is proven for any backlog, flush and arbitration timing, which
# takes the FIFOs out of the fairness proof.
fair: cutpoint w:dut.src_backlog w:dut.src_flush w:dut.arb_en
opt_clean -purge
memory_map
opt -fast

[files]
nd_defs.vh proof_size/nd_defs.vh
../../rtl/nd_trace_funnel.v
nd_trace_funnel_formal.sv
