+incdir+rtl/include
+incdir+dv/tb
rtl/nd_sync.v
rtl/nd_rst_sync.v
dv/tb/nd_tb_dbg_reset.sv
rtl/nd_tap.v
rtl/nd_config_regs.v
dv/checkers/nd_tap_checker.sv
dv/checkers/nd_regs_checker.sv
dv/tb/nd_tb_rb_stub.sv
dv/tb/tb_tap.sv
