# nd_fabric_debug

A transaction-level debug and trace subsystem for the 16-port AXI4 NoC of a
small-satellite payload processor, written in Verilog-2005 for IHP SG13G2 at
96 MHz. Every port gets an inline run-control shell that can stop and
single-step traffic and a monitor with four filters. Matches count, trigger a
fabric-wide stop that reaches every port in the same cycle, and produce trace
records that a fair funnel merges into an on-chip buffer, a ring in memory
or a dedicated off-chip trace port.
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
                                       |          | stream mode
                                       |          v
                                       |   trace port (trc_clk): FIFO -> 1 to 16 pins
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
- Trigger sequencer in the stop network: up to four stages over 69 event
  lines (every filter of every port, the halt inputs and the debug request
  pin), each with an occurrence count, a timeout that stands still while the
  fabric is stopped, a restart on the previous stage's events and its own
  stop, halt, interrupt and trace actions. A sequenced stop reaches the
  shells at the same six cycles as a filter stop.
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
  deltas, sync records, loss records, secure redaction. A loss count rides
  on the next full record of its port, and a standalone loss record goes out
  only from an idle source (its queue and funnel FIFO empty), so a
  saturated source delivers only transaction records.
- Trace funnel with deficit round-robin weights and per-source loss counters.
- Trace sink: circular buffer in two 2048 x 64 SRAM macros, or an AXI4
  write master to a ring in memory with a bandwidth regulator. Every output
  of the memory port comes straight from a flop, and the memory side takes
  the functional reset through the `snk_rst_n` output. AWVALID, WVALID and
  BREADY are low in every cycle in which `snk_rst_n` is low, so the port
  keeps to AXI4 across both resets.
- Stream mode of the sink: the staged words leave on a trace port of 1, 2,
  4, 8 or 16 data pins with `trc_valid` and `trc_start`, clocked by the
  board's `trc_clk` (up to 96 MHz, asynchronous to `clk`) through a
  four-word Gray-pointer FIFO, one word every 64/W port clocks. Records with
  secure content go out as pad words when secure debug is off, a port whose
  record was replaced stays held until a record with a new base, and the
  replaced records and the losses they carried are counted. A functional
  reset does not touch the stream, and a read of a buffer word not written
  since the last CLEAR or debug reset returns zero in every mode.
- Network interface read-out while stopped: per port, the AW, W and AR
  requests that the shell withholds with their payloads, any entry of the
  outstanding table with its beats, issue time and links in the per-ID list
  and the W order, and a summary of open, untracked and early-write counts
  and list heads. Writing `NI_INDEX` captures one entry, the withheld
  requests and the summary in one cycle, and a change count that moves with
  every handshake and every clear of tracking tells software whether a walk
  saw one state. It answers only while the port is stopped with `dbg_en`
  high, and hides secure addresses and data without `sec_dbg_en`. It adds
  8,682 cells to a port slice (`make cells`), and its tests and figures
  are in the results table below.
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
| `make test` | every unit and top-level test listed in `dv/tests/cases` except the lines that end in `regress`, with assertions and coverage counters on |
| `make regress` | the lines of `make test` together with those that end in `regress` (the further seeds and the long measurement runs that the tables below quote), outside CI; `UNITS=` limits it to some benches |
| `make coverage` | line and branch coverage of the RTL and the cover points of the bound checkers, from the data of the last `make test` |
| `make mutants` | the drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy of `rtl/` built without coverage counters, against the test named for it, longest first |
| `make formal` | the SymbiYosys proofs of the shell, the funnel, the trigger sequencer, the trace port's FIFO and the read-out rules of the port registers |
| `make model` | the Murphi model of the shell's stop and step protocol (rumur), outside CI |
| `make synth` | full-size synthesis and timing before placement with the stock OpenROAD flow, or one unit with `UNIT=`, outside CI |
| `make pnr` | layout of the units one by one at reduced size, outside CI |
| `make gates` | the synthesized top level at the laid-out size in two top-level tests and from unknown values in Icarus, and the sink tests on the RTL with the SRAM macro model, outside CI |
| `make cells` | Yosys `synth -flatten -noabc` cell count of one module (`CELLS_TOP`, the port slice by default), outside CI |

