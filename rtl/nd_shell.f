+incdir+rtl/include
rtl/nd_shell.v
