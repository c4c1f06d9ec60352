+incdir+rtl/include
rtl/nd_event_unit_crc.v
rtl/nd_event_unit_lat.v
rtl/nd_event_unit.v
dv/checkers/nd_event_unit_checker.sv
dv/tb/tb_event_unit.sv
dv/tb/nd_zlib_dpi.c
-LDFLAGS -lz
