# M27: reset value of cfg_own_rdata_s1_q, proven behind the reset synchronizer
# run.py --prove links gold/ to the repository and gate/ to the mutated copy.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/nd_rst_sync.v gold/rtl/nd_sync.v gold/rtl/nd_config_regs.v gold/dv/mutants/nd_config_regs_reset.v
prep -top nd_config_regs_reset
flatten
# Both sides start from the state after four cycles of debug reset. Flops without a reset start at zero.
sim -clock clk -resetn dbg_rst_n -rstlen 4 -n 4 -zinit -w

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/nd_rst_sync.v gate/rtl/nd_sync.v gate/rtl/nd_config_regs.v gold/dv/mutants/nd_config_regs_reset.v
prep -top nd_config_regs_reset
flatten
sim -clock clk -resetn dbg_rst_n -rstlen 4 -n 4 -zinit -w

# The two response stages and their OR hold the mutant's ones for a cycle after
# the release, so they are proven only through the response flops they load.
# Those flops load only in bus cycle 2, which is empty then because of the
# order of the two reset nets, so the bus stages and the synchronizer are kept
# inside every partition that reads them.
[match *]
gold-nomatch *cfg_own_rdata_s1_q
gate-nomatch *cfg_own_rdata_s1_q
gold-nomatch *cfg_own_rdata_s2_q
gate-nomatch *cfg_own_rdata_s2_q
gold-nomatch *cfg_rsp_rdata
gate-nomatch *cfg_rsp_rdata
gold-nomatch *cfg_bus_s1_q
gate-nomatch *cfg_bus_s1_q
gold-nomatch *cfg_bus_s2_q
gate-nomatch *cfg_bus_s2_q
gold-nomatch u_rst_sync.*
gate-nomatch u_rst_sync.*
gold-nomatch dbg_rst_n_*
gate-nomatch dbg_rst_n_*
gold-nomatch u_regs.dbg_rst_n*
gate-nomatch u_regs.dbg_rst_n*
gold-nomatch u_regs.u_pin_sync.rst_n
gate-nomatch u_regs.u_pin_sync.rst_n

# Yosys sat takes most partitions quickly, and sby takes what it leaves
[strategy sat]
use sat
depth 8

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
