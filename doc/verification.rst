Verification
============

The block is verified in layers. A Murphi model checked the shell's stop and
step protocol while its RTL was written. SymbiYosys proves the shell's
handshake rules and the funnel's accounting at small sizes. Every unit that
carries protocol or arithmetic has a testbench of its own with an
independent reference model, and the top level is driven by a system bench
whose port and command logs a Python transaction-level model reads. OpenOCD
drives the TAP of the real top level over remote_bitbang. Expected values
come from the models or from zlib, never from the design.

Everything listed under "Tests" runs in ``make test``, which builds each
testbench with Verilator (assertions on, unknown values randomized) and runs
every test and seed listed in ``dv/tests/cases/<unit>.tests``. A test prints
one ``RESULT PASS`` or ``RESULT FAIL`` line with the cycle and the expected
and seen values, and every test has a cycle watchdog that fails it.

Tests
-----

Unit testbenches
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Tests
     - What they cover
   * - shell
     - ``pass_disabled``, ``stop_beat``, ``stop_burst``, ``stop_txn``,
       ``step_beat``, ``step_burst``, ``step_txn``, ``read_interleave``,
       ``gran_change``, ``joint_slave``, ``early_write``, ``joint_early``,
       ``same_cycle``, ``fn_reset``, ``dbg_reset``, ``random_all``,
       ``mc_f1`` to ``mc_f6``
     - Wire identity with stops disabled. Stops and steps at every
       granularity under random traffic, checked against the bench's model
       of what the shell may and must admit, with a unit count per step.
       Slaves that wait for both AWVALID and WVALID, write data ahead of its
       address (also with a burst-granularity stop), beat steps on
       interleaved read IDs, granularity changes while stopped, stop,
       continue and step in one cycle, functional and debug resets in
       mid-traffic with a handshake in the first cycle after release. The
       ``mc_*`` tests replay the protocol model's counterexamples.
   * - monitor
     - ``b2b_beats``, ``single_read``, ``reuse``, ``full32``, ``overflow``,
       ``id_reuse``, ``wlead256``, ``fnrst``, ``fnrst_untraced``, ``dbgrst``,
       ``random``,
       ``random_lead``, ``random_overflow``, ``random_enables``
     - Every match count, completion bundle and untracked count compared
       each cycle with an independent model of beat addresses, attribution
       and filter matches. Back-to-back matching beats, single-beat reads,
       immediate reuse of a freed entry, exactly 32 outstanding with reissue
       in the next cycle, overflow and resumption, ID reuse around an
       overflow, a 256-beat write whose data leads its address, functional
       and debug resets.
   * - event_unit
     - ``triggers``, ``clear``, ``snapshot``, ``statfilter``, ``secure``,
       ``saturation``, ``random``
     - Match counters, thresholds and trigger timing (two filters in one
       cycle), latency statistics and histograms, the CRC against zlib's
       ``crc32`` through DPI-C, snapshot consistency, clear during counting,
       saturation.
   * - encoder
     - ``basic``, ``enable``, ``period``, ``loss``, ``saturate``,
       ``secure``, ``securelate``, ``sync``, ``timejump``, ``fnreset``,
       ``random``
     - Every record decoded by an independent decoder: time and address
       reconstruction, a full record every 256, loss records and counts,
       records plus losses equal traced completions, saturated FIFOs that
       still deliver transaction records, secure redaction and withdrawal,
       sync requests, functional reset accounting.
   * - funnel
     - ``regs``, ``fair_equal``, ``fair_weights``, ``weights_random``,
       ``bursty_stall``, ``one_word``, ``secure_withdraw``
     - Whole records in order per source, no interleaving, no bubble, the 5 %
       fairness target in every 8,192-cycle window (equal weights and 1 to
       4), delivered plus lost equals offered, secure withdrawal.
   * - sink
     - ``regs``, ``buf_basic``, ``buf_wrap``, ``buf_stop``, ``post_trig``,
       ``enable_no_clear``, ``secure_lock``, ``mem_basic``, ``mem_share``, ``mem_refill_stall``,
       ``mem_stop_full``, ``mem_fn_reset``, ``mem_dbg_reset``, ``mem_error``
     - Every word in the buffer or in memory against the stream fed in,
       padding at block ends, the regulator in every sliding 1,024-cycle
       window (including a stall across a refill with a full bucket),
       post-trigger fill, wrap and stop-on-full, a functional reset during
       ring writes, a debug reset with WVALID raised, an error response,
       secure lock of the buffer.
   * - regs
     - ``apb_basic``, ``arb``, ``commit``, ``secure``, ``dbg_reset``,
       ``random``
     - APB4 protocol with wait states, PSLVERR, PSTRB, secure and
       non-secure writes of ``SEC_EN``, shadow registers and commit at the
       idle boundary, APB and TAP requests in one cycle, a debug reset with
       an access in the first cycle after it.
   * - tap
     - ``idcode``, ``bypass``, ``window``, ``busy``, ``dbg_reset``,
       ``trst_phantom``, ``trst_in_flight``
     - The TAP at 24 MHz TCK against the 96 MHz clock: IDCODE, BYPASS,
       window reads and writes, busy on an early scan, the stated
       Run-Test/Idle count, a TAP reset alone after an odd number of
       accesses with a scan right after it, a debug reset during an access.
   * - stop_network
     - ``latency``, ``two_triggers``, ``stop_continue``, ``halt_pin``,
       ``step_mask``, ``irq``, ``time``, ``time_hi_first``, ``dbg_en_low``,
       ``random``
     - Trigger to ``rc_stop`` latency on every port, two triggers in one
       cycle, stop and continue in one cycle, halt inputs and the pin
       through their synchronizers, step masks, interrupt status, stop time.
   * - openocd
     - ``flow``, ``reset_values``, ``trst_phantom``
     - OpenOCD 0.12 over remote_bitbang on the real top level (two ports):
       IDCODE, window accesses with 5 Run-Test/Idle cycles and no busy, a
       filter that traces and stops the fabric, trace read back and decoded,
       continue, unmapped addresses, register reset values, TAP resets in
       the middle of accesses.
   * - top
     - ``passthrough``, ``stop_latency``, ``e2e_trace``, ``resets``,
       ``secure``, ``two_triggers``, ``burst_stop_early_w``,
       ``filter_rewrite``, ``fairness_equal``, ``fairness_weights``,
       ``fairness_mem``, ``sink_share_default``, ``sink_share_other``
     - The full-size block in the system bench, each run also checked by
       the Python model. ``passthrough`` compares every handshake of every
       port with the wire copy each cycle for 100,000 cycles with stops
       disabled. ``stop_latency`` triggers stops from filter matches under
       random traffic at beat granularity and checks that every enabled
       shell withholds in the predicted cycle, the same on all 16 ports.
       ``e2e_trace`` traces one port into the buffer and reads the records
       back through APB and through the TAP. ``resets`` applies the debug,
       functional and TAP resets alone in mid-traffic with an access in the
       first cycle after each, checks that no port handshakes during a
       functional reset and that a stopped fabric and an armed breakpoint
       survive it. ``secure`` checks redaction without secure debug and full
       records with it. ``two_triggers`` matches on two ports in one cycle.
       ``burst_stop_early_w`` stops at burst granularity while write data
       leads its address. ``filter_rewrite`` rewrites and commits a filter
       under traffic. The ``fairness_*`` tests saturate all 16 sources
       (every port traces every transaction, and every FN_LOSS must grow
       while the windows are measured) and check each source's share of
       delivered records in every 8,192-cycle window against its weight
       share, within 5 % and with at least 20 records. They run buffer mode
       with equal weights and weights 1 to 4, and memory mode with equal
       weights at a share of 512. The ``sink_share_*`` tests write the ring
       against the DDR model with random AWREADY, WREADY and B delays and
       three stalls of 1,100 to 2,000 cycles with WVALID raised, and count
       the W beats in every sliding 1,024-cycle window at the default share
       and at 500 or 100 (by seed).
   * - model
     - ``selftest``
     - The reference model's own hand-worked cases (beat addresses, matching,
       redaction, deltas, full-record period, losses, CRC bytes against
       zlib, histogram bins) and checker runs on hand-written logs with
       planted faults.

