nd_fabric_debug architecture
============================

The block watches and controls the sixteen AXI4 ports of the NoC. Each port
gets a slice (``nd_port_slice``) with five units in it: the run-control
shell, which sits inline on the port, the monitor, the event unit, the trace
encoder and the port's registers. The stop network, the timestamp unit, the
trace funnel, the trace sink, the register block and the TAP are shared.
Everything runs on the 96 MHz ``clk`` except the TAP, whose ``tck`` is
asynchronous.

.. code-block:: text

   initiator --s_--> [shell] --m_--> NoC --s_--> [shell] --m_--> target
                        |  monitor taps the m_ side of every port
                        v
                    [monitor] -> [event unit] -> triggers -> [stop network]
                        |                                       | stop/step
                        v                                       v (all shells)
                    [encoder] -> [funnel: 16 FIFOs, DRR] -> [sink] -> SRAM or ring
   APB ----\
            >-- [config regs] -- register bus --> every unit's registers
   TAP ----/

Port slice
----------

Shell
~~~~~

The shell never buffers a transfer. On AW, W and AR it ANDs VALID and READY
with ``~block``, and every payload bit runs past it as a wire. So with
``block`` low the port is exactly a wire, and when it blocks, a handshake
still happens on both sides in the same cycle or on neither. ``block`` comes
only from flops, because a combinational path from one side's VALID to the
other side's READY through the shell would add a timing arc across the port
and could create a loop through a slave that waits for both.

Two rules keep AXI legal. A channel whose downstream VALID was raised and not
yet accepted is never blocked, so a raised VALID is never dropped. AW and the
first W beat of a write are coupled: while one of them is pending downstream
the other is not blocked, and a step that admits one admits the other. The
reason is a slave that waits for both VALIDs before raising either READY.
Without the coupling, a beat stop that passes an AW and holds its first W
leaves the port hung.

The shell keeps its own count of outstanding reads and writes and of how AW
commands and W bursts pair up (W may come first). From them it reports
``quiescent``. It does not use the monitor's table, because that table can
overflow on a busy target port. The run-control flops take the debug reset at
a clock edge rather than asynchronously, because an asynchronous clear would
change READY and VALID in the middle of a cycle on live traffic. The channel
gates close at the fall of the functional reset and open in the same cycle
as the counters leave it, so no port accepts a transfer while the counters
behind it are in reset.

Monitor
~~~~~~~

The monitor registers every handshake of the five channels on the ``m_`` side
(cycle 0). In cycle 1 it looks up the transaction and computes the beat
address, in cycle 2 it runs the four filter compares, and at the end of
cycle 2 it hands the per-filter match counts to the event unit. The event
unit compares against the thresholds in cycle 3, the stop network merges in
cycle 4 and fans out in cycle 5, and the shells block in cycle 6. Every
filter, every channel and the early-write case take the same six cycles.

The outstanding table (``nd_port_monitor_table``) is shared by reads and
writes and lives in flops, split into arrays of at most 4,096 bits, because
it is read and written several times per cycle. AW and AR allocate, a W
beat advances the oldest write that still expects data (W follows AW
order), an R beat looks up the oldest read with its ID (R may interleave
IDs) and B and the last R beat free. Per-ID age order is kept in the
table, so no lookup searches a RAM.

The table has six spare entries beyond ``NUM_OUTSTANDING`` (38 in all). An
entry can be reused two cycles after its B or last R beat. A completion stays
in the pipeline for a few cycles after its handshake, and an entry is not
reallocated while an update for it is still in flight. Without spares, an
initiator that keeps exactly 32 transactions outstanding and reissues in the
cycle after a completion would find the table full.

Write data may arrive before its address. The monitor keeps, for up to
``WAHEAD_BEATS`` such beats in up to four early bursts, the per-filter
data-compare results (not the data) and the first data beat of each early
burst. When the AW arrives, the early beats are
judged in the AW's pipeline slot, so they match at the AW handshake.

A command that finds the table full is left untracked. It is still counted
and still matches filters that have no data condition. The monitor keeps,
per ID, how many untracked commands there are, and each new entry records how
many untracked commands of its ID are directly ahead of it, so responses are
matched to the right command when an ID is reused around an overflow.

Event unit
~~~~~~~~~~

The event unit keeps the match counters and thresholds, the cycle counters,
the latency statistics and histograms and the CRC-32 signature. The CRC
takes up to two transactions (32 bytes) a cycle and is split over two
pipeline stages. Wide values are copied to a snapshot on request, so
software reads a consistent set.

