# Synthesis and layout

The block is synthesized and laid out with the stock OpenROAD flow scripts on IHP SG13G2. Every run reads the same `config.mk` and `constraint.sdc`, and only the top module and its parameters change between runs. The flow needs `FLOW_HOME` and `PDK_ROOT`, and it works in the build folder, never in the repository.

## Units

A unit is a module that can be synthesized or laid out on its own. Two of them are small wrappers in this folder that put a pair of modules together the way the top level does.

| Unit | Top module | Parameters at reduced size |
|---|---|---|
| top | `nd_fabric_debug` | `NUM_PORTS=2`, `NUM_OUTSTANDING=4`, `WAHEAD_BEATS=16` |
| port_slice | `nd_port_slice` | `NUM_OUTSTANDING=4`, `WAHEAD_BEATS=16` |
| funnel | `nd_trace_funnel` | `NUM_PORTS=2` |
| sink | `nd_trace_sink` | none, both trace buffer macros are kept |
| regs | `nd_unit_regs` (config registers, TAP, reset synchronizers) | `NUM_PORTS=2` |
| stop | `nd_unit_stop` (stop network, timestamp, reset synchronizer) | `NUM_PORTS=2` |
| shell | `nd_shell` | none |
| monitor | `nd_port_monitor` | `NUM_OUTSTANDING=4`, `WAHEAD_BEATS=16` |
| event | `nd_event_unit` | none |
| encoder | `nd_trace_encoder` | none |
| port_regs | `nd_port_regs` | none |

Synthesis always runs at full size. Layout runs at reduced size. The port
slice is laid out as its five units, because the whole slice at reduced size
is 97,797 cells after synthesis and did not finish detailed routing. The
paths between the five units stay timed at full size by
`make synth UNIT=port_slice`.

The monitor stays large at any size. Its per-ID counts of untracked reads
and writes (64 IDs, set by the 6-bit AXI ID) and its four filters do not
depend on `NUM_OUTSTANDING` or `WAHEAD_BEATS`, so the monitor is 58,106
cells after synthesis at four outstanding and a 16-beat early-write buffer
(in the layout flow of the current RTL), and an earlier design was still
54,014 at two and eight. We lay it out at the slice's reduced size,
the size at which `make gates` runs the top level.

## Synthesis

`make synth` synthesizes the whole block, and `make synth UNIT=funnel` synthesizes one unit alone. Run the whole block in the background, because it takes a long time. The netlist stays hierarchical. We pass `--disable-instance-caching=false` to the slang frontend so that all instances with the same parameters share one module, and each module is mapped once.

Every run starts from a clean folder and then times the netlist at the slow and the fast corner in one OpenROAD session (`synth_timing.tcl`). Before timing, the netlist is buffered the way the flow does it. The synthesis buffers are removed, as at the floorplan step, and `repair_design -pre_placement` buffers every net past the library's fan-out, slew and capacitance limits, as after placement. Unbuffered, a flop that selects a wide table read drives over a thousand pins through one net, which alone showed tens of nanoseconds. The buffers from synthesis are long chains of the smallest buffer, and with them the funnel showed over five nanoseconds of extra delay. There are no wire parasitics before placement, so wires add no delay. Every pin is timed, resets included.

The raw reset, halt and debug request pins are cut only in the designs that
hold their synchronizers (the top level and the `regs` and `stop` wrappers).
In every other unit `dbg_rst_n` is the synchronizer's pin net, released at a
`clk` edge, so it gets the input delays of a `clk` input and the recovery and
removal checks of the flops it resets are timed. `clk` and `tck` are related
by exceptions and not by a clock group, because a clock group would drop the
max delays of the crossing. Hold is cut in both directions, the TAP's request
toggle and payload (tck to clk) and its acknowledge toggle and response (clk
to tck) get one `clk` period, and every other path between the two clocks is
cut.

Both timing steps print, per corner, the worst recovery and removal check
(`reset_release`) and the worst path of each TAP crossing (`tap_request`,
`tap_response`) on `nd_named` lines, and the report scripts fail when one of
them is missing or has no timed path.

| File in `build/synth/<unit>` | Contents |
|---|---|
| `results/ihp-sg13g2/<unit>/base/1_2_yosys.v` | synthesized netlist |
| `reports/ihp-sg13g2/<unit>/base/synth_stat.txt` | cells and area per module |
| `sta_slow.log`, `sta_fast.log` | worst slack per clock, ten worst paths, worst path in full |
| `sta_repair.log` | buffers inserted by the fan-out repair |
| `time.txt`, `time_sta.txt` | wall time and peak memory of the synthesis and of the timing step |

`ND_TIMING_ONLY=1 make synth UNIT=<unit>` times the existing netlist again without synthesizing it.

`synth_report.py build/synth/<unit> <unit>` prints one run in detail, and `synth_report.py --table build/synth` prints one row per unit. The script exits with an error when a report, a section or a line it needs is missing or cannot be parsed.

## Layout

`make pnr` lays out the units one by one at reduced size (sink, funnel, regs, stop and the five units of the port slice by default, or the list in `PNR_UNITS`), and `make pnr UNIT=port_slice` still lays out the whole slice. The top level is not laid out, because even at the reduced size it is 217,524 cells after synthesis (`make gates` synthesizes it), far beyond what the flow routes here in a reasonable time. `make pnr UNIT=sink` lays out one unit. Layout is not part of CI.

A unit passes when every signal net is routed, the router reports no DRC violation, and the setup and hold slack is not negative at the slow and the fast corner with extracted parasitics. `pnr_timing.tcl` measures the routed design and `pnr_report.py` checks it. A missing report or an unparsed line fails the check.

| File in `build/pnr/<unit>/results/ihp-sg13g2/<unit>/base` | Contents |
|---|---|
| `1_2_yosys.v` | synthesized netlist of the laid-out size, for gate-level simulation |
| `6_final.v` | routed netlist |
| `6_final.odb`, `6_final.spef`, `6_final.gds` | routed design, parasitics, layout |

The per-corner results are in `build/pnr/<unit>/logs/ihp-sg13g2/<unit>/base/7_corners.log`.

## Floorplan and power

The die edge is 20 um outside the core, because IHP's power ring needs that margin and a core of at least 100 um. Small units are sized from `CORE_UTILIZATION`. The sink has a fixed floorplan of 1730 um by 1000 um, and `macro_place.tcl` puts the two 2048 x 64 SRAM macros side by side along the top. Both macros have every signal pin on their bottom edge, so the logic is placed in the strip below them.

`pdn.tcl` builds the standard-cell grid of the platform (Metal1 rails, TopMetal1 and TopMetal2 stripes and ring) and adds a grid over each macro. The macros bring VDD!, VDDARRAY! and VSS! out on vertical Metal4 straps, and horizontal Metal5 stripes join all three to the TopMetal1 stripes above. VDD! and VDDARRAY! are both tied to VDD.

Only fill cells are used as filler, because the decap cells break rule M1.b.
