+incdir+rtl/include
rtl/nd_rst_sync.v
rtl/nd_shell.v
dv/checkers/nd_shell_checker.sv
dv/checkers/nd_shell_formal_props.sv
dv/tb/tb_shell.sv
