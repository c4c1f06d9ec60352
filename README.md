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
  overflow with correct attribution. Tracking runs through a debug reset,
  and a transaction whose command came before the new time base runs
  completes as untracked, so no wrapped or shortened latency reaches the
  statistics.
- Event unit per port: match counters with thresholds and actions, total and
  busy cycles, read and write latency statistics with 16-bin histograms,
  CRC-32 signature (zlib conventions).
- Trace encoder per port: compact and full records with time and address
  deltas, sync records, loss records, secure redaction.
- Trace funnel with deficit round-robin weights and per-source loss counters.
- Trace sink: circular buffer in two 2048 x 64 SRAM macros, or an AXI4
  write master to a ring in memory with a bandwidth regulator. Every output
  of the memory port comes straight from a flop, and the memory side takes
  the functional reset through the `snk_rst_n` output, so the port keeps to
  AXI4 across both resets.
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
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets, then flattens the two-port design and fails on any conflicting driver (for example a loop variable shared by two always blocks), and checks in the flattened port slice that every unit input of `slice_flop_names` in `syn/constraint.sdc` is driven straight by a flop |
| `make test` | every unit and top-level test listed in `dv/tests/cases`, with assertions and coverage counters on |
| `make coverage` | line and branch coverage of the RTL and the cover points of the bound checkers, from the data of the last `make test` |
| `make mutants` | the drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy of `rtl/` built without coverage counters, against the test named for it, longest first |
| `make formal` | the SymbiYosys proofs of the shell and the funnel |
| `make model` | the Murphi model of the shell's stop and step protocol (rumur), outside CI |
| `make synth` | full-size synthesis and timing before placement with the stock OpenROAD flow, or one unit with `UNIT=`, outside CI |
| `make pnr` | layout of the units one by one at reduced size, outside CI |
| `make gates` | the synthesized top level at the laid-out size in two top-level tests and from unknown values in Icarus, outside CI |
| `make cells` | Yosys `synth -flatten -noabc` cell count of one module (`CELLS_TOP`, the port slice by default), outside CI |

