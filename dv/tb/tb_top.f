-f rtl/nd_fabric_debug.f
+incdir+rtl/include
+incdir+dv/tb
dv/tb/nd_tb_pkg.sv
dv/tb/nd_axi_master.sv
dv/tb/nd_axi_slave.sv
dv/tb/nd_noc_model.sv
dv/tb/nd_tb_ddr_port.sv
dv/tb/nd_tb_system.sv
dv/tb/nd_apb_master.sv
dv/tb/nd_jtag_driver.sv
dv/tb/nd_tb_share_probe.sv
dv/tb/nd_tb_capture.sv
dv/checkers/nd_snk_port_checker.sv
-f dv/tb/nd_tb_checkers.f
dv/tb/tb_top.sv
