# M91: the selection of an out-of-range NI_INDEX, whose words are all masked by ni_valid, which is low then, at full size
# run.py --prove links gold/ to the repository and gate/ to the mutated copy.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/nd_port_monitor_addr.v gold/rtl/nd_port_monitor_table.v
prep -top nd_port_monitor_table
flatten

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/nd_port_monitor_addr.v gate/rtl/nd_port_monitor_table.v
prep -top nd_port_monitor_table
flatten

# The selection and the words built from it differ out of range, where
# ni_valid masks them. ni_valid and ni_in_range stay inside the partitions,
# so that the mask keeps its tie to the index, and only the table's outputs
# are compared there.
[match *]
gold-nomatch ni_sel
gold-nomatch ni_valid
gold-nomatch ni_in_range
gold-nomatch ni_write
gold-nomatch ni_owes_data
gold-nomatch ni_next_w_valid
gold-nomatch ni_ctrl_word
gold-nomatch ni_issue_hi
gold-nomatch ni_links_word
gate-nomatch ni_sel
gate-nomatch ni_valid
gate-nomatch ni_in_range
gate-nomatch ni_write
gate-nomatch ni_owes_data
gate-nomatch ni_next_w_valid
gate-nomatch ni_ctrl_word
gate-nomatch ni_issue_hi
gate-nomatch ni_links_word

[strategy sat]
use sat
depth 2
