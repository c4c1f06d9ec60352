# Gate-level checks

`make gates` checks a synthesized netlist of nd_fabric_debug at the size that
`make pnr` lays out, which is the reduced top size in `syn/units.sh`
(NUM_PORTS=2, NUM_OUTSTANDING=4, WAHEAD_BEATS=16). `synth.sh`, `run.sh` and
`top_gates.py` all read the size from there, so a change in `syn/units.sh`
moves the netlist and both benches together. The target runs outside CI,
because synthesis and a netlist build take too long there. It also runs the
sink unit tests on the RTL with the SRAM macro branch of `nd_ram_sp` selected.

## Netlist

By default `dv/gates/synth.sh` runs the synthesis step of the stock flow with
`syn/config.mk` for the unit `top` at reduced size, and the checks use
`synth/results/ihp-sg13g2/top/base/1_2_yosys.v` in the build folder. The flow
does not synthesize again while that netlist is newer than the RTL. A netlist
from elsewhere can be given instead:

```
make gates GATES_NETLIST=/path/to/nd_fabric_debug.v
```

It must have the same sizes, because both benches are built for them. A
netlist with another port count fails the top-level tests and the reset check
on its port widths, but a different WAHEAD_BEATS or NUM_OUTSTANDING cannot be
seen at the ports and is not caught.

## SRAM model

The trace buffer is two `RM_IHPSG13_1P_2048x64_c2_bm_bist` macros. The PDK's
Verilog is used only for its pin names, and `RM_IHPSG13_1P_2048x64_c2_bm_bist.v`
here is our own behavioural model of the protocol in the datasheet.

| A_MEN | A_WEN | A_REN | Operation |
|-------|-------|-------|-----------|
| 0 | x | x | none, A_DOUT holds |
| 1 | 0 | 0 | none, A_DOUT holds |
| 1 | 0 | 1 | read, A_DOUT takes the word after the edge |
| 1 | 1 | 0 | write under the bit mask A_BM, A_DOUT holds |
| 1 | 1 | 1 | write-through, A_DOUT takes the merged word |

The array starts unknown (random in Verilator). The model prints a line
starting with `SRAM ERROR` when A_BIST_EN is not low, A_DLY is not high, an
enable is unknown at a clock edge from the third one on, or an access has an
unknown address. The first two edges are left out because the sink closes
the RAM with a flop on the clocked debug reset, which is unknown until the
second edge after power-up, so the RAM can take an unknown access there. Every
runner here fails a run that prints such a line. An unknown enable or address
also makes A_DOUT unknown, and an unknown write address poisons the whole
array, so that a later read shows it. BIST mode is not modelled.

The trace port's clock buffer is the cell `sg13g2_buf_16` under the same
define. For the sink tests on the RTL, `sg13g2_buf_16.v` here stands in for
it as a plain buffer.

## Checks

| Check | Tool | Passes when |
|-------|------|-------------|
| Sink tests on the macro model (`sink_macro.py`) | Verilator, RTL with `ND_SG13G2_MACRO` | every case of `dv/tests/cases/sink.tests` passes |
| Top-level tests on the netlist (`top_gates.py`) | Verilator, netlist flattened with the cells' Liberty functions | `stop_latency` and `e2e_trace`, seeds 1 and 2, pass in the bench and in `dv/model/nd_check.py` |
| Reset from X (`tb_xreset.v`) | Icarus Verilog with the PDK's cell models and `-gno-specify` | no control output is X or Z from the fourth cycle in reset to 64 cycles after release |

For the top-level tests, `tb_top` takes the parameters `P`, `OUTSTANDING` and
`WAHEAD`, which `top_gates.py` sets from NUM_PORTS, NUM_OUTSTANDING and
WAHEAD_BEATS. At `P=2` the debug block sits on system ports 0 and 1
(initiators 0 and 1), and `nd_tb_system` joins the other 14 ports by wires.
Each initiator keeps at most `OUTSTANDING` transactions open, so the monitor
tables never overflow and the reference model, which is sized for 32,
predicts the same results. The define `ND_GATES` instantiates the netlist
without parameters.

The same tests can be run on the RTL at the same size, which is a quick way to
tell a bench problem from a netlist problem:

```
python3 dv/gates/top_gates.py --build build/gates/rtl
```

In the reset check the inputs are idle: no VALID, every READY high, APB idle,
TMS high with TCK running, `dbgen` high and the other system inputs low. The
checked outputs are every VALID and READY of both ports and of the sink's
memory port, `pready`, `pslverr`, `halt_req`, `irq`, `fn_rst_req` and `tdo_en`.
`trc_clk` is tied to `clk`, and `trc_valid` and `trc_start` are checked from
the release on, because the trace pins may stay unknown until `trc_clk` has
run three edges in the port reset.
The bench's port count `P` is passed by `run.sh`.

## Results

The netlist was made by `dv/gates/synth.sh` at NUM_PORTS=2, NUM_OUTSTANDING=4
and WAHEAD_BEATS=16. It has 217,705 cells, of which 30,687 are flip-flops and
two are the SRAM macros. On the shared machine with two to four cores,
synthesis took 393 s, and the checks on that netlist took about 20 minutes,
most of it the Verilator build of the netlist bench.

| Check | Result | Time |
|-------|--------|------|
| Sink tests on the macro model | 29 of 29 pass | 52 s with the build |
| `stop_latency` on the netlist, seeds 1 and 2 | pass, 8 triggers each, first withheld handshake 6 cycles after the match on both ports | 30 s and 28 s |
| `e2e_trace` on the netlist, seeds 1 and 2 | pass, 36 and 37 records, 0 lost, 32 words also read through the TAP | 142 s and 143 s |
| Reset from X | pass, no control output X or Z in 68 cycles, and no unknown enable at either SRAM macro | with the build |

The run before the last sink change failed the reset check. The sink's
queue and register-read stage take the debug reset two edges late, so they
came out of a reset from X unknown and drove unknown enables into both
macros for the first three clock edges. The RAM's record writes and register
reads are now closed from the fall of the debug reset.

In an earlier run, flattening took 2 of the 15 minutes that the top-level
tests needed and the bench build 10. The same four top-level tests also pass on the RTL at this size.

Three deliberate faults show that the checks can fail. The reset check on this
netlist without any reset pulse fails with 10 of its 19 control outputs
unknown. A reset bench built for 16 ports against this netlist, and a netlist
of 16 ports given to `top_gates.py`, both fail on the port widths. A model that
reads the word at the address with bit 0 flipped failed 24 of the 27 sink
tests, which was tried when the model was written and not repeated, because
the sink and its tests do not depend on the top size.

The reference model still has a 256-beat early-write buffer. In the four
runs on the earlier netlist at most 6 W beats led their AW on a port at once, counted from the
port logs, so the 16-beat buffer never filled and both sizes predict the
same. The model check at two ports also counts 16 ports in its stopped-port
total, because `dv/model/nd_check.py` is sized for 16. Ports 2 to 15 have no
events in the logs, so nothing is checked for them.
