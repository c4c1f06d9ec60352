+incdir+rtl/include
rtl/nd_shell.v
dv/checkers/nd_shell_checker.sv
dv/tb/tb_shell.sv
