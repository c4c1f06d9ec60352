+incdir+rtl/include
rtl/nd_sync.v
rtl/nd_rst_sync.v
rtl/nd_ram_sp.v
rtl/nd_trace_sink_regulator.v
rtl/nd_trace_sink_axi.v
rtl/nd_async_fifo.v
rtl/nd_clk_buf.v
rtl/nd_trace_port_out.v
rtl/nd_trace_port.v
rtl/nd_trace_sink_framer.v
rtl/nd_trace_sink.v
