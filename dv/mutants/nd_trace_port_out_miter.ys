# Miter of the trace port's pin side and its mutated copy, for the sby files of M65 and M84

read_verilog -sv -I gold/include gold/nd_rst_sync.v gold/nd_trace_port_out.v
hierarchy -top nd_trace_port_out
proc
flatten
rename nd_trace_port_out gold
design -stash gold_side
read_verilog -sv -I gate/include gate/nd_rst_sync.v gate/nd_trace_port_out.v
hierarchy -top nd_trace_port_out
proc
flatten
rename nd_trace_port_out gate
delete nd_rst_sync
design -copy-from gold_side gold
opt_clean

# Both sides start from the state after four trc_clk cycles of port reset. The
# reset stays a free input after that, and flops without a reset start at zero.
sim -clock trc_clk -resetn prt_rst_n -rstlen 4 -n 4 -zinit -w gold
sim -clock trc_clk -resetn prt_rst_n -rstlen 4 -n 4 -zinit -w gate

miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
opt_clean
setundef -anyseq
