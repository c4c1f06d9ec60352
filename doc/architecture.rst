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
                                                                 |
                                                      [trace port] -> trc_* pins
                                                          (trc_clk)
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

The filter side (``nd_port_monitor_match``) turns each filter's address range
into beat intervals of the AW and AR bursts in cycle 1 and runs the compares
in cycle 2. It also holds one match flag per entry and filter, which is what
makes a transaction match a filter once however many of its beats hit.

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
carries the loss count.

A count is sent on its own, in a two-word loss record, only when the source
is idle. No traced completion may have been presented or queued for 16
cycles, the queue must be empty, and the funnel FIFO must read empty with no
record on the port. As long as any record of the source still waits, a
transaction record will follow it and can carry the count, and a loss
record would only take a turn of the arbitration that a transaction record
could have used. The interface description gives the cycle in which the
loss record is built once the source goes quiet.

Take a port that completes two transactions a cycle in bursts, while the
sink takes a word of its FIFO every fourth cycle. The queue overflows, most
records are dropped for space, and each full record that still gets in
carries the count of the drops before it. In a pause of 40 cycles between
bursts the FIFO still holds records, so no loss record is sent, and the
count rides on the first full record of the next burst. Only when the
traffic stops and the FIFO has drained does the last count go out as a loss
record.

Everything in the encoder is on the debug reset. It sees the functional
reset only through one flop loaded from ``fn_rst_n_clk``, which flushes the
queue in cycles 2 to L+2 and counts what it held as lost. The queue pointers
and the loss counts all follow that flop. Cleared at the asynchronous fall
instead, it could reach some of them and not others when the fall came just
before edge 0, and records plus losses would no longer equal the matches.

Port registers
~~~~~~~~~~~~~~

Filters, thresholds, actions and the trace and statistics selects are
written to a shadow copy. A commit copies the shadow to the active set at
the port's next quiescent boundary, as the monitor sees it, after the last
completion has left the event unit and the encoder. No transaction is then
judged partly by the old set and partly by the new one.

Network interface read-out
--------------------------

When a debugger stops the fabric, the first question is usually where every
transaction is. The port slices already hold that picture. The read-out
makes it readable through each port's ``NI_*`` registers while the port is
stopped, and it tracks nothing of its own.

What a stopped fabric holds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stopped shell withholds request handshakes at its upstream side, so the
request it holds back is still on its ``s_`` wires with VALID high, and AXI
keeps its payload stable until the handshake. At an initiator port this is
the initiator's next request. At a target port the upstream side is the NoC,
so the withheld request is the head of the network interface's queue towards
that target. The monitor's outstanding table holds every tracked transaction
that has passed the port and not completed, with the beats it has moved so
far and its place in the per-ID lists and in the W order.

A walk of every port therefore places each transaction. One that is open at
an initiator port and at a target port is at its target. One that is open at
an initiator port and withheld by a target shell is at the head of a NoC
queue. One that is open at an initiator port and at no target port is
inside the NoC, queued further back or as a response on its way to the
initiator. A target port with more than 38 transactions open keeps the rest
untracked, and they show only in its UNTRACKED_OPEN count, so software must
allow that many unmatched transactions at such a port. A NoC can also give a
transaction another ID towards its target, so we match on direction,
address and length.

Where the parts live
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Part of the read-out
   * - Shell
     - ``sh_held``, one bit each for AW, W and AR, high when upstream VALID
       is high and the channel has no handshake in that cycle
   * - Monitor
     - The live change count ``ni_change`` and the capture ``ni_captured``,
       which holds the entry that ``NI_INDEX.ENTRY`` selects, the open,
       untracked and early-beat counts, the list heads of ``LIST_ID`` and of
       the W order, and the change count of the capture cycle
   * - Port registers
     - ``NI_INDEX``, the capture of the withheld AW, AR and W beat with their
       payloads from the upstream wires, the access rule and the secure rule

The withheld bit is upstream VALID without a handshake, and not the shell's
waiting bit. Waiting means that a downstream VALID is pending, which is a
request the shell lets finish. A request that the shell holds back never
reaches the downstream side, so on a settled port its waiting bit is low and
the request would look absent (R74). We report the waiting bit beside it as
WAIT, so software also sees a request that is still allowed through.

The monitor builds its capture from the table's flops through a selection of
its own and registers it in one cycle. It shares no path with the lookups of
the pipeline. B and R keep flowing while a port is stopped, and a port that
returns a long read has an R lookup in every cycle, so a selection that
waited for a free cycle on the lookup paths would not load until the burst
ended (R78). Handshakes of the last two cycles are still in the input and
lookup stages when the capture is taken, so the capture shows the table
without them. An entry whose completion is in the compare stage still has
its busy bit, but the lists have already moved on, so the selection shows it
as closed.

The port registers take the withheld requests at the same edge as the
monitor's capture. These are the requests of the capture cycle itself, while
the table lags by the two cycles that a handshake spends in the pipeline.
The registers apply the secure rule when a word is read, with ``sec_dbg_en``
of that read, so a capture taken while secure debug was on is hidden again
once it is off. A W beat carries no ID, and its owner is known only from the
W order. The monitor gives its half of that test (a tracked, non-secure head
with no untracked AW ahead of it and no W handshake in the input stage), and
the port registers AND it with the captured VALID into NONSECURE. Without
the last two conditions, the beat of an untracked secure write ahead of the
head, or the first beat of a secure write right after a non-secure WLAST,
would be shown without secure debug (R76).

