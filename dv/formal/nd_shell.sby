[tasks]
handshake
complete
stop
coupling
coupling_later
step
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 24

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
handshake: read_slang -D CHECK_HANDSHAKE nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
complete: read_slang -D CHECK_COMPLETE nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
stop: read_slang -D CHECK_STOP nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
coupling: read_slang -D CHECK_COUPLING nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
coupling_later: read_slang -D CHECK_COUPLING_LATER nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
step: read_slang -D CHECK_STEP nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
cover: read_slang -D COVER nd_rst_sync.v nd_shell.v nd_shell_formal.sv --top nd_shell_formal
prep -top nd_shell_formal

[files]
../../rtl/include/nd_defs.vh
../../rtl/nd_rst_sync.v
../../rtl/nd_shell.v
nd_shell_formal.sv