Trace encoder
~~~~~~~~~~~~~

The encoder turns completions into records. It sees how many words are free
in its own funnel FIFO and decides itself whether a record enters, so it can
update its time and address bases only for records that really went in.
After a loss it keeps dropping until a full record fits, and that record
carries the loss count. This matters under saturation: if loss and sync
records could jump the queue, they would take every freed slot and no
transaction record would ever get through.

Port registers
~~~~~~~~~~~~~~

Filters, thresholds, actions and the trace and statistics selects are
written to a shadow copy. A commit copies the shadow to the active set at
the port's next quiescent boundary, as the monitor sees it, after the last
completion has left the event unit and the encoder. No transaction is then
judged partly by the old set and partly by the new one.

Shared units
------------

Stop network
~~~~~~~~~~~~

The stop network merges the trigger actions of all ports, the cluster halt
inputs, the debug request pin and the commands written through APB or the
TAP. Halt inputs and the pin pass through ``nd_sync``. It delivers stop,
continue and step through one register per shell, so every shell acts in the
same cycle and the stopped state is a consistent cut through the fabric. It
also drives the halt requests and the interrupt, sends the trace trigger to
the sink, records the stop time and every source that fired in the stop
cycle.

Timestamp
~~~~~~~~~

One 48-bit counter is fanned out to the ports through one register stage
each. The counter runs ahead by the depth of the fan-out, so every port sees
the global time of the current cycle.

Trace funnel
~~~~~~~~~~~~

The funnel has one 16-word FIFO per port and serves them by deficit
round-robin with a cost of one per record, interleaving the service within a
round: in pass *r* of a round every waiting source whose weight is at least
*r* sends one record. With weights 1, 3 and 2 a round sends sources 0, 1, 2,
1, 2, 1. Fairness is stated in records, so cost is counted in records. It
never interleaves two records and leaves no bubble between records of
different ports, which needs the next grant to be ready while the current
record streams.

Trace sink
~~~~~~~~~~

In buffer mode the sink writes a 4,096-word circular buffer in two
2048 x 64 single-port SRAM macros behind ``nd_ram_sp``. In memory mode it is
an AXI4 write master that writes 16-beat bursts to a ring. It keeps every
word of a burst until the burst's response, so after a functional reset it
writes the abandoned bursts again and nothing is lost. No record crosses a
64-word block, so a decoder can start at any block boundary, which it needs
after a wrap.

A token bucket keeps the sink's W handshakes within the programmed share S
of every sliding 1,024-cycle window. Its depth is S/16 and it is refilled by
the rest of S every 1,024 cycles, so depth plus refill never exceed S. A beat that is raised but not yet accepted
still holds its token, because otherwise a refill during a memory stall
would let one beat too many into the window.

Registers and TAP
~~~~~~~~~~~~~~~~~

``nd_config_regs`` is the APB4 slave and the only master of the internal
register bus. The bus is pipelined: a request goes out from flops, every
target answers from flops two cycles later, and the answers are ORed. Each
port's registers sit in its slice. The TAP's data register opens a 32-bit
window onto the same bus, arbitrated with APB access by access. The TAP side
crosses to ``clk`` with toggle handshakes through ``nd_sync``. Both toggles
are reset by the debug reset and not by ``trst_n``, so a TAP reset alone
never creates an access.

Resets
------

The debug reset clears configuration and state, the functional reset clears
transaction tracking. The monitor's tracking belongs to the functional
domain and keeps running through a debug reset, so no response is ever
matched to a stale command. A functional reset keeps every debug setting and
every stop, so a breakpoint programmed before it catches the first
transaction after it.

Each reset input goes through its own ``nd_rst_sync``, which drives three
nets. ``dbg_rst_n_sync`` and ``fn_rst_n_sync`` assert asynchronously, release
at the second clock edge and go only to reset pins. ``fn_rst_n_gate`` comes
from a flop that is cleared with them and loads from the pin flop, so it
closes the shells' channels at the fall and opens them one edge after the pin
net. Because its data input differs from the pin flop's, synthesis keeps it
as a flop of its own. ``dbg_rst_n_clk`` and ``fn_rst_n_clk`` are taken from
the first synchronizer stage through two flops without reset, so they change
only just after clock edges. They assert one edge after the others and
release together with the gate. Everything that samples a reset at a clock
edge uses them: the shell's run control, the stop network's command flops,
the sink's AXI writer and the debug-domain state of the sink that the writer
reads, the monitor's lost count and the ``fn_rst_active`` status bit. Flops
that other flops read across the reset boundary take the clocked net on
their reset pins, for example the shell's tracking.