Every ``NI_*`` access needs the port stopped and ``dbg_en`` high in its
request cycle, and any other access is refused with an error. A running port
changes its table in nearly every cycle, so a walk there would mix states.
The error tells software that the port is not stopped, where zeros would
look like an empty port.

Change count
~~~~~~~~~~~~

A stopped port does not stand still. B and R are never blocked, W beats
still owed to passed AWs go on, steps and the coupling cases pass requests,
and a functional reset empties the table. Commands rarely pass, so a walk can
find the allocations unchanged while beat counts, DATA_DONE, freed entries
and the withheld W beat have moved (R75). A walk takes a capture and several
reads per entry, which is over a thousand cycles through APB, so it can
easily straddle such a change.

Holding B and R would freeze the port, but it is not an option. At
transaction granularity a port settles only once nothing is outstanding,
which needs the responses, and a response held at one initiator port can
back up the NoC's response paths that other ports share. The shell would
also need gates on two more channels of the traffic path.

Instead the monitor counts. ``NI_CHANGE`` advances in every cycle in which
any of the five channels had a handshake, counted at the monitor's input
stage, so it moves with exactly the handshakes that the captures see. A
functional reset empties the table without a handshake, so the count also
advances once at the edge at which the monitor sees its tracking cleared
(R77). Software reads ``NI_CHANGE``, walks, and reads it again. Equal values
mean that every capture of the walk saw the same state, and otherwise it
walks again. Once the open responses have drained, the port holds still
until a step or a reset. Each capture also carries its own count in
``NI_CAP_CHANGE``, so software can tell which captures of a failed walk
agree.

Ordering
~~~~~~~~

ISSUE looks like the natural sort key, but the time base restarts at a debug
reset, and every command taken while the reset holds it gets ISSUE 0.
Tracking runs through the debug reset, so the table can hold entries of both
time bases at once (R79). Software therefore orders entries by the links.
``NI_SUM_HEADS`` gives the oldest read and the oldest write of the ID in
``LIST_ID`` and the oldest write in the W order, and each entry's NEXT_ID and
NEXT_W name the next younger one. OLD marks the entries whose command came
before the current time base, so their ISSUE cannot be compared with the
others.

Example
~~~~~~~

Take the DMA engine on initiator port 4 and a memory target on port 9.
Software stops all 16 ports by command at transaction granularity
(``PORT_RC.GRAN`` 2). Every transaction here is non-secure (PROT 2), INCR
(BURST 1) with 8-byte beats (SIZE 3). At the stop the DMA has four
transactions on their way.

.. list-table::
   :header-rows: 1
   :widths: 8 10 8 8 16 50

   * - Name
     - Kind
     - ID
     - LEN
     - Address
     - Where it is
   * - A
     - write
     - 3
     - 15
     - 0x8000_0000
     - passed port 4 and port 9 with all 16 beats, the target has not sent
       its B yet
   * - B
     - read
     - 3
     - 3
     - 0x8000_2000
     - passed port 4, at the head of the NoC's read queue towards port 9,
       held back by port 9's shell
   * - C
     - read
     - 3
     - 0
     - 0x8000_3000
     - passed port 4 after B, queued behind B in the NoC
   * - D
     - write
     - 4
     - 7
     - 0x8000_4000
     - AW offered at port 4 and held back by its shell, no W beat offered
       yet

Software walks port 4 by reading ``NI_CHANGE``, writing ``NI_INDEX`` with
ENTRY 0 to 37 and LIST_ID 3, reading the entry and summary words after each
write, and reading ``NI_CHANGE`` again. Say the table has A in entry 0, B in
entry 1 and C in entry 2. The summary and withheld words are the same in
every capture of the walk.

.. list-table:: Walk of port 4
   :header-rows: 1
   :widths: 14 20 16 50

   * - Capture
     - Register
     - Value
     - Fields
   * - ENTRY 0
     - NI_ENT_CTRL
     - 0x0F03_312B
     - VALID, WRITE, DATA_DONE, PROT 2, BURST 1, SIZE 3, ID 3, LEN 15
   * -
     - NI_ENT_ADDR
     - 0x8000_0000
     -
   * -
     - NI_ENT_LINKS
     - 0x0000_0010
     - BEATS 16, no successor
   * - ENTRY 1
     - NI_ENT_CTRL
     - 0x0303_3121
     - VALID, read, ID 3, LEN 3
   * -
     - NI_ENT_ADDR
     - 0x8000_2000
     -
   * -
     - NI_ENT_LINKS
     - 0x0000_8200
     - BEATS 0, NEXT_ID 2 with NEXT_ID_VALID
   * - ENTRY 2
     - NI_ENT_CTRL
     - 0x0003_3121
     - VALID, read, ID 3, LEN 0
   * -
     - NI_ENT_ADDR
     - 0x8000_3000
     -
   * -
     - NI_ENT_LINKS
     - 0x0000_0000
     - BEATS 0, no successor
   * - ENTRY 3 to 37
     - NI_ENT_CTRL
     - 0x0000_0000
     - VALID low
   * - every
     - NI_SUM_OPEN
     - 0x0000_0102
     - READS 2, WRITES 1, EARLY_BEATS 0
   * - every
     - NI_SUM_UNTR
     - 0x0000_0000
     - UNTRACKED_OPEN 0
   * - every
     - NI_SUM_HEADS
     - 0x0000_8081
     - RD_HEAD 1, WR_HEAD 0, W_BUSY low
   * - every
     - NI_AW_CTRL
     - 0x0704_3121
     - VALID, WAIT low, PROT 2, BURST 1, SIZE 3, ID 4, LEN 7
   * - every
     - NI_AW_ADDR
     - 0x8000_4000
     -
   * - every
     - NI_AR_CTRL, NI_W_CTRL
     - 0x0000_0000
     - nothing withheld

