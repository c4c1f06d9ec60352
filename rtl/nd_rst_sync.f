rtl/nd_rst_sync.v