System bench and logs
---------------------

The system bench (``tb_top``) puts the full-size block between eight AXI4
initiator models (four clusters, two DMA engines, the SpaceWire bridge and
the radar front end) and eight target models (two SRAM banks, DDR, boot
flash and four peripheral groups) joined by a NoC model, with a second DDR
port for the trace sink, an APB4 master and a JTAG driver. The initiators
issue every burst type, size and alignment with up to 32 outstanding
transactions, 6-bit IDs and write data ahead of its address, and some
targets wait for both AWVALID and WVALID. For the no-change test a second
copy of the system runs from the same seed with plain wires in place of the
block. The bench writes three logs, which ``dv/model/nd_check.py`` reads to
predict every record, counter and stop point.

Conventions
~~~~~~~~~~~

- Numbers are hex without 0x, zero-padded to their field width (id 2, addr 8, len 2, size 1, burst 1,
  prot 1, data 16, strb 2, resp 1, APB addr 4, APB data 8), except where noted as decimal.
- ``<cycle>`` is decimal: the number of the rising clk edge at which the event is sampled. The first
  rising edge of the simulation is cycle 1. A handshake logged at cycle c is VALID & READY sampled at
  edge c (it belongs to the clock cycle that ends at edge c).
- An input change logged at cycle c (resets, pins, TAP reset) is applied between edge c-1 and edge c,
  so edge c is the first edge that samples the new level.
