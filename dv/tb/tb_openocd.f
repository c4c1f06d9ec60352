-f rtl/nd_fabric_debug.f
dv/tb/nd_remote_bitbang.c
dv/tb/tb_openocd.sv
