+incdir+rtl/include
rtl/nd_timestamp.v
