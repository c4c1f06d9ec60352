+incdir+rtl/include
+incdir+dv/tb
rtl/nd_sync.v
rtl/nd_rst_sync.v
dv/tb/nd_tb_dbg_reset.sv
rtl/nd_config_regs.v
rtl/nd_port_regs.v
dv/checkers/nd_regs_checker.sv
dv/checkers/nd_port_regs_checker.sv
dv/tb/nd_tb_rb_stub.sv
dv/tb/tb_regs.sv
