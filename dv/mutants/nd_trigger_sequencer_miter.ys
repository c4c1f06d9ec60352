# Miter of the trigger sequencer and its mutated copy, for the sby files of M43, M50 and M55

# Both sides at the default size, sixteen ports and four clusters
read_verilog -sv -I gold/include gold/nd_trigger_sequencer.v
chparam -set NUM_PORTS 16 -set NUM_CLUSTERS 4 nd_trigger_sequencer
rename nd_trigger_sequencer gold
read_verilog -sv -I gate/include gate/nd_trigger_sequencer.v
chparam -set NUM_PORTS 16 -set NUM_CLUSTERS 4 nd_trigger_sequencer
rename nd_trigger_sequencer gate
proc
opt_clean

# Start from the state after one cycle of debug reset. The reset stays a free input after that.
sim -clock clk -resetn dbg_rst_n_clk -rstlen 1 -n 1 -zinit -w gold
sim -clock clk -resetn dbg_rst_n_clk -rstlen 1 -n 1 -zinit -w gate

# Every flop is compared like an output, except the three merge flops that the rows change.
# Those may differ while the sequencer is inactive, and pdr has to find why they never reach an
# output. Without the extra outputs it has to learn every flop equality as well and took about
# six minutes, with them it takes seconds.
expose -dff */w:seq_*_q */w:seq_cur_mask_q %d */w:seq_cur_action_q %d */w:seq_stage_last_q %d

miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
wreduce
opt_clean

# Indexed part-selects leave x fill bits for stage numbers that cannot occur. They become free
# inputs, each side its own, which is safe for a proof.
techmap
opt -fast
setundef -anyseq
