# nd_fabric_debug timing constraints

set clk_period 10.4
set tck_period 41.6

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# TCK is asynchronous to clk. Every crossing goes through a synchronizer with a
# toggle handshake, so no path between the two clocks is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# AXI ports: both sides of a shell see the other side's logic through
# VALID and READY, so each side gets its own share of the period.
set axi_in_max 3.5
set axi_in_min 0.3
set axi_out_max 3.5
set axi_out_min 0.3

set clk_inputs [remove_from_collection [all_inputs] [get_ports {clk tck tms tdi trst_n dbg_rst_n fn_rst_n halt_in* dbg_req}]]
set clk_outputs [remove_from_collection [all_outputs] [get_ports {tdo tdo_en}]]

set_input_delay -clock clk -max $axi_in_max $clk_inputs
set_input_delay -clock clk -min $axi_in_min $clk_inputs
set_output_delay -clock clk -max $axi_out_max $clk_outputs
set_output_delay -clock clk -min $axi_out_min $clk_outputs

# JTAG pins are timed against TCK
set_input_delay -clock tck -max 8.0 [get_ports {tms tdi}]
set_input_delay -clock tck -min 1.0 [get_ports {tms tdi}]
set_output_delay -clock tck -max 8.0 [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min 1.0 [get_ports {tdo tdo_en}]

# Resets, halt inputs and the debug request pin are asynchronous and enter
# through synchronizers, so only their recovery at the synchronizer is timed.
set_false_path -from [get_ports {dbg_rst_n fn_rst_n trst_n halt_in* dbg_req}]

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [remove_from_collection [all_inputs] [get_ports {clk tck}]]
