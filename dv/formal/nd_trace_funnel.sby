[tasks]
fair
fair_bmc
count
count_bmc
cover

[options]
fair: mode prove
count: mode prove
fair: timeout 600
count: timeout 600
fair_bmc: mode bmc
fair_bmc: depth 40
count_bmc: mode bmc
count_bmc: depth 12
cover: mode cover
cover: depth 20

[engines]
fair: abc pdr
count: abc pdr
fair_bmc: smtbmc yices
count_bmc: smtbmc yices
cover: smtbmc yices

[script]
fair: read_slang -D CHECK_FAIR -D SMALL_WEIGHTS nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
fair_bmc: read_slang -D CHECK_FAIR -D SMALL_WEIGHTS nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
count: read_slang -D CHECK_COUNT nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
count_bmc: read_slang -D CHECK_COUNT nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
cover: read_slang -D COVER nd_trace_funnel.v nd_trace_funnel_formal.sv --top nd_trace_funnel_formal
prep -top nd_trace_funnel_formal
flatten
# The arbiter is proven for any backlog, flush and arbitration timing, which
# takes the FIFOs out of the fairness proof.
fair: cutpoint w:dut.src_backlog w:dut.src_flush w:dut.arb_en
fair_bmc: cutpoint w:dut.src_backlog w:dut.src_flush w:dut.arb_en
opt_clean -purge
memory_map
opt -fast

[files]
../../rtl/include/nd_defs.vh
../../rtl/nd_trace_funnel.v
nd_trace_funnel_formal.sv