A walk of port 9 in the same way finds A in entry 5 there, and the read that
port 9's shell holds back.

.. list-table:: Walk of port 9
   :header-rows: 1
   :widths: 14 20 16 50

   * - Capture
     - Register
     - Value
     - Fields
   * - ENTRY 5
     - NI_ENT_CTRL
     - 0x0F03_312B
     - as A at port 4
   * -
     - NI_ENT_ADDR
     - 0x8000_0000
     -
   * -
     - NI_ENT_LINKS
     - 0x0000_0010
     - BEATS 16, no successor
   * - any other
     - NI_ENT_CTRL
     - 0x0000_0000
     - VALID low
   * - every
     - NI_SUM_OPEN
     - 0x0000_0100
     - READS 0, WRITES 1
   * - every
     - NI_SUM_HEADS
     - 0x0000_8500
     - WR_HEAD 5, RD_BUSY and W_BUSY low
   * - every
     - NI_AR_CTRL
     - 0x0303_3121
     - VALID, WAIT low, PROT 2, BURST 1, SIZE 3, ID 3, LEN 3
   * - every
     - NI_AR_ADDR
     - 0x8000_2000
     -
   * - every
     - NI_AW_CTRL, NI_W_CTRL
     - 0x0000_0000
     - nothing withheld

A is open at both ports, so it is at the target and waits for its B. B is
open at port 4 and is port 9's withheld AR, so it is at the head of the
NoC's queue towards port 9. Its WAIT is low because port 9's shell has never
offered it to the target. C is open at port 4 and nowhere else, so it is
inside the NoC, and the link from entry 1 to entry 2 says it came after B,
which is the order in which the NoC delivers them. D has not left the DMA.
Port 9 sees ID 3 because this NoC kept the ID. If the target answers A
during the walks, ``NI_CHANGE`` moves at port 9 and, once the B has crossed
the NoC, at port 4 too, and the second walk finds A gone from both ports.

Cost
~~~~

The read-out is one registered selection per port. The monitor holds nine
32-bit capture words and the live count, the table gains a direction flag
and a data-done flag per entry, and the port registers hold the index and
the withheld AW, AR and W beat. The selection reads the table's flops and
feeds only these registers, and ``sh_held`` feeds only the port registers,
so no traffic path gains a gate and the monitor's lookup stages are
unchanged. The index and capture buses come straight from flops on both
sides, so ``syn/constraint.sdc`` lists them among the slice inputs with the
short input delay (see "Budgets").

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

The shells and the sink sample the network's outputs on ``dbg_rst_n_clk``,
and ``halt_req`` and ``irq`` leave the block, so none of them may change at
the fall of the debug reset. The merge flops, the fan-out flops, the trace
trigger, the port masks, the halt and interrupt registers and the two output
flops therefore take the debug reset at a clock edge. Each pulse is merged
for all ports by one flop, so a source cleared by the fall reaches every
shell in the same cycle or none. ``dbg_en`` gates the pulses through a single
flop after the fan-out.

Trigger sequencer
~~~~~~~~~~~~~~~~~

A filter trigger sees one condition at one port. The bring-up bugs that this
block is for are orders of events across ports: a DMA writes a buffer, a
cluster reads it too soon, and only then is it worth stopping the fabric.
``nd_trigger_sequencer`` sits inside the stop network and walks through up
to four stages. Each stage waits for a number of events picked by its mask
over 69 lines (every filter of every port, the four halt inputs and the
pin), and when it completes it fires its own actions and hands over to the
next stage. Usually only the last stage carries the stop.

The filter lines come from the event units, one flop per filter set beside
the trigger flops whenever the monitor reports a match for an enabled filter.
They ignore the match counter, its threshold and its action, so a filter
with THRESH 0 can feed the sequencer alone, and a saturated or cleared
counter never hides an event. The halt and pin lines are the network's own
synchronized rising edges, taken before the RC_SRC_EN gates.

The hard part is timing. A sequenced stop has to reach the shells at the
same six cycles as a filter stop, so a stage must decide and fire in the
merge cycle, the same cycle in which the filter triggers arrive. We keep
everything the merge needs in flops: the current stage's mask and actions,
the previous stage's mask for restart, and a flag that says the next event
completes the stage. The merge cycle then adds only one AND-OR over the 69
lines in front of the existing merge. The stage registers are muxed into
those flops at arming, at every stage change, every counted event and every
restart, which is ordinary next-state logic with the whole cycle to spare.