The test command is `.ci/run`, which installs what the flow needs (Debian
packages `make`, `g++`, `zlib1g-dev`, `python3`, `openocd` and `ccache`; Verilator,
slang, Yosys, SymbiYosys, eqy and the solvers come with the machine image)
and runs `make lint`, `make elab`, `make test`, `make coverage`,
`make mutants` and `make formal` with `JOBS` from the environment, or the
number of cores it may run on (`nproc`), then prints one line
`N passed, N failed` over all of them. Make runs two jobs unless `JOBS` is
given, and it compiles the benches through ccache when that is installed,
so the mutants of one unit take most of their objects from the cache.
`make model` needs the Debian package `rumur`, and `make synth`, `make pnr`
and `make gates` the OpenROAD flow scripts and the IHP SG13G2 PDK
(`FLOW_HOME`, `PDK_ROOT`).

## Measured results

The targets of the block are measured at the top level under random
traffic. Every figure is the worst over all seeds run, which are seeds 1
to 12 for each test unless the row says otherwise. CI (`make test`) runs
one seed of every test name, one seed of every case where the seed picks
the case, and in place of seed 1 the seeds that came closest to the limit
for `fairness_weights` (12) and `fairness_mem` (5), 95 top-level runs in
all. The other seeds that the tables quote are lines of
`dv/tests/cases/top.tests` that end in `regress` and run in `make regress`
(221 lines). The figures of the next table come from one `make regress`
run of the current design with `JOBS=6` on six cores shared with a
gate-level run: 2,148 s, 699 passed, 0 failed, no known failure.