The test command is `.ci/run`, which installs what the flow needs (Debian
packages `make`, `g++`, `zlib1g-dev`, `python3` and `openocd`; Verilator,
slang, Yosys, SymbiYosys, eqy and the solvers come with the machine image)
and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make mutants` and `make formal` with `JOBS=$(nproc)`, then prints one line
`N passed, N failed` over all of them. Make runs two jobs unless `JOBS` is
given. `make model` needs the Debian package `rumur`, and `make synth`,
`make pnr` and `make gates` the OpenROAD flow scripts and the IHP SG13G2 PDK
(`FLOW_HOME`, `PDK_ROOT`).

## Measured results

The four targets of the block are measured at the top level under random
traffic. Every figure is the worst over all seeds run, which are seeds 1
to 12 for each test and 1 to 3 for `passthrough`. The seeds listed in
`dv/tests/cases/top.tests` run in `make test`, and the others were run
once on the same bench.

| Figure | Target | Measured, worst over all seeds | Make target (test) |
|---|---|---|---|
| Filter match to withheld handshake | at most 6 cycles, same cycle on all 16 ports | 6 cycles on every port for every stop (12 seeds, 12 stops each), also 6 with the funnel full and the sink's memory stalled (2 seeds) | `make test` (`top/stop_latency`, `top/stop_funnel_full`) |
| Handshakes with stops disabled | identical to a wire over 100,000 cycles | identical every cycle on all 16 ports (3 seeds, 100,098 cycles and at least 1,915,335 handshakes each) | `make test` (`top/passthrough`) |
| Funnel fairness, 16 saturated sources | within 5 % of the weight share in every 8,192-cycle window | worst deviation of transaction records over 12 seeds: 2.12 % with equal weights, 3.50 % with weights 1 to 4 and 4.55 % in memory mode at equal weights (at least 53 records per source and window); counting every delivered record, as the target is stated, no seed is worse than 1.77 % | `make test` (`top/fairness_equal`, `top/fairness_weights`, `top/fairness_mem`) |
| Sink share of memory-port cycles | at most the share (25 % default) in any 1,024-cycle window | at most 256 W beats in any sliding window at the default share (12 seeds), 499 at share 500 and 100 at share 100 (6 seeds each), each run with three long memory stalls | `make test` (`top/sink_share_default`, `top/sink_share_other`) |

The fairness rows were measured again with all twelve seeds on the
current design. The other rows come from twelve-seed runs on the design
before this release's sink and monitor changes, and the seeds of them that
`make test` runs pass on the current design. On an
earlier design `fairness_weights` seed 12 failed at 5.97 % and
`fairness_mem` seed 5 passed at 5.00 %: in the worst window a source with
weight 1 sent three standalone loss records, each of which took one of its
turns. That weakness can recur under other traffic and stays in the known
issues of `doc/verification.rst`.

Closure checks:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL line and branch coverage, cover points | 90 %, every cover point hit | 99.8 % of lines (1,965 of 1,968), 98.5 % of branches (897 of 911), 44 of 44 cover points, over 372 passing runs of the unit testbenches, the OpenOCD bench and the system bench (the two-core CI run's data) | `make coverage` |
| Shell proofs | proven | handshake, completion, stop, coupling and step properties proven (abc pdr) at two ports and four outstanding | `make formal` |
| Funnel proofs | proven | service bound and record accounting proven by k-induction at depth 1, two sources and four-word FIFOs | `make formal` |
| Mutants | every mutant killed, at most two waived | 34 killed, 1 proven equivalent (eqy, M27, proof from an earlier run on unchanged RTL), 2 waived, 0 survived, of 37 run in the two-core CI run (three more rows are kept as line-gone); M36 to M40 are new deliberate test bugs in the memory port and the monitor's flag, and every moved row was applied where its text now sits | `make mutants`, and `python3 dv/mutants/run.py --ids M27 --prove` for the proof |
| CI time | within 120 minutes, and 100 minutes on two cores | 4,946 s (82 minutes) on two cores, from a fresh clone with an empty HOME, while layouts and synthesis ran on other cores: 463 passed, 0 failed; `make test` 3,800 s (373 passed, no known failure), `make coverage` 3 s, `make mutants` 1,133 s, lint 183 s, elab 362 s, formal 558 s (lint, elab and formal run alongside the others) | `.ci/run` |
| Shell protocol model | no violation, no hang | pass, 255,486 and 160,692 states | `make model` |

Implementation on IHP SG13G2. `make synth` maps a unit or the whole block
at full size, and its slack is timed before placement after the flow's
fan-out buffering (`syn/README.md`). `make pnr` lays out each unit, at
reduced size where the unit is large, and times the routed design with
extracted parasitics. The port slice is laid out as its five units, and the
paths between them are timed at full size by `make synth UNIT=port_slice`.
Slack is in ns.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Port slice size | at most 110,000 cells | 106,155 cells | `make cells` |
| Whole block at full size | within three hours and 20 GB, no negative slack | 3,359,694 cells and 2 macros, 354,142 flops, 50.4 mm2; synthesis 23 minutes and 6.5 GB, timing step 43 minutes and 12.8 GB (run a second time on the same netlist, because the first timing run was killed when other jobs filled the machine's memory); setup +0.848 slow, +3.251 fast; hold -0.446 slow, -0.158 fast, the ten worst paths at each corner all at the trace buffer macros' data inputs (ideal clock before placement) | `make synth` |
| Port slice, full size | no negative slack | 203,144 cells, 20,795 flops; setup +1.664 slow, +2.853 fast; hold +0.288 slow, +0.123 fast | `make synth UNIT=port_slice` |
| Funnel, full size | no negative slack | 159,581 cells, 19,586 flops; setup +1.861 slow, +4.794 fast; hold +0.360 slow, +0.175 fast | `make synth UNIT=funnel` |
| Sink with both macros | no negative slack | 6,250 cells, 982 flops; setup +0.848 slow, +5.475 fast; hold -0.455 slow, -0.163 fast at the macros' data inputs | `make synth UNIT=sink` |
| Monitor, full size | no negative slack | 160,027 cells, 13,889 flops; setup +2.170 slow, +6.104 fast; hold +0.288 slow, +0.123 fast | `make synth UNIT=monitor` |
| Register block with TAP, full size | no negative slack | 1,749 cells, 477 flops; setup +5.854 slow, +6.468 fast; hold +0.288 slow, +0.123 fast | `make synth UNIT=regs` |
| Stop network with timestamp, full size | no negative slack | 3,223 cells, 382 flops; setup +4.996 slow, +6.118 fast; hold +0.288 slow, +0.123 fast | `make synth UNIT=stop` |
| Register block with TAP, two ports, routed | every net routed, no DRC, no negative slack | 2,139 cells, 2,354 nets all routed, 0 DRC; setup +5.215 slow, +6.267 fast; hold +0.200 slow, +0.154 fast | `make pnr UNIT=regs` |
| Stop network with timestamp, two ports, routed | every net routed, no DRC, no negative slack | 1,491 cells, 1,529 nets all routed, 0 DRC; setup +4.186 slow, +5.854 fast; hold +0.171 slow, +0.187 fast | `make pnr UNIT=stop` |
| Funnel, two sources, routed | every net routed, no DRC, no negative slack | 13,962 cells, 14,412 nets all routed, 0 DRC; setup +1.173 slow, +4.687 fast; hold +0.472 slow, +0.194 fast | `make pnr UNIT=funnel` |
| Sink with both macros, routed | every net routed, no DRC, no negative slack | 9,456 cells and 2 macros, 9,678 nets all routed, 0 DRC; setup +0.194 slow, +4.278 fast; hold +0.283 slow, +0.156 fast (laid out from the sink RTL of the memory-port change; its files have changed since in one comment line only) | `make pnr UNIT=sink` |
| Shell, full size, routed | every net routed, no DRC, no negative slack | 485 cells, 507 nets all routed, 0 DRC; setup +1.650 slow, +2.707 fast; hold +0.196 slow, +0.195 fast | `make pnr UNIT=shell` |
| Trace encoder, full size, routed | every net routed, no DRC, no negative slack | 11,672 cells, 12,138 nets all routed, 0 DRC; setup +0.662 slow, +4.455 fast; hold +0.324 slow, +0.190 fast | `make pnr UNIT=encoder` |
| Port registers, full size, routed | every net routed, no DRC, no negative slack | 8,290 cells, 8,314 nets all routed, 0 DRC; setup +2.699 slow, +5.286 fast; hold +0.462 slow, +0.191 fast | `make pnr UNIT=port_regs` |
| Event unit, full size, routed | every net routed, no DRC, no negative slack | 25,429 cells (22,924 after synthesis), 25,902 nets all routed, 0 DRC; setup +0.262 slow, +2.381 fast; hold +0.341 slow, +0.190 fast. Routed on tracks of the cell site grid with cell padding (`syn/config.mk`), because the platform's Metal2 tracks lie off that grid | `make pnr UNIT=event` |
| Monitor, four outstanding, 16-beat early write buffer, routed | every net routed, no DRC, no negative slack | 59,197 cells, 60,052 nets all routed, 0 DRC; setup +0.637 slow, +5.015 fast; hold +0.320 slow, +0.136 fast. Routed on tracks of the cell site grid with cell padding (`syn/config.mk`), as the event unit; on the platform's tracks detailed routing had ended its first pass with 49,599 violations | `make pnr UNIT=monitor` |
| Top level at the laid-out size (two ports, four outstanding, 16-beat early write buffer), synthesized, not laid out | passes a top-level test, control outputs known after reset from X | 216,952 cells; `stop_latency` and `e2e_trace` pass on seeds 1 and 2; every control output, `snk_rst_n` among them, known 68 cycles after reset from X, and no unknown SRAM enable from the third clock edge (the trace RAM now closes on the clocked net, see the known issues); sink tests 43 of 43 pass on the SRAM macro model; synthesis 474 s, whole target 2,352 s on one core shared with other runs | `make gates` |

The hold slack before placement is negative only at the data inputs of the
trace buffer macros, whose hold time is 0.87 ns at the slow corner, because
the clock is still ideal there. The layout's hold repair fixes it (see the
sink layout).

This is release 1.0. Every unit is laid out and passes on the final RTL
(the sink and the monitor were laid out again after this release's
changes; the other units' RTL is unchanged since their layouts), `make
synth` of the whole block and `make gates` pass on the final RTL, and the
only negative slack before placement is the hold at the trace buffer
macros' data inputs, which the sink's layout repairs. The release fixes the
two data faults that kept the block back: the sink's memory port is now
driven from flops only, with the memory side on `snk_rst_n`, and a
transaction open across a debug reset no longer enters a wrapped or
shortened latency into the statistics.

## Known issues

The list, with a reason for each, is at the end of `doc/verification.rst`.
The main ones: the memory side of the sink's port must take `snk_rst_n` (the block cannot see another reset of it); APB transfers have five wait states, because the requester shares the debug reset and a payload held at its fall must never be granted; a debug reset with L = 1 and a late fall can send one extra sync record and let one completion of the old session into the new statistics; standalone loss records take turns from transaction records, which put one fairness seed of an earlier design over 5 %; and the hold slack before placement is negative at the trace buffer macros' inputs until the layout's hold repair.
