# Netlist with the cells' Liberty functions in place of the cells, for Verilator
yosys read_liberty -ignore_miss_func $::env(GATES_CELL_LIB)
yosys read_liberty -lib $::env(GATES_SRAM_LIB)
yosys read_verilog $::env(GATES_NETLIST)
yosys hierarchy -check -top nd_fabric_debug

# The flow marks its modules keep_hierarchy, which flatten would respect.
# The cell-pin wire names are dropped as well, to keep the C++ small.
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys delete t:\$scopeinfo
yosys opt_clean -purge
yosys tee -o $::env(GATES_FLAT).stat stat
yosys write_verilog -noattr $::env(GATES_FLAT)
