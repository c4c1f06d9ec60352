[tasks]
stage_step
stage_last
last_once
complete
timeout
model
regs
cover

[options]
~cover: mode prove
complete: depth 10
timeout: depth 10
model: depth 10
cover: mode cover
cover: depth 16

[engines]
stage_step: abc pdr
stage_last: abc pdr
last_once: abc pdr
complete: smtbmc yices
timeout: smtbmc yices
model: smtbmc yices
regs: abc pdr
cover: smtbmc yices

[script]
# The sequencer is proven at two ports and two halt inputs, and software
# writes COUNT below 4 and TIMEOUT below 8 (am_count_small, am_timeout_small),
# so the model's timer is four bits wide. Register bus addresses are word
# aligned, as nd_config_regs drives them. Every other input is free, the
# debug reset included. Every proof is unbounded: abc pdr, or k-induction of
# length 10 over the invariants that STRENGTHEN adds.
stage_step: read_slang -D CHECK_STAGE_STEP nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
stage_last: read_slang -D CHECK_STAGE_LAST nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
last_once: read_slang -D CHECK_LAST_ONCE nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
complete: read_slang -D CHECK_COMPLETE -D STRENGTHEN nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
timeout: read_slang -D CHECK_TIMEOUT -D STRENGTHEN nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
model: read_slang -D CHECK_MODEL -D STRENGTHEN nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
regs: read_slang -D CHECK_REGS nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
cover: read_slang -D COVER nd_trigger_sequencer.v nd_trigger_sequencer_formal.sv --top nd_trigger_sequencer_formal
prep -top nd_trigger_sequencer_formal
flatten
# Indexed part-selects leave x fill bits for shift amounts that cannot occur.
# The AIGER export takes no x, so they become free inputs, which is safe for
# a proof.
~cover: techmap
~cover: setundef -anyseq

[files]
../../rtl/include/nd_defs.vh
../../rtl/nd_trigger_sequencer.v
nd_trigger_sequencer_formal.sv
