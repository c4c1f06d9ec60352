`verilator_config
// testbench code carries no coverage counters
coverage_off -file "*dv/tb/*"
