+incdir+dv/tb
dv/checkers/nd_shell_checker.sv
dv/checkers/nd_shell_formal_props.sv
dv/checkers/nd_port_monitor_checker.sv
dv/checkers/nd_port_monitor_table_checker.sv
dv/checkers/nd_event_unit_checker.sv
dv/checkers/nd_trace_encoder_checker.sv
dv/checkers/nd_trace_funnel_checker.sv
dv/checkers/nd_trace_sink_checker.sv
dv/checkers/nd_trace_port_checker.sv
dv/checkers/nd_async_fifo_checker.sv
dv/checkers/nd_stop_network_checker.sv
dv/checkers/nd_trigger_sequencer_checker.sv
dv/checkers/nd_regs_checker.sv
dv/checkers/nd_port_regs_checker.sv
dv/checkers/nd_tap_checker.sv
