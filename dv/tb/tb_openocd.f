-f rtl/nd_fabric_debug.f
-f dv/tb/nd_tb_checkers.f
dv/tb/nd_remote_bitbang.c
dv/tb/tb_openocd.sv