The timeout counts down only in cycles in which the network is not stopped,
because a debugger can keep the fabric frozen for seconds, and a timeout
that ran on during the stop would throw away a sequence that the fabric
itself never had a chance to finish. With RESTART set, an event of the
previous stage while a stage is current enters the stage again, which is
what "the read came within 1,000 cycles of the last write" needs.

An example: stage 0 selects filter 0 of port 4 (DMA writes to a buffer)
with COUNT 1 and no action. Stage 1 selects filter 1 of port 0 (cluster
reads of that buffer) with COUNT 1, TIMEOUT 1,000, RESTART and the stop and
interrupt actions, and SEQ_CTRL.LAST is 1. Writes at cycles 0, 200, 400,
600 and 800 each enter or restart stage 1. A read at 1,100 completes it
300 counted cycles after the last write, so every enabled shell withholds
six cycles after that read's handshake, RC_STOP_SRC shows bit 22, and
SEQ_DONE_TIME and RC_STOP_TIME hold the same time. Without RESTART, stage 1
would have timed out at about cycle 1,000 and the read would have been
missed.

Stage registers and LAST can only be written while the sequencer is
disabled. A running sequence therefore always matches what software reads
back, and a mask that takes three register writes is never seen half
written. A refused write is simply not answered by the target, which the
register block already turns into PSLVERR or a TAP error. The sequencer's
flops take the debug reset on the clocked net, like the merge flops they
feed, and it has no functional reset at all, so a sequence armed before a
functional reset catches the first transactions after it.

Timestamp
~~~~~~~~~

One 48-bit counter is fanned out to the ports through one register stage
each. The counter runs ahead by the depth of the fan-out, so every port sees
the global time of the current cycle. Every monitor samples its copy outside
the debug reset, so the counter and the copies take ``dbg_rst_n_clk`` on
their reset pins and change only just after clock edges.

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
writes the abandoned bursts again and nothing is lost. The memory side of
the port takes the block's clocked functional reset (``snk_rst_n``), so both
sides drop their open bursts at the same edge, and every port output comes
straight from a writer flop. No record crosses a
64-word block, so a decoder can start at any block boundary, which it needs
after a wrap.

A token bucket keeps the sink's W handshakes within the programmed share S
of every sliding 1,024-cycle window. Its depth is S/16 and it is refilled by
the rest of S every 1,024 cycles, so depth plus refill never exceed S. A beat that is raised but not yet accepted
still holds its token, because otherwise a refill during a memory stall
would let one beat too many into the window.

Trace port
~~~~~~~~~~

Stream mode lets a capture device on the board take trace for as long as a
test runs, so the sink is no longer limited to 32 KiB or a share of memory.
The sink stages words in its RAM exactly as for memory mode, and instead of
the AXI writer a small reader (``nd_trace_port``) takes each word out as
soon as it is written and sends it off chip on up to 16 data pins clocked by
``trc_clk``, a clock the board supplies. The reader has its own fetch
request, bank select and read data register, all in the debug domain, so a
functional reset cannot touch the stream and the trace of the reset itself
gets out. A fetch takes the RAM bank after buffer reads and AXI fetches but
before the sink's own write, and the reader needs a word only every fourth
cycle at most, so the funnel hardly notices it.

Words cross into ``trc_clk`` through ``nd_async_fifo``, four flop words with
Gray pointers through ``nd_sync``. On the far side a 64-bit shift register
sends W bits per ``trc_clk`` edge and loads the next word in the edge after
the last transfer of the previous one. The crossing's round trip is about
six cycles, and the reader can push a word every second cycle, so four
entries keep the pins busy at W = 16 with equal clocks. With a slower port
clock the FIFO and then the RAM fill, and the funnel backs up and the
sources count their losses as in every other mode.

An example at W = 4 with ``trc_clk`` at a quarter of ``clk``. The funnel
writes a three-word record into RAM words 0 to 2 at edges 10 to 12. The
reader fetches word 0 in cycle 10, holds it at edge 11 and pushes it at
edge 12, and the ``trc_clk`` side sees it one or two port clocks later. The
pins then carry word 0 in 16 transfers (64 ``clk`` cycles here) with
``trc_start`` on the first, because word 0 begins a block, and words 1 and
2 follow with no idle transfer in between. The block framing of the RAM
passes straight through, so the capture device finds records from the
first ``trc_start`` it sees.

.. code-block:: text

   trc_clk       _/~\_/~\_/~\_/~\_/~\_ ... _/~\_/~\_/~\_/~\_/~\_
   trc_valid     _/~~~~~~~~~~~~~~~~~~~~ ... ~~~~~~~~~~~~~~~~~~~~~~
   trc_start     _/~~~\______________ ... _____________________
   trc_data[3:0] _X w0[3:0] X w0[7:4] X ... X w0[63:60] X w1[3:0] X
   capture            ^ falling edge of trc_clk_out, in mid-transfer

