+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_rst_sync.v
rtl/nd_ram_sp.v
rtl/nd_shell.v
rtl/nd_port_monitor_addr.v
rtl/nd_port_monitor_range.v
rtl/nd_port_monitor_filter.v
rtl/nd_port_monitor_match.v
rtl/nd_port_monitor_early.v
rtl/nd_port_monitor_table.v
rtl/nd_port_monitor.v
rtl/nd_event_unit_crc.v
rtl/nd_event_unit_lat.v
rtl/nd_event_unit.v
rtl/nd_trace_encoder_queue.v
rtl/nd_trace_encoder.v
rtl/nd_port_regs.v
rtl/nd_port_slice.v
rtl/nd_trigger_sequencer.v
rtl/nd_stop_network.v
rtl/nd_timestamp.v
rtl/nd_trace_funnel.v
rtl/nd_trace_sink_regulator.v
rtl/nd_trace_sink_axi.v
rtl/nd_async_fifo.v
rtl/nd_clk_buf.v
rtl/nd_trace_port_out.v
rtl/nd_trace_port.v
rtl/nd_trace_sink_framer.v
rtl/nd_trace_sink.v
rtl/nd_config_regs.v
rtl/nd_tap.v
rtl/nd_fabric_debug.v
