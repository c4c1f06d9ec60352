-f dv/tb/tb_monitor.f
dv/tb/tb_monitor_small.sv
