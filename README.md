# nd_fabric_debug

A transaction-level debug and trace subsystem for the 16-port AXI4 NoC of a
small-satellite payload processor, written in Verilog-2005 for IHP SG13G2 at
96 MHz. Every port gets an inline run-control shell that can stop and
single-step traffic and a monitor with four filters. Matches count, trigger a
fabric-wide stop that reaches every port in the same cycle, and produce trace
records that a fair funnel merges into an on-chip buffer or a ring in memory.
Software reaches it through APB4 or a JTAG TAP.

```
 initiators 0-7                                         targets 8-15
   | s_ |shell|-m_-> NoC -s_-> |shell| -m_-> |
           |  monitor (after the shell)  |
           v                             v
   +------------------ port slice x16 ------------------+
   | monitor -> event unit -> triggers -----------------+--> stop network --> rc_stop/step (all shells)
   | monitor -> trace encoder -> FIFO -+                |        |--> halt_req, irq, trace trigger
   +-----------------------------------+----------------+
                                       v
                       trace funnel (16 FIFOs, weighted DRR)
                                       v
                   trace sink: 32 KiB SRAM buffer | AXI4 ring writer (regulated)
 APB4 ---+
         +--> config regs --> pipelined register bus --> every unit
 JTAG ---+ (TAP window, CDC by toggle handshake)
```

## Features

- Inline shell per port: pure wire when running, stop, continue and
  single-step at beat, burst and transaction granularity, AW and first-W
  coupling for slaves that wait for both, never drops a raised VALID.
- Six-cycle stop from a filter match to the withheld handshake, the same
  cycle on every port.
- Monitor per port: 38-entry outstanding table (32 plus spares), beat
  addresses for INCR, WRAP and FIXED, 256-beat early write buffer, four
  filters on address, data under mask, ID, direction and AxPROT, untracked
  overflow with correct attribution.
- Event unit per port: match counters with thresholds and actions, total and
  busy cycles, read and write latency statistics with 16-bin histograms,
  CRC-32 signature (zlib conventions).
- Trace encoder per port: compact and full records with time and address
  deltas, sync records, loss records, secure redaction.
- Trace funnel with deficit round-robin weights and per-source loss counters.
- Trace sink: circular buffer in two 2048 x 64 SRAM macros, or an AXI4
  write master to a ring in memory with a bandwidth regulator.
- APB4 registers with shadowed per-port configuration and commit at a
  quiescent boundary, secure and non-secure debug enables, and an IEEE 1149.1
  TAP with a register window.

The interface, registers and trace format are specified in
`doc/interface.rst`, the design is explained in `doc/architecture.rst`, the
review findings are in `doc/design_review.rst` and the test plan and known
issues in `doc/verification.rst`. Software sees the register map through
`sw/nd_fabric_debug_regs.h`.

## Make targets

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the two-port build |
| `make test` | every unit and top-level test listed in `dv/tests/cases`, with assertions on |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make model` | the Murphi model of the shell's stop and step protocol (rumur) |
| `make formal` | the SymbiYosys proofs |
| `make synth` | full-size synthesis and timing with the stock OpenROAD flow (outside CI) |

The test command is `.ci/run`, which installs what the flow needs and runs
`make lint`, `make elab` and `make test`.

## Measured results

Figures appear here only once the named target has measured them.

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

See `doc/verification.rst`.
