nd_fabric_debug interface specification
=======================================

``nd_fabric_debug`` sits on the AXI4 ports of the fabric, eight between the
initiators and the NoC (ports 0 to 7) and eight between the NoC and the
targets (ports 8 to 15). On every port a run-control shell passes the five
channels through and can withhold the request handshakes, and a monitor
watches the same wires after the shell. Matches count, trigger stops and
produce trace records, which a funnel merges into one 64-bit stream for the
trace sink. Software reaches everything through APB4 or through a 32-bit
window in the JTAG TAP.

This document is what verification works from. Anything that can be seen at
the ports and registers is stated here once.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_PORTS``
     - 16
     - monitored ports
   * - ``NUM_OUTSTANDING``
     - 32
     - transactions per port that are always tracked
   * - ``WAHEAD_BEATS``
     - 256
     - write beats a monitor holds ahead of their address
   * - ``NUM_CLUSTERS``
     - 4
     - halt inputs and halt requests

The AXI widths are fixed: 32-bit address, 64-bit data, 6-bit ID. There are
four filters per port and the global time is 48 bits wide.

Ports
-----

Per-port signals are packed vectors. Port ``p`` of a signal of width ``W``
is the slice ``[p*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 96 MHz clock of the fabric and of all debug logic except the TAP
   * - ``dbg_rst_n``
     - in
     - 1
     - debug reset, active low, asynchronous assertion
   * - ``fn_rst_n``
     - in
     - 1
     - functional reset, active low, asynchronous assertion
   * - ``s_aw*``, ``s_w*``, ``s_ar*``
     - in
     - per port
     - upstream (slave) side request channels: ``awid`` 6, ``awaddr`` 32,
       ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4,
       ``awprot`` 3, ``awqos`` 4, ``wdata`` 64, ``wstrb`` 8, ``wlast`` 1 and
       the same AR fields, with ``*valid`` in and ``*ready`` out
   * - ``s_b*``, ``s_r*``
     - out
     - per port
     - upstream side responses: ``bid`` 6, ``bresp`` 2, ``rid`` 6,
       ``rdata`` 64, ``rresp`` 2, ``rlast`` 1, with ``*valid`` out and
       ``*ready`` in
   * - ``m_*``
     - mirror
     - per port
     - downstream (master) side, the same names with the opposite directions
   * - ``snk_aw*``, ``snk_w*``, ``snk_b*``
     - mixed
     - 
     - AXI4 write master of the trace sink: ``awvalid`` out, ``awready``
       in, ``awid`` 6, ``awaddr`` 32, ``awlen`` 8, ``awsize`` 3,
       ``awburst`` 2, ``awcache`` 4, ``awprot`` 3 out; ``wvalid`` out,
       ``wready`` in, ``wdata`` 64, ``wstrb`` 8, ``wlast`` 1 out;
       ``bvalid`` in, ``bready`` out, ``bid`` 6, ``bresp`` 2 in. No shell is
       placed on this port and it is never stopped. Every output comes
       straight from a flop or is a constant.
   * - ``snk_rst_n``
     - out
     - 1
     - reset for the memory side of the sink's port, active low: the
       functional reset's clocked net (``fn_rst_n_clk``). ``snk_awvalid``,
       ``snk_wvalid`` and ``snk_bready`` are low in every cycle in which it
       is low. The memory side must take it (see the sink's "Resets").
   * - ``trc_clk``
     - in
     - 1
     - trace port clock, up to 96 MHz, asynchronous to ``clk`` and ``tck``
   * - ``trc_clk_out``, ``trc_data``, ``trc_valid``, ``trc_start``
     - out
     - 1, 16, 1, 1
     - trace port (see "Trace port"); every one but ``trc_clk_out`` comes
       straight from a flop on ``trc_clk``
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
       ``pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 request
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``
     - in
     - 1
     - IEEE 1149.1 test access port, TCK up to 24 MHz and asynchronous to
       ``clk``
   * - ``tdo``, ``tdo_en``
     - out
     - 1
     - test data out and its output enable
   * - ``halt_in``
     - in
     - ``NUM_CLUSTERS``
     - cluster halted indications, asynchronous
   * - ``halt_req``
     - out
     - ``NUM_CLUSTERS``
     - halt requests to the clusters
   * - ``dbg_req``
     - in
     - 1
     - debug request pin, asynchronous, acts on its rising edge
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high
   * - ``dbgen``, ``spiden``
     - in
     - 1
     - debug and secure debug authentication inputs
   * - ``fn_rst_req``
     - out
     - 1
     - functional reset request, driven by ``DBG_CTRL.FN_RST_REQ``

The payload of every channel passes from one side of a port to the other as
wires, so it is identical on both sides in every cycle. Only the VALID and
READY of AW, W and AR can differ, when the shell withholds a handshake. A
handshake always happens on both sides of the shell in the same cycle.

Clocks and resets
-----------------

Both resets are synchronized inside the block by ``nd_rst_sync``, which makes
three nets from each input. In this document edge 0 is the first rising edge
of ``clk`` at which the reset input is low, edge L is the first rising edge
at which it is high again, and cycle n is the cycle that starts with edge n.
The input falls during cycle -1.

.. list-table::
   :header-rows: 1
   :widths: 22 20 14 44

   * - Net
     - Low
     - High again
     - Drives
   * - ``dbg_rst_n_sync``
     - from the fall of the input
     - cycle L+1
     - asynchronous reset pins only
   * - ``fn_rst_n_gate``
     - from the fall of the input
     - cycle L+2
     - the VALID and READY gates of every shell
   * - ``dbg_rst_n_clk``, ``fn_rst_n_clk``
     - cycles 1 to L+1
     - cycle L+2
     - logic that samples the reset at a clock edge, and the reset pins of
       flops read by flops outside the reset; the functional one also
       leaves the block as ``snk_rst_n``

A flop with the pin net on its reset pin is cleared when the input falls and
loads again from edge L+2. The clocked net comes from two flops without
reset behind the first synchronizer stage, because that stage falls at an
arbitrary time, so it changes only just after clock edges. A flop with the
clocked net on its reset pin is cleared just after edge 1 and loads again
from edge L+3. Logic that samples the clocked net acts on the reset at edges
2 to L+2, so a flop with a synchronous reset is cleared at edge 2 and loads
again from edge L+3. The functional reset has no pin net of its own
outside ``nd_rst_sync``, because every functional-domain flop now takes the
clocked net. The gate flop loads from the pin flop, so the gates
close at the fall and open one cycle after the pin net, in the cycle the
clocked net goes high. Only the gate flop samples the pin net, and it is in
the same reset. The gate net reaches flops only through the ports' VALID and
READY, which the shells' own flops never use and which the monitors sample
(see the monitor's "Functional reset"). In the rules below "the cycle after
release" is cycle L+1. When the input falls within a setup time of edge 0,
each effect given below for edges 0 to 2 can come one edge later.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Reset
     - Clears
     - While asserted alone
   * - ``dbg_rst_n``
     - configuration, counters, statistics, stop state, time, funnel,
       trace buffer and pointers, the TAP crossing
     - Shells pass every transfer (no block). Monitors keep tracking, so a
       response is never matched to the wrong command after release, but
       nothing matches and no record is made. APB completes no transfer
       (``pready`` low). The sink starts nothing new, but a burst already
       issued on its memory port completes, its beats loaded from edge 2
       with ``wstrb`` zero, and its response is collected.
   * - ``fn_rst_n``
     - shell and monitor transaction tracking, records in flight in the
       encoders, the sink's AXI channel state
     - Every shell drives VALID and READY low on both sides of all five
       channels, so no port accepts a transfer. Tracked transactions that
       matched a trace-enabled filter are counted as lost records. The
       memory side of the sink's port is in the same reset, so the sink
       abandons its bursts and, after release, writes its unacknowledged
       bursts again. Configuration, stop state, counters and time are kept, so a
       port that was stopped stays stopped and a breakpoint catches the
       first transaction after release.
   * - ``trst_n``
     - TAP controller, instruction and data registers
     - The clock side finishes the access in flight. No register access is
       created by the TAP reset.

``dbg_rst_n`` is also the PRESETn of the APB port: the APB requester must
take the same reset, so that no transfer is open on its side when PREADY,
PSLVERR and PRDATA are cleared at the fall. Every other output of the block
that the debug reset clears changes only just after a clock edge.

The tables below give, for each unit, when it sees a reset and what its ports
do until it leaves the reset. The debug reset is applied alone in the first
table.

.. list-table:: Debug reset
   :header-rows: 1
   :widths: 24 50 26

   * - Unit
     - From the fall of the input
     - Leaves the reset
   * - Configuration, event units, stop network state, trace encoders
       (queue, record state and loss count), funnel, monitor outputs, APB
       response, the TAP crossing's tck side
     - Cleared at the fall. Monitor outputs and ``pready`` are low.
     - loads from edge L+2
   * - Register bus request side (arbitration and ``rb_*``), DBG_CTRL,
       ``dbg_en``, ``sec_dbg_en``, the ``dbgen``, ``spiden`` and
       ``fn_rst_active`` synchronizers, the TAP crossing's clk side (request, acknowledge
       toggle, response), the time base
     - Run on at edges 0 and 1 and are cleared just after edge 1, because
       flops outside the pin net sample them. ``dbg_en`` and
       ``sec_dbg_en`` are low from cycle 1. The time is 0 from cycle 1. An
       access granted on the bus at edge 0 or 1 reaches only targets that
       still run (the sink's register stage, DBG_CTRL, the clocked stop
       network registers), and its response is lost. An APB transfer still
       waiting is held again from edge L+3 and completes with PREADY in
       cycle L+8.
     - loads from edge L+3
   * - ``fn_rst_req`` (DBG_CTRL), ``halt_req``, ``irq``
     - Leave the block, so they change only at clock edges. They can still
       change at edges 0 and 1 from the state before the fall, and are
       cleared at edge 2 (synchronous clear on ``dbg_rst_n_clk``).
     - can rise again from edge L+3
   * - Sink registers, pointers, framer and RAM writer
     - Run on at edges 0 and 1 and are cleared at edge 2 through
       ``dbg_rst_n_clk``, because the AXI writer samples them. The register
       answer (``rb_hit``, ``rb_rdata``) is low from the fall. The trace
       buffer RAM is closed by a flop on ``dbg_rst_n_clk``, so it takes its
       accesses at edges 0 and 1 and none at edges 2 to L+2, and its enable
       and address change only just after clock edges. Words still queued
       at edge 2 are not stored. A beat fetch of the AXI writer still takes
       its turn while the RAM is closed and loads the held RAM output, and
       such a beat goes out with WSTRB zero.
     - loads from edge L+3
   * - Stop network pulses (``rc_stop``, ``rc_continue``, ``rc_step``,
       ``trace_trigger``) and ``RC_PORT_EN``, ``RC_STEP_MASK``,
       ``RC_HALT_CTRL``, ``RC_IRQ_EN``, ``RC_IRQ_STATUS``, and every
       register and state of the trigger sequencer
     - A pulse merged from sources before the fall can still come in cycle
       0 or 1, on every enabled shell or on none (one flop merges each
       pulse for all ports). None comes from cycle 2. The registers keep
       their value until edge 2. All of this takes the reset from
       ``dbg_rst_n_clk`` at edges 2 to L+2.
     - first pulse in cycle L+3 at the earliest
   * - Shell run control
     - Keeps its stop and step state through cycle 1, on every port alike,
       and is reset at edges 2 to L+2 with beat granularity. It loads the
       low ``dbg_en`` at edge 2 as well, so every stopped port passes from
       cycle 2, all in the same cycle. The block bits change only at clock
       edges, so no VALID or READY changes in mid-cycle.
     - samples ``dbg_en`` again from edge L+3
   * - Shell tracking and channels
     - Not affected, every transfer passes.
     - \-
   * - Monitor tracking
     - Keeps running. The flags that mark entries as new are cleared at
       edge 2 through ``dbg_rst_n_clk`` (see the monitor's "Debug reset").
     - \-
   * - Sink AXI writer
     - The memory side is not in this reset, and the port keeps to AXI4
       throughout. At most one AW is raised at edge 0 or 1, and none from
       edge 2. With a late fall up to two are raised, at edges 0 and 2, and
       none from edge 3. An AW or W beat already raised is held with its
       payload until its handshake, and every burst raised gets its 16
       beats. Beats loaded into the W register at edges 0 and 1 were read
       from the RAM while it was open and keep their strobes. Beats loaded
       from edge 2 carry WSTRB zero until every burst raised before edge 2
       has its B response.
     - issues once a CLEAR after the release sets MODE again and those
       responses are in

.. list-table:: Functional reset
   :header-rows: 1
   :widths: 24 50 26

   * - Unit
     - From the fall of the input
     - Leaves the reset
   * - Shell channels
     - VALID and READY low on both sides of all five channels through
       cycle L+1.
     - open from cycle L+2
   * - Shell tracking
     - Waiting flags and counters cleared just after edge 1
       (``fn_rst_n_clk``). In cycle 0 they still show the handshakes of
       cycle -1 as if the gates had been open.
     - counts the handshakes of cycle L+2 at edge L+3
   * - Shell run control
     - Stop state and granularity are kept, so a stopped port stays stopped.
       A step still in progress at edge 2 ends there. A step command in
       cycles 1 to L+1 is dropped, with ``sh_step_pending`` high in its own
       cycle only.
     - a step taken in cycle L+2 admits from cycle L+3
   * - Monitor tracking
     - Runs on to edge 1 and is cleared just after it (``fn_rst_n_clk``).
       A handshake in cycle -1 never leaves the pipeline.
     - tracks handshakes from cycle L+2
   * - Monitor lost count
     - Reported in cycle 2, then held at zero.
     - counts from edge L+4
   * - Encoder queue
     - Runs on in cycles 0 and 1. In cycles 2 to L+2 it is flushed, and
       its entries and the traced completions presented in those cycles
       count as lost records.
     - takes completions from cycle L+3
   * - Sink AXI writer
     - The memory side takes ``snk_rst_n`` and is in reset from just after
       edge 1 (integration rule in the sink's "Resets"). ``snk_awvalid``,
       ``snk_wvalid`` and ``snk_bready`` fall with it and are low from cycle
       1 through cycle L+2. The writer runs on at edges 0 and 1, where both
       sides take the same handshakes, and is cleared at edge 2 through
       ``fn_rst_n_clk``. A response taken at edge 1 or earlier is counted at
       the next edge. A CLEAR decided at edges 0 to 2 sees the writer as it
       was before the reset.
     - AWVALID from cycle L+3 at the earliest, for the oldest burst without a
       response
   * - DBG_STATUS ``fn_rst_active``
     - High from cycle 3 (``fn_rst_n_clk`` through a two-flop synchronizer).
     - low from cycle L+4

A debug reset asserted in cycle R discards every match whose count would
reach the event unit in cycle R or later (a handshake in cycle R-3 or
later), so it neither counts nor fires. Matches from a handshake in cycle
R-5 or earlier count and fire as usual. A match from cycle R-4 counts, but
its trigger flop is cleared by the fall before the stop network takes it,
so its action is lost unless the input falls within a setup time of the
next edge. The reset then clears the counters, the trigger
status, the statistics and the signature. After a debug reset every filter,
trace and histogram register and every snapshot register reads its reset
value until software writes it or takes a new snapshot. A transaction whose
command handshake came in cycle L+1 or earlier of a debug reset (before the
new time base runs) and that completes after it keeps its table entry, so
its responses pair correctly, but it does not belong to the new session: it
completes as untracked (TRACKED low) and enters no statistic, histogram,
signature or trace record (see the monitor's "Debug reset").

Time
----

The global time is 48 bits wide and increases by one every ``clk`` cycle,
through functional resets. A debug reset clears it just after edge 1 (it
still counts at edges 0 and 1), so it reads 0 in cycles 1 to L+2 and 1 in
cycle L+3. Every bit changes only just after a clock edge, because every
monitor samples it. A command whose handshake comes in cycle 0 or earlier
keeps the time of its cycle as its ISSUE time, and one in cycles 1 to L+2
keeps 0. Every event carries the time of the cycle in which its handshake
happened at the port. Time reads through ``TIME_LO`` and ``TIME_HI``.

Run control
-----------

Shell gating
~~~~~~~~~~~~

On AW, W and AR the shell drives ``m_valid = s_valid & ~block`` and
``s_ready = m_ready & ~block``. B and R are never blocked. ``block`` comes
from flops only. With debug disabled (``dbg_en`` low), with the port's bit
of ``RC_PORT_EN`` clear or while the port is running, ``block`` is low and
the port behaves exactly as a wire, with no added cycle and no bubble.

A raised VALID is never dropped. A channel whose downstream VALID was high
and not accepted in the previous cycle is not blocked until it completes.
AW and the first W beat of the same write are coupled, because a slave may
wait for both AWVALID and WVALID before it raises either READY. While one
of them is raised downstream and not accepted, the other is not blocked.

Stop latency
~~~~~~~~~~~~

The stop pipeline is six cycles long for every port, filter and channel.
If the handshake that completes a match happens in cycle 0, every enabled
shell withholds its request handshakes from cycle 6 on, in the same cycle
on all ports.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - matching handshake at the port
   * - 1
     - table lookup and beat address
   * - 2
     - filter compares
   * - 3
     - match counter against threshold, action routing
   * - 4
     - stop network merge
   * - 5
     - fan-out to one stop flop per shell
   * - 6
     - first cycle with blocked handshakes

A stop command written through APB or the TAP, the debug request pin and
the halt inputs enter the same pipeline at cycle 4. For a register write
the write is cycle 3. The pin and the halt inputs first pass a two-flop
synchronizer and an edge detector.

Granularity
~~~~~~~~~~~

Each port has a granularity in ``PORT_RC.GRAN``: 0 beat, 1 burst, 2
transaction (3 acts as transaction). It is not shadowed. Roughly, a stop at
beat granularity withholds every request channel at its next handshake, and
at burst and transaction granularity AW and AR at once and W at the next
burst boundary. The coupling of AW and W makes exceptions at every
granularity: while an AW waits downstream for its data, W stays open until
that AW's first beat has passed, so W beats still owed to earlier commands
pass after the stop (for example, four remaining beats of a burst whose AW
passed before the stop, when the next AW is already waiting downstream). The
stopping table below gives the exact rule for each channel, and a testbench
must predict stop points from it.

Terms
~~~~~

A request channel is *waiting* when its downstream VALID was high and not
accepted at the previous clock edge. The shell pairs passed AW commands with
passed W bursts in AW order (a burst is complete at its WLAST handshake).

=================  ==========================================================
Term               Meaning
=================  ==========================================================
W owed             a passed AW does not have its whole W burst yet
data ahead         the W burst of the next AW has started or completed
open write         W owed, data ahead, or a W burst started and not finished
outstanding write  AW handshake done, B handshake not done
outstanding read   AR handshake done, last R beat handshake not done
=================  ==========================================================

Stopping
~~~~~~~~

The granularity (``cfg_gran``, 3 acts as transaction) is latched when a stop
takes effect. While stopped, a request channel passes only in the cases below.
Everything else is withheld.

=======  ==================================================================
Channel  Passes while stopped when
=======  ==================================================================
AW       it is waiting, or a W beat is waiting whose own AW has not
         passed (no W is owed), or a step admits it, or (burst and
         transaction) data is ahead
W        it is waiting, or AW is waiting and its data has not started, or a
         step admits it, or (burst and transaction) W is owed or a burst is
         open
AR       it is waiting, or a step admits it
=======  ==================================================================

The coupling cases apply at every granularity, because a slave may wait for
both AWVALID and WVALID. At beat granularity this can let W beats owed to
earlier commands through after the stop while an AW is waiting.

===========  =============================================  ==========================================
Granularity  Settled when stopped, no step pending, and     A step admits
===========  =============================================  ==========================================
Beat         no request channel is waiting                  one W beat, or one AW with the first W
                                                            beat of its write, or one AR
Burst        as beat, and no open write                     one AW and its whole W burst, or one AR
Transaction  as burst, and nothing outstanding              as burst, and the step stays pending until
                                                            the port is settled
===========  =============================================  ==========================================

Steps
~~~~~

A step is taken only when the port was already stopped, no step is pending
and neither ``rc_stop`` nor ``rc_continue`` is high in the same cycle. A step
on a port that is not settled, or the first step after ``cfg_gran`` was
changed while stopped, is a closing step. It admits no new command and lets
only the open units finish (the rest of a W burst, the AW of data that went
ahead). It runs under the coarser of the old and new granularity, ends when
the port is settled at that granularity, and then the new granularity applies.
For example, a port stopped at beat granularity in the middle of a W burst
and switched to burst granularity passes the remaining beats of that burst on
the first step, and one command with its burst on the second.

A step on a settled port picks its unit in the first cycle (from the step
cycle on) in which an eligible channel has VALID raised upstream while
withheld. The write side and the read side take turns. After a step that
admitted a write the read side is tried first, after a read the write side,
and after a stop the write side. The turn changes when a step picks its unit,
whether or not the unit passes (for example a step ended by a functional reset
before its AW handshake counts as a write).

===========  ==========================================  ===========
Granularity  Write side, in order                        Read side
===========  ==========================================  ===========
Beat         a W beat whose own AW has passed, then an   AR
             AW if no W is owed (alone while data is
             ahead of its address)
Burst        AW                                          AR
Transaction  AW                                          AR
===========  ==========================================  ===========

At burst and transaction granularity a step opens only the AW, and its W burst
passes by the stopping table (W owed, or the AW waiting).

A step ends at the clock edge after the cycle in which its unit has passed and
the port is settled at the step's granularity.

Stopped and settled across the fabric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``stopped`` is local to a shell and is set in the first blocked cycle on
every enabled port at once. ``settled`` also needs the port's open units to
close, which may depend on other ports. A burst or a read inside the NoC at
the stop cycle can be held by a stopped target port, so an initiator port
can stay stopped but not settled until continue, and at transaction
granularity it never becomes quiescent while the targets are stopped. To
drain the initiators, software stops only the initiator ports
(``RC_PORT_EN`` = ``0x00FF``). Nothing in the block waits for ``settled``.

Status
~~~~~~

The shell's status is read in ``PORT_STATUS`` (bits 3:0 and 9:4) and, for all
ports at once, in ``RC_STOPPED``, ``RC_SETTLED``, ``RC_STEP_PENDING`` and
``RC_QUIESCENT``. It comes from flops and the command pulses of the current
cycle.

===================  ========================================================
Output               Value in a cycle
===================  ========================================================
stopped              high from the cycle ``rc_stop`` is high until the cycle
                     ``rc_continue`` is high without ``rc_stop`` (low in that
                     cycle)
step pending         high from the cycle an accepted ``rc_step`` is high
                     until the step ends, continue or a functional reset
settled              stopped, no step pending, and the settled condition of
                     the granularity in force
quiescent            nothing outstanding and no open write, stopped or not
wait bits            bits below, stopped or not
===================  ========================================================

===  ==========================================
Bit  Set while
===  ==========================================
0    AW is waiting
1    W is waiting
2    AR is waiting
3    a write is open
4    a write is outstanding
5    a read is outstanding
===  ==========================================

Commands and timing
~~~~~~~~~~~~~~~~~~~

===============================================  =================================================
Event in cycle c                                 Effect
===============================================  =================================================
``rc_stop``                                      first withheld handshake in cycle c
``rc_continue`` without ``rc_stop``              nothing withheld from cycle c, a pending step ends
``rc_stop`` with ``rc_continue`` or ``rc_step``  the stop is taken, the other pulses are ignored
``rc_continue`` with ``rc_step``                 continue, the step is ignored
``rc_step`` while running or a step is pending   ignored
``rc_step`` accepted                             first admitted handshake in cycle c+1 at the
                                                 earliest
``rc_stop`` while stopped                        no change
``dbg_en`` or ``cfg_stop_en`` low                nothing withheld from cycle c+1, stop and step
                                                 state cleared
``cfg_gran`` changed                             seen by a stop or step from cycle c+1
===============================================  =================================================

``dbg_en`` and ``cfg_stop_en`` are sampled at every clock edge, so a stop
is taken only if both were high in the previous cycle. The command pulses are
used in the cycle they are high, so their flops upstream take the debug reset
from ``dbg_rst_n_clk``, like the shell's own run-control flops.

Resets
~~~~~~

From the fall of ``fn_rst_n`` to the end of cycle L+1, VALID and READY are
low on both sides of all five channels (``fn_rst_n_gate``). The waiting flags
and all counters take ``fn_rst_n_clk`` on their reset pins, so they clear just
after edge 1 and count again from the handshakes of cycle L+2, the first
cycle with the channels open. The stop state and the latched granularity are
kept. Run control sees the reset on ``fn_rst_n_clk`` as well, so a step still
in progress at edge 2 ends there. A step that was closing open units still
takes the new granularity when it ends. A step command in cycles 1 to L+1 is
dropped without a change of granularity. A stopped port is still stopped
after the reset and withholds the first new command.

No flop of the shell samples the gate. Tracking and run control count a
handshake from the VALID and READY before the gate, so one that is offered
and accepted in cycle -1 is counted at edge 0 even when the gate closed
before the edge. For example, a beat step picks an AR, the slave raises
ARREADY in cycle -1 and the input falls in the same cycle. The shell counts
the read at edge 0, ``sh_wait`` shows it outstanding in cycle 0, and the
step ends at edge 1 if no other request is waiting. From cycle 1 the
counters read zero. Whether the slave took that AR does not matter, because
it is in the same reset.

The run-control flops take the debug reset from ``dbg_rst_n_clk``, never
asynchronously, so the block bits never change in mid-cycle. ``dbg_en`` too
changes only just after clock edges and is low from cycle 1, so a stop in
force stays in force through cycle 1 and every stopped port passes from
cycle 2, all in the same cycle. A downstream VALID raised before the reset
stays raised until its handshake.
GRAN is cleared just after edge 1 of a debug reset, like ``dbg_en``, so the
shell never samples it in mid-change. The shell leaves the reset with beat
granularity latched. Counters and waiting flags keep tracking through a
debug reset.

Counter limits
~~~~~~~~~~~~~~

A target port can carry every transaction of the eight initiators, so the
outstanding and pairing counters hold eight times ``NUM_OUTSTANDING`` (256 by
default, in 9 bits). A port must not have more outstanding reads, outstanding
writes, or W bursts ahead of or owed to their commands than that.

Command registers
~~~~~~~~~~~~~~~~~

Stop, continue and step are written to ``RC_CMD``. A step goes to the ports
set in ``RC_STEP_MASK`` that are stopped, and is ignored by a running port.
A step stays pending (``RC_STEP_PENDING``) until its unit has passed, and a
transaction step that needs a stopped port to complete stays pending until
that port moves. When requests meet in one cycle, from any sources, stop
beats continue and continue beats step, and the losing request is dropped.

Monitoring
----------

Each port has one monitor (``nd_port_monitor``). It watches the five channels
after the shell and follows every transaction from its command to its last
response in an outstanding table. It computes the address of every data beat
and compares commands and beats against the port's four filters. Tracking
belongs to the functional domain. It runs outside a functional reset,
whether debug is enabled or not and through a debug reset, so a response is
never matched to the wrong command after an enable or a debug reset. The
debug enables and the filter configuration only gate matching and the outputs.

Pipeline
~~~~~~~~

Every handshake goes through the same three stages, and every output leaves
from a register at the end of cycle 2. A match therefore reaches the event
unit in cycle 3 for every filter, channel and port, including write data that
arrived before its address.

===== ==================================================== ====================
Cycle Work                                                 Registered at the end
===== ==================================================== ====================
0     handshake on the port                                capture of all five
                                                           channels
1     table lookup, allocation and free, beat address,     lookup
      address ranges of the commands
2     filter compares, match flags, completion bundle      ``mon_match_count``,
                                                           completions, counts
===== ==================================================== ====================

``dbg_en`` and ``sec_dbg_en`` are sampled in the cycle of the handshake being
judged, which is the command, the data beat, or the AW for early write data.

Outstanding table
~~~~~~~~~~~~~~~~~

The table has ``NUM_OUTSTANDING + 6`` entries (38 by default) shared by reads
and writes. An AW or AR handshake takes a free entry, the AW from the lowest
free index and the AR from the highest, so both can allocate in one cycle.
When only one entry is free, the AW gets it. A tracked transaction holds its
entry from its command handshake until two cycles after its B or last R
handshake. A command handshake in cycle r+2 can reuse the entry of a
transaction that completed in cycle r.

The spare entries cover completions still in the pipeline, at most one read
and one write per cycle. An initiator that keeps exactly ``NUM_OUTSTANDING``
transactions open and issues a new command in the cycle after each B or last
R beat needs two of them, and one that reissues in the same cycle needs four.
With six, every command of such an initiator is tracked.

Responses are attributed by AXI4 ordering. An R beat belongs to the oldest
open read with its RID, a B to the oldest open write with its BID, and the W
beats belong to the writes in AW order. R beats of different IDs may
interleave. Each ID has a linked list of its reads and one of its writes, and
the writes still owed data form a third list in AW order, so a lookup reads
only the head of one list.

Beat addresses
~~~~~~~~~~~~~~

Beat addresses follow the AXI4 rules for INCR, WRAP and FIXED bursts. The
first beat of an INCR burst is at the start address even when it is not
aligned to the transfer size, and every later beat is at the aligned start
plus its index times the size. A narrow transfer steps by its own size. An
address condition is always tested against these beat addresses, never against
the byte lanes of a beat. For example, an INCR burst of two 8-byte beats at
``0x100`` has beats at ``0x100`` and ``0x108``, so a range of
``[0x101, 0x107]`` contains no beat.

Matching
~~~~~~~~

A beat matches filter f when the filter is enabled, ``dbg_en`` is high and
every enabled condition holds for the beat's address and data and for its
transaction's ID, direction and AxPROT. The data compare takes all 64 bits of the beat under
FLT_MASK, whatever WSTRB says. A secure transaction (AxPROT[1] low)
never matches a filter with ``ADDR_EN`` or ``DATA_EN`` set while
``sec_dbg_en`` is low.

A transaction matches each filter at most once, at the earliest handshake
where the match is known:

* a filter without ``DATA_EN`` is decided at the command, and it matches when
  at least one beat of the burst is in the address range (or always, without
  ``ADDR_EN``);
* a filter with ``DATA_EN`` matches at the first matching data beat;
* for write beats that arrived before their AW, it matches at the AW
  handshake when any of those beats matches.

``mon_match_count`` gives, per filter, the number of new matches registered
in that cycle (0 to 4: AW, AR, one W beat and one R beat). Two matching beats
of one burst in consecutive cycles count once, because the match flags of an
entry are read and written in the compare stage only.

Write data ahead of its address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A W beat is early when the AW of its burst has not had its handshake in an
earlier cycle or the same cycle. An early beat keeps only its four data
compare results (not the data) in a 256-beat circular buffer
(``WAHEAD_BEATS``), and each early burst keeps its first data beat in one of
four burst slots. Up to four early bursts fit, with 256 beats between them,
for example one burst of 256 beats or four bursts of 64.

A new early burst is stored when a slot is free and fewer than 256 beats are
held. Each later beat of that burst is stored while fewer than 256 beats are
held, and otherwise the burst is marked dropped. A burst that finds no slot is
dropped whole. The AW of a dropped burst is untracked. An AW frees its burst's
slot at its handshake, and the beats of that burst can be reused by W beats
from the following cycle on. A burst that is dropped after some of its beats
were stored keeps those beats and its slot until its AW frees them.

A smaller buffer (``WAHEAD_BEATS`` a power of two from 16 to 128) follows the
same rules with its own size in place of 256, so an early burst longer than
the buffer is dropped and its AW is untracked.

When the AW arrives, all its early beats are judged in the AW's own compare
stage. Per filter, the beats whose address is in range form one index
interval, or two for a WRAP burst, and the filter matches when a beat inside
an interval passed its data compare. The rest of the burst, if any, follows
as ordinary beats.

Overflow
~~~~~~~~

A command that finds no free entry, or whose early burst was dropped, is
untracked. It is counted in ``PORT_UNTRACKED`` (saturating, debug domain,
counted whatever ``dbg_en``). It still matches filters without ``DATA_EN``,
because those are decided at the command, and it adds to
``mon_untracked_lost`` when one of those filters has ``TRACE_EN`` set.

Untracked commands keep their place in the response and W order. Each new
entry stores how many untracked commands of the same ID are directly ahead of
it, and the responses of those are taken first. A per-ID count holds only the
untracked commands younger than the last tracked one. The W order keeps the
same kind of count for untracked AWs, so their W beats are skipped. Tracking
resumes with the first command that finds a free entry, and no port has to
become quiescent for that. The counts are 10 bits wide, well above the 256
transactions a target port can have open.

Completions
~~~~~~~~~~~

Every B handshake and every last R handshake gives exactly one completion on
``mon_cplw`` or ``mon_cplr``, registered at the end of cycle 2 after the last
beat's compare. At most one write and one read complete per cycle. A
completion is output only when ``dbg_en`` was high at its handshake.

=========== ==================================================================
Field       Value
=========== ==================================================================
TRACKED     1 for a tracked transaction
WRITE       1 on ``mon_cplw``
SECURE      AxPROT[1] low
DATA_VALID  1 for every tracked transaction
MATCH       filters the transaction matched, including its last beat
ID          BID or RID
LEN, SIZE,  command fields
BURST, PROT
RESP        BRESP, or RRESP of the last read beat
ADDR        AxADDR
DATA        first data beat
ISSUE       ``ts_time`` at the command handshake
DONE        ``ts_time`` at the B or last R handshake
=========== ==================================================================

An untracked completion has TRACKED low and only WRITE, ID and RESP set. A
response with no open command of its ID is also reported as untracked.

Functional reset
~~~~~~~~~~~~~~~~

The monitor's tracking (input stage, pipeline, outstanding table and
early-write buffer) takes ``fn_rst_n_clk`` on its reset pins, so it is
cleared just after edge 1. The shells close the channels at the fall, and a
handshake that was still registered at edge 0 is flushed before it reaches
the outputs, so it counts neither as a match nor as a loss. Handshakes up to
cycle -2 leave as usual, the last of them in cycle 1. Tracking starts again
with the handshakes of cycle L+2, the first cycle in which the channels are
open.

Open transactions end without a completion. The monitor keeps a debug-domain
count of open, tracked transactions that have matched a filter with
``TRACE_EN`` set. A match counts once it has left the compare stage, and a
transaction stops counting once its completion has. The count is taken at
edge 2, the first edge after the clear, and a nonzero count is reported once
on ``mon_fnrst_lost_valid`` and ``mon_fnrst_lost_count`` in cycle 2. Nothing
leaves the pipeline after cycle 1, so every traced transaction that was open
is either a completion in cycles 0 and 1 or part of this count, never both.
The count is held at zero through edge L+3 and counts again from edge L+4,
before the first match of cycle L+2 reaches it.

For example, with L = 4 a traced read whose last R beat is taken in cycle -2
completes in cycle 1 and is not counted, a traced write still waiting for its
B is counted in cycle 2, and the next command is tracked if its handshake is
in cycle 6 or later. When the clocked net acts one edge late, the tracking is
cleared just after edge 2, a handshake still taken at edge 0 leaves in cycle
2, and the count is reported in cycle 3.

Debug reset
~~~~~~~~~~~

Tracking runs through a debug reset, but the time base restarts at 0 (see
"Time"). A command whose handshake came in cycle 0 or earlier has an ISSUE
time from the old time base, and its filter matches were made against
filters that the reset has cleared. A command taken in cycles 1 to L+1 has
ISSUE 0 while the time base is held, so DONE minus ISSUE would be short by
up to L+1 cycles. The first command with a true ISSUE time in the new time
base is taken in cycle L+2 (time 0, and 1 in cycle L+3). Each table entry
therefore carries a flag that says its command came in cycle L+2 or later
(it is new). The flag is cleared in every entry at the first edge at which
the monitor samples the debug reset on ``dbg_rst_n_clk`` (edge 2). A command
is allocated two edges after its handshake, and an entry allocated at edges
2 to L+3 gets the flag low, one allocated from edge L+4 gets it high. So a
command whose handshake is in cycle L+1 or earlier is old and one in cycle
L+2 or later is new. When the clocked net acts one edge late, the flags are
cleared at edge 3 with the time base, and the boundary stays at cycle L+2,
because the release is not late.

The flag is read in the compare stage, where the entry is still held. A
beat or response whose handshake is in cycle 0 reaches that stage in cycle
2, so it already sees the flag of an old entry cleared. A command allocated
at edges 2 to L+3 is compared as usual, but it never enters the count of
open traced transactions.

A transaction whose entry is old:

* still takes its W beats and its responses, frees its entry and keeps the
  response order, exactly as before;
* makes no match with any of its beats after the reset (its stored match
  flags are not reported again), so it adds nothing to the match counters
  and fires no trigger;
* completes as untracked: its completion has TRACKED low and only WRITE, ID
  and RESP set. So it enters no latency statistic, no histogram bin, no
  signature and no trace record, and it is not counted as a lost record;
* is not part of the debug-domain count of open traced transactions, so a
  later functional reset does not count it as lost;
* still counts in the busy count with each data beat, which the event unit
  takes from ``mon_beat`` and not from the table.

An untracked command (no entry) open across a debug reset completes as
untracked, as it always does. A transaction whose command came in cycle
L+2 or later is tracked as usual, and its latency is DONE minus an ISSUE
time from the new time base. Debug can be enabled again from cycle L+8 at
the earliest (the first APB write after the release), so every transaction
taken in the reset's window has had its commands compared with debug off.
The flag lives in the functional domain (``fn_rst_n_clk``), and the flop
that detects the first edge of the reset is cleared by a functional reset,
so a functional reset released inside a long debug reset clears no flag
(every entry allocated there is old anyway, since ``dbg_rst_n_clk`` is
low).

Idle
~~~~

``mon_idle`` is high when no tracked or untracked transaction is open, no
early write data waits for its AW, no handshake is in cycles 1 or 2, and no
completion or beat event is on the outputs. An entry counts as open until it
can be reused.


Event unit
----------

Each port has an event unit next to its monitor. It counts filter matches and fires the filter
actions, counts total and busy cycles, keeps read and write latency statistics with histograms,
and folds every matched completion into a CRC-32 signature. The unit is a register bus target at
port block offset 0x100 to 0x1FF. Every value belongs to the debug domain, so a functional reset
leaves it unchanged, and the unit has no functional reset input.

Match counters and triggers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each filter has a 32-bit match counter. While ``dbg_en`` is high the counter adds the monitor's
match count for that filter (0 to 4 per cycle) and stops at 0xFFFFFFFF. A filter fires when its
counter goes from below THRESH to THRESH or above in one cycle. A THRESH of 0 never fires. The
counter only grows, so with THRESH unchanged a filter fires at most once between clears.

The monitor presents match counts in cycle 3 of the stop pipeline. The unit compares and
registers in that cycle, so ``ev_trig_stop``, ``ev_trig_halt``, ``ev_trig_irq`` and
``ev_trig_trace`` are high in the cycle after the crossing (cycle 4), with the same latency for
every filter. Each output is the OR over the filters that fired of the matching ACTION bit. Two filters
that fire in one cycle both set their TRIG_STATUS bit and both drive their actions in the same
cycle.

Beside the trigger flops the unit registers one sequencer event per filter at the end of cycle 3.
It is set when the monitor presents a nonzero match count for the filter while ``dbg_en`` is
high and the filter's EN bit is set, whatever the counter, THRESH and ACTION are (see "Trigger
sequencer").

Cycle counts
~~~~~~~~~~~~

The total cycle count adds one in every cycle with ``dbg_en`` high. The busy count adds one in
every cycle in which ``mon_beat`` presents a W or R data beat handshake, when ``dbg_en`` was
high both in the handshake cycle and in the cycle in which ``mon_beat`` presents it. Both are 48 bits wide and
saturate.

Latency statistics
~~~~~~~~~~~~~~~~~~

A tracked completion presented while ``dbg_en`` is high has the latency DONE minus ISSUE in
cycles, saturated to 32 bits. Read completions update the read set and write completions the
write set. Each set has a minimum, a maximum, a 48-bit sum and a 32-bit count, and a 16-bin
histogram of 32-bit bins. Sum, count and bins saturate. With a count of zero the minimum reads
0xFFFFFFFF and the maximum reads 0.

The bin of a latency L is 0 when L is below HIST_BASE, otherwise
min(15, (L - HIST_BASE) >> HIST_SHIFT). For example, with HIST_BASE 100 and HIST_SHIFT 3 a
latency of 99 goes to bin 0, 100 to 107 to bin 0, 108 to bin 1, and 220 or more to bin 15.

When PORT_HIST enables the statistics filter, only completions whose MATCH bit selected by the
filter select field is set are counted. The filter select applies to the latency statistics only,
never to the CRC or the cycle counts.

CRC signature
~~~~~~~~~~~~~

The signature covers every tracked completion presented while ``dbg_en`` is high that matched at
least one filter. Each one adds 16 bytes, and when a write and a read complete in the same cycle
the write's bytes come first. The CRC register reads exactly what zlib's ``crc32`` returns for
all these bytes since the last clear (0 when there are none).

.. list-table:: CRC bytes of one completion
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 3
     - AxADDR, little-endian, zero for a secure transaction without secure debug
   * - 4
     - ID (bits 7:6 zero)
   * - 5
     - AxLEN
   * - 6
     - RESP[1:0] in bits 7:6, WRITE in bit 5, BURST[1:0] in bits 4:3, SIZE[2:0] in bits 2:0
   * - 7
     - MATCH[3:0] in bits 3:0, bits 7:4 zero
   * - 8 to 15
     - first data beat, little-endian, zero when DATA_VALID is low or for a secure transaction
       without secure debug

Secure debug is sampled in the cycle the completion is presented. As an example, a read of
address 0x8000_1000, ID 5, AxLEN 3, SIZE 3, INCR, OKAY, matching filter 0, with first beat
0x1122_3344_5566_7788 gives the bytes ``00 10 00 80 05 03 0b 01 88 77 66 55 44 33 22 11``.

Snapshot and clear
~~~~~~~~~~~~~~~~~~

Writing 1 to EV_CTRL.SNAPSHOT copies every wide value (cycle and busy counts, both latency sets
with their histograms, and the CRC) into a snapshot, and those registers always read the
snapshot. Match counters and TRIG_STATUS always read live. Writing 1 to EV_CTRL.CLEAR clears the
match counters, the cycle counts, the latency statistics, the histograms, the CRC and
TRIG_STATUS. The snapshot itself is not cleared. Both bits need byte strobe 0.

A write requested in cycle 0 of the register bus acts on the inputs of cycle 1. The snapshot
holds exactly the inputs of cycle 0 and earlier, for every value. A clear discards everything up
to and including cycle 1, so an increment that falls in the clear's own cycle is lost (the clear
wins), and counting resumes with the inputs of cycle 2. A write with both bits set takes the
snapshot before the clear. Internally the latency statistics and the CRC are pipelined by one or
two cycles, and the snapshot and clear are delayed by the same amount, so the cut is the same for
every value. A read requested three or more cycles after the SNAPSHOT write (the earliest the
register bus allows) sees the complete snapshot.

Trigger sequencer
-----------------

A filter trigger fires on one condition at one port. The trigger sequencer fires on an order of
events across ports and time, for example a DMA write into a region, then a cluster read of the
same region within 1,000 cycles, then a stop. It sits in the stop network and steps through up
to four stages, 0 to ``SEQ_CTRL.LAST``. Each stage waits for its events, and when it completes
it fires its own actions (stop, halt, interrupt, trace trigger) and hands over to the next
stage. The last stage normally carries the stop. After the last stage the sequencer is done and
fires nothing until software arms it again.

Event lines
~~~~~~~~~~~

The sequencer watches 69 event lines.

.. list-table::
   :header-rows: 1

   * - Line
     - Present in cycle n when
   * - 4p + f (0 to 63)
     - the monitor of port p presents a nonzero match count for filter f in cycle n-1, while
       ``dbg_en`` is high and the filter's EN bit (active set) is set
   * - 64 + k (64 to 67)
     - halt_in[k] has a rising edge after its synchronizer, in the same cycle in which that
       edge reaches the stop network's merge
   * - 68
     - dbg_req has a rising edge, as for halt_in

A port line is the event unit's own flop, set at the end of cycle 3 of the stop pipeline beside
the trigger flops, so a match whose handshake is in cycle 0 is present in cycle 4, the merge
cycle. The line does not depend on the filter's match counter, its THRESH or its ACTION, so a
saturated or freshly cleared counter still gives events, and a filter with THRESH 0 can serve
the sequencer alone. The halt and pin lines are present whether or not their RC_SRC_EN bits are
set. Lines of ports and clusters that the block does not have (``NUM_PORTS`` below 16,
``NUM_CLUSTERS`` below 4) are never present, and the pin is line 68 whatever ``NUM_CLUSTERS`` is.
The sequencer supports ``NUM_CLUSTERS`` up to 4.
Only whether a line is present counts, never how many matches it stands for.

Stages
~~~~~~

Each stage s has an event mask over the 69 lines, a 16-bit COUNT, a 32-bit TIMEOUT, a RESTART
bit and an action mask. A stage is current from the cycle after it was entered. In a cycle in
which the stage is current, the sequencer counts, and at least one line of the stage's mask is
present, the stage has an event. The stage completes in the cycle of its COUNT-th event (a COUNT
of 0 acts as 1). Several lines in one cycle make one event.

In a cycle in which a stage completes, its actions join the merge of the stop network in that
same cycle, and the next stage is current from the next cycle with its count and timer at zero.
When the last stage completes, the sequencer is done: DONE is set, SEQ_DONE_TIME takes the global
time of the cycle two after the completion and RC_IRQ_STATUS[2] is set, all at the end of that
cycle.

A timeout applies to every stage except stage 0. The timer of a current stage advances in every
timed cycle, a cycle in which the sequencer counts and the network is not stopped (see "Stopped
cycles"). If the stage is still current and has not completed or restarted at the end of the
TIMEOUT-th timed cycle after it was last entered, the sequencer goes back to stage 0, which is
current from the next cycle. A TIMEOUT of 0 means no timeout. TIMEOUT of stage 0 is ignored.

With RESTART set on a stage s of 1 or more, an event of stage s-1's mask while stage s is
current enters stage s again: its count and timer go back to zero as if it had just been
entered, and no action fires. RESTART of stage 0 is ignored. This expresses "B within T of the
last A". For example, stage 0 selects the DMA's write filter with COUNT 1 and no action, and
stage 1 selects the cluster's read filter with COUNT 1, TIMEOUT 1,000, RESTART and the stop
action. Writes at cycles 0, 200, 400, 600 and 800 and a read at 1,100 stop the fabric, because
the write at 800 restarted stage 1. Without RESTART, stage 1 times out 1,000 counted cycles
after the write at 0, the sequencer is back at stage 0 when the read comes, and nothing fires.

Rules for one cycle
~~~~~~~~~~~~~~~~~~~

The sequencer changes its stage at most once per cycle. Only the stage that is current in a
cycle can use that cycle's lines, so the events of two stages in one cycle complete at most one
stage, and the next stage sees its own lines from the following cycle on. In a cycle in which
the current stage s meets more than one of the following, the first one in the list happens and
the others do not:

1. completion (an event that reaches COUNT): actions fire, next stage or done;
2. restart (RESTART set and an event of stage s-1's mask): stage s entered again;
3. timeout (the TIMEOUT-th timed cycle): back to stage 0;
4. an event below COUNT: the count adds one.

So an event that is in both masks of a restarting stage restarts it unless it completes it.
The cycle of a return to stage 0 by timeout counts toward no stage, so a stage-0 event in that
cycle is lost. A stage-0 event in the cycle after the return counts normally.

Stopped cycles
~~~~~~~~~~~~~~

No fabric time passes while the network is stopped, so the timer stands still. For the timer the
network is stopped from the cycle after the merge cycle of a stop that stops a running network
up to and including the merge cycle of the continue that releases it (RC_STATUS.STOPPED). In
these cycles events still count and stages still complete, restart and fire. A stop of the
sequencer's own, or any other stop, changes nothing else in the sequencer.

The timer looks only at the network's stopped state, not at which ports the stop reached. A stop
scoped by RC_PORT_EN (one port stopped alone for a commit, or the initiators only) and the steps
taken while stopped therefore freeze the timer too, although the other ports run on. For
example, stage 1 with TIMEOUT 1,000 is entered in cycle 4, software stops port 3 alone from
cycle 98 to 4,996 to force a commit, and a read on port 0 at cycle 4,000 still completes stage 1
although 4,000 fabric cycles have passed. Software that relies on a timeout should not scope
RC_PORT_EN while such a stage is current.

Control and status
~~~~~~~~~~~~~~~~~~

``SEQ_CTRL`` holds EN, the write-one ARM bit and LAST. The sequencer counts in a cycle when EN is
set, ``dbg_en`` is high, DONE is clear and the cycle is not the arming cycle described below.

Arming happens at a write that sets EN while it was clear, and at a write of ARM = 1 that leaves
EN set. If the register bus carries the write in cycle w, cycle w+1 is the arming cycle: the
sequencer counts nothing in it, and at its end the stage goes to 0, the count and timer to zero
and DONE clears. Stage 0 is current and counting from cycle w+2. ARM with EN ending clear does
nothing. Arming while a sequence is running starts it again, and arming while done starts a new
sequence. Arming acts whatever ``dbg_en`` is. SEQ_DONE_TIME keeps its value until the next
last-stage completion, so it reads consistently in two accesses once DONE is set.

A write that clears EN in bus cycle w stops counting from cycle w+1. The stage, count, DONE and
SEQ_DONE_TIME keep their values, so software reads where the sequence was. No action fires while
EN is clear. LAST can then be written below the kept stage, and STAGE reads the kept stage until
the next enable arms the sequencer (once DONE is set, STAGE reads LAST as it is now). TIMEOUT and RESTART of stage 0 are stored and read back, but
have no effect.

While ``dbg_en`` is low the sequencer counts nothing and fires nothing. If EN is set, it also goes
back to stage 0 with count and timer at zero at the end of every such cycle. DONE stays as it is,
so a sequence that was done stays done, and one that was not starts again from stage 0 when
``dbg_en`` returns. With EN clear nothing changes, so the status of a disabled sequencer is kept.

``SEQ_STATUS`` shows the current stage, the current count and DONE. The count reads the events
counted so far in the current stage (0 to COUNT-1). Once done, STAGE reads LAST and the count
reads 0. SEQ_DONE_TIME is the global time of the cycle two after the completion, which is the
time at which a stop fired by that completion blocks the shells, and equals RC_STOP_TIME when
that completion stops a running network.

Only the last stage leaves a record of its own. An earlier stage that fired its interrupt and
was then left by a timeout shows nothing in SEQ_STATUS, and a last stage that completes in the
bus cycle of an ARM write leaves DONE clear after the arming cycle. To see where a sequence
stands, software clears EN and reads SEQ_STATUS before it arms again.

Writes while enabled
~~~~~~~~~~~~~~~~~~~~

The stage registers and LAST can be written only while EN is clear. While EN is set, a write to
any offset from 0x540 to 0x5BF, and a write to ``SEQ_CTRL`` whose LAST field (after its byte
strobes) differs from the current LAST, is refused: it completes with ``pslverr`` (or the error
status of a TAP access) and changes nothing, not even EN or ARM in the same word. So the running
sequence always matches what software reads back. A write to ``SEQ_CTRL`` that leaves LAST as it
is acts on EN and ARM normally, so software can disable, re-arm or enable by a read-modify-write
or by writing the current LAST. Whether a write is refused depends only on EN in the cycle the
register bus carries it, so a write in the cycle of a stage change, or of a completion, is
treated like any other. Reads are never refused. A write that sets EN while it was clear may
also change LAST and is taken whole.

Actions and the stop network
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completing stage drives its actions into the merge cycle, the same cycle in which the filter
triggers of its events arrive, so every action has the timing of a filter trigger of the event
that completed the stage:

* Stop: a stop source of the merge. Every enabled shell withholds from cycle 6 of the handshake
  whose match completed the stage, in the same cycle on all ports. RC_STOP_SRC[22] shows the
  sequencer, and is set only when the completing stage's stop action fired, as the port bits show
  only stop actions. A halt or pin edge that completes a stage stops at the same time as the
  edge's own stop would.
* Halt: as a filter trigger with the halt action (RC_HALT_CTRL.HALT_ON_TRIG).
* Interrupt: sets RC_IRQ_STATUS[0], as a filter trigger with the interrupt action.
* Trace trigger: the trace_trigger pulse in cycle 5, and RC_STATUS[4].

The sequencer's actions do not depend on RC_SRC_EN, because the sequencer has its own enable.
They meet the other sources under the merge rules of the run-control registers:

.. list-table::
   :header-rows: 1

   * - Same merge cycle
     - Outcome
   * - sequenced stop and a filter trigger stop
     - one stop, RC_STOP_SRC shows both the port bits and bit 22
   * - sequenced stop and a halt or pin stop
     - one stop, RC_STOP_SRC shows both
   * - sequenced stop and a continue or step command
     - the stop is taken, the command is dropped
   * - sequenced stop while the network is already stopped
     - delivered to the enabled shells again, RC_STOP_SRC, RC_STOP_TIME and RC_IRQ_STATUS[1]
       unchanged; the sequencer's status and RC_IRQ_STATUS[2] (when it was the last stage)
       still record it
   * - sequenced halt, interrupt or trace with the same action of a filter trigger
     - one action

A sequenced stop reaches only the ports that RC_PORT_EN enables, like every stop. While software
has stopped one port alone to force a commit (RC_PORT_EN set to that port), a sequence that
completes in that window stops that port alone, and because the network already counts as
stopped, RC_STOP_SRC, RC_STOP_TIME and RC_IRQ_STATUS[1] do not change. Only DONE, SEQ_DONE_TIME
and RC_IRQ_STATUS[2] record it. Software that uses the sequencer should not scope RC_PORT_EN
while a sequence can complete.

Resets
~~~~~~

A functional reset leaves the sequencer unchanged, including its stage, count, timer and DONE.
The monitors present no match during it, so a sequence armed before a functional reset goes on
with the first transactions after it. The debug reset clears every sequencer register and state
at edges 2 to L+2 on the clocked net, like the merge flops of the stop network, and ``dbg_en`` is
low from cycle 1, so the sequencer counts nothing from cycle 1 of a debug reset. After the reset
EN is clear and every stage register reads 0.

Trace records
-------------

The encoder of a port builds one record for every tracked transaction that
matched a trace-enabled filter, at its completion (the B handshake or the
last R beat). Records of one port leave in completion order, and a write
completing in the same cycle as a read goes first. A record is one to four
64-bit words, word 0 first.

Header word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - TYPE
     - 0 pad, 1 compact, 2 full, 3 loss
   * - 7:4
     - PORT
     - source port
   * - 9:8
     - NWORDS
     - number of words minus one
   * - 10
     - SECURE
     - the record carries the address or data of a secure transaction
   * - 11
     - WRITE
     - transaction records: 1 for a write
   * - 12
     - DATA
     - transaction records: the last word is the first data beat
   * - 13
     - REDACTED
     - transaction records: secure transaction without secure debug, no
       address and no data
   * - 15:14
     - RESP
     - transaction records: BRESP, or the RRESP of the last beat
   * - 23:16
     - LEN
     - transaction records: AxLEN
   * - 26:24
     - SIZE
     - transaction records: AxSIZE
   * - 28:27
     - BURST
     - transaction records: AxBURST
   * - 34:29
     - ID
     - transaction records: AxID
   * - 63:35
     - TAIL
     - compact: time delta; full and loss: loss count

Record types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Words
     - Word 1
     - Word 2
     - Last word
   * - Compact
     - 2 or 3
     - bits 31:0 address delta, bits 63:32 latency
     - first data beat if DATA
     - 
   * - Full
     - 3 or 4
     - bits 47:0 completion time
     - bits 31:0 AxADDR, bits 63:32 latency
     - first data beat if DATA
   * - Loss
     - 2
     - bits 47:0 time of emission
     - 
     - 
   * - Pad
     - 1
     - 
     - 
     - the whole word is zero

The time delta is the completion time minus the port's time base. The
address delta is AxADDR minus the port's address base, modulo 2^32. The
latency is the completion time minus the command's handshake time,
saturating at 2^32 - 1. In a redacted record the address and the address delta
are zero, and a data word, if the port adds one, is zero too.

Blocks
~~~~~~

The sink writes the stream in blocks of 64 words. No record crosses a block
boundary: when the next record does not fit in the rest of a block, the
sink fills the rest with pad words. A decoder can start at any block
boundary. It skips records until it has seen a full record of a port, then
decodes that port's compact records from there. The sink asks every
encoder for a full record each time a quarter of the buffer or ring has
been written, so every port that is still active has a full record in
every quarter.

Trace encoder
-------------

Each port has a trace encoder between its monitor and the funnel. It turns every completion of a
traced transaction into one record, or counts it as lost. A completion is traced when it is
tracked, ``dbg_en`` is high in the cycle it is presented, and it matched at least one filter with
TRACE_EN set. Record layouts are given in the trace record section.

Completion queue
~~~~~~~~~~~~~~~~

Traced completions enter a four-entry queue, the write before the read when both arrive in one
cycle. Every cycle the oldest entry is turned into a record and leaves the queue, whether its
record enters the funnel or not, so a completion waits at most four cycles. A completion that
finds the queue full is lost. Its loss is counted when the entry in front of it leaves, so the
loss is reported at its place in completion order.

The queue belongs to the functional domain, but the encoder sees the functional reset only
through one flop that samples ``fn_rst_n_clk``. The queue therefore runs on in cycles 0 and 1,
where the monitor presents its last completions, and it is flushed in cycles 2 to L+2. In those
cycles nothing enters and no record is built, and the entries still in the queue in cycle 2 and
every traced completion presented in cycles 2 to L+2 count as lost records. The queue takes
completions again from cycle L+3. For example, a completion presented in cycle 0 to an empty queue
is built in cycle 1 and can still enter the funnel, while one presented in cycle 1 is in the queue
in cycle 2 and is lost. Losses reported by the monitor are counted in every cycle, flush or not.

Entering the funnel
~~~~~~~~~~~~~~~~~~~

A record enters whole or not at all. The encoder compares the record's length with ``fn_free``
less the length of the record it is pushing in the same cycle, if any. The funnel must report in
``fn_free`` every record pushed before the current cycle, and may under-report. A record that
does not fit is dropped and counted. The time and address bases change only when a record
enters.

Full and compact records
~~~~~~~~~~~~~~~~~~~~~~~~

A transaction record is full when any of the following holds, and compact otherwise:

* it is the first record after debug enable;
* 255 compact records have entered since the last full one;
* a record of this port was lost (here, in the funnel, as an untracked command or through a
  functional reset) since the last full record entered;
* ``fn_drop`` is nonzero in the cycle the record is built;
* a sink sync request, or a fall of secure debug, has arrived since the last full record entered
  (a request in the cycle the record is built counts);
* its time delta does not fit 29 bits (a DONE earlier than the time base also counts as not
  fitting);
* it carries an address (it is not redacted) and the address base is not known to a decoder,
  that is, no non-redacted full record has entered since the last enable, loss or sink sync
  request (a decoder that starts at the block of a sync answer knows no earlier base, so when
  that answer is redacted the next record with an address is full as well);
* it carries a non-secure address and the address base is the address of a secure transaction.

The last two rules keep compact deltas decodable and keep a secure address from leaking into a
non-secure record as a difference. With no losses, no sync requests and no secure traffic, the
first record is full and then every 256th.

The time base is the time field of the last record that entered (DONE for transaction records,
the emission time for loss records). The address base is AxADDR of the last non-redacted
transaction record that entered, and it is 0 after debug enable.

Secure transactions
~~~~~~~~~~~~~~~~~~~

A secure transaction is redacted when secure debug was low in the cycle its completion was
presented or is low in the cycle its record is built. A redacted record has REDACTED set, a zero
address field and, when it carries a data word, a zero data word. It does not change the address
base. A record that carries the address or data of a secure transaction has SECURE set in its
header and on ``enc_rec_secure``. Such a record is pushed only when secure debug was high in the
cycle it was built.

Losses
~~~~~~

After any loss every later record is full, so each one either enters carrying the loss count in
its TAIL or is dropped and counted in turn. The loss count includes records lost here, untracked
commands and functional-reset losses from the monitor, and records dropped in the funnel
(``fn_drop``). It saturates at 2\ :sup:`29` - 1 in the TAIL field. A record that the funnel drops
gives back the loss count it carried, which the encoder adds to its pending count again
(``fn_drop_loss``). Once every record of a port has reached the sink, the TAIL counts of its full
and loss records therefore add up to FN_LOSS of the port, as long as neither saturates.

A pending count normally rides on the next transaction record of the port, which is full. The
encoder sends it in a standalone loss record (2 words) only when the source is idle. It builds one
in the first cycle in which all of these hold:

* a count is pending;
* no traced completion has been queued or presented in the 16 cycles before;
* its queue is empty;
* ``fn_free`` reads 16 (``ND_FIFO_WORDS``, the source's funnel FIFO is empty) and no record is on
  ``enc_rec_valid``.

So while any record of the source waits, here or in its funnel FIFO, the count waits for the next
transaction record, and a saturated source delivers only transaction records. A loss record never
takes a turn of the arbitration from a busy source. The loss record's time is the time of the
cycle in which the encoder builds it, one cycle before ``enc_rec_valid``.

A count that is still pending when the source goes idle is therefore reported once the FIFO has
drained. If the last traced completion of the source is presented or queued in cycle *c*, and the
FIFO reads empty from cycle *e* on, the loss record is built in cycle max(*c* + 17, *e*). The FIFO
holds at most eight records, and with every source busy each of them leaves within one round of the
arbitration (below), which sends at most 4 words for each unit of weight. The drain therefore takes
at most 32 × (sum of the weights) words of the sink. For example, with 16 busy sources at equal
weights that is 512 words: 512 cycles in buffer mode, about 2,048 cycles in memory mode at the
default 25 % share, and 2,048 ``trc_clk`` cycles in stream mode at W = 16 (32,768 at W = 1). The
bound runs at the sink's rate, so while the sink takes no words (after a trigger's post-trigger
count, stopped on full, with the memory port stalled or ``trc_clk`` stopped) the count waits, and
the record follows within the bound once the sink moves again. FN_LOSS counts every loss when it
happens, whatever the record does.

A debug reset clears a pending count together with FN_LOSS. A functional reset keeps it, and adds
the losses of the flushed queue and of the monitor's ended transactions to it.

``enc_loss_inc`` reports the records lost at this encoder (queue overflow, dropped for space,
queue flush, untracked and functional-reset losses) to the funnel's per-source counter, at most
15 per cycle, one cycle late and spread over later cycles when more arrive at once. It does not
include ``fn_drop``, which the funnel counts itself. Every traced completion becomes exactly one
record or one count in ``enc_loss_inc``.

Funnel interface timing
~~~~~~~~~~~~~~~~~~~~~~~

``fn_free`` in a cycle must account for every record pushed before that cycle, and it may
under-report. ``fn_drop`` reports records the funnel dropped, in the cycle of the drop or one
cycle later. ``fn_drop_loss`` is the sum of the TAIL counts that the full and loss records dropped
in cycle *c* carried, saturated at 2\ :sup:`29` - 1, and is presented in cycle *c* + 2 only. The
encoder registers it and adds it to the pending count in cycle *c* + 3 like a loss of that cycle,
so it rides on a record built from cycle *c* + 4 on. The record the encoder builds in a cycle with ``fn_drop`` nonzero is full, and so is
the first record built after ``sec_dbg_en`` falls. A flush on that fall must therefore happen by
the end of the first cycle with ``sec_dbg_en`` low and must include a record pushed in that cycle.
Then no compact record ever refers to a record the funnel dropped.

``ev_idle`` is low while a completion or a nonzero match count is on the event unit's inputs and
for the two cycles after a completion that updates a latency statistic or the CRC.

``enc_idle`` is high when the queue is empty, no record is on the funnel port and no completion is
on the inputs.

Trace funnel
------------

The funnel collects records from the 16 encoders and hands them to the sink
one 64-bit word per cycle. Every source has its own FIFO of 16 words
(``ND_FIFO_WORDS``). A record enters whole in the cycle its encoder raises
``enc_rec_valid``, and it leaves whole: the funnel never interleaves the words
of two records, and it never pauses inside a record of its own accord. Only the
sink can hold it there, while it writes block-end pads (see Framing).

``fn_free`` gives each encoder the free words of its FIFO at the start of the
cycle. It comes from a flop and only underestimates the space, so a record
pushed with ``enc_rec_nwords_m1 + 1 <= fn_free`` always fits. A record that
does not fit anyway is dropped and counted like any other funnel drop.

Arbitration
~~~~~~~~~~~

The funnel serves records in rounds of interleaved deficit round-robin, with
the cost counted in records. In pass *r* of a round every source that has a
whole record waiting and a weight of at least *r* sends one record, in source
order. The round ends after the pass of the largest weight among the waiting
sources. A source that has nothing waiting at its turn loses that turn.

For example, with weights 1, 3 and 2 on sources 0, 1 and 2, and all of them
busy, a round sends 0, 1, 2, 1, 2, 1 and then starts again.

The grant for the next record is computed while the current record streams,
so records leave back to back with no idle cycle, also between two one-word
records. A record pushed in cycle *t* can be on ``fn_data`` in cycle *t* + 3
at the earliest.

Fairness
~~~~~~~~

The fairness target counts every record the funnel delivers, loss records
included. In every 8,192-cycle window with every source busy, each source's
share of those records must be within 5% relative of its weight share.

With every source busy, a source receives its weight share of the records
delivered in any window up to its weight plus two records. The target
therefore holds when a source expects at least 20 × (weight + 2) records in
the window. With 16 busy sources, weights from 1 to 4 and the sink taking
one word per cycle, records of 3 and 4 words (the usual mix of full and
compact records with data) leave a weight-1 source about 55 records per
window, below its floor of 60. There the bound alone does not guarantee 5%,
and the margin rests on the measured share (see the fairness tests in the
verification plan).

No arbiter can meet the 5% target for a source that expects fewer than about
10 records per window, because a count is a whole number and the rounding
alone then reaches 5%. Extreme weights (1 against 255) fall below this
floor. Memory mode at the default 25% share with weights 1 to 4 comes close
to it: each source expects about 33 records per window at equal weights, so
a weight-1 source expects about 13 (33 × 16 / 40), and we state no fairness
figure for that case.

Losses and ``fn_drop``
~~~~~~~~~~~~~~~~~~~~~~

The funnel drops a record of source *p* in these cases:

* the record does not fit its FIFO,
* the record carries the secure tag and ``sec_dbg_en`` is low,
* the record is waiting in the FIFO when secure debug is withdrawn (see below),
* the record is compact (TYPE 1) and an earlier record of the same source was
  dropped inside the funnel, with no full or loss record accepted since.

The last rule keeps compact records from referring to a dropped base while
the encoder learns of the drop. Every dropped record is reported on
``fn_drop[p]`` from the next cycle on, at most 15 per cycle, with the rest in
the following cycles. Records delivered plus records lost always equal the
records offered. The loss counts that dropped full and loss records carried
go back to the encoder on ``fn_drop_loss[p]`` two cycles after the drop.
Compact records carry a time delta there and give nothing back. A record
whose first word has been loaded for the sink is never dropped, so its count
reaches the stream.

Secure withdrawal
~~~~~~~~~~~~~~~~~

When ``sec_dbg_en`` falls, every source with a waiting record that carries the
secure tag, or pushing one in that cycle, is flushed. All its records that
have not started towards the sink are dropped (counted in FN_LOSS and
FN_SEC_DROP, and reported on ``fn_drop``), and so is the record it pushes in
that cycle. A record whose first word has already been loaded for the sink
completes. Sources without a waiting tagged record keep their records.

Funnel registers
~~~~~~~~~~~~~~~~

The funnel answers at 0x0200 to 0x03FF. Every register is open to secure and
non-secure accesses. Counters are 32 bits and saturate.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0200 + 4k
     - FN_WEIGHT k (k = 0 to 3)
     - RW
     - 0x01010101
     - Byte *i* is the weight of source 4k + *i*. A weight of 0 acts as 1.
       A new weight applies from the next grant. Bytes of sources at or
       above ``NUM_PORTS`` read 0 and ignore writes.
   * - 0x0210
     - FN_CTRL
     - W
     - 0
     - Bit 0 CLEAR: writing 1 clears all counters. Reads return 0.
   * - 0x0240 + 4p
     - FN_LOSS p
     - R
     - 0
     - Records of source *p* lost at its encoder (``enc_loss_inc``) plus those
       dropped in the funnel.
   * - 0x0280 + 4p
     - FN_RECORDS p
     - R
     - 0
     - Records of source *p* delivered to the sink (counted at the last word).
   * - 0x02C0 + 4p
     - FN_SEC_DROP p
     - R
     - 0
     - Records of source *p* dropped for secure withdrawal or for a secure tag
       pushed while ``sec_dbg_en`` is low.

A CLEAR that the register bus carries in cycle w acts in cycle w+1, the
same cycle as an EV_CTRL clear. Unlike that clear, it keeps the increments
of cycle w+1 and discards those of cycle w and earlier, so no event after
the clear is lost. ``fn_idle`` is high when every FIFO is empty,
no record is granted or streaming, no drop is waiting to be reported on
``fn_drop`` and no drop of the two cycles before is still on its way back
on ``fn_drop_loss``.

Trace sink
----------

The sink takes one word per cycle from the funnel and writes it either to the
on-chip buffer or to a ring in system memory. In both cases the words first go
into the 4,096-word RAM (two 2048 × 64 single-port macros, even word indices
in the first one and odd ones in the second).

Framing
~~~~~~~

No record crosses a 64-word block boundary. When the header of a record
(``fn_sop``, with NWORDS in bits 9:8) does not fit in the rest of the block,
the sink first writes pad words (all zero) up to the block end. A decoder can
therefore start at any block boundary, and it skips zero words. The pads take
the RAM's write cycles, so the funnel waits while they are written, and this
can fall inside the record whose header started them. For example, a 4-word
record whose header arrives with two words left in the block can be taken in
cycles t, t + 1, t + 4 and t + 5, and it is written at the start of the next
block. Pads are also
written to the end of a 16-word burst when memory mode is flushed, disabled or
frozen.

Buffer mode
~~~~~~~~~~~

In buffer mode the RAM is a circular buffer of 4,096 words. SNK_WRPTR is the
index of the next word to be written, and SNK_WORDS counts every word written
since the last clear.

Software reads the buffer through three registers. It writes the word index
to SNK_BUF_ADDR, then reads SNK_BUF_DATA_LO, which fetches the word and
returns bits 31:0 while latching bits 63:32, then reads SNK_BUF_DATA_HI, which
returns the latched half and advances SNK_BUF_ADDR by one (modulo 4,096). Both
halves therefore always belong to the same word. Reads are allowed while the
sink captures and after it stops.

A buffer read takes its RAM bank in the cycle of the request. If the sink
wants to write the same bank in that cycle, it waits one cycle and loses no
word. A read of the word being overwritten returns either the old or the new
word, never a mix.

Memory mode
~~~~~~~~~~~

In memory mode the RAM stages the ring. The sink writes INCR bursts of 16
beats of 8 bytes (128 bytes) to the ring, at most four bursts outstanding.
The ring starts at SNK_RING_BASE and holds 2^SNK_RING_SIZE bytes, so bursts
never cross 4 KiB. After a clear the first burst goes to offset 0. Every word
stays in the RAM until the B response of its burst, and SNK_WRPTR is the byte
offset up to which the ring holds acknowledged data. SNK_WRPTR and SNK_WORDS
take a response at the clock edge after its handshake. W beats of a burst may
be raised as soon as its AW is raised.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - AWID
     - 0
   * - AWLEN, AWSIZE, AWBURST
     - 15, 3 (8 bytes), INCR
   * - AWCACHE
     - 4'b0010 (normal, non-cacheable, non-bufferable), so a B response
       comes from the memory itself and never from a write buffer on the
       way that a reset could empty
   * - AWPROT
     - 3'b010 (unprivileged, non-secure, data)
   * - WSTRB
     - all ones, or all zero while a debug reset finishes a burst

Software consumes the ring by reading from SNK_RING_RDPTR up to SNK_WRPTR
(both byte offsets) and then writing the new read pointer, which must stay
between its old value and SNK_WRPTR. In wrap mode the sink ignores the read
pointer and overwrites old data. In stop mode it issues a burst only if the
burst ends strictly before the read pointer, or if the read pointer equals
the start of the burst (the ring is empty). So at least one burst of the ring
stays unused, and SNK_WRPTR equal to SNK_RING_RDPTR always means empty. While
a burst waits for the read pointer, STATUS.FULL is high, the RAM keeps
filling, and once it is full the funnel backs up.

A B response with BRESP[1] set (SLVERR or DECERR) stops the sink. It sets
STATUS.ERROR and SNK_ERR_ADDR to the address of that burst, stops taking
words, issues no further burst and collects the responses of the bursts
already issued. SNK_WRPTR stays at the start of the failed burst, so the ring
up to the last good burst stays valid.

Fill policy
~~~~~~~~~~~

SNK_CTRL.STOP selects what happens when the storage is full. In buffer mode
with STOP set, the sink stops at the first record boundary with fewer than
four words left, sets STATUS.FULL and takes no more words until a clear. The
last up to three words of the buffer then stay unused. In memory mode STOP
protects unread data as described above.

A ``trace_trigger`` pulse while the sink is enabled sets STATUS.TRIGGERED.
From the next cycle the sink counts the words it takes from the funnel (pads
are not counted). Words that it took before the trigger and still holds in its
two-word queue are written after the trigger and are not counted. Once
SNK_POST_TRIG words are counted, it completes the
record in progress, pads the open burst in memory mode, sets STATUS.FROZEN
and takes no more words until a clear. Further trigger pulses are ignored
until the clear. A count of 0 freezes at the next record boundary.

Clearing ENABLE stops the sink gracefully. It completes the record in
progress, pads and writes out the open burst in memory mode and then takes no
more words. SNK_CTRL.FLUSH pads and writes out the open burst of memory mode
at the next record boundary and capture goes on. It has no effect in buffer
mode.

Whenever the sink writes the first word of a quarter of the buffer (every
1,024 words) or of the ring (every 2^(SNK_RING_SIZE-5) words), it raises
``snk_sync_req`` for one cycle, so the next record of every port is full.

Regulator
~~~~~~~~~

The W handshakes of the sink never exceed SNK_SHARE (S) in any sliding window
of 1,024 cycles, whatever the memory stalls. A token bucket of depth
D = max(1, floor(S/16)) is refilled by exactly R = S − D tokens in every
1,024 cycles (one token whenever an accumulator of R per cycle passes 1,024),
so D + R = S. Raising a beat takes a token, and a beat raised but not yet
accepted still counts against the depth. A raised WVALID is never dropped.
At the default S = 256 the bucket is 16 deep and the sink can sustain 240
beats per 1,024 cycles. Values of S below 2 act as 2, and S of 1,024 or more
turns the regulator off. A new share applies at once, the bucket is clipped to
the new depth, and windows that start after the write meet the new share.

Resets
~~~~~~

The buffer, the pointers, the framing state and every register of the sink
are in the debug domain. The AXI channel state, the beats on their way to the
bus and the regulator are reset by ``fn_rst_n`` only. Because the AXI writer
keeps running through a debug reset and reads the ring geometry, the staging
pointers and the RAM bank select, the debug-domain state of the sink takes
the reset at edge 2 through ``dbg_rst_n_clk`` and never changes between
clock edges. Only the register answer is cleared at the fall.

The debug-domain state in turn counts the writer's responses, follows its
fetch requests and asks whether it is idle before a CLEAR. So the writer takes
the functional reset at a clock edge too. It runs on at edges 0 and 1 and is
cleared at edge 2 through ``fn_rst_n_clk``. Every output of the memory port
(``snk_aw*``, ``snk_w*``, ``snk_bready``) comes straight from a flop or is a
constant, and no gate or reset net is combined into it, so the port changes
only just after clock edges. AWVALID, WVALID and BREADY come from port flops
that load what the writer's flops load but also take ``fn_rst_n_clk`` on
their asynchronous reset pins. They fall with ``snk_rst_n`` just after edge 1,
one edge before the writer is cleared, and the writer flops that the
debug-domain state samples are not changed by this. A single flop takes the
response handshake, and every count follows that flop.

Integration rule: the memory side of the port (the interconnect path and the
memory port that the sink writes) takes ``snk_rst_n`` as its reset, on
asynchronous reset pins or sampled at clock edges. ``snk_rst_n`` is the
block's clocked functional-reset net: it falls just after edge 1 (edge 2
with a late fall), rises just after edge L+2, and changes only just after
clock edges. So the memory side is in reset at every edge from 2 to L+2 (at
which the writer is cleared), it is out of reset before the writer raises
its first AWVALID in cycle L+3, and its own outputs (AWREADY, WREADY,
BVALID, BRESP) change only just after clock edges, so each of them is
stable at every edge at which the writer samples it. Another reset may be
used only if it meets the same three conditions at every functional reset,
for any L from 1 and with a late fall. ``fn_rst_n`` itself does not,
because it rises at edge L and falls at any point of a cycle. The memory
side must never be reset while ``snk_rst_n`` is high, and in particular it
must not enter reset before ``snk_rst_n`` falls, because the port's VALIDs
follow ``snk_rst_n`` and cannot fall earlier.

Both sides of the port act on the same handshakes. The memory side can take
a handshake at edge 0 or 1, where the writer takes it as well, and both then
drop that state with their reset (a response taken at edge 1 or earlier is
counted at the next edge, and the burst it belongs to is in memory).
AWVALID, WVALID and BREADY fall with ``snk_rst_n`` just after edge 1, stay
low through cycle L+2 and can rise again from cycle L+3, one edge after
``snk_rst_n`` has risen. So AWVALID and WVALID are low in every cycle and at
every edge at which ``snk_rst_n`` is low, as AXI4 asks of a master during
reset. No handshake happens at edges 2 to L+3, whatever the memory side
drives, and the first AW handshake can come at edge L+4. A late fall moves
the fall of ``snk_rst_n`` one edge later and leaves the release as it is, so
both sides then take the handshakes at edges 0 to 2 and the port is low from
cycle 2. A memory side that samples ``snk_rst_n`` at clock edges still
drives its outputs of edge 1 in cycle 1, BVALID among them. The block
ignores AWREADY, WREADY, BVALID and BRESP in that cycle, and with BREADY low
no transfer appears on the wires. A checker of the AXI4 reset rules on this
port should therefore treat every edge at which ``snk_rst_n`` is low as in
reset, edge 2 included. With this rule, while the memory side is out of
reset every raised AWVALID or WVALID stays with its payload until its
handshake, every burst raised gets exactly 16 beats with WLAST on the last,
and every B response is taken once and counted against the burst it belongs
to.

The writer raises an AW only when all 16 words of its burst are in the RAM,
and only while AWVALID is low, so two AWs are raised at least two edges
apart. AWCACHE is non-bufferable, so a B response means that the burst is
in the memory itself, and no reset of the path can lose a burst that was
acknowledged.

Functional reset. The memory side abandons every open burst, so the sink
issues nothing during the reset, keeps staging words in the RAM and after
the reset starts again with the oldest burst without a B response. Every
abandoned burst is written again and nothing is lost. For example, if the
bursts at ring offsets 0x000 to 0x180 were raised and only the first one had
its response before the fall, the first AW after the reset goes to offset
0x080 in cycle L+3, and the bursts at 0x080 to 0x180 are written again. No
response of a burst from before the reset can arrive after it, because the
memory side was in reset. The regulator is cleared with the writer and
starts empty, so no sliding window that spans the reset sees more beats
than the share allows. After an error response the sink issues nothing
until a CLEAR, and a functional reset does not change that (STATUS.ERROR
and SNK_ERR_ADDR are in the debug domain). The records that reach the sink
are never discarded by a functional reset; the records that it discards
upstream are counted as lost records by the encoders and monitors.

Debug reset alone. The memory side stays out of reset, and the port keeps to
AXI4. An AW or W beat already raised is held with its payload until its
handshake, every burst raised gets its 16 beats, and every response is
collected. The AXI writer samples the debug reset on ``dbg_rst_n_clk``, and
the sink registers clear at edge 2, so the writer can still raise one AW at
edge 0 or 1 from the state before the reset (two, at edges 0 and 2, with a
late fall). That burst is the next 128-byte burst of the ring in use, at
the offset that follows the bursts already raised, its words are in the
RAM, and it completes like the others below. No AW is raised from edge 2.
The trace buffer RAM closes at edge 2 (a flop on ``dbg_rst_n_clk``), so
every beat fetched at edge 1 or earlier is the word stored at its index,
and the beats loaded into the W register at edges 0 and 1 keep their
strobes. For example, a burst with eight beats left at the reset may send
two more beats with WSTRB all ones and then six with WSTRB zero. From edge 2
every beat of the bursts already raised carries WSTRB zero (still
regulated, at the default share since SNK_SHARE is reset), whatever the RAM
returns, so a beat that the reset discards never goes out with its strobes.

At each edge from 2 to L+2 the writer sets its stale count to the number of
bursts raised and still without a counted B response at that edge. A
response is counted at the edge after its handshake, so one whose handshake
is at edge L+2 is still in the count and lowers it at edge L+3. After edge L+2 each response
lowers the stale count by one while it is above zero. A response for a
stale burst, even one that arrives long after the release or after a
CLEAR, only lowers that count. It never acknowledges a burst and never
moves SNK_WRPTR, which the reset set to 0. No new burst is issued until a
CLEAR sets MODE again after the release, and a CLEAR is accepted only once
the stale count is zero, because STATUS.IDLE is low until then (a CLEAR
written earlier is ignored, like any CLEAR while the sink is not idle). When a
functional reset acts at the same edge, it wins and the stale count is
cleared, because the memory side abandons those bursts. The debug reset
discards the buffer, the pointers and every count, so the words of those
bursts are neither written nor counted as lost. The select of the RAM bank a
fetched beat comes from takes the functional reset only, so a beat read just
before the debug reset is not taken from the wrong bank.

Reset of the memory side alone. This breaks the integration rule, and the
sink cannot see it. The writer keeps its raised VALIDs and goes on sending
the beats of the bursts the memory side abandoned, so the memory side can
pair them with a later AW and write words at the wrong offsets, and a later
response can be counted against an abandoned burst. The ring is then not
valid until a CLEAR, and the integration rule exists to exclude this.

Register access after a reset. The sink's registers answer the first access
that the register bus delivers after a debug reset (see "Clocks and resets"), and
a functional reset alone does not touch them: an access in the first cycle
after either reset ends reads the state described above.

Secure content
~~~~~~~~~~~~~~

STATUS.SECURE is set when a word tagged ``fn_secure`` is written to the RAM.
When ``sec_dbg_en`` is low while STATUS.SECURE is set, STATUS.LOCKED is set
and stays set until a clear, even if secure debug comes back. While locked, a
non-secure read (``rb_secure`` low) of SNK_BUF_DATA_LO or SNK_BUF_DATA_HI
returns zero, fetches nothing and does not advance SNK_BUF_ADDR. Secure reads
are answered as usual. A ring in memory is protected by the system's memory
protection instead.

Sink registers
~~~~~~~~~~~~~~

The sink answers at 0x0400 to 0x04FF.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0400
     - SNK_CTRL
     - RW
     - 0
     - Bit 0 ENABLE, bits 5 and 1 MODE (MODE[1] in bit 5, MODE[0] in
       bit 1: 0 buffer, 1 memory, 2 stream, 3 acts as 2), bit 2 STOP (0
       wrap, 1 stop when full; no effect in stream mode), bit 3 CLEAR
       (write 1, reads 0), bit 4 FLUSH (write 1, reads 0).
   * - 0x0404
     - SNK_STATUS
     - R
     - 0x80
     - Bit 0 FULL, bit 1 TRIGGERED, bit 2 FROZEN, bit 3 ERROR, bit 4 WRAPPED,
       bit 5 SECURE, bit 6 LOCKED, bit 7 IDLE. After a debug reset IDLE
       is low until the bursts raised before it have their responses.
   * - 0x0408
     - SNK_POST_TRIG
     - RW
     - 2048
     - Words taken after the trigger before the sink freezes.
   * - 0x040C
     - SNK_WRPTR
     - R
     - 0
     - Buffer mode: index of the next word. Memory mode: byte offset of the
       end of acknowledged data.
   * - 0x0410
     - SNK_RING_BASE
     - RW
     - 0
     - Ring base address. Bits 11:0 read as zero, and bits below the ring size
       are ignored.
   * - 0x0414
     - SNK_RING_SIZE
     - RW
     - 12
     - Bits 4:0, log2 of the ring size in bytes. Writes below 12 store 12,
       writes above 24 store 24.
   * - 0x0418
     - SNK_RING_RDPTR
     - RW
     - 0
     - Bits 23:0, software read pointer as a byte offset in the ring.
   * - 0x041C
     - SNK_SHARE
     - RW
     - 256
     - Bits 10:0, W beats allowed per 1,024 cycles.
   * - 0x0420
     - SNK_ERR_ADDR
     - R
     - 0
     - Address of the burst that received an error response.
   * - 0x0424
     - SNK_BUF_ADDR
     - RW
     - 0
     - Bits 11:0, word index for buffer reads.
   * - 0x0428
     - SNK_BUF_DATA_LO
     - R
     - 0
     - Fetches the word at SNK_BUF_ADDR, returns bits 31:0.
   * - 0x042C
     - SNK_BUF_DATA_HI
     - R
     - 0
     - Returns bits 63:32 of the last fetched word and advances SNK_BUF_ADDR.
   * - 0x0430
     - SNK_WORDS
     - R
     - 0
     - Words written since the clear (buffer mode) or acknowledged in memory
       (memory mode), pads included, saturating.
   * - 0x0434
     - SNK_PORT_WIDTH
     - RW
     - 4
     - Bits 2:0, active data pins of the trace port: 0 one, 1 two, 2 four,
       3 eight, 4 sixteen. Writes of 5 to 7 store 4. Taken into use at an
       accepted CLEAR.
   * - 0x0438
     - SNK_PORT_HELD
     - R
     - 0
     - Records the trace port replaced with pad words, saturating.
   * - 0x043C
     - SNK_PORT_LOST
     - R
     - 0
     - Sum of the loss counts carried by full and loss records that the
       trace port replaced, saturating.

STATUS.FULL is sticky in buffer mode and shows a burst waiting for the read
pointer in memory mode. STATUS.WRAPPED is set once the write pointer has gone
past the end of the buffer or ring. STATUS.IDLE is high when the sink holds no
word that still has to be written and, in memory mode, every staged word is
acknowledged (or the sink is stopped by an error) with no burst outstanding.
The bursts that a debug reset left open on the memory port count as
outstanding, so after a debug reset in mid-burst STATUS reads 0 (IDLE low)
until their last beats are sent and their responses are in, and only then
0x80.

After a debug reset the sink behaves as if cleared with MODE 0 and STOP 0
(buffer mode, wrap) until the first CLEAR.

A CLEAR is accepted only if ENABLE was already low and the sink is idle,
otherwise it is ignored. In stream mode ENABLE low is enough (see "Trace
port"). It resets the pointers, SNK_WORDS, SNK_ERR_ADDR, the
trigger count and every status bit, and it takes MODE and STOP from the same
write and SNK_RING_BASE, SNK_RING_SIZE and SNK_PORT_WIDTH from their
registers into use. So
the usual sequence is to program the ring, write CLEAR with the wanted MODE
and STOP, and then write ENABLE with the same bits. A CLEAR changes neither
SNK_BUF_ADDR nor the RAM contents, and it sets the latched half that
SNK_BUF_DATA_HI returns to zero.

Where two requests meet
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - SNK_RING_RDPTR written while the sink issues a burst
     - The burst is judged against the old value. The new value applies from
       the cycle after the write, and the old one is always the more cautious.
   * - Buffer read and sink write on the same RAM bank
     - The read goes first, and the write follows one cycle later.
   * - Buffer read of a word the sink overwrites
     - The old or the new word, whole.
   * - ``trace_trigger`` while disabled, triggered or frozen
     - Ignored.
   * - CLEAR while enabled or not idle
     - Ignored.
   * - CLEAR during a functional reset
     - Decided at edges 0 to 2 on the AXI writer as it was before the reset,
       and from edge 3 on the cleared writer. It is applied whole or not at
       all.
   * - FN_CTRL CLEAR and a counter increment in cycle w+1 of a CLEAR carried in cycle w
     - The counter holds that cycle's increment.
   * - ``sec_dbg_en`` falls while a record streams to the sink
     - The record completes, and the rest of its source is flushed if a
       tagged record waits.
   * - A push in the cycle ``sec_dbg_en`` falls, on a flushed source
     - Dropped and counted.
   * - FN_WEIGHT written during a round
     - Applies from the next grant.
   * - SNK_SHARE written while beats flow
     - Applies at once, with the bucket clipped to the new depth.
   * - CLEAR in stream mode against a word in flight on the pins
     - The word completes if its last transfer comes by the second
       ``trc_clk`` edge after the port reset falls, and is cut otherwise.
       Words still in the FIFO or the RAM are discarded, and the next word
       on the pins is a block start.
   * - ``sec_dbg_en`` falls as the reader fetches a header
     - Decided in the cycle the header is pushed into the FIFO, with
       ``sec_dbg_en`` of that cycle. A header pushed in the cycle the sink
       first sees it low is replaced if SECURE is set.
   * - Buffer read and reader fetch on the same RAM bank
     - The read goes first, and the fetch follows one cycle later.
   * - Trace trigger while the RAM is full in stream mode
     - Taken as in the other modes. The post-trigger count advances only
       with words taken from the funnel, so the sink freezes once that many
       more words have entered after the RAM drains.
   * - Buffer read of a word not written since the last CLEAR or debug
       reset
     - Returns zero in every mode, also when the word is written in the
       same cycle.
   * - Read-out capture (``NI_INDEX`` write) and a handshake at the port in the
       same cycle C
     - The capture shows the table without it (handshakes up to C-2 only), and
       that channel's withheld VALID reads low. ``NI_CHANGE`` takes it at the
       end of C+1, so a count read after the capture differs from one read
       before.
   * - Read-out access in the cycle of ``rc_continue``
     - Refused: the shell no longer reports stopped in that cycle. A continue
       written through the register bus reaches the shells before the next
       access, so that access is refused.
   * - Read-out capture during a single step
     - Taken, because the port reports stopped while a step runs. The capture
       shows the handshakes that the step admitted up to cycle C-2, and
       ``NI_CHANGE`` moves with each of them.

Trace port
----------

In stream mode the sink sends every word it stages out of the chip on a
dedicated parallel port, so a capture device on the board can take trace for
as long as a test runs. The port is part of the sink and runs on its own
clock ``trc_clk``, which the integrator supplies at up to 96 MHz,
asynchronous to ``clk`` and ``tck``.

Pins
~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Pin
     - Dir
     - Width
     - Description
   * - ``trc_clk``
     - in
     - 1
     - port clock, up to 96 MHz, asynchronous to ``clk``; it may stop or
       never start
   * - ``trc_clk_out``
     - out
     - 1
     - ``trc_clk`` through a clock buffer, for the capture device
   * - ``trc_data``
     - out
     - 16
     - data; the W active pins are ``trc_data[W-1:0]``, the others are low
   * - ``trc_valid``
     - out
     - 1
     - high on every transfer of a word
   * - ``trc_start``
     - out
     - 1
     - high on the first transfer of a word that begins a 64-word block

``trc_data``, ``trc_valid`` and ``trc_start`` come straight from flops
clocked by the rising edge of ``trc_clk``. A capture device samples them at
the falling edge of ``trc_clk_out``, which gives half a period of setup and
of hold less the clock buffer's delay.

A 64-bit word leaves in 64/W consecutive transfers, least significant bits
first: transfer k carries bits ``W*k + W-1`` down to ``W*k`` on
``trc_data[W-1:0]``. ``trc_valid`` is high on all of them. Between words the
port may idle, with ``trc_valid``, ``trc_start`` and every data pin low. It
never idles inside a word, so only a stopped ``trc_clk`` or a reset of the
port side (below) can stretch or cut one. The example shows W = 16, two
words A and B back to back, with A the first word of a block, and then an
idle transfer::

   trc_clk      _/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__/~~\__/~~\_
   trc_valid    ___/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\______
   trc_start    ___/~~~~~\___________________________________________________
   trc_data     ___X A0  X A1  X A2  X A3  X B0  X B1  X B2  X B3  X______
   capture         ^     ^     ^     ^     ^     ^     ^     ^
                  (falling edges of trc_clk_out; A0 = A[15:0], A3 = A[63:48])

Words go out in the order the sink writes them, pad words included, so the
stream on the pins has the block framing of the buffer: no record crosses a
64-word block, and ``trc_start`` marks the first word of every block. A
capture device finds word boundaries from ``trc_valid`` and record
boundaries from the first block start it sees. The first word after a CLEAR
or a debug reset is the first word of a block.

Width and throughput
~~~~~~~~~~~~~~~~~~~~

SNK_PORT_WIDTH selects W. It is taken into use at an accepted CLEAR. The
``trc_clk`` side keeps a copy with no reset, which loads the width in use at
every ``trc_clk`` edge at which the synchronizer's clocked net (below) is
low, so a word in flight at the CLEAR finishes at the old width.

While words are staged ahead of the port, it sends one word every 64/W
``trc_clk`` cycles with no idle transfer between words, at every ratio of
``trc_clk`` to ``clk`` up to equal frequency. A word written into the RAM at
``clk`` edge c is pushed into the FIFO at edge c+2 at the earliest, when no
buffer read or AXI fetch takes its bank, and can be loaded at the third
``trc_clk`` edge after that push. A word that arrives later than that goes
out after idle transfers, as at the start of every burst of trace.

.. list-table::
   :header-rows: 1

   * - SNK_PORT_WIDTH
     - W
     - ``trc_clk`` cycles per word
     - Words per 8,192 cycles at ``trc_clk`` = ``clk``
   * - 0
     - 1
     - 64
     - 128
   * - 1
     - 2
     - 32
     - 256
   * - 2
     - 4
     - 16
     - 512
   * - 3
     - 8
     - 8
     - 1,024
   * - 4 (reset value; 5 to 7 store 4)
     - 16
     - 4
     - 2,048

Staging and the reader
~~~~~~~~~~~~~~~~~~~~~~

Stream mode stages words in the 4,096-word RAM as memory mode does. A reader
on the ``clk`` side takes them out in order, each word as soon as it is
written: a word written at edge c can be fetched in cycle c. The reader has
its own fetch request, RAM bank select and read data register, all in the
debug domain. It fetches at most one word every second cycle and pushes each
word, after the secure check below, into a crossing FIFO of four words. The
``trc_clk`` side loads the next word from the FIFO into a 64-bit shift
register in the transfer after the last transfer of the previous one.

The RAM slot of a word is free again once the reader has fetched it. When
the RAM holds 4,096 staged words the sink takes no more from the funnel, the
funnel backs up and the sources count their losses as in every mode. STOP
has no effect in stream mode: the sink never overwrites staged words and
never stops on full.

RAM bank order in one cycle: a buffer read first, then a fetch of the AXI
writer, then a fetch of the reader, then the write of the sink. A request
that loses waits for the next cycle and loses nothing.

Secure records
~~~~~~~~~~~~~~

Anything that leaves on the pins is outside the system's protection, so the
reader decides per record, in the cycle it pushes the record's header word
into the FIFO. A word at a record boundary that is zero is a pad word and
passes unchanged. Any other such word is a header, and its NWORDS field
gives the record's length. The reader replaces every word of a record with a
pad word (zero) when either of these holds:

* SECURE is set in the header and ``sec_dbg_en`` is low in that cycle;
* the record is compact (TYPE 1) and the port (PORT) is held.

A port is held from the moment a record of it is replaced, and from every
accepted CLEAR, until a full record of it without REDACTED, or a loss record
of it, goes out whole. A debug reset releases every port. So once a record
of port p has been replaced, every compact record of p is replaced until the
decoder can see a new time and address base for p, whatever ``sec_dbg_en``
does meanwhile, and a decoder never applies a delta to a base it did not
see. A redacted full record carries no address, so it does not release the
port, because a later compact record with an address can still refer to the
address of the record that was replaced. A CLEAR holds every port because
the records still in the funnel after it may be compact against records
that the CLEAR discarded. Loss records carry neither SECURE nor a delta, so
they are never replaced. The framing stays intact because a replaced record
keeps its length.

SNK_PORT_HELD counts the records replaced, and SNK_PORT_LOST adds up the
loss counts (TAIL) that the replaced full records carried. Both saturate at
2^32 - 1 and clear at a CLEAR and at a debug reset. Counted from a debug
reset, or from a CLEAR that found nothing staged together with an FN_CTRL
clear of the funnel's loss counters, two sums close once the sources are idle
and their last loss records have gone out:

* records delivered on the pins plus the losses counted at the sources
  (FN_LOSS) plus SNK_PORT_HELD equal the records offered;
* the loss counts carried by records delivered on the pins plus
  SNK_PORT_LOST equal the losses counted at the sources.

A record whose header was pushed before ``sec_dbg_en`` fell goes out whole.
From the first cycle in which the sink sees ``sec_dbg_en`` low, at most
eight words with secure content can still reach the pins: four in the FIFO,
one in the shift register and the last three words of the record whose
header was pushed last.

Stream mode in the sink
~~~~~~~~~~~~~~~~~~~~~~~

Framing (pad words up to a block end), the sync request every 1,024 words
written, the trace trigger with the post-trigger count, FLUSH (no effect, as
in buffer mode), ENABLE and CLEAR keep their meaning. Clearing ENABLE stops
taking words after the record in progress, and the staged words drain.
After the post-trigger count, which counts words as in the other modes, the
sink freezes the same way, and the staged words drain.

.. list-table::
   :header-rows: 1

   * - Register or bit
     - In stream mode
   * - SNK_WRPTR
     - RAM index of the next word written, as in buffer mode
   * - SNK_WORDS
     - words the reader has taken from the RAM since the clear, pads and
       replaced words included, saturating
   * - STATUS.FULL
     - high while the RAM holds 4,096 staged words (not sticky)
   * - STATUS.WRAPPED
     - set once the write index has passed the end of the RAM
   * - STATUS.IDLE
     - high when the sink holds no word still to be written, the RAM holds
       no staged word, the reader holds none and the last word pushed into
       the FIFO has left the pins (its last transfer was driven). It rises
       two to four ``clk`` cycles after that transfer. With words in flight
       and ``trc_clk`` stopped it stays low.

A CLEAR written while ENABLE is low is always accepted when the mode in use
is stream mode, whether the sink is idle or not (a CLEAR that switches from
another mode into stream mode still needs the sink idle), so software can leave stream mode with
``trc_clk`` stopped. It discards the words in the sink's queue, in the RAM,
in the reader and in the FIFO, and resets the port side. A record that the
funnel is still delivering at the CLEAR is taken to its end and discarded.
The discarded words are not counted anywhere, and every port is held (see
"Secure records") so that no compact record refers to a discarded one. In the other modes a CLEAR
still needs the sink idle, and it resets the port side as well.

The port side
~~~~~~~~~~~~~

The ``trc_clk`` side has no reset input of its own. A flop on the ``clk``
side, the port reset, is low while the debug reset's clocked net is low and
for the one cycle after an accepted CLEAR. It clears the FIFO's write side
and feeds a reset synchronizer in the ``trc_clk`` domain. The synchronizer's
pin net clears the FIFO's read side at once, so the read side is in reset
whenever the write side is, and stays in reset until the second ``trc_clk``
edge after the port reset rises. Its clocked net clears the shift register
and the pin flops at a ``trc_clk`` edge, never in mid-period: counting
``trc_clk`` edges from the fall of the port reset, the word on the pins can
go on at edges 1 and 2, and the pins are low from edge 3. When the port
reset falls within a setup time of edge 1, each of these can come one edge
later. A word in flight therefore either completes or is cut, and the next
word the pins carry is a block start. The first transfer after the port
reset rises comes no earlier than the fifth ``trc_clk`` edge after the rise.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Event alone
     - Pins
     - Registers and staged words
   * - Debug reset
     - The port reset falls just after ``clk`` edge 1 and rises just after
       edge L+3. The pins go idle as above, and the first word after the
       release is a block start.
     - Every sink register takes its reset value at edge 2, except
       SNK_PORT_HELD and SNK_PORT_LOST, which take the port reset and clear
       just after edge 1. The staged words, the reader and the FIFO are
       discarded. After the reset the sink is in buffer mode until a CLEAR
       selects stream mode again.
   * - Functional reset
     - No effect. Words go on leaving at the same rate, so the trace of the
       reset and of the first transactions after it goes out.
     - No effect on the sink's debug-domain state or on the reader, which
       has no state in the functional domain.
   * - CLEAR with words staged
     - The port reset is low for one ``clk`` cycle. The pins go idle as
       above, and the next word is a block start.
     - The staged words are discarded, the pointers, counts and status bits
       clear as for every CLEAR, and MODE and SNK_PORT_WIDTH are taken into
       use.
   * - ``trc_clk`` stopped
     - The pins hold their last values, ``trc_valid`` possibly high in
       mid-word. When the clock runs again the word goes on where it
       stopped.
     - The FIFO and then the RAM fill, STATUS.FULL rises and the funnel
       backs up. STATUS.IDLE stays low while words are in flight.
   * - CLEAR with ``trc_clk`` stopped
     - The pins hold until ``trc_clk`` runs again. Then the word on the pins
       goes on for at most two transfers, the pins are low from the third
       edge and the next word is a block start.
     - As for a CLEAR with words staged. Words staged after the CLEAR wait in
       the FIFO and the RAM until the clock runs.
   * - ``trc_clk`` never started
     - The pins are unknown until ``trc_clk`` has run three edges during or
       after a port reset.
     - As with a stopped clock.

The sink's registers answer an access in the first cycle after each of these
ends, as in the other modes.

Stale words
~~~~~~~~~~~

A CLEAR and a debug reset leave the RAM contents in place and clear
STATUS.SECURE and LOCKED. In every mode, a read of SNK_BUF_DATA_LO of a RAM
word that has not been written since the last CLEAR or debug reset returns
zero and latches zero for SNK_BUF_DATA_HI. A word at index i has been written
once the sink's write index has passed it, that is, when i is below the
RAM index of the next write or the write index has passed the end of the RAM
since the clear. Words that a CLEAR discarded or a reset left behind, secure
ones among them, therefore never reach a register read once LOCKED is gone.

Fairness in stream mode
~~~~~~~~~~~~~~~~~~~~~~~

In stream mode the port is the bottleneck and the funnel backs up, so every
source is busy and the funnel's arbitration sets the shares as in the other
modes. At W = 16 with ``trc_clk`` equal to ``clk`` the pins carry 2,048
words per 8,192-cycle window, about the record rate of memory mode at the
default share. With 16 sources at equal weights and records of two to four
words, each source then expects about 36 records per window. That is below
the bound of 20 × (weight + 2) records given under "Fairness", so there the
5 % target rests on the measured share of ``fairness_stream``. At W = 4 each
source expects about 10 records per window and at W = 1 or 2 fewer, which
is the floor below which no arbiter can meet 5 %, and with weights from 1 to
4 at W = 16 a weight-1 source expects about 14, close to that floor. Stream
fairness is therefore stated for W = 16, ``trc_clk`` equal to ``clk`` and
equal weights.

Network interface read-out
--------------------------

While a port is stopped its slice holds the state of the network interface at
that port: the requests that its shell withholds upstream, the transactions open
in the monitor's outstanding table, and the monitor's counts of untracked
commands and of write data ahead of its address. The read-out makes this
readable through the port's registers (``NI_*``, see "Port registers"). No
unit is added: the shell gives the withheld requests, the monitor selects one
table entry and the summary, and the port registers take the capture and the
access rules.

Capture
~~~~~~~

Writing ``NI_INDEX`` sets ENTRY (the table entry, 0 to 37) and LIST_ID (the ID
whose per-ID list heads the summary shows) and takes a capture. Cycles are
counted at the port registers: the register bus carries the request in cycle
r (cycle k-3 for an APB transfer that completes with PREADY in cycle k). The
new index holds from cycle r+1, and the capture is taken at the end of cycle
C = r+1, in one cycle, into the captured registers, which hold it from cycle
r+2 until the next capture or a debug reset. Every later access therefore
reads the new capture, because the register bus carries the next request in
cycle r+5 at the earliest.

The capture in cycle C shows:

* the table entry ENTRY, the per-ID list heads of LIST_ID and the W order head,
  the open counts and the untracked count after every handshake at the port up
  to cycle C-2 (handshakes of cycles C-1 and C are still in the monitor's
  pipeline). An entry whose B or last R handshake was in cycle C-2 or earlier
  reads as invalid;
* the count of early write beats held in the early-write buffer after every
  handshake up to cycle C-2;
* the withheld requests and the shell's waiting bits in cycle C itself;
* the change count of cycle C (``NI_CAP_CHANGE``).

An ENTRY of 38 or more selects no entry, and its entry registers read as zero.
The selection is a register of its own, read from the table's flops with the
index register, and shares no path with the monitor's lookups.

What a capture holds
~~~~~~~~~~~~~~~~~~~~

Entry. VALID is high when the entry holds an open tracked transaction: its
command handshake was in cycle C-2 or earlier and its B (write) or last R beat
(read) was not. When VALID is low, every other entry field reads as zero.
WRITE gives the direction. ID, ADDR, LEN, SIZE, BURST and PROT are the
command's. ISSUE is its ISSUE time (``ts_time`` at the command handshake, as
in a completion). OLD is high for an entry whose command came before the
current time base (the complement of the entry's new flag, see "Debug
reset"). BEATS is the number of W beats taken for a write (early beats
claimed by the AW included) or R beats returned for a read, modulo 256.
DATA_DONE is high for a write whose WLAST has been taken, so the write waits
only for its B. A write with DATA_DONE low owes W beats and is in the W order.

Links. NEXT_ID is the next younger entry of the same ID and direction, valid
when NEXT_ID_VALID is high. NEXT_W is the next younger write in the W order
(writes still owed data, in AW order), valid when NEXT_W_VALID is high, which
is the case for every write in the W order except its youngest tracked one.
Untracked commands are not in the links. Software orders entries by the links,
starting at the heads in ``NI_SUM_HEADS``, and never by ISSUE time, because
ISSUE restarts at a debug reset.

Summary. READS and WRITES count the valid entries of each direction.
UNTRACKED_OPEN is the number of untracked commands still open (the monitor's
own count, reads until the last R beat and writes until the B). EARLY_BEATS is
the number of W beats stored in the early-write buffer for bursts whose AW has
not come (beats that arrive after their burst was dropped are not stored and
not counted, and those stored before the drop count until the AW). RD_HEAD and
WR_HEAD are the oldest tracked read and write of ID LIST_ID, valid when
RD_BUSY and WR_BUSY are high. W_HEAD is the oldest tracked write in the W
order, valid when W_BUSY is high.

Withheld requests. For AW, W and AR, VALID is high when upstream VALID is high
in cycle C and no handshake happens on that channel in cycle C, and WAIT is the
shell's waiting bit of that channel (``sh_wait`` AW, W pending, AR): a
downstream VALID still pending, which the shell lets finish. With VALID low
the payload reads as zero, and so does ``NI_W_CTRL.NONSECURE``. AW and AR give ID, ADDR, LEN, SIZE, BURST and PROT
from the upstream side, and W gives DATA, STRB and LAST. The valid bits are
low from the fall of ``fn_rst_n`` to the end of cycle L+1, while the shell
holds VALID and READY low (see "Resets" under "Run control"). In the cycle of
the fall they are low once the gate has closed, so a capture in that cycle
reads them low.

Change count
~~~~~~~~~~~~

``NI_CHANGE`` is a 32-bit count that wraps. It advances by one at the end of
cycle t+1 when at least one handshake of AW, W, B, AR or R happened at the port
in cycle t (a handshake that a functional reset flushes from the monitor's
input stage does not count), and by one at the edge at which the monitor takes
the count of lost traced transactions after a functional reset (edge 2, or
edge 3 when the clocked net acts one edge late), once per reset. So the value
in cycle C counts the handshakes up to cycle C-2, the same ones that a capture
in cycle C shows. A read of ``NI_CHANGE`` returns the value of cycle r+1.

Walking a port. Software stops the port (or the fabric), reads ``NI_CHANGE``,
captures and reads every entry of interest, and reads ``NI_CHANGE`` again. If
the two values are equal, no handshake happened at the port from the cycle of
the first read's value to that of the last, and every capture of the walk saw
one state of the port. If they differ, B or R beats, W beats still owed, the
coupling cases, a step or a functional reset moved the port, and software walks
again. Each capture also carries its own count in ``NI_CAP_CHANGE``.

Access rules
~~~~~~~~~~~~

Every ``NI_*`` register answers only when, in the request cycle r, the port's
shell reports stopped (``PORT_STATUS.STOPPED``) and ``dbg_en`` is high. Any
other access to an ``NI_*`` offset is refused: a read returns zero, a write
changes nothing and takes no capture, and either completes with ``pslverr``
on APB or with ERROR set on the TAP window. The shell reports stopped from
the first cycle of a stop. In the cycle of ``rc_continue`` it no longer does,
so the first access after a continue write is refused, and so is every access
while ``dbg_en`` is low, during a debug reset and before debug is enabled
again.

Secure rule, applied when a captured register is read, with ``sec_dbg_en`` of
the request cycle r:

* The ADDR of an entry and of a withheld AW or AR whose PROT[1] is low reads
  as zero unless ``sec_dbg_en`` is high. Every other field stays readable,
  because secure transactions are counted.
* A withheld W beat shows DATA and STRB with ``sec_dbg_en`` low only when its
  owner was known to be non-secure at the capture, which ``NI_W_CTRL.NONSECURE``
  reports: the W order holds a tracked write (W_BUSY), no untracked AW is ahead
  of its head, the head's PROT[1] is high, and no W handshake happened in cycle
  C-1 (one still in the monitor's input stage). Otherwise, among them a beat
  ahead of its address and a beat owed to an untracked AW, DATA and STRB read
  as zero unless ``sec_dbg_en`` is high.

Resets
~~~~~~

* Functional reset. The table, the early-write buffer and the untracked count
  clear just after edge 1, so a capture in cycle 1 or later shows an empty
  table and zero counts. The withheld valid bits are low from the fall of
  ``fn_rst_n`` to the end of cycle L+1. The shell keeps its stop, so a stopped port answers through the reset.
  ``NI_CHANGE`` advances once at edge 2. The index and the captured registers
  are kept, so a register read after the reset without a new capture returns
  the capture taken before it.
* Debug reset. ``NI_INDEX``, the captured registers and ``NI_CHANGE`` clear
  (at the fall of ``dbg_rst_n``). Tracking runs through it, so entries open
  across it stay in the table with OLD high once the flags are cleared, and
  their links are kept. ``dbg_en`` is low from cycle 1, so every access is
  refused until debug is enabled again.
* TAP reset (Test-Logic-Reset). It changes nothing in the read-out. An access
  through the TAP window after it follows the rules above.


Registers
---------

All registers are 32 bits wide at 4-byte aligned addresses. Unlisted bits
read 0 and ignore writes. An address that no register block decodes
completes with ``pslverr`` (or the error status of a TAP access). Access
types: RW read and write, RO read only, W1 write 1 to act (reads 0), W1C
write 1 to clear. Registers marked shadowed are written to a shadow copy and
take effect at a commit. Every register is cleared by the debug reset, and
none by the functional reset.

.. list-table:: Register blocks
   :header-rows: 1

   * - Base
     - Block
   * - ``0x0000``
     - global control
   * - ``0x0100``
     - run control and time
   * - ``0x0200``
     - trace funnel
   * - ``0x0400``
     - trace sink
   * - ``0x0500``
     - trigger sequencer
   * - ``0x1000 + 0x200 * p``
     - port ``p``, registers and filters
   * - ``0x1100 + 0x200 * p``
     - port ``p``, event unit

Register access
~~~~~~~~~~~~~~~

Every register is reached through the internal register bus, whose only master is
``nd_config_regs``. Two requesters share it: the APB4 slave and the TAP window. The bus
carries one access at a time. A new access is granted only when the previous one has left
the bus, and when APB and the TAP wait in the same cycle, the side that was not served
last goes first. After a debug reset the APB counts as served last, so the TAP wins the
first tie. An access is never interrupted.

Every access takes five cycles from grant to response. For a write whose APB
transfer completes (PREADY high) in cycle k, the register bus carries it in cycle
k-3, the register holds the new value from cycle k-2, the effective ``dbg_en``
follows in cycle k-1, and an ``RC_CMD`` stop blocks the shells from cycle k. A read that
completes in cycle k returns the value of cycle k-3, the bus cycle of the request, for the
registers from 0x0000 to 0x01FF and from 0x0500 to 0x05FF, and the value of cycle k-2 for the
funnel, sink, port and event-unit registers. The request is on the bus in the
cycle after the grant, every target answers two cycles later, and the ORed answer is
registered once. For APB this means a transfer whose setup phase finds the bus free ends
with PREADY in the sixth access cycle (five wait states): the payload is held at the end of
the setup phase, the request one edge later, and the grant follows. A transfer that loses the
bus to a TAP access waits four more cycles.

.. list-table:: APB4 behaviour
   :header-rows: 1

   * - Item
     - Rule
   * - Start
     - The payload (PADDR, PWRITE, PWDATA, PSTRB, PPROT) is held at the first edge with
       PSEL high, and the transfer waits for the bus from the next edge at which PSEL and
       PENABLE are high. The requester shares the debug reset, so its outputs can change
       at the fall, and a payload held at that edge is never granted. A transfer whose
       setup phase is in cycle L+1 or earlier, the first cycle after a debug reset
       included, is served as if its setup phase were cycle L+2 (PREADY in cycle L+8).
   * - PADDR
     - 16-bit byte address. Bits 1:0 are ignored.
   * - PSTRB
     - Byte enables for every writable bit, command bits included. A lane whose strobe is
       low is left unchanged (for command registers, treated as zero).
   * - PPROT
     - PPROT[1] low marks a secure access. PPROT[0] and PPROT[2] are ignored.
   * - PSLVERR
     - Given with PREADY when no target answers the address (no region decodes it), and for
       a write that the trigger sequencer refuses while it is enabled (see "Writes while
       enabled"), and for an access to a port's read-out offsets (``NI_*``) that the port
       refuses (see "Network interface read-out"). Otherwise a read or write of an unused
       or read-only offset inside a region is answered, ignored and reads as zero, with no
       error.
   * - PRDATA
     - Read data. Zero with PSLVERR.
   * - Debug reset
     - While dbg_rst_n is low, PREADY stays low and no transfer completes.

Addresses without a target return PSLVERR. These are 0x0600 to 0x0FFF and everything
from ``0x1000 + 0x200 * NUM_PORTS`` up (0x3000 with 16 ports).

Global registers (0x0000 to 0x00FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All registers below are cleared by the debug reset only. Unused offsets read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x4E440100
     - Identification value
   * - 0x004
     - PARAMS
     - 7:0 / 11:8 / 15:12 / 23:16
     - RO
     - NUM_PORTS / 4 / NUM_CLUSTERS / 48
     - Ports, filters per port, cluster halt lines, time width. Default 0x00304410
   * - 0x008
     - DBG_CTRL
     - 0 DBG_EN
     - RW
     - 0
     - Debug enable, gated by the dbgen pin
   * -
     -
     - 1 SEC_EN
     - RW, secure write only
     - 0
     - Secure debug enable, gated by spiden and by the effective debug enable. A
       non-secure write (PPROT[1] high, and every TAP write) leaves it unchanged, for set
       and clear alike.
   * -
     -
     - 2 FN_RST_REQ
     - RW
     - 0
     - Drives fn_rst_req as a level until it is written back to zero
   * - 0x00C
     - DBG_STATUS
     - 0 / 1 / 2 / 3 / 4
     - RO
     - 0
     - dbgen pin, spiden pin, effective dbg_en, effective sec_dbg_en, fn_rst_active.
       Pins are shown after their two-flop synchronizer.
   * - 0x010
     - COMMIT
     - P-1:0
     - W1, reads 0
     - 0
     - Port mask. A one pulses commit[p] in the cycle after the bus cycle of the write.
   * - 0x014
     - COMMIT_PENDING
     - P-1:0
     - RO
     - 0
     - Commit of port p waiting for its boundary

The effective enables are dbg_en = DBG_EN and dbgen, and sec_dbg_en = SEC_EN and spiden
and dbg_en. Both are flop outputs. dbg_en follows a DBG_CTRL write two cycles after the
bus cycle of the write. A change of the dbgen or spiden pin in cycle *c* reaches dbg_en and
sec_dbg_en in cycle *c* + 3 (two synchronizer flops, then the enable flop). DBG_CTRL, both
enables and the pin synchronizers are cleared just after edge 1 of a debug reset, and
FN_RST_REQ at edge 2 (see "Clocks and resets").

Port registers (port block + 0x000 to 0x0FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port p's block starts at 0x1000 + p * 0x200. Its event unit occupies the upper half of
the block. Every register is cleared by the debug reset only and resets to zero.
Registers marked shadowed are written to a shadow copy and read back the shadow, and
the port uses the active copy.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Meaning
   * - 0x000
     - PORT_RC
     - 1:0 GRAN
     - RW, not shadowed
     - Granularity (0 beat, 1 burst, 2 transaction). Applies at the shell's next stop or
       step. The value 3 is reserved.
   * - 0x004
     - PORT_STATUS
     - 0 / 1 / 2 / 3
     - RO
     - Shell stopped, settled, quiescent, step pending
   * -
     -
     - 9:4
     - RO
     - Shell wait bits: AW, W pending, AR, open burst, writes outstanding, reads
       outstanding
   * -
     -
     - 12 / 13 / 14 / 15
     - RO
     - Commit pending, monitor idle, event unit idle, encoder idle
   * - 0x008
     - PORT_TRACE
     - 3:0 / 4 / 5 / 7:6
     - RW, shadowed
     - Trace enable per filter, first data beat in records, statistics filter enable,
       statistics filter select
   * - 0x00C
     - PORT_HIST
     - 15:0 / 19:16
     - RW, shadowed
     - Latency histogram base, bin width shift
   * - 0x010
     - PORT_UNTRACKED
     - 31:0
     - RO
     - Untracked commands (monitor count)
   * - 0x014
     - NI_INDEX
     - 5:0 ENTRY / 13:8 LIST_ID
     - RW, read-out
     - Table entry and per-ID list of the next capture. A write takes a capture
       (see "Network interface read-out").
   * - 0x018
     - NI_CHANGE
     - 31:0
     - RO, read-out
     - Change count, live
   * - 0x01C
     - NI_CAP_CHANGE
     - 31:0
     - RO, read-out
     - Change count of the capture
   * - 0x020
     - NI_ENT_CTRL
     - 0 VALID / 1 WRITE / 2 OLD / 3 DATA_DONE / 6:4 PROT / 9:8 BURST / 14:12 SIZE /
       21:16 ID / 31:24 LEN
     - RO, read-out
     - Captured entry
   * - 0x024
     - NI_ENT_ADDR
     - 31:0
     - RO, read-out
     - Captured entry's address, zero for a secure entry unless ``sec_dbg_en``
   * - 0x028 / 0x02C
     - NI_ENT_ISSUE_LO / NI_ENT_ISSUE_HI
     - 31:0 / 15:0
     - RO, read-out
     - Captured entry's ISSUE time
   * - 0x030
     - NI_ENT_LINKS
     - 7:0 BEATS / 13:8 NEXT_ID / 15 NEXT_ID_VALID / 21:16 NEXT_W / 23 NEXT_W_VALID
     - RO, read-out
     - Captured entry's beats done and successors
   * - 0x034
     - NI_SUM_OPEN
     - 5:0 READS / 13:8 WRITES / 24:16 EARLY_BEATS
     - RO, read-out
     - Open tracked reads and writes, early write beats held
   * - 0x038
     - NI_SUM_UNTR
     - 11:0 UNTRACKED_OPEN
     - RO, read-out
     - Untracked commands open
   * - 0x03C
     - NI_SUM_HEADS
     - 5:0 RD_HEAD / 7 RD_BUSY / 13:8 WR_HEAD / 15 WR_BUSY / 21:16 W_HEAD / 23 W_BUSY
     - RO, read-out
     - List heads of LIST_ID and of the W order
   * - 0x064 / 0x094
     - NI_AW_CTRL / NI_AR_CTRL
     - 0 VALID / 1 WAIT / 6:4 PROT / 9:8 BURST / 14:12 SIZE / 21:16 ID / 31:24 LEN
     - RO, read-out
     - Captured withheld AW and AR
   * - 0x068 / 0x098
     - NI_AW_ADDR / NI_AR_ADDR
     - 31:0
     - RO, read-out
     - Their addresses, zero when PROT[1] is low unless ``sec_dbg_en``
   * - 0x0C4
     - NI_W_CTRL
     - 0 VALID / 1 WAIT / 2 LAST / 3 NONSECURE / 15:8 STRB
     - RO, read-out
     - Captured withheld W beat. STRB reads zero unless NONSECURE or ``sec_dbg_en``
   * - 0x0C8 / 0x0CC
     - NI_W_DATA_LO / NI_W_DATA_HI
     - 31:0
     - RO, read-out
     - Its data, zero unless NONSECURE or ``sec_dbg_en``

The withheld-request registers sit in the three unused words behind filters 0,
1 and 2 (filter f's block ends at +0x20). Offsets marked read-out follow the access rules of "Network interface read-out":
they answer only while the port's shell reports stopped and ``dbg_en`` is high,
and are refused with an error otherwise.

Filter f (0 to 3) occupies 0x040 + f * 0x030. All filter registers are RW and shadowed.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
   * - +0x00
     - FLT_CTRL
     - 0 EN, 1 ADDR_EN, 2 DATA_EN, 3 ID_EN, 4 DIR_EN, 5 PROT_EN, 6 DIR (1 write),
       10:8 PROT_VAL, 14:12 PROT_MASK, 21:16 ID_VAL, 29:24 ID_MASK
   * - +0x04 / +0x08
     - FLT_ADDR_LO / FLT_ADDR_HI
     - Inclusive address range
   * - +0x0C / +0x10
     - FLT_DATA_LO / FLT_DATA_HI
     - Data value, bits 31:0 and 63:32
   * - +0x14 / +0x18
     - FLT_MASK_LO / FLT_MASK_HI
     - Data mask, bits 31:0 and 63:32
   * - +0x1C
     - FLT_THRESH
     - Match count threshold
   * - +0x20
     - FLT_ACTION
     - 0 stop, 1 halt, 2 interrupt, 3 trace trigger

Commit
^^^^^^

A COMMIT write sets the port's pending flag in the cycle after the commit pulse. The
whole shadow set (filters, PORT_TRACE, PORT_HIST) is copied to the active set at the end
of the first cycle in which the flag is set and mon_idle, ev_idle and enc_idle are all
high. The flag clears with the copy, and the new set is in use from the next cycle. The
copy takes the shadow as it stands in the copy cycle. So a shadow write made while the
commit is pending is part of the copy, except a write that lands in the copy cycle
itself, which stays in the shadow until the next commit. A commit pulse that arrives in
a copy cycle leaves the flag set, and a second copy follows. During a global stop a port
may not drain, and its commit then waits for continue.

Run-control registers (0x0100 to 0x01FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stop network merges every source into one stop, continue and step decision per
cycle (the merge cycle), registers it once, and delivers it through one flop per shell.
So every enabled shell acts in the same cycle. The stages line up with the match
pipeline as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 3
     - Event unit sets its trigger flop (ev_trig_*) at the end of the cycle
   * - 4
     - Merge of all sources, global stop registered at the end of the cycle
   * - 5
     - rc_stop[p] = stop and RC_PORT_EN[p] registered at the end of the cycle
   * - 6
     - Shells block, RC_STOP_TIME is the global time of this cycle

Sources and their paths into the merge cycle:

.. list-table::
   :header-rows: 1

   * - Source
     - Enable
     - Reaches the merge
   * - ev_trig_stop / halt / irq / trace of any port
     - RC_SRC_EN[0]
     - In the cycle after the trigger flop is set
   * - halt_in[c] rising edge
     - RC_SRC_EN[1 + c]
     - Two-flop synchronizer, then edge detect: two or three cycles after the change
   * - dbg_req rising edge
     - RC_SRC_EN[NUM_CLUSTERS + 1]
     - As halt_in
   * - RC_CMD write
     - always enabled
     - In the cycle after the bus cycle of the write, so shells act three cycles after it
   * - trigger sequencer stage actions
     - SEQ_CTRL.EN
     - In the cycle in which the stage completes, the merge cycle of its event

Rules:

* Stop beats continue and continue beats step. A losing request is dropped, not
  deferred. This holds for sources meeting in one merge cycle and for several bits set
  in one RC_CMD write.
* A stop while the network is already stopped is delivered to the shells again but
  changes neither RC_STOP_SRC, RC_STOP_TIME nor RC_IRQ_STATUS[1].
* rc_continue[p] = continue and RC_PORT_EN[p]. rc_step[p] = step and RC_STEP_MASK[p] and
  RC_PORT_EN[p]. RC_PORT_EN and RC_STEP_MASK are sampled in the fan-out cycle (cycle 5).
* halt_req[c] is set in cycle 6 of a stop when RC_HALT_CTRL.HALT_ON_STOP[c] is set, and in
  cycle 6 of a trigger with the halt action (a filter trigger or a sequencer stage) when
  RC_HALT_CTRL.HALT_ON_TRIG[c] is set. It is
  cleared when a continue is delivered. A set and a clear in one cycle leave it set.
* trace_trigger is a one-cycle pulse in cycle 5 for any ev_trig_trace and for a sequencer stage
  with the trace action.
* irq = OR of (RC_IRQ_STATUS and RC_IRQ_EN), registered. RC_IRQ_STATUS[0] is set by a
  filter trigger or a sequencer stage with the interrupt action, RC_IRQ_STATUS[2] when the
  sequencer's last stage completes, RC_IRQ_STATUS[1] by a stop that stops a running
  network. Write-1-to-clear. A new event in the same cycle as the clear keeps the bit.
* Halt inputs and the pin act on edges only. A line that is already high when its
  enable, dbg_en or the reset goes away gives no stop.
* With dbg_en low no stop, continue, step, halt request, interrupt or trace trigger
  leaves the network, sources and commands are dropped, and the stopped state and the
  halt requests are cleared. halt_req and irq are low from the cycle after the first
  cycle with dbg_en low. The shells see dbg_en low and release a stop themselves.
  Sticky status bits are kept.
* The debug reset clears the network at its fall, except for the flops that the shells,
  the sink and the block's outputs sample: the merge and fan-out flops of stop, continue,
  step and halt, the trace trigger, RC_PORT_EN, RC_STEP_MASK, RC_HALT_CTRL, RC_IRQ_EN,
  RC_IRQ_STATUS, halt_req, irq and every register and state flop of the trigger sequencer. These take the reset at edges 2 to L+2, so halt_req and
  irq change only at clock edges.

.. list-table:: Run-control registers (all cleared by the debug reset only)
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - RC_CMD
     - 0 STOP, 1 CONTINUE, 2 STEP
     - W1, reads 0
     - 0
     - Commands
   * - 0x104
     - RC_PORT_EN
     - P-1:0
     - RW
     - all ones
     - Ports that receive stop, continue and step (rc_port_en)
   * - 0x108
     - RC_STEP_MASK
     - P-1:0
     - RW
     - all ones
     - Ports that a STEP command steps
   * - 0x10C
     - RC_SRC_EN
     - 0 / NUM_CLUSTERS:1 / NUM_CLUSTERS+1
     - RW
     - all ones
     - Port triggers, halt inputs, debug request pin
   * - 0x110
     - RC_HALT_CTRL
     - NUM_CLUSTERS-1:0 HALT_ON_STOP, 8+NUM_CLUSTERS-1:8 HALT_ON_TRIG
     - RW
     - 0 / all ones
     - Clusters halted by a stop, clusters halted by a trigger with the halt action
   * - 0x114
     - RC_STATUS
     - 0 / 1 / 2 / 3
     - RO
     - 0
     - Stopped, all enabled ports stopped, all enabled ports settled, irq
   * -
     -
     - 4
     - W1C
     - 0
     - A trace trigger has fired. Set at the end of the merge cycle of the trigger
       (cycle 4). A trigger in the cycle of a write that clears the bit keeps it.
   * - 0x118
     - RC_STOP_SRC
     - 15:0 / 19:16 / 20 / 21 / 22
     - RO
     - 0
     - Every source that fired in the merge cycle of the last stop: ports, halt inputs,
       pin, command, trigger sequencer
   * - 0x11C / 0x120
     - RC_STOP_TIME_LO / HI
     - 31:0 / 15:0
     - RO
     - 0
     - Global time of the first blocked cycle of the last stop
   * - 0x124
     - RC_STOPPED
     - P-1:0
     - RO
     - 0
     - Shell stopped bits
   * - 0x128
     - RC_SETTLED
     - P-1:0
     - RO
     - 0
     - Shell settled bits
   * - 0x12C
     - RC_STEP_PENDING
     - P-1:0
     - RO
     - 0
     - Shell step pending bits
   * - 0x130
     - RC_IRQ_STATUS
     - 0 / 1 / 2
     - W1C
     - 0
     - Trigger or sequencer stage with interrupt action, stop, sequencer done
   * - 0x134
     - RC_IRQ_EN
     - 2:0
     - RW
     - 0
     - Interrupt enables
   * - 0x138
     - TIME_LO
     - 31:0
     - RO
     - 0
     - Global time, bits 31:0, of the cycle in which the read request is on
       the register bus. The read captures bits 47:32 of that cycle for
       TIME_HI.
   * - 0x13C
     - TIME_HI
     - 15:0
     - RO
     - 0
     - Bits 47:32 captured by the last TIME_LO read
   * - 0x140
     - RC_QUIESCENT
     - P-1:0
     - RO
     - 0
     - Shell quiescent bits

APB and the TAP share the TIME_HI capture, so a TIME_LO read by one of them between the
other's TIME_LO and TIME_HI reads changes the value the other sees.

Trigger sequencer registers (0x0500 to 0x05FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer answers at 0x0500 to 0x05FF, two cycles after the request like the run-control
registers, and is open to non-secure access. Stage s (0 to 3) occupies 0x540 + s * 0x20. Unused
offsets read 0 and ignore writes, except that a write to 0x540 to 0x5BF while EN is set is
refused with an error (see "Writes while enabled").

.. list-table:: Trigger sequencer registers (all cleared by the debug reset only)
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x500
     - SEQ_CTRL
     - 0 EN
     - RW
     - 0
     - Sequencer enabled. Setting it arms the sequencer
   * -
     -
     - 1 ARM
     - W1, reads 0
     - 0
     - Arm again (stage 0, count 0, DONE clear) when EN stays set
   * -
     -
     - 9:8 LAST
     - RW, refused while EN is set unless unchanged
     - 0
     - Index of the last stage
   * - 0x504
     - SEQ_STATUS
     - 1:0 STAGE, 4 DONE, 31:16 COUNT
     - RO
     - 0
     - Current stage, sequence done, events counted in the current stage
   * - 0x508 / 0x50C
     - SEQ_DONE_TIME_LO / HI
     - 31:0 / 15:0
     - RO
     - 0
     - Global time two cycles after the last stage completed
   * - 0x540 + s * 0x20
     - SEQ_MASK_LO(s)
     - 31:0
     - RW, refused while EN is set
     - 0
     - Event lines 31:0 (ports 0 to 7, line 4p + f)
   * - 0x544 + s * 0x20
     - SEQ_MASK_HI(s)
     - 31:0
     - RW, refused while EN is set
     - 0
     - Event lines 63:32 (ports 8 to 15)
   * - 0x548 + s * 0x20
     - SEQ_MASK_EXT(s)
     - 3:0 HALT, 4 PIN
     - RW, refused while EN is set
     - 0
     - Event lines 67:64 (halt_in rising edges) and 68 (dbg_req rising edge)
   * - 0x54C + s * 0x20
     - SEQ_COUNT(s)
     - 15:0
     - RW, refused while EN is set
     - 0
     - Events that complete the stage (0 acts as 1)
   * - 0x550 + s * 0x20
     - SEQ_TIMEOUT(s)
     - 31:0
     - RW, refused while EN is set
     - 0
     - Counted cycles before a return to stage 0 (0 no timeout, ignored for stage 0)
   * - 0x554 + s * 0x20
     - SEQ_ACTION(s)
     - 3:0 ACTION, 8 RESTART
     - RW, refused while EN is set
     - 0
     - Actions on completion (bit 0 stop, 1 halt, 2 interrupt, 3 trace trigger), restart by
       an event of the previous stage

Mask bits of lines that the block does not have (ports from ``NUM_PORTS`` up) are not stored and
read 0.

Event unit registers (port block + 0x100 to 0x1FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~


Offsets are from the port block. Every register is 32 bits. A write to a read-only offset, or to
an unmapped offset inside 0x100 to 0x1FF, is accepted and ignored, and an unmapped offset reads
0.

.. list-table:: Event unit registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x100
     - EV_CTRL
     - W1
     - 0
     - bit 0 SNAPSHOT, bit 1 CLEAR, reads 0
   * - 0x104 + 4f
     - EV_MATCH[f]
     - RO, live
     - 0
     - match counter of filter f (0 to 3)
   * - 0x114, 0x118
     - EV_CYCLES_LO, _HI
     - RO, snapshot
     - 0
     - total cycles, bits 31:0 and 47:32
   * - 0x11C, 0x120
     - EV_BUSY_LO, _HI
     - RO, snapshot
     - 0
     - busy cycles, bits 31:0 and 47:32
   * - 0x124
     - EV_RLAT_MIN
     - RO, snapshot
     - 0xFFFFFFFF
     - read latency minimum
   * - 0x128
     - EV_RLAT_MAX
     - RO, snapshot
     - 0
     - read latency maximum
   * - 0x12C, 0x130
     - EV_RLAT_SUM_LO, _HI
     - RO, snapshot
     - 0
     - read latency sum, bits 31:0 and 47:32
   * - 0x134
     - EV_RLAT_COUNT
     - RO, snapshot
     - 0
     - read completions counted
   * - 0x138 to 0x148
     - EV_WLAT_*
     - RO, snapshot
     - as read
     - write latency set, same layout as the read set
   * - 0x14C
     - EV_CRC
     - RO, snapshot
     - 0
     - CRC-32 signature
   * - 0x150
     - EV_TRIG_STATUS
     - RO, live
     - 0
     - bit f set when filter f has fired since the last clear
   * - 0x180 + 4b
     - EV_RHIST[b]
     - RO, snapshot
     - 0
     - read histogram bin b (0 to 15)
   * - 0x1C0 + 4b
     - EV_WHIST[b]
     - RO, snapshot
     - 0
     - write histogram bin b (0 to 15)

Debug access port
-----------------

The TAP follows IEEE 1149.1 with a 4-bit instruction register and no boundary-scan
register. TDO changes on the falling edge of TCK and tdo_en is high in Shift-IR and
Shift-DR. Test-Logic-Reset (by trst_n or by TMS) selects IDCODE.

.. list-table:: Instructions (IR capture value 0b0001)
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
   * - 0b0001
     - IDCODE
     - 32 bits, 0x14E44001 (version 1, part 0x4E44, manufacturer field zero, bit 0 set).
       The value is the IDCODE_VALUE parameter of nd_tap.
   * - 0b1000
     - DBG_ACCESS
     - 50-bit register window, below
   * - 0b1111 and every other code
     - BYPASS
     - 1 bit, captures 0

Bits are shifted LSB first.

.. list-table:: DBG_ACCESS data register
   :header-rows: 1

   * - Bits
     - Shifted in
     - Shifted out (captured at Capture-DR)
   * - 0
     - GO: issue an access at Update-DR
     - BUSY: the previous access has not finished
   * - 1
     - WRITE
     - ERROR
   * - 17:2
     - ADDR, byte address (bits 1:0 ignored)
     - zero
   * - 49:18
     - WDATA
     - RDATA of the last completed access, zero when BUSY

A scan with GO set issues one access at Update-DR, and the next scan returns its result.
A read therefore takes two scans, and the second scan can carry the next access. TAP
accesses are never secure and always write all four bytes.

A scan that captures BUSY, or that captures while the TCK side is in debug reset, issues
nothing at its Update-DR, whatever GO says. ERROR is set when the last access found no
target or was a write that the trigger sequencer refused, when a debug reset has happened since the last completed access (an access in
flight at the reset is lost), and while the TCK side is in debug reset.

The crossing uses a request toggle on TCK and an acknowledge toggle on clk, each seen by
the other side through a two-flop nd_sync. The clk side performs the access on
nd_config_regs' TAP port. Both toggles and the request payload are cleared by the debug
reset (released into TCK by its own nd_rst_sync), never by trst_n, so a TAP reset alone
cannot create a request. The TCK side leaves the debug reset three TCK edges after
dbg_rst_n rises (two synchronizer flops and a ready flop), and a scan that captures
before that reports ERROR and issues nothing.

Run-Test/Idle between accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At 24 MHz TCK a debugger must spend at least 5 TCK cycles in Run-Test/Idle between the
Update-DR of one DBG_ACCESS scan and the Select-DR-Scan of the next, so that the next
scan never reports BUSY. The access completes at most 13 clk cycles (135 ns) after
Update-DR: up to three cycles in the request synchronizer (one for metastability), one
to start, four behind an APB access that holds the bus, and five for the access. The
acknowledge then needs up to three TCK edges through its synchronizer before Capture-DR,
which comes two edges after Run-Test/Idle is left. Going straight from Update-DR to
Select-DR-Scan always reports BUSY. At a slower TCK fewer cycles are needed.
The count is of TCK cycles spent in Run-Test/Idle. OpenOCD's ``drscan`` already
ends with one of them, so ``runtest 4`` after each scan meets the rule.