Anything that leaves on the pins is out of the system's memory protection,
so the reader looks at every record header as it pushes it. A record with
SECURE set while secure debug is off goes out as pad words of the same
length, so the framing stays intact. That leaves the decoder without the
port's time and address base, so after replacing a record of port p the
reader also replaces every compact record of p until a full or loss record
of p goes out, even if secure debug comes back in the meantime. Sixteen
held bits and two counters (records replaced, and the loss counts those
records carried) are all this costs, and with the counters the accounting
still closes: delivered plus losses plus withheld equals offered.

The ``trc_clk`` side has no reset pin of its own. A flop on the ``clk`` side
falls with the debug reset's clocked net and for one cycle after a CLEAR,
and a reset synchronizer on ``trc_clk`` turns it into two nets. The pin net
clears the FIFO's read side at once, so it is never out of reset while the
write side is cleared, even with ``trc_clk`` stopped. The clocked net clears
the shift register and the pin flops only at a ``trc_clk`` edge, because a
capture device that sampled a pin flop cleared in mid-period would log a
whole word with part of it missing. A word in flight is therefore either
finished or cut, and the next word after every port reset starts a block.
The width is copied into the ``trc_clk`` domain only while the port side is
in reset, so the SDC can treat it as static.

A CLEAR and a debug reset leave the RAM contents in place. Before stream
mode that let a non-secure debugger clear LOCKED and then read old secure
words through SNK_BUF_DATA. Now a read of any word that has not been
written since the last CLEAR or debug reset returns zero, in every mode. The
sink only needs its write index and one flag that says the index has gone
past the end of the RAM since the clear, so this costs almost nothing.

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

The request side of the bus (arbitration, the active flags and every
``rb_*`` flop), DBG_CTRL, ``dbg_en``, ``sec_dbg_en``, the pin synchronizers
and the TAP crossing's clk side take ``dbg_rst_n_clk`` on their reset pins,
because the shells, the monitors, the stop network and the sink sample them
outside the pin net. The whole cone of ``dbg_en`` is in that group, so no
flop of it samples a flop cleared at the fall. The responses stay on the pin
net, so PREADY is low from the fall and no transfer completes in the reset.
``fn_rst_req`` leaves the block and takes the clocked net as a synchronous
clear.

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
reads, the monitor's lost count and the new flags of its outstanding table,
the ``fn_rst_active`` status bit and the flops behind ``halt_req``, ``irq``
and ``fn_rst_req``. Flops that other flops
read across the reset boundary take the clocked net on their reset pins, for
example the shell's tracking, the time base, the request side of the
register bus and the debug enables.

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
       read data through ``sh_settled`` and ``sh_quiescent``, the read-out's
       withheld captures (``pr_ni_*_q``) through ``sh_wait`` and ``sh_held``
     - Tracking takes ``fn_rst_n_clk`` on its reset pins and never samples
       the gate, so it changes only at clock edges (ordinary clocked path).
       ``sh_held`` is forced low by ``fn_rst_n_clk`` itself and does not see
       the gate either.
   * - ``fn_rst_n_clk``
     - shell run control (step end, step pick), reset pins of the shell's
       tracking
     - Changes only just after clock edges (ordinary clocked path, and
       recovery and removal at the reset pins).
   * - Shell run control (``sh_*_q`` on ``dbg_rst_n_clk``)
     - shell tracking
     - Clocked flops, ordinary clocked path.
   * - ``cfg_gran`` (``pr_gran_q`` of the port registers, clocked)
     - ``sh_gran_cfg_q``
     - Ordinary clocked path. The shell uses its flop in the cycle after the
       edge that loads it, for the stop or step of that cycle, so the
       register must never change in mid-cycle.
   * - ``dbg_en`` (``cfg_dbg_en_q``) and ``cfg_stop_en``
       (``rc_port_en_q``)
     - ``sh_active_q`` of every shell
     - Both take ``dbg_rst_n_clk`` (reset pin and synchronous clear), and so
       does every flop in their cone, so all sixteen shells load the same
       value at every edge and leave a stop in the same cycle. The cone
       starts at the APB inputs, which change at the fall because the
       requester shares the debug reset: the register block holds the
       payload from the first edge of a transfer and one flop samples PSEL
       and PENABLE an edge later, so a payload taken at the fall is never
       granted.

The tables below cover the other units. "Pin" means a flop cleared at the
fall of the input, "clocked" a flop that takes ``dbg_rst_n_clk`` or
``fn_rst_n_clk`` at a clock edge.

