rtl/nd_event_unit_crc.v
rtl/nd_event_unit_lat.v
rtl/nd_event_unit.v