We keep these uses apart because a flop cleared at the fall of a reset can
change just before a clock edge. A flop outside that reset that samples it
can go metastable, and two such flops can settle differently, so a count or
a state would be a mix of old and new bits for a cycle. The rule is that
every path from a flop in one reset into a flop outside it is an ordinary
clocked path, or has exactly one sampling flop that may take either value.
The TAP's own synchronizer on ``tck`` needs only the reset-pin net.

Reset crossings
---------------

Each row is a path from flops in one reset into flops outside it, with the
way it is made safe.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Source
     - Destination
     - How it is made safe
   * - ``nd_rst_sync`` first stage (``rst_meta_q``), cleared at the fall of
       the input
     - ``rst_clk_meta_q``
     - One sampling flop, the first of two without reset. The clocked net
       comes from the second.
   * - ``nd_rst_sync`` pin flop (``rst_out_q``)
     - gate flop (``rst_gate_q``)
     - The gate flop is in the same asynchronous reset, so it samples the
       pin flop only at the release, where both change at clock edges.
   * - ``fn_rst_n_gate``, falling at any point of the cycle
     - no flop of the shell
     - The shell's tracking and run control count handshakes from VALID and
       READY before the gate. The gate reaches flops only through the port's
       VALID and READY, which the monitor samples (see its rows).
   * - Shell tracking (``sh_*_pend_q``, ``sh_wr_count_q``,
       ``sh_rd_count_q``, ``sh_aw_owed_q``, ``sh_wl_ahead_q``,
       ``sh_wb_open_q``)
     - shell run control, ``pr_rdata_s2_q`` of the port registers through
       ``sh_wait``, ``sh_quiescent`` and ``sh_settled``, the stop network's
       read data through ``sh_settled`` and ``sh_quiescent``
     - Tracking takes ``fn_rst_n_clk`` on its reset pins and never samples
       the gate, so it changes only at clock edges (ordinary clocked path).
   * - ``fn_rst_n_clk``
     - shell run control (step end, step pick), reset pins of the shell's
       tracking
     - Changes only just after clock edges (ordinary clocked path, and
       recovery and removal at the reset pins).
   * - Shell run control (``sh_*_q`` on ``dbg_rst_n_clk``)
     - shell tracking
     - Clocked flops, ordinary clocked path.
   * - ``cfg_gran`` (``pr_rc_q[1:0]`` of the port registers), cleared at the
       fall of the debug reset
     - ``sh_gran_cfg_q``
     - One shell flop per register bit, normalized behind the flop. Every
       mix of old and new bits is a legal granularity, and run control is
       reset at edge 2.
   * - ``dbg_en`` (``cfg_dbg_en_q``) and ``cfg_stop_en``
       (``rc_port_en_q``), changed at the fall of the debug reset
     - ``sh_active_q`` of every shell
     - Open. Each shell has one sampling flop, but the same source is
       sampled by all sixteen shells and by the stop network's command
       flops, which can take the change at edge 0 or at edge 1, so ports can
       leave a stop one cycle apart. The fix belongs at the source, which
       must change only at clock edges.

Naming
------

Modules are named ``nd_<unit>``, and their signals carry the unit prefix
(``sh_``, ``ev_``, ``enc_``, ``pr_``) and a stage suffix (``_q`` for a flop,
``_s1`` and ``_s2`` for pipeline stages). Parameters and localparams are
UPPER_CASE, shared widths and fields come from ``rtl/include/nd_defs.vh``
with the ``ND_`` prefix, and port lists are non-ANSI, with the names in the
header and the declarations in the body. No parameter differs between the
port slices, because the port index is an input tied at the top level, so
synthesis maps the slice once.

Budgets
-------

At 96 MHz the period is 10.4 ns. At the slow corner no stage needs more
than one 32-bit compare and an AND-OR level, one WRAP beat-address
computation or a 16-way arbitration. The register read mux across the
slices is pipelined. The shell's only combinational path is the AND on VALID
and READY, and the SDC gives each side of a port its own input and output
delay. Measured figures are in the README with the make target that
produced them.