| Figure | Target | Measured, worst over all seeds | Make target (test) |
|---|---|---|---|
| Filter match to withheld handshake | at most 6 cycles, same cycle on all 16 ports | 6 cycles on every port for every stop (12 seeds, 12 stops each), also 6 with the funnel full and the sink's memory stalled (2 seeds) | `make test` (`top/stop_latency` seed 1, `top/stop_funnel_full` seed 1), `make regress` (the other seeds) |
| Sequenced stop, from the match that completes the last stage | as a filter stop: 6 cycles, same cycle on all 16 ports | 4 to 6 cycles (12 seeds, 113 sequenced stops that withheld a handshake, each checked by the model on every port). The model prints only the range for each seed, so the latency by cause (a port's match, or a halt input or the pin) cannot be read from this `make regress` run | `make test` (`top/seq_random` seed 1), `make regress` (seeds 2 to 12) |
| Handshakes with stops disabled | identical to a wire over 100,000 cycles | identical every cycle on all 16 ports (3 seeds, 100,064 cycles and at least 1,921,663 handshakes each) | `make test` (`top/passthrough` seed 1), `make regress` (seeds 2 and 3) |
| Funnel fairness, 16 saturated sources | within 5 % of the weight share of all delivered records, loss records included, in every 8,192-cycle window | no seed of 12 is worse than 1.77 %, and transaction records alone give the same worst figure in every test: 0.69 % with equal weights (at least 135 records per source and window), 1.77 % with weights 1 to 4 (a weight-1 source with 54 records against 55.0), 1.42 % in memory mode at equal weights (at least 63 records) and 0.69 % with every initiator sending to every target and random READY delays (`fairness_mesh`, no funnel FIFO empty in any measured cycle). No loss record was delivered in a measured window | `make test` (`top/fairness_equal` seed 1, `top/fairness_weights` seed 12, `top/fairness_mem` seed 5, `top/fairness_mesh` seed 1), `make regress` (the other seeds) |
| Sink share of memory-port cycles | at most the share (25 % default) in any 1,024-cycle window | at most 256 W beats in any sliding window at the default share (12 seeds), 500 at share 500 and 100 at share 100 (6 seeds each), each run with three long memory stalls | `make test` (`top/sink_share_default` seed 1, `top/sink_share_other` seeds 1 and 2), `make regress` (the other seeds) |
| Trace port throughput, every width | one word every 64/W `trc_clk` cycles, no idle transfer while words are staged | 64.00, 32.00, 16.00, 8.00 and 4.00 `trc_clk` cycles per word at W = 1, 2, 4, 8 and 16, each over 2,560 cycles with the RAM holding at least 35 staged words at both ends of the window, and 0 idle transfers (seed 1) | `make test` (`top/stream_throughput`) |
| Stream fairness, 16 saturated sources, W = 16, `trc_clk` equal to `clk`, equal weights | within 5 % of the weight share of all delivered records, loss records included, in every 8,192-cycle window | no seed of 12 is worse than 2.76 % on all records and on transaction records alone (at least 33 records per source and window), also with every initiator sending to every target and random READY delays (`fairness_mesh_stream`, no funnel FIFO empty in any measured cycle) | `make test` (`top/fairness_stream` seed 1, `top/fairness_mesh_stream` seed 1), `make regress` (seeds 2 to 12) |
| Loss count reported after its source goes idle | the specification's bound: the standalone loss record is built in cycle max(c + 17, e), and the FIFO drains within 32 × (sum of weights) words of the sink | standalone loss records within the bound wherever the model could apply it (15 runs, 16 ports each), among them one per run from a port that went quiet after overflowing, built 651 to 928 cycles after its last completion with the sink running, 3,576 to 3,957 with the sink frozen after a trigger and then restarted, and 4,469 to 4,571 with the memory port stalled and then released. Records after a functional reset are checked for their count but not the bound. A passing test prints neither how many standalone loss records there were nor how many came after a functional reset, so these counts cannot be read from this `make regress` run. Records delivered plus losses counted equal records offered on every port | `make test` (`top/loss_idle`, `loss_frozen`, `loss_mem_stall`, `loss_fnreset`, `loss_dbgreset` seed 1), `make regress` (seeds 2 and 3) |
| Network interface read-out while stopped | every capture as the reference model predicts it from the port logs; in a stopped fabric every transaction open at an initiator port is open at a target port, withheld at a target shell or in a NoC queue, and every NoC queue head towards a stopped target reads as withheld | 12 tests on seeds 1 to 3, every capture checked by the model. Whole fabric (`ni_walk_all`): all 16 ports walked, 10 to 19 NoC queue heads read as withheld, the held target with 60 open and UNTRACKED_OPEN 23 or 24, every initiator transaction accounted for. A walk while beats pass saw `NI_CHANGE` move by 54 to 212 and the repeated walk agreed (`ni_walk_moving`); 24 captures of open 256-beat reads while a beat returned every cycle (`ni_long_read`); `NI_CHANGE` moved exactly once across a functional reset (`ni_fn_reset`); both secure cases of the review hid the data (`ni_secure`) | `make test` (`top/ni_*` seed 1), `make regress` (seeds 2 and 3) |

The fairness tests check every window twice, over all delivered records
(the target) and over transaction records alone, because a saturated source
must still deliver transaction records. A standalone loss record goes out
only from an idle source, so a source whose completions pause for a few
cycles while its FIFO is full must not spend a turn on one. The
`fairness_mesh` tests make such pauses by sending from every initiator to
every target with random READY delays, and fail if any source's funnel
FIFO runs empty in a measured window.

Closure checks:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL line and branch coverage, cover points | 90 %, every cover point hit | 99.8 % of lines (2,403 of 2,407), 98.6 % of branches (1,098 of 1,114), 105 of 105 cover points of the bound checkers, over the 477 passing runs with coverage of `make test` in the two-core CI run (`make coverage` 107 passed, 0 failed). The lines not reached are the TAP's Pause-IR path, one encoder queue case and the saturation of the funnel counters, which the funnel's `counter` proof covers | `make coverage` |
| Shell proofs | proven | handshake, completion, stop, coupling and step properties proven (abc pdr) at two ports and four outstanding, the stop task also for every VALID a stopped shell raises downstream, the step task also that a beat step passes a W beat ahead of its AW only as the first beat of an AW raised and withheld | `make formal` |
| Funnel proofs | proven | service bound, record accounting and the balance of loss counts (offered = started towards the sink + given back on `fn_drop_loss` + on its way back + held) proven by k-induction at depth 1 with two sources, four-word FIFOs and the product's 29-bit loss counts, with `fn_drop_loss` two cycles after the drop and no count on its way back while `fn_idle` is high, and the step of every FN_LOSS, FN_RECORDS and FN_SEC_DROP counter against a 33-bit saturating sum, saturated values included; the longest funnel task took 205 s in the two-core CI run | `make formal` |
| Trigger sequencer proofs | proven | at most one stage change per cycle, never past the last stage and register refusal proven by abc pdr; the last stage fires at most once per arming (abc pdr); completion only with a selected event and its count reached, timeout exactly TIMEOUT timed cycles after the last entry or restart, and actions, status and done time against a cycle model, proven by k-induction of length 10 with strengthening invariants; two ports, two halt inputs, COUNT below 4 and TIMEOUT below 8 | `make formal` |
| Trace port FIFO proof | proven | every word written leaves exactly once, in order and unchanged, no push while full and no pop while empty, with two free clocks and free resets: unbounded by k-induction of length 4 with strengthening invariants at 2, 4 and 8 entries, and by abc pdr at 2 entries | `make formal` |
| Read-out access and secure rules proof | proven | `nd_port_regs` alone with a free register bus, shell status, enables, withheld bits, payloads and capture: an `NI_*` access is answered exactly when the port was stopped with `dbg_en` high in its request cycle, a refused one returns zero and changes nothing, only an accepted `NI_INDEX` write captures, and secure addresses, strobes and data read zero without `sec_dbg_en`; four tasks proven by abc pdr and a cover task (smtbmc, depth 12) that reaches an answered and a refused access, a capture with all three requests withheld and secure words shown and hidden, each task under 20 s alone; four deliberate test bugs in copies of the RTL each fail their task | `make formal` |
| Mutants | every mutant killed, at most two waived | M101 is killed by `shell/beat_step_w_before_aw`. M102, M115, M116 and M118 to M132 lie on the loss give-back and are killed by the funnel and encoder checkers and benches (`funnel/drop_loss`, `funnel/drop_idle`, `encoder/drop_loss`). M87 to M100 are the read-out's rows. In all, 106 rows killed, 7 proven equivalent (M27, M43, M50, M55, M65, M84, M91), 2 waived (M24, M34) and 17 line-gone (M16, M23, M29, M38, M103 to M114, M117), as in `doc/verification.rst`; four planted faults (P01 to P04 in `dv/mutants/planted.tsv`) make a stopped shell raise ARVALID or AWVALID downstream, and the shell bench, the system bench's checkers and the model each catch them | `make mutants` |
| CI time | within 120 minutes, 60 minutes on two cores and near half an hour on eight | 3,448 s (57 minutes) on a fresh clone with an empty HOME under `taskset -c 0,1` and `JOBS=2`, with nothing else running after its first 22 minutes (a gate-level run shared the machine until then): `make test` 2,285 s (478 passed, 0 failed), `make coverage` 3 s, `make mutants` 1,157 s (106 passed), and beside them `make formal` 1,686 s (32 proofs), lint 234 s and elab 320 s; 725 passed, 0 failed. Not measured on eight cores for this tree | `.ci/run` |
| Shell protocol model | no violation, no hang | pass, 368,964 and 221,586 states | `make model` |

Implementation on IHP SG13G2. `make synth` maps a unit or the whole block
at full size, and its slack is timed before placement after the flow's
fan-out buffering (`syn/README.md`). `make pnr` lays out each unit, at
reduced size where the unit is large, and times the routed design with
extracted parasitics. The port slice is laid out as its five units, and the
paths between them are timed at full size by `make synth UNIT=port_slice`.
Slack is in ns.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Port slice size | at most 118,000 cells | 115,018 cells | `make cells` |
| Whole block at full size, with the trace port | within three hours and 20 GB, no negative slack | 3,599,263 cells and 2 macros, 367,056 flops, 53.6 mm2; synthesis 1,015 s and 9.5 GB, timing step 2,169 s and 14.0 GB, pinned to two cores while two layouts, testbench runs and proofs loaded the machine; `clk` setup +0.663 slow, +3.279 fast; `trc_clk` setup +8.332 slow, +9.543 fast, port pins against `trc_clk_out` +1.407 slow, +1.574 fast; `tck` setup +9.485 slow, +10.030 fast; release of the debug reset (recovery and removal) setup +8.801 slow, +9.726 fast, hold +0.571 slow, +0.237 fast; TAP request payload and toggle (`tck` to `clk`) +9.791 slow, +10.154 fast, response (`clk` to `tck`) +9.485 slow, +10.030 fast; hold +0.288 slow, +0.123 fast on `tck` and `trc_clk`, and -0.434 slow, -0.152 fast on `clk`, the ten worst paths at each corner all at the trace buffer macros' data inputs (ideal clock before placement) | `make synth` |
| Port slice, full size | no negative slack | 212,742 cells, 21,427 flops; synthesis 328 s and 0.54 GB, timing step 72 s; setup +1.908 slow, +2.771 fast; hold +0.288 slow, +0.123 fast; release of the debug reset setup +5.984 slow, +6.516 fast, hold +0.708 slow, +0.466 fast. `make synth UNIT=encoder`: 9,162 cells, 1,246 flops, setup +1.316 slow, +4.576 fast, hold +0.360 slow, +0.180 fast | `make synth UNIT=port_slice` |
| Funnel, full size | no negative slack | 197,670 cells, 21,090 flops; synthesis 250 s and 0.65 GB, timing step 101 s; setup +0.757 slow, +4.330 fast; hold +0.321 slow, +0.136 fast; release of the debug reset setup +5.984 slow, +6.516 fast, hold +1.025 slow, +0.603 fast. The worst paths run from `snk_ready` (3.5 ns input delay) through the start decision into the low byte of a source's FN_LOSS or FN_SEC_DROP counter | `make synth UNIT=funnel` |
| Sink with both macros and the trace port | no negative slack | 9,090 cells and 2 macros, 1,540 flops; `clk` setup +0.490 slow, +5.179 fast; `trc_clk` setup +8.379 slow, +9.561 fast; port pins against `trc_clk_out` +1.424 slow, +1.582 fast; release of the debug reset setup +6.192 slow, +6.607 fast, hold +0.574 slow, +0.238 fast; hold +0.288 slow, +0.123 fast on `trc_clk`, and -0.434 slow, -0.152 fast on `clk` at the macros' data inputs only | `make synth UNIT=sink` |
| Monitor, full size | no negative slack | 168,627 cells, 14,287 flops; setup +2.166 slow, +6.053 fast; hold +0.288 slow, +0.123 fast; release of the debug reset setup +6.016 slow, +6.530 fast, hold +0.873 slow, +0.538 fast | `make synth UNIT=monitor` |
| Register block with TAP, full size | no negative slack | 1,749 cells, 477 flops; `clk` setup +5.854 slow, +6.468 fast; `tck` setup +9.485 slow, +10.030 fast; TAP request +9.791 slow, +10.154 fast, response +9.485 slow, +10.030 fast; release of the debug reset setup +9.338 slow, +9.954 fast, hold +0.571 slow, +0.237 fast; hold +0.288 slow, +0.123 fast | `make synth UNIT=regs` |
| Stop network with timestamp and trigger sequencer, full size | no negative slack | 7,937 cells, 1,122 flops (the sequencer 4,731 cells and 737 flops); setup +4.648 slow, +5.954 fast; hold +0.288 slow, +0.123 fast; release of the debug reset setup +9.338 slow, +9.956 fast, hold +0.707 slow, +0.295 fast | `make synth UNIT=stop` |
| Register block with TAP, two ports, routed | every net routed, no DRC, no negative slack | 2,139 cells, 2,354 nets all routed, 0 DRC; setup +5.215 slow, +6.267 fast; hold +0.200 slow, +0.154 fast; TAP request +9.642 slow, +10.095 fast, response +9.403 slow, +10.004 fast; release of the debug reset setup +7.712 slow, +9.312 fast, hold +0.533 slow, +0.218 fast | `make pnr UNIT=regs` |
| Stop network with timestamp and trigger sequencer, two ports, routed | every net routed, no DRC, no negative slack | 4,671 cells, 4,720 nets all routed, 0 DRC; setup +3.067 slow, +5.420 fast; hold +0.130 slow, +0.192 fast; release of the debug reset setup +7.630 slow, +9.318 fast, hold +0.566 slow, +0.227 fast | `make pnr UNIT=stop` |
| Funnel, two sources, routed | every net routed, no DRC, no negative slack | 17,562 cells, 17,983 nets all routed, 0 DRC; setup +0.785 slow, +4.558 fast; hold +0.461 slow, +0.191 fast; release of the debug reset setup +4.578 slow, +6.037 fast, hold +0.945 slow, +0.502 fast | `make pnr UNIT=funnel` |
| Sink with both macros and the trace port, routed, `clk` and `trc_clk` | every net routed, no DRC, no negative slack | 13,432 cells and 2 macros, 13,643 nets all routed, 0 DRC; setup +0.404 slow, +1.445 fast (the fast corner's worst path is a trace pin against `trc_clk_out`); hold +0.250 slow, +0.126 fast; release of the debug reset setup +4.537 slow, +5.996 fast, hold +0.760 slow, +0.314 fast | `make pnr UNIT=sink` |
| Shell, full size, routed | every net routed, no DRC, no negative slack | 528 cells, 550 nets all routed, 0 DRC; setup +1.123 slow, +2.501 fast; hold +0.248 slow, +0.192 fast; reset release setup +5.812 slow, +6.490 fast, hold +0.566 slow, +0.387 fast. `make synth UNIT=shell`: 468 cells, 55 flops, setup +1.979 slow, +2.805 fast | `make pnr UNIT=shell` |
| Trace encoder, full size, routed | every net routed, no DRC, no negative slack | 11,930 cells, 12,411 nets all routed, 0 DRC; setup +0.684 slow, +4.458 fast; hold +0.133 slow, +0.190 fast; release of the debug reset setup +4.613 slow, +6.048 fast, hold +0.999 slow, +0.514 fast | `make pnr UNIT=encoder` |
| Port registers, full size, routed | every net routed, no DRC, no negative slack | 10,849 cells, 11,361 nets all routed, 0 DRC; setup +2.357 slow, +5.154 fast; hold +0.474 slow, +0.197 fast; release of the debug reset setup +4.247 slow, +5.896 fast, hold +0.720 slow, +0.408 fast | `make pnr UNIT=port_regs` |
| Event unit, full size, routed | every net routed, no DRC, no negative slack | 25,548 cells, 26,022 nets all routed, 0 DRC; setup +0.310 slow, +4.105 fast; hold +0.409 slow, +0.171 fast; release of the debug reset setup +5.066 slow, +6.251 fast, hold +0.439 slow, +0.291 fast. Routed on tracks of the cell site grid with cell padding (`syn/config.mk`), because the platform's Metal2 tracks lie off that grid | `make pnr UNIT=event` |
| Monitor, four outstanding, 16-beat early write buffer, routed | every net routed, no DRC, no negative slack | 64,400 cells, 65,272 nets all routed, 0 DRC; setup +0.429 slow, +5.032 fast; hold +0.247 slow, +0.123 fast; release of the debug reset setup +3.782 slow, +5.648 fast, hold +1.036 slow, +0.544 fast. Routed on tracks of the cell site grid with cell padding (`syn/config.mk`), as the event unit; on the platform's tracks detailed routing had ended its first pass with 49,599 violations | `make pnr UNIT=monitor` |
| Top level at the laid-out size (two ports, four outstanding, 16-beat early write buffer), synthesized, not laid out | passes a top-level test, control outputs known after reset from X | 236,853 cells; `stop_latency` and `e2e_trace` pass on seeds 1 and 2; every control output known 68 cycles after reset from X; sink tests 55 of 55 pass on the SRAM macro model; synthesis 202 s | `make gates` |

The hold slack before placement is negative only at the data inputs of the
trace buffer macros, whose hold time is 0.87 ns at the slow corner, because
the clock is still ideal there. The layout's hold repair fixes it (see the
sink layout).

The released version is still 1.2, with stream mode and the trace port,
after 1.1 with the trigger sequencer. Since then the RTL has gained the
read-out of network interface state while stopped and two fixes: a beat
step no longer takes a first W beat whose AW has not passed, and a record
that the funnel drops gives back the loss count it carried
(`fn_drop_loss`, two cycles after the drop), so the TAIL counts of a port
add up to FN_LOSS. The constraints now time the release of the
synchronized debug reset in every unit and the TAP's payload crossing.
Every figure of the synthesis and layout tables, `make gates`,
`make regress` and `.ci/run` ran on the current RTL and constraints;
`make model` ran on the current shell, which these changes left alone.
These changes are not yet a named release.

## Known issues

The list, with a reason for each, is at the end of `doc/verification.rst`.
The main ones: a sequenced stop, like every stop, reaches only the ports
that RC_PORT_EN enables, and the sequencer's timeout stands still in every
network stop, scoped or not; the memory side of the sink's port must take
`snk_rst_n` (the block cannot see another reset of it); APB transfers have
five wait states, because the requester shares the debug reset and a
payload held at its fall must never be granted; a debug reset with L = 1
and a late fall can send one extra sync record and let one completion of
the old session into the new statistics; a VALID raised during a step is
judged by the step properties only through its handshakes; and the hold
slack before placement is negative at the trace buffer macros' inputs until
the layout's hold repair. `.ci/run` took 57 minutes on two cores, close to
its 60-minute limit. The read-out does not
show the untracked tail of the W order or how many untracked commands stand
ahead of an entry, and `NI_CHANGE` wraps after 2^32 cycles with handshakes.
