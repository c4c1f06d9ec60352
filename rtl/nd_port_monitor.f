+incdir+rtl/include
rtl/nd_port_monitor_addr.v
rtl/nd_port_monitor_range.v
rtl/nd_port_monitor_filter.v
rtl/nd_port_monitor_match.v
rtl/nd_port_monitor_early.v
rtl/nd_port_monitor_table.v
rtl/nd_port_monitor.v
