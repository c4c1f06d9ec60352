# M50: reset value of seq_cur_action_q in nd_trigger_sequencer, proven at NUM_PORTS = 16 and NUM_CLUSTERS = 4
# run.py --prove links gold/ to the repository and gate/ to the mutated copy.

[options]
mode prove

[engines]
abc pdr

[script]
script nd_trigger_sequencer_miter.ys

[files]
nd_trigger_sequencer_miter.ys gold/dv/mutants/nd_trigger_sequencer_miter.ys
gold/nd_trigger_sequencer.v gold/rtl/nd_trigger_sequencer.v
gold/include/nd_defs.vh gold/rtl/include/nd_defs.vh
gate/nd_trigger_sequencer.v gate/rtl/nd_trigger_sequencer.v
gate/include/nd_defs.vh gate/rtl/include/nd_defs.vh
