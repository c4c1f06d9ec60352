[tasks]
depth1
depth2
depth3
depth1_pdr
cover

[options]
~cover: mode prove
depth1: depth 4
depth2: depth 4
depth3: depth 4
cover: mode cover
cover: depth 48
multiclock on

[engines]
depth1: smtbmc yices
depth2: smtbmc yices
depth3: smtbmc yices
depth1_pdr: abc pdr
cover: smtbmc yices

[script]
# The FIFO is proven with two, four and eight entries of four bits, two free
# clocks and two free resets, the read side in reset whenever the write side
# is (am_read_with_write). Every proof is unbounded: k-induction of length 4
# over the invariants that STRENGTHEN adds, and abc pdr as a second engine at
# two entries. Without those invariants abc pdr takes minutes at two entries
# and had not finished after twelve minutes at four.
depth1: read_slang -D FIFO_DEPTH_W=1 -D STRENGTHEN nd_sync.v nd_async_fifo.v nd_async_fifo_formal.sv --top nd_async_fifo_formal
depth2: read_slang -D FIFO_DEPTH_W=2 -D STRENGTHEN nd_sync.v nd_async_fifo.v nd_async_fifo_formal.sv --top nd_async_fifo_formal
depth3: read_slang -D FIFO_DEPTH_W=3 -D STRENGTHEN nd_sync.v nd_async_fifo.v nd_async_fifo_formal.sv --top nd_async_fifo_formal
depth1_pdr: read_slang -D FIFO_DEPTH_W=1 -D STRENGTHEN nd_sync.v nd_async_fifo.v nd_async_fifo_formal.sv --top nd_async_fifo_formal
cover: read_slang -D FIFO_DEPTH_W=2 -D COVER nd_sync.v nd_async_fifo.v nd_async_fifo_formal.sv --top nd_async_fifo_formal
prep -top nd_async_fifo_formal

[files]
../../rtl/nd_sync.v
../../rtl/nd_async_fifo.v
nd_async_fifo_formal.sv