.. list-table:: Encoder, stop network and event unit
   :header-rows: 1
   :widths: 30 30 40

   * - Source
     - Destination
     - Why it is safe
   * - ``fn_rst_n_clk``
     - ``enc_fn_live_q`` (encoder, debug pin)
     - Ordinary clocked path. It is the only encoder flop that sees the
       functional reset.
   * - ``enc_fn_live_q``
     - Encoder queue pointers, marks and count, loss count, report counter
     - Same reset, and the flop changes only at clock edges.
   * - Monitor outputs (``mon_cplw*``, ``mon_cplr*``,
       ``mon_untracked_lost``, ``mon_fnrst_lost_*``, debug pin)
     - Encoder queue and loss counts (debug pin)
     - Same debug reset. On the functional side they change only at clock
       edges, because the monitor's tracking and lost count take
       ``fn_rst_n_clk``.
   * - ``mon_cplw``, ``mon_cplr`` (cleared at the fall of the debug reset)
     - Encoder queue entries (no reset)
     - An entry loaded at edge 0 can be partial. The count that makes it
       valid is cleared by the same fall, so it is never read.
   * - ``snk_sync_req`` (sink, clocked)
     - ``enc_sync_q`` and the record build (debug pin)
     - The source changes only at clock edges, and it is low at edge L+2,
       the first edge the encoder loads again.
   * - Monitor match counts, beat flag and completions (debug pin)
     - Event unit counters, statistics and CRC (debug pin)
     - Same debug reset. The event unit has no functional reset input.
   * - Event unit triggers, command flops, source enables, halt and pin
       edges, ``rc_stopped_q`` (debug pin)
     - ``rc_stop_g_q``, ``rc_continue_g_q``, ``rc_step_g_q``,
       ``rc_halt_g_q``, ``rc_trace_q``, ``rc_irq_status_q`` (clocked)
     - One sampling flop per merged result, read only a cycle later. A
       pulse captured at edge 0 comes from before the fall and reaches every
       shell in cycle 1 or none. The shells' run control is reset at edge 2
       whatever it loads then. The sink sees a trace trigger whole or not at
       all, and clears at edge 2 too.
   * - ``rc_*_g_q`` (clocked)
     - Sixteen fan-out flops per pulse (clocked)
     - Ordinary clocked path.
   * - ``dbg_en`` (register block, clocked)
     - ``rc_fan_en_q`` (clocked)
     - Ordinary clocked path.
   * - Register bus (``rb_*``, clocked)
     - ``rc_port_en_q``, ``rc_step_mask_q``, ``rc_halt_on_*_q``,
       ``rc_irq_en_q``, ``rc_irq_status_q`` (clocked)
     - Ordinary clocked path.
   * - ``rc_port_en_q`` (clocked)
     - Shell ``sh_active_q`` and the fan-out flops (clocked)
     - Ordinary clocked path.
   * - ``rc_trace_q`` (clocked)
     - Sink ``st_trig_q`` and ``post_count_q`` (clocked)
     - Ordinary clocked path.
   * - Shell status (``sh_stopped``, ``sh_settled``, ``sh_step_pending``,
       ``sh_quiescent``)
     - Stop network read data ``rc_rdata_s1_q`` (debug pin)
     - Only the addressed register loads, one flop per bit. The shell's
       tracking takes ``fn_rst_n_clk``, so the status changes only just
       after clock edges and this is an ordinary clocked path.
   * - ``rc_halt_req_q``, ``rc_irq_q`` (clocked, synchronous clear)
     - ``halt_req`` and ``irq`` outside the block
     - They load only from clocked flops (``rc_stop_g_q``,
       ``rc_continue_g_q``, ``rc_halt_g_q``, the halt and interrupt
       registers, ``dbg_en``), so they change only at clock edges and never
       glitch after one. Cleared at edge 2.

