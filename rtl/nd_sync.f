rtl/nd_sync.v
