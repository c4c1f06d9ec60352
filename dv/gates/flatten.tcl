# Netlist with the cells' Liberty functions in place of the cells, for Verilator
yosys read_liberty -ignore_miss_func $::env(GATES_CELL_LIB)
yosys read_liberty -lib $::env(GATES_SRAM_LIB)
yosys read_verilog $::env(GATES_NETLIST)
yosys hierarchy -check -top nd_fabric_debug
yosys flatten
yosys opt_clean
yosys tee -o $::env(GATES_FLAT).stat stat
yosys write_verilog -noattr $::env(GATES_FLAT)