- Lines of a file are in cycle order. Inside one cycle, ports.log is ordered by port (0..15, then
  ``snk``, then ``top``), and by channel AW, W, B, AR, R, BLOCK inside a port.
- With the rule in the specification ("the cycle after release is the first cycle in which the
  synchronized reset is high, which starts with the second rising edge at which the input is sampled
  high"): if ``RST DBG 1`` is logged at cycle c, time 0 is the clock cycle that ends at edge c+2, so an
  event logged at cycle k has time k - c - 2. The same holds for the functional reset.

ports.log
~~~~~~~~~

Every handshake at the master (downstream, ``m_*``) side of each port, which is what the monitor sees:

::

    <cycle> <port> AW <id> <addr> <len> <size> <burst> <prot>
    <cycle> <port> W <data> <strb> <last>
    <cycle> <port> B <id> <resp>
    <cycle> <port> AR <id> <addr> <len> <size> <burst> <prot>
    <cycle> <port> R <id> <data> <resp> <last>
    <cycle> <port> BLOCK <chan>

``<port>`` is one hex digit 0..f. ``BLOCK <chan>`` (chan = AW, W or AR) is logged at the first cycle of
every episode in which the shell withholds a handshake on that channel: upstream VALID high and
downstream VALID low, or downstream READY high and upstream READY low, sampled at edge c, when that
was not the case at edge c-1. Withholding during a functional reset is logged the same way.

Trace sink memory port (only the DUT copy has it):

::

    <cycle> snk AW <id> <addr> <len> <size> <burst> <cache> <prot>
    <cycle> snk W <data> <strb> <last>
    <cycle> snk B <id> <resp>

Top-level outputs, logged at cycle 1 and whenever the value sampled at edge c differs from edge c-1:

::

    <cycle> top HALTREQ <hex, bit k = cluster k>
    <cycle> top IRQ <0|1>
    <cycle> top FNRSTREQ <0|1>

cmds.log
~~~~~~~~

::

    0 TEST <name> <seed decimal>
    <cycle> APBW <addr> <data> <pstrb> <pprot> <pslverr>
    <cycle> APBR <addr> <data> <pprot> <pslverr>
    <cycle> TAPW <addr> <data> <status>
    <cycle> TAPR <addr> <data> <status>
    <cycle> RST DBG <0|1>
    <cycle> RST FN <0|1>
    <cycle> RST TRST <0|1>
    <cycle> PIN <0|1>
    <cycle> HALT <cluster decimal> <0|1>
    <cycle> DBGEN <0|1>
    <cycle> SPIDEN <0|1>
    <cycle> MARK <word>
    <cycle> END

- APBW/APBR: cycle of the edge at which PSEL, PENABLE and PREADY are sampled high (the completing
  edge). The setup phase was sampled at an earlier edge, exactly one cycle before the first access
  cycle. A write with pslverr 1 changed nothing. The bench never overlaps two APB accesses and leaves
  at least one idle cycle between them.
- TAPW/TAPR: logged when the scan that returned the result has reached Run-Test/Idle again
  (the access itself was issued by the previous DBG_ACCESS scan, about 60 TCK cycles earlier).
  ``<status>`` is decimal {BUSY, ERROR} as captured (0 = good). The register bus cycle of a TAP access
  is not predictable to the cycle (asynchronous crossing), so the model should use TAP accesses only
  for values that are stable (the trace window read after the sink is disabled and idle) and compare
  them with the APB path.
- RST, PIN, HALT, DBGEN, SPIDEN: input level change applied before that edge (see conventions). The
  initial levels are logged at cycle 1 (all resets 0 at cycle 1, released later).
- MARK names a test phase (for example ``MARK weights_1_to_4``), so the model can check per phase.
- END is the last line: the last cycle the bench ran.

trace.log
~~~~~~~~~

::

    <via> <index> <word64>

``<via>`` is ``APB``, ``TAP`` or ``MEM``. For APB and TAP, ``<index>`` is the buffer word address written to
``SNK_BUF_ADDR`` (hex, 0..fff); for MEM, ``<index>`` is the word offset from ``SNK_RING_BASE`` (hex). Lines
come in the order the bench read them, which is oldest first as computed from the sink's pointer
registers (the pointer reads are in cmds.log). The same word read through APB and TAP appears twice,
once per via.

The fairness tests in buffer mode also log ``SNK <index> <word64> <cycle>`` for every word the sink
took from the funnel since its clear, with the pads the framing rule puts at block ends. Here
``<index>`` counts words from the clear without wrapping and ``<cycle>`` (decimal, 0 for a pad) is the
cycle the sink took the word. Their ``APB`` lines then carry the same unwrapped index, and the model
decodes the ``SNK`` stream, comparing the ``APB`` words with it.

We need this log because the buffer holds 4,096 words, which is half a fairness window when the sink
takes a word every cycle. The records carry only completion times, so nothing read back from the
buffer can place a record in a window of delivery cycles. The log is taken by a probe bound to the
sink's funnel input (``dv/tb/nd_tb_share_probe.sv``), and the bench trusts it only after it has
framed it into exactly SNK_WORDS words, found SNK_WRPTR and every FN_RECORDS in agreement and read
the last 4,096 words back through APB unchanged. In memory mode no probe is used: a record is placed
by the W handshake of its header beat on the sink port.

Protocol model
--------------
The stop and step protocol of ``nd_shell`` was checked with a Murphi model,
written alongside the RTL, and its counterexamples became the shell tests
``mc_f1`` to ``mc_f6``. The model puts one shell
between an AXI4 master and an AXI4 slave and explores every interleaving of
their handshakes with the debugger's stop, continue, step and granularity
changes. It is untimed: each rule is one handshake, one VALID raised or seen
waiting downstream, one shell decision or one debugger command. The shell
side follows the gating of the RTL, with ``block`` a function of state only
and a channel whose downstream VALID was seen and not accepted never blocked.

The master may raise AWVALID, WVALID and ARVALID in any order and may send
write data ahead of its address. It holds every VALID until its handshake and
always accepts B and R. Two slaves are modelled. The paired slave takes an AW
only with or after the first W beat of the same write, and that first W beat
only with or after its AW. The mixed slave takes either alone, but it may
also hold a waiting AW until WVALID, or a waiting W beat until AWVALID, and
then it takes the two only together. It only waits for a partner that has
not arrived yet: an AW whose first W beat is still to come, or a W beat of a
write whose AW is still to come, even after earlier beats of that write went
ahead. B and R are never blocked, same-ID responses come in order and reads
of different IDs interleave beat by beat.

The protocol text exists at two sizes, one per file, because Murphi has no
include. ``nd_shell_write.m`` collides writes and ``nd_shell_read.m``
collides reads. The files differ only in the size constants and in the
covers that need the larger side. A single model at the larger size on both
sides has 3.3 million states and runs for several minutes, which is too close
to the limit below.

=============================  ==================  ==================
Parameter                      nd_shell_write.m    nd_shell_read.m
=============================  ==================  ==================
IDs                            2                   2
open writes at the master      2                   1
beats per write burst          1 or 2              1
outstanding reads              1                   2
beats per read burst           1                   1 or 2
granularities                  all three           all three
=============================  ==================  ==================

Writes are counted as open from their first AW or W beat until B. The IDs
are a scalarset, so Rumur folds the two ID permutations into one state.

Checked properties
~~~~~~~~~~~~~~~~~~

==================================  ===========================================
Property                            How it is checked
==================================  ===========================================
no raised VALID dropped             invariant, per channel: a VALID seen waiting
                                    downstream is never blocked
accepted transactions complete      invariants tie the shell's write, read and
exactly once                        pairing counters to the master's table. A B
                                    or a last R with nothing outstanding is an
                                    error, and so is any handshake that the
                                    current step did not pick
W in AW order                       invariant over the master's table
nothing new passes a stop           every handshake while stopped is checked:
                                    at beat granularity only a waiting VALID or
                                    its coupled partner, at burst and
                                    transaction granularity only writes that
                                    were already open
one unit per step                   an observer counts units independently of
                                    the shell (AW with its first W beat as one
                                    at beat granularity, a command with its
                                    whole W burst otherwise). It must reach
                                    exactly one, and the port must be settled
                                    when the step ends
stopped port settles                liveness: once the debugger sends nothing
                                    more, a settled state without a pending
                                    step is reachable from every stopped state
running port drains                 liveness: once the debugger sends nothing
                                    more, an empty port is reachable from every
                                    running state
settled status                      invariant: the shell's settled output
                                    equals the observer's definition at the
                                    latched granularity
==================================  ===========================================

Cover properties show that the corner cases are reached: a beat step holding
AW for its first W, a burst step with data ahead of its address, a
transaction step waiting for quiescence, a step that closes a burst left open
at beat granularity, a stop with data ahead of its address, a beat stop that
lets owed W beats through for a waiting AW, the mixed slave holding a first W
beat ahead of its address, and interleaved read IDs. A cover that is never
hit fails the run.

Running the model
~~~~~~~~~~~~~~~~~

``dv/murphi/run.sh <build folder>`` generates the verifier with Rumur
(``--deadlock-detection off``, because a stopped and settled port with a
debugger that sends nothing more legitimately has no move, and progress is
checked by the two liveness properties instead), compiles it with
``-O2 -mcx16`` and runs it with a limit of five minutes. It prints one PASS or
FAIL line per model and exits nonzero on any error.

================  ========  ===========  ========
Model             States    Rules fired  Run time
================  ========  ===========  ========
nd_shell_write    255,486   1,444,686    7 s
nd_shell_read     160,692   934,137      3 s
================  ========  ===========  ========

To be sure that the checks can fail, the write model was also run with each
of these rules broken on purpose, and each run failed:

==========================================================  =================================
Broken rule                                                  Failure found
==========================================================  =================================
beat step may pick AW while a W beat is still owed           step admitted more than one unit
beat step may pick a W beat whose AW has not passed          AW handshake outside the step unit
W not kept open for a waiting AW                             stopped port settles (liveness)
AW kept open only for the first W beat of the next write     stopped port settles (liveness)
AW kept open only for a waiting first W beat                 stopped port settles (liveness)
burst stop holds the W burst owed to a passed AW             stopped port settles (liveness)
a waiting AR may be blocked                                  raised AR dropped
==========================================================  =================================

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The model has one port and no NoC, so a port that cannot settle because
another port is stopped is not modelled. The liveness properties assume that
the fabric can drain. Payloads, cycle timing and the six-cycle stop latency
are left to the SymbiYosys proofs and the testbenches, as are functional and
debug resets, the release of a port by ``dbg_en`` or ``cfg_stop_en``, stop
and continue in the same cycle, and backpressure on B and R. Larger sizes
(more IDs, more outstanding transactions, longer bursts, writes and reads
both at two outstanding in one model) are not part of the run.

Formal proofs
-------------

The shell and the trace funnel are proven with SymbiYosys. ``dv/formal/run.sh
<build folder>`` runs every task of ``nd_shell.sby`` and
``nd_trace_funnel.sby`` and prints one PASS or FAIL line per task. A task
that times out or stays undecided counts as a failure. The harnesses read the
RTL through ``read_slang`` and use immediate assertions over observer
registers. The same properties are written as concurrent assertions in
``dv/checkers/nd_shell_formal_props.sv`` and
``dv/checkers/nd_trace_funnel_formal_props.sv``, which are bound into the RTL
in the unit testbenches.

Shell
~~~~~

The shell is proven per port with a master and a slave that are legal AXI4
but otherwise free: VALIDs are held until their handshake, at most four
writes and four reads are outstanding, write data may run up to four bursts
ahead of its address, the slave answers only complete writes and issued
reads, and READY on both sides is arbitrary. ``rc_stop``, ``rc_continue``,
``rc_step``, ``dbg_en``, ``cfg_stop_en``, ``cfg_gran`` and the debug reset are
free. The functional reset is applied only at the start, and the
granularity register does not change in the cycle of a stop or a step. The
step tasks also assume that a step is not sent in the cycle after one in
which a step was pending, because a step in that cycle cannot be told from
an ignored one at the ports.

=================  =================================================  ==========
Task               Properties                                         Engine
=================  =================================================  ==========
handshake          a handshake on one side is a handshake on the      abc pdr
                   other, no VALID or READY appears that the other
                   side did not raise, a VALID waiting downstream is
                   never dropped, B and R pass unchanged
complete           accepted writes and reads, pairing and open        abc pdr
                   bursts are the same on both sides, a completion
                   is only passed for an accepted transaction, at
                   most four outstanding, and the status bits
                   (``sh_wait``, ``sh_quiescent``) match the
                   observer's counts
stop               a stopped port outside a step passes only waiting  abc pdr
                   VALIDs, their coupled partners and, above beat
                   granularity, what closes an open burst.
                   ``sh_settled`` matches the observer
coupling           a waiting AW keeps W open until its first beat     abc pdr
                   has passed, a waiting first W beat keeps AW open
                   until its AW has passed
coupling_later     a waiting later W beat of a write whose AW has     abc pdr
                   not passed keeps AW open
step               a step on a settled port admits exactly one unit   abc pdr
                   (beat: one handshake, an AW with the first beat
                   of its own burst counting once; burst: one
                   command and its whole W burst; transaction: the
                   same, then nothing until quiescent), a step that
                   follows a granularity change admits no new unit,
                   and every step ends settled
cover              the corner cases above are reachable               smtbmc, 24
=================  =================================================  ==========

Trace funnel
~~~~~~~~~~~~

The funnel is proven with two sources at its own FIFO size (16 words per
source), with free record pushes, lengths, secure tags, sink READY, secure
debug enable and register bus.

=========  =====================================================  ============
Task       Properties                                             Engine
=========  =====================================================  ============
fair       while a source is backlogged and not flushed, the      abc pdr
           other source gets at most its weight of grants before
           this one is granted. Weights 1 to 4, the count starts
           again after a register write. The arbiter is
           proven for any backlog, flush and arbitration
           timing (cut points)
fair_bmc   as fair                                                smtbmc, 40
count      per source, records offered minus records delivered    abc pdr
           and drops reported is never negative, equals the
           records still inside (not granted, granted, in the
           output stage, or dropped and not yet reported),
           and is zero whenever the funnel is idle
count_bmc  as count                                               smtbmc, 12
cover      waiting, flush with records queued, a drop, idle       smtbmc, 20
           after traffic
=========  =====================================================  ============

The bounded tasks hold only up to the stated depth. The full proofs of the
funnel (fair, count) did not converge within their time limit, so they are
reported as failures until they do.

Mutation testing
----------------

We check the unit testbenches by planting one-line faults (mutants) in the
RTL and running the test that should notice each one. The faults are
deliberate test bugs. They are applied to a copy of ``rtl/`` in the build
folder and never to the RTL itself, and no switch in the product enables
them.

Drawing the mutants
~~~~~~~~~~~~~~~~~~~

``dv/mutants/draw.py`` lists the candidate lines of ``rtl/*.v``. A candidate
is a statement line: declarations without an assignment, module port lists,
instance port lists, functions, comments, blank lines, ``begin``/``end`` lines,
``always`` headers and loop headers are left out. Loop headers only unroll,
and a changed bound would index outside the array, which Verilog leaves
undefined. A net declaration with an assignment (``wire a = b & c;``) counts
as a statement.

Each candidate is classed as control or data. Control lines hold an ``if``,
``case`` or comparison, or assign a signal whose name marks it as a valid,
ready, enable, state, request or similar flag. Every other line is data.

The fault of a line is the first operator of this fixed list that applies to
it. The operator changes its first occurrence on the line, outside comments.

.. list-table::
   :header-rows: 1

   * - Order
     - Original
     - Mutant
   * - 1 to 4
     - ``==``, ``!=``, ``&&``, ``||``
     - ``!=``, ``==``, ``||``, ``&&``
   * - 5, 6
     - ``&``, ``|`` (binary or reduction)
     - ``|``, ``&``
   * - 7 to 10
     - ``<``, ``<=`` (comparison), ``>``, ``>=``
     - ``<=``, ``<``, ``>=``, ``>``
   * - 11, 12
     - ``+ 1``, ``- 1`` (not in a select or a replication count)
     - ``- 1``, ``+ 1``
   * - 13, 14
     - ``~x``, ``!x``
     - ``x``
   * - 15, 16
     - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - 17
     - ``^``
     - ``|``
   * - 18, 19
     - constant bit index ``[n]``, part select ``[h:l]``
     - shifted by one bit
   * - 20
     - ``c ? a : b``
     - ``c ? b : a``

Lines to which no operator applies are not candidates. The script draws 15
control and 15 data lines with ``shuf -n 15 --random-source=<file>``. The
random source is 64 KiB derived from SHA-256 of a fixed string with the round
number, so the draw repeats exactly. ``draw.py`` refuses to overwrite an
existing table. A later draw (``draw.py --add <control> <data>``) uses the next
round's random source, skips lines that already have a row and appends new
rows.

The table
~~~~~~~~~

``dv/mutants/mutants.tsv`` has one row per mutant with these columns.

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - M01, M02 and so on, never reused
   * - ``unit``
     - unit testbench that contains the file (``top`` for files that only
       the top-level testbench contains)
   * - ``file``, ``line``
     - place of the drawn line at the time of the draw
   * - ``class``
     - control or data
   * - ``old``, ``new``
     - line text without indentation, before and after the fault
   * - ``test``
     - unit, test name and seed from the unit's ``.tests`` list that is
       expected to catch the fault, chosen from the test list and testbench
       as the test closest to the line
   * - ``status``
     - pending, killed, survived, timeout, build-error, line-gone,
       equivalent or waived

The table was committed before the first run. A row leaves the count only if
its mutant does not build or its line is gone (build-error, line-gone), and
it then stays in the file as a record. Replacements come from a later draw.
A survivor needs a new test, a proof of equivalence with eqy, or one of at
most two waivers, each with its reason below.

Running
~~~~~~~

``dv/mutants/run.py`` handles every selected row in its own folder under
``build/mutants/<id>``. It looks for the ``old`` text at the drawn line or
within 40 lines of it and reports line-gone if the text is not there. It
copies ``rtl/``, replaces that line in the copy with the ``new`` text, writes
a file list in which the ``rtl/`` entries point to the copy, builds the unit
testbench with the same Verilator options as ``dv/run_tests.py`` and runs the
named test.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Status
   * - ``RESULT FAIL``, an assertion failure or any nonzero exit, including
       the cycle watchdog
     - killed
   * - ``RESULT PASS`` and exit 0
     - survived
   * - build fails
     - build-error
   * - wall-clock limit reached (build 900 s, run 600 s)
     - timeout, which is not a kill

A killed mutant counts as a pass and a survivor or time-out as a failure. The
script ends with ``N passed, N failed``. A survivor whose row is already marked
equivalent or waived counts as neither. For example::

   python3 dv/mutants/run.py --units dv/mutants/ci_units.txt
   python3 dv/mutants/run.py --ids M14 --sweep

``--units`` takes unit names or a file of them, and
``dv/mutants/ci_units.txt`` names the units whose own tests pass, so CI runs
only their rows. ``--record`` writes the outcomes into the status column.
``--sweep`` runs every test of the unit on a mutant and only prints the
outcomes, which we use to see whether another test already catches a survivor.
Four mutants are built and run at a time, and a monitor mutant takes about
three minutes, most of it in the build.

Results
~~~~~~~

All 30 rows of the first draw were run. Every unit passed its own tests
before its rows were run. No row had a build error, a time-out or a lost
line. The shell and the stop network changed after their first run, so their
rows were run again on the new RTL, with the same outcomes. Six mutants
survived the test first named for them and are caught by another test of the
suite, which the table now names (M12, M13, M14), or by a test added for
them (M09 by ``sink/enable_no_clear``, M25 by ``stop_network/time_hi_first``,
M26 by ``monitor/fnrst_untraced``).

.. list-table::
   :header-rows: 1

   * - Status
     - Rows
   * - killed
     - 27
   * - equivalent (eqy)
     - 2 (M08, M27)
   * - waived
     - 1 (M24)
   * - survived
     - 0

The draw placed no row in funnel, tap, event_unit or the top level.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Outcome
   * - M08 (regs)
     - reset polarity in the single-stage branch of ``nd_sync``
     - Equivalent. Every instance uses two stages, so the branch is never
       elaborated. eqy proves ``nd_sync`` with two stages equivalent.
   * - M27 (regs)
     - reset value of ``cfg_own_rdata_s1_q`` in ``nd_config_regs``
     - Equivalent. The value reaches the response mux only in a cycle in
       which no access is in its second bus cycle, so no output loads it.
       eqy proves ``nd_config_regs`` equivalent at its ports.
   * - M24 (monitor)
     - reset value of ``desc_ahead_q`` in ``nd_port_monitor_early``
     - Waived. A descriptor slot is read only while it is between head and
       tail, and every slot is written when it is allocated, so the reset
       value is never read. eqy cannot show this, because the output
       property needs an invariant on which slots were written since reset,
       which its partitions cannot express.
   * - M26 (monitor)
     - ``ar_traced`` with ``|`` instead of ``&``
     - Survived every monitor test, because in ``fnrst`` every read matches
       a traced filter. The test ``fnrst_untraced``, with open reads that
       match no traced filter at the functional reset, was added and kills
       it.

Known issues
------------

Tests that fail on the current design stay in the suite and are listed in
``dv/tests/known_failures.txt``. ``make test`` reports them but does not
fail on them. The list is empty at present. These are the open points, each
with its reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``make formal`` fails: the full proofs ``fair`` and ``count`` of the
       funnel stay undecided
     - abc pdr did not converge within 600 s (an earlier 25-minute run
       reached frame 152 without a counterexample). Only the bounded
       versions pass, ``fair_bmc`` to depth 40 and ``count_bmc`` to depth
       12. The proofs need strengthening invariants.
   * - Buffer-mode fairness windows rest on a probe inside the block
     - The buffer holds half a window, so ``fairness_equal`` and
       ``fairness_weights`` place each record by the cycle the sink took its
       header, from a probe bound to the sink's funnel input. The probe log
       is checked against SNK_WORDS, SNK_WRPTR, FN_RECORDS and the buffer
       read back, but it is not a port of the block.
   * - Standalone loss records take turns from transaction records
     - An encoder that sees no completion for 16 cycles sends its loss count
       in a loss record, which uses one of its turns. The fairness tests
       therefore keep every port busy (each initiator to one target, no
       READY delays). An earlier version of the tests sent every initiator
       to every target, and the ID ordering stalls in the NoC left gaps that
       put the share of transaction records far outside 5 %, while the
       share of all records still met it.
   * - Top-level corner cases not written yet
     - A beat step on interleaved read IDs and a stop while the funnel is
       full and the sink's memory is stalled are tested in the shell and
       sink testbenches but not yet at the top level. The top-level check
       of ``settled`` per port after a global stop with traffic in the NoC
       is not written either.
   * - ``make coverage`` has not yet been rerun with the cover points
     - The last full run (99.6 % of lines, 98.0 % of branches) came before
       the cover points were added and did not include the top-level bench.
       Every cover point was seen hit in the unit runs, after
       ``tap/trst_in_flight`` was added for the last one.
   * - ``make synth`` has no timing figures yet
     - The full-size hierarchical synthesis with the stock flow did not
       reach timing: after almost three hours it was still mapping modules.
       Every port's modules are unique because of the ``PORT_INDEX``
       parameter, so each is mapped sixteen times. Passing the port index as
       an input instead would let each module be mapped once.
   * - The TAP's 5 Run-Test/Idle cycles rest on a calculation
     - Simulation does not model metastability. It confirms a margin of two
       cycles (3 never reported busy, 2 did).
   * - Large funnel weights
     - Within a round, sources with small weights are served early, so the
       window fairness is not smooth when the sum of weights is large. It is
       tested only against a bound of the weight plus two records.
   * - Memory-mode throughput of the sink
     - The regulator sustains S - S/16 beats per 1,024 cycles (240 at the
       default 256), not the full share.
   * - Buffer stop mode leaves up to 3 words unused
     - The sink stops at the first record boundary with fewer than 4 words
       left.
   * - Shell proof assumptions
     - The functional reset is applied only at the start, the granularity
       does not change in the cycle of a stop or step, and no step is sent
       in the cycle after one with a step pending. Units are counted only
       for steps that start on a settled port, and the pick order is not
       proven.
   * - Early-write buffer corner
     - An AW claiming its early data in the same cycle as a new early beat
       arrives with the buffer full is never reached by the random traffic.
   * - Event unit saturation test
     - It forces internal counters close to saturation, so a rename of those
       signals breaks the test.
   * - The RAM macro branch of ``nd_ram_sp``
     - Its port names were checked against the PDK's model and it
       elaborates, but it has not been simulated.
   * - ``nd_trace_sink.v`` is a little over the 600-line guideline
     - 642 lines with ports and declarations.