.. list-table:: Trace sink
   :header-rows: 1
   :widths: 30 34 36

   * - Source
     - Destination
     - How it is made safe
   * - Response take (``ax_b_take_q``, ``ax_b_resp_q``) and stale count
       (``ax_stale_q``) of the AXI writer, through ``ax_b_ok`` and
       ``ax_b_err``
     - ``ack_idx_q``, ``snk_words_q``, ``st_error_q``, ``snk_err_addr_q``
     - The writer takes the functional reset from ``fn_rst_n_clk`` as a
       synchronous clear at edges 2 to L+2, so its flags change only just
       after clock edges.
   * - Fetch state of the writer (``ax_ahead_q``, ``ax_fetch_pos_q``,
       ``ax_fetch_pend_q``, ``ax_queue_count_q``), through ``fetch_req`` and
       ``fetch_idx``
     - ``wr_idx_q``, ``wr_pad_done_q``, the queue pointers, ``sync_req_q``,
       the status flags and ``snk_words_q`` (through the RAM arbitration),
       the RAM enables and address
     - As above.
   * - Idle and ring-wait state of the writer (``ax_ahead_q``,
       ``ax_wvalid_q``, ``ax_awvalid_q``, the beat queue), through
       ``ax_idle`` and ``ax_ring_wait``
     - Every flop a CLEAR resets, and ``rb_rdata_s2`` (STATUS)
     - As above. A CLEAR at edges 0 to 2 sees the writer as it was before
       the reset.
   * - BVALID and BRESP of the memory port
     - ``ax_b_take_q``, ``ax_b_resp_q``
     - One sampling flop each, kept on purpose. A memory side on
       ``snk_rst_n`` changes them only just after clock edges, but we cannot
       check how the memory side is reset, and one that breaks the rule can
       drop BVALID at any time. Every response count follows the two flops
       a cycle later, so a late response is counted once or not at all,
       never twice.
   * - AWREADY and WREADY of the memory port
     - ``ax_awvalid_q``, ``ax_wvalid_q``, the beat queue, the W register, the
       regulator
     - All of them are in the writer and are cleared at edge 2. The memory
       side enters its reset just after edge 1, so both sides take the same
       handshakes at edges 0 and 1 and none from edge 2. The debug domain
       sees only the writer's flops.
   * - Writer flops ``ax_awaddr_q``, ``ax_wdata_q``, ``ax_wstrb_q``,
       ``ax_wlast_q``
     - The memory side, through ``snk_aw*`` and ``snk_w*``
     - Each output comes straight from its flop (AWID, AWLEN, AWSIZE,
       AWBURST, AWCACHE and AWPROT are constants), with no gate or reset net
       in between, so the port changes only just after clock edges. The flops
       take ``fn_rst_n_clk`` as a synchronous clear at edge 2.
   * - Port flops ``ax_port_awvalid_q``, ``ax_port_wvalid_q``,
       ``ax_port_bready_q``
     - The memory side, through ``snk_awvalid``, ``snk_wvalid`` and
       ``snk_bready``
     - Each loads what the writer's own flop loads (``ax_awvalid_q``,
       ``ax_wvalid_q``, BREADY high out of reset) and takes ``fn_rst_n_clk``
       on its reset pin, so all three fall with ``snk_rst_n`` just after
       edge 1 and the port never shows VALID while the memory side is in
       reset. Only the pins read these copies. The debug domain and the
       response count keep reading the writer's flops, which run to edge 2,
       so a response taken at edge 1 is still counted and a CLEAR at edge 2
       sees the writer as it was before the reset.
   * - ``fn_rst_n_clk``, leaving the block as ``snk_rst_n``
     - The memory side's reset pins or its clocked reset logic
     - Ordinary clocked path. The net is low in cycles 1 to L+1, so the
       memory side is in reset at edges 2 to L+2, the same edges at which
       the writer is cleared.
   * - Debug-domain state the writer reads (``act_mode_q``, ``act_stop_q``,
       ``act_base_q``, ``act_wmask_q``, ``snk_rdptr_q``, ``snk_share_q``,
       ``ack_idx_q``, ``wr_idx_q``, ``st_error_q``)
     - Writer flops, the regulator, ``fetch_bank_q``
     - The sink's debug-domain state takes the debug reset from
       ``dbg_rst_n_clk`` at edge 2, and the writer samples that net only at
       clock edges.
   * - ``rb_valid``, ``rb_addr``, ``rb_write`` of the register block
       (clocked), through ``fetch_gnt``
     - ``ax_fetch_pend_q``
     - Ordinary clocked path: the request side of the register bus takes
       ``dbg_rst_n_clk`` on its reset pins.
   * - The same register-bus signals, ``trace_trigger`` and ``sec_dbg_en``
       (clocked)
     - ``rb_req_s1`` and the rest of the register stage, ``wr_idx_q``
     - Ordinary clocked path. An access taken at edge 0 or 1 is cleared at
       edge 2 with the stage.
   * - Funnel outputs, cleared at the fall of the debug reset
     - The framer and queue, ``wr_idx_q``
     - All are cleared at edge 2. What they take at edges 0 and 1 can at most
       start the one AW at edge 0 or 1 that the debug reset allows, and
       every beat fetched from edge 0 goes out with WSTRB zero.
   * - ``ram_open_q`` (``dbg_rst_n_clk`` on its reset pin), and
       ``rb_valid`` (clocked)
     - The trace buffer RAM macros (enables and address)
     - Ordinary clocked path. The flop is cleared just after edge 1 and
       loads again at edge L+3, so the RAM takes its accesses at edges 0
       and 1 and none at edges 2 to L+3, and a beat fetched at edge 1 or
       earlier is the stored word. After power-up the flop is unknown until
       edge 1, so the RAM can take an unknown access at edges 0 and 1,
       which is harmless because its contents are undefined then.

