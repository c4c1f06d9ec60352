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
| `make mutants` | the drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy of `rtl/`, against the test named for it |
| `make coverage` | line and branch coverage of the RTL over the whole suite, and the cover points of the bound checkers |
| `make model` | the Murphi model of the shell's stop and step protocol (rumur) |
| `make formal` | the SymbiYosys proofs |
| `make synth` | full-size synthesis and timing with the stock OpenROAD flow (outside CI) |

The test command is `.ci/run`, which installs what the flow needs (Debian
packages `make`, `g++`, `zlib1g-dev`, `python3` and `openocd`; Verilator,
slang, Yosys, SymbiYosys, eqy and the solvers come with the machine image)
and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make mutants` and `make formal` with `JOBS=$(nproc)`. Make runs two jobs
unless `JOBS` is given. `make model` needs the Debian package
`rumur`, and `make synth` the OpenROAD flow scripts and the IHP SG13G2 PDK
(`FLOW_HOME`, `PDK_ROOT`).

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Filter match to withheld handshake | at most 6 cycles, same cycle on all 16 ports | 6 cycles on every port for every stop (2 seeds, 12 stops each) | `make test` (`top/stop_latency`) |
| Handshakes with stops disabled | identical to a wire over 100,000 cycles | identical every cycle on all 16 ports, 100,098 cycles, 1,925,805 handshakes | `make test` (`top/passthrough`) |
| Funnel fairness, 16 saturated sources | within 5 % of the weight share in every 8,192-cycle window | worst 0.19 % with equal weights, 0.50 % with weights 1 to 4 (funnel testbench, not yet at the top level) | `make test` (`funnel/fair_equal`, `funnel/fair_weights`) |
| Sink share of memory-port cycles | at most the share (25 % default) in any 1,024-cycle window | at most 256 W beats in any window at the default share, with a stall across a refill; 40 at share 40, 497 at share 512 (sink testbench, not yet at the top level) | `make test` (`sink/mem_refill_stall`, `sink/mem_share`) |
| RTL line and branch coverage, cover points | 90 %, every cover point hit | 99.6 % of lines, 98.0 % of branches, 38 of 38 cover points, over the unit testbenches and the OpenOCD test (system-bench runs not yet included) | `make coverage` |
| Shell protocol model | no violation, no hang | pass, 255,486 and 160,692 states | `make model` |
| Shell proofs | proven | handshake, completion, stop, coupling and step properties proven (abc pdr) | `make formal` |
| Funnel proofs | proven | bounded only: service bound to depth 40, record accounting to depth 12; the full proofs stay undecided | `make formal` |
| Mutants | every mutant killed, at most two waived | 27 killed, 2 proven equivalent (eqy), 1 waived, of 30 | `make mutants` |

## Known issues

The list, with a reason for each, is at the end of `doc/verification.rst`.
The main ones: the funnel's full proofs stay undecided (only bounded proofs
pass), fairness and sink share are measured in the unit testbenches but not
yet at the top level, two corner cases (a beat step on interleaved read IDs
and a stop while the funnel is full and the sink's memory is stalled) are
tested only in unit testbenches, and `make synth` has not produced timing
figures yet.