.. list-table:: Port monitor
   :header-rows: 1
   :widths: 30 30 40

   * - Source
     - Destination
     - Why it is safe
   * - Monitor tracking on ``fn_rst_n_clk``: input stage, pipeline,
       outstanding table, early-write buffer, ``track_live_q``
     - Monitor outputs and lost count (``mon_*``, ``lost_open_q``,
       ``lost_opened_q``, ``lost_closed_q``), the read-out's ``ni_change``,
       ``ni_captured``, ``ni_w_nonsecure`` and ``ni_track_seen_q``, debug
       reset
     - The clocked net changes only just after a clock edge, so the clear
       arrives through a path that timing analysis covers. The lost count
       and the change count read ``track_live_q`` and never the net.
   * - ``dbg_rst_n_clk``
     - ``dbg_rst_prev_q`` and the new flags ``ent_new_q`` of the outstanding
       table, then ``alloc_old_s2``, all on ``fn_rst_n_clk``
     - The clocked net changes only just after clock edges (ordinary clocked
       path). It reaches data inputs only, never a reset pin of the
       tracking, so a debug reset alone clears no entry.
   * - Monitor tracking, through ``mon_idle``
     - Commit flops of the port registers (``pr_pending_q``,
       ``pr_act_*_q``), debug reset
     - The tracking part of ``mon_idle`` changes only after clock edges, as
       above. Its output-valid part is cleared by the receivers' own reset.
   * - Shell channel gates (``fn_rst_n_gate``), through VALID and READY
     - ``aw_valid_s1``, ``w_valid_s1``, ``b_valid_s1``, ``ar_valid_s1``,
       ``r_valid_s1``
     - One flop per channel. A handshake it takes at edge 0 is flushed with
       the pipeline, or leaves and is counted at edge 3 when the clocked net
       is late, so matches, completions and the lost count agree either way.
   * - ``dbg_en``, ``sec_dbg_en`` (``nd_config_regs``, clocked)
     - ``dbg_en_s1``, ``sec_en_s1``
     - Ordinary clocked path. The handshake is judged with that value to the
       end. Outputs that would leave from edge 0 on are held in the debug
       reset.
   * - ``cfg_filter`` (``pr_act_filter_q``), debug reset
     - Range and attribute flops of ``nd_port_monitor_match``, match flags
       ``ent_match_q``, early compare bits ``match_q``
     - The range flops are only used with the next cycle's filter enables,
       which are already cleared. Each match flag and compare bit is the
       only flop for its entry or beat and filter, so a transaction open
       through the reset keeps the match of that edge or not, as if the fall
       had come an edge later or earlier.
   * - Monitor outputs (``mon_*``), debug reset
     - Event unit, encoder queue and loss count, port registers
     - Receivers are cleared by the same debug reset net.
   * - Time base copy (``ts_port_q`` in ``nd_timestamp``, clocked)
     - ``time_s1`` (48 flops), then the entry's ISSUE time
     - Ordinary clocked path. The counter and its copies take
       ``dbg_rst_n_clk`` on their reset pins, so a command stores the whole
       time of its cycle, the running value up to cycle 0 and 0 from cycle
       1.

.. list-table:: Debug reset: flops cleared at its fall that reach a flop outside it or a port of the block
   :header-rows: 1
   :widths: 30 30 40

   * - Source (cleared at the fall)
     - Destination
     - How it is made safe
   * - ``cfg_pready_q``, ``cfg_pslverr_q``, ``cfg_prdata_q``
     - ``pready``, ``pslverr``, ``prdata``
     - ``dbg_rst_n`` is the APB's PRESETn, which resets the requester as
       well, so no transfer is open on the requester's side after the fall
       (specification, "Clocks and resets"). No transfer completes from the
       fall, because the register targets are in the same reset.
   * - ``cfg_tap_rsp_err_q``, ``cfg_tap_rsp_rdata_q``
     - ``clk_rsp_err_q``, ``clk_rsp_rdata_q`` (TAP clk side, clocked)
     - One sampling flop each, loaded with the acknowledge toggle. The tck
       side reads them only after the toggle has crossed, and by then its own
       copy of the debug reset reports every access as an error. The error
       flop resets to one, so a response taken in cycles 0 and 1 is an
       error.
   * - ``tck_ready_q`` (tck side, tck copy of the debug reset)
     - ``tap_dr_shift_q`` error bit and ``tap_capture_ok_q`` (``trst_n``)
     - The response data is stable at the fall, so a scan captured at the
       fall shows the previous response with or without the error bit. If
       the two flops disagree, the access is not issued, because the tck
       side's request toggle is held in the same reset.
   * - Event unit triggers, stop-network command flops, source enables,
       ``rc_stopped_q``, halt and pin synchronizers
     - Merge flops and ``rc_irq_status_q`` (clocked)
     - One sampling flop per merged result, read a cycle later by the
       fan-out and output flops (see the stop-network rows above).
   * - ``cfg_gran`` and ``cfg_filter`` of the port registers
     - Shell ``sh_gran_cfg_q``, monitor match flops
     - One flop per bit, where every mix of old and new bits is legal (see
       the shell and monitor rows).
   * - Funnel outputs
     - Sink framer and queue (clocked)
     - Cleared at edge 2 (see the sink rows).
   * - Monitor outputs, event unit and encoder state
     - Event unit, encoder, funnel, port registers
     - Same pin net, cleared by the same fall.

Every other flop that the shells, the monitors, the stop network's clocked
flops, the sink's clocked flops or a port of the block read takes
``dbg_rst_n_clk``: the request side of the register bus, DBG_CTRL and the
debug enables, the TAP clk side, the time base, the stop network's merge,
fan-out, mask, halt and interrupt flops, and the sink's debug-domain state.

Naming
------

Modules are named ``nd_<unit>``, and their signals carry the unit prefix
(``sh_``, ``ev_``, ``enc_``, ``pr_``, and ``ni_`` for the read-out
wires between the monitor and the port registers) and a stage suffix (``_q`` for a flop,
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
delay. A unit laid out alone gets 3.5 ns of input delay on its clocked
inputs, as if logic outside the block drove them. An input that the port
slice drives straight from a flop of the port registers or the monitor, with
no gate in between, gets 1.5 ns instead (the flop's clock-to-output and a
wire across the slice). These are the configuration buses such as
``cfg_filter`` and the monitor's registered outputs such as ``mon_cplw``,
listed in ``syn/constraint.sdc``. Measured figures are in the
README with the make target that produced them.
