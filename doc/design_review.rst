Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases
through it and recomputed its budgets. A second reading of the plan later
added the cases R16 to R20, and a code review of the RTL added R21 and R22.
The reviews of the debug-reset change added R26 to R30, and a review of the
sink's memory port across resets, given only the requirements and the
specification, added R31 to R36. A review of the monitor's flag for
transactions open across a debug reset, given only the requirements and the
interface specification, added R38 to R40. The trigger sequencer's plan
was read by one reviewer with the requirements and the existing design
(R41 to R45), and its specification, with the event unit and run-control
text, by another who saw no RTL (from R46 on), who also worked the memory
port's new reset rule. The streaming trace port's plan was read by one
reviewer with the requirements and the rest of the plan (R60 to R65), and
its specification by another who saw no RTL (from R66 on).
The rule that a standalone loss record waits until its source is idle, with
its funnel FIFO empty, was read by one reviewer with the requirements, the
plan and the interface specification, who saw no RTL. The reviewer worked
it through saturation, bursty sources, a stop with the funnel full and the
memory stalled, stop-on-full, freeze, disable, secure withdrawal, queue
flushes of a functional reset and a fall of ``dbg_en``, and found no fault.
A review of the network interface read-out added R74 to R80. A reading of
the RTL and the constraints against the specification and the sign-off rules
after release 1.2 added R81 to R84. Every finding below held for the plan,
the RTL or the constraints, and the design carries the fix, except R80,
which held for the bench's cross-check and is fixed there. The last
column names the test or run that covers it, as ``unit/test`` from
``dv/tests/cases`` (run by ``make test``), or the lint, elaboration,
model and proof runs (``make lint``, ``make elab``, ``make model``,
``make formal``).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A slave waits for both AWVALID and WVALID. A beat stop or step passes
       the AW and holds its first W beat (or the reverse), so the port hangs
       and never reports stopped.
     - serious
     - AW and the first W beat of a write are coupled. While one is pending
       downstream the other is not blocked, and a step admits both as one
       unit.
     - Murphi shell model (both slave kinds), ``shell/joint_slave``,
       ``shell/step_beat``, shell proofs
   * - R2
     - A global stop holds a read or half a burst inside the NoC at a stopped
       target port. The initiator port never becomes quiescent, so a
       "stopped" that means settled is never reported and a commit on it
       waits forever.
     - serious
     - ``stopped`` is local and set at the fixed latency. ``settled`` is
       separate, and the wait bits show what is open. A commit waits for
       continue.
     - ``shell/stop_burst``, ``shell/stop_txn``, ``stop_network/latency``,
       ``top/stop_latency``, ``top/global_stop_settled``
   * - R3
     - Match flags are read in the lookup stage and written in the compare
       stage. Two back-to-back matching beats of one burst count twice, and a
       single-beat read completes before its match is known.
     - serious
     - Match flags are read and written in the compare stage only, a
       completion leaves after its last beat's compare, and an entry is not
       reused while an update is in flight.
     - ``monitor/b2b_beats``, ``monitor/single_read``, ``monitor/reuse``
   * - R4
     - After a drop a smaller compact record enters before the loss record,
       and its deltas refer to a record that never arrived. Under saturation
       loss and sync records take every freed slot.
     - serious
     - The encoder decides entry against the FIFO's free space, updates its
       bases only on entry and drops until a full record with the loss count
       fits. A standalone loss record goes only when the port is quiet.
     - ``encoder/loss``, ``encoder/saturate``, ``funnel/bursty_stall``
   * - R5
     - The table or the early-write buffer overflows on a busy target port,
       and the monitor stays blind until the port is quiescent, which it
       never is.
     - serious
     - Untracked commands are counted per ID with W-order markers, so
       tracking resumes as soon as an entry frees. A 256-beat early buffer.
     - ``monitor/overflow``, ``monitor/random_overflow``,
       ``monitor/wlead256``
   * - R6
     - A debug reset alone in mid-traffic. The monitor misses frees during the
       reset, and later same-ID responses go to stale entries. The shell's
       block clears in mid-cycle.
     - serious
     - Tracking is in the functional domain and runs through a debug reset.
       The shell's run-control flops take the debug reset at a clock edge.
     - ``monitor/dbgrst``, ``shell/dbg_reset``, ``top/resets``
   * - R7
     - In memory mode a functional reset or an error response loses words
       already taken from the funnel. After a wrap the oldest word is in the
       middle of a record.
     - serious
     - Words stay in the sink until their burst's response and abandoned
       bursts are written again. An error stops the sink with its address.
       No record crosses a 64-word block, and pads fill the rest.
     - ``sink/mem_fn_reset``, ``sink/mem_error``, ``sink/buf_wrap``
   * - R8
     - Tokens are spent when WVALID rises, but the target counts handshakes.
       A beat stalled across a refill of a full bucket lets one beat too many
       into a 1,024-cycle window.
     - serious
     - A raised beat keeps its token against the bucket's depth.
     - ``sink/mem_refill_stall``, ``sink/mem_share``
   * - R9
     - The fairness target cannot be met for extreme weights, because a
       source due fewer than about 10 records per window is off by more than
       5 % from rounding alone.
     - serious
     - The specification states the floor. The target is measured in buffer
       mode with equal weights and with weights 1 to 4.
     - ``funnel/fair_equal``, ``funnel/fair_weights``
   * - R10
     - A commit fires on the shell's quiescence while the last completion is
       still in the monitor, event unit or encoder, so it is judged by the new
       set.
     - minor
     - The commit waits for the monitor, event unit and encoder to be idle.
     - ``regs/commit``, ``top/filter_rewrite``
   * - R11
     - The granularity changes while a port is stopped with a burst half
       passed. The next step passes old beats and a new unit, or leaves the
       burst open.
     - minor
     - The first step after a change closes the open units and nothing more.
     - ``shell/gran_change``
   * - R12
     - A functional reset ends matched, traced transactions before they
       complete, so matches exceed records plus losses.
     - minor
     - They are counted as lost records.
     - ``monitor/fnrst``, ``encoder/fnreset``, ``top/resets``
   * - R13
     - Secure debug is withdrawn while records with secure content are queued
       or stored, and the non-secure TAP reads them.
     - minor
     - Such records are tagged and dropped if still queued. A buffer holding
       them answers only secure reads until cleared.
     - ``funnel/secure_withdraw``, ``sink/secure_lock``,
       ``encoder/securelate``, ``top/secure``
   * - R14
     - A TAP reset alone clears the TCK-side toggle, and the clock side sees
       a phantom request.
     - minor
     - Both toggles and the request payload are reset by the debug reset and
       never by ``trst_n`` (see R20).
     - ``tap/trst_phantom``, ``tap/trst_in_flight``,
       ``openocd/trst_phantom``, ``top/resets``
   * - R15
     - Back-to-back TAP scans always report busy.
     - minor
     - The specification gives 5 Run-Test/Idle cycles at 24 MHz.
     - ``tap/busy``, ``openocd/flow``
   * - R16
     - A debug reset alone while the sink is in a memory burst with WVALID
       raised and WREADY low. The raised beat falls and the memory
       controller, which was not reset, takes later beats at the old
       addresses.
     - serious
     - The sink's AXI state and outgoing beat are reset by the functional
       reset only. During a debug reset raised VALIDs are held and issued
       bursts finish with WSTRB zero.
     - ``sink/mem_dbg_reset``
   * - R17
     - After the trace buffer wraps, a port whose last full record was
       overwritten cannot be decoded, and a quiet port fares worst.
     - serious
     - The sink asks every encoder for a full record each quarter of the
       buffer or ring.
     - ``encoder/sync``
   * - R18
     - Per-ID untracked counts cannot tell whether an untracked command is
       older or younger than a tracked one with the same ID, so responses go
       to the wrong transaction when an ID is reused around an overflow.
     - serious
     - Each entry stores how many untracked same-ID commands are directly
       ahead of it, and those responses are consumed first.
     - ``monitor/id_reuse``
   * - R19
     - An initiator with its 32 transactions outstanding reissues in the
       cycle after a completion, but the freed entry is still in the pipeline,
       so the new command is untracked.
     - serious
     - The table has six spare entries beyond ``NUM_OUTSTANDING``.
     - ``monitor/full32``
   * - R20
     - Asserting ``trst_n`` after an odd number of accesses clears the request
       toggle, and the clock side sees a phantom access.
     - serious
     - As R14. A TAP reset changes nothing the clock side sees.
     - ``tap/trst_phantom``, ``openocd/trst_phantom``
   * - R21
     - All eight initiators keep 32 transactions open at one target port.
       The shell's open counts were 8 bits wide, so 256 open reads read as
       zero. ``RC_QUIESCENT`` and transaction-granularity settle then showed
       an idle port, and a transaction step could admit a new unit there.
     - serious
     - The shell's outstanding and pairing counts hold eight times
       ``NUM_OUTSTANDING`` (9 bits by default). The monitor, event unit and
       encoder counts were checked against the same limit.
     - ``shell/target_open``, ``top/target_256_reads``,
       ``top/target_256_writes``
   * - R22
     - ``nd_sync`` had a single-stage branch. One flop is no synchronizer,
       and the branch was never elaborated.
     - minor
     - The branch is removed, so every ``nd_sync`` has at least two stages.
     - ``make lint``, ``make elab``
   * - R23
     - The synchronized resets drove asynchronous reset pins and were also
       sampled at clock edges (the shell's run control, the sink's writer,
       the monitor's lost count, a status bit). When a reset falls just
       before an edge, those flops can resolve differently, and the shell's
       run-control state is a mix of reset and unreset bits for a cycle.
     - serious
     - ``nd_rst_sync`` drives separate nets for reset pins, for the shells'
       channel gates and for clocked logic. The clocked copy asserts and
       releases at clock edges, and the per-unit cycles are specified.
     - ``shell/dbg_reset_edge``, ``shell/fn_reset_edge``,
       ``top/fn_reset_edge``, ``top/dbg_reset_edge``, ``make lint``
   * - R24
     - The sink's writer samples debug-domain state that cleared at the fall
       of the debug reset. A fall just before a burst issue can raise an AW
       that is not counted, count one that is not raised, or mix the bits of
       its address.
     - serious
     - The state the writer reads takes the debug reset at a clock edge, and
       one flop samples the fetch grant. The trace buffer RAM takes no record
       write or register read from the fall, so no enable is unknown after a
       reset from X.
     - ``sink/dbg_reset_issue``, ``make gates`` (reset from X)
   * - R25
     - The same kind of crossing at the functional reset: the sink's response
       flags and fetch request, and the monitor's and encoder's completions,
       are sampled at the first edge by flops outside that reset.
     - serious
     - Every functional-domain flop read outside that reset takes
       ``fn_rst_n_clk``, the monitor's and shell's tracking on their reset
       pins, the sink's writer and the encoder's flush flop at a clock edge,
       and the channel gates open one cycle later, in cycle L+2. Each
       crossing and how it is made safe is in the table "Reset crossings" of
       ``doc/architecture.rst``.
     - ``sink/fn_reset_edge``, ``encoder/fnreset_edge``, ``monitor/fnrst``,
       ``shell/fn_reset_edge``, ``top/fn_reset_edge``,
       ``top/fn_reset_edge_dir``, ``top/fn_reset_edge_clear``
   * - R26
     - At the fall of the debug reset ``dbg_en`` and the time base clear in
       mid-cycle while sixteen shells and sixteen monitors sample them. One
       shell can leave a stop a cycle before another, which breaks the
       consistent cut, and a monitor can store an ISSUE time that mixes old
       and cleared bits. ``halt_req``, ``irq`` and the register bus into the
       sink's fetch flag have the same fault.
     - serious
     - The request side of the register bus, DBG_CTRL, both enables, the
       pin synchronizers, the TAP clk side and the time base take
       ``dbg_rst_n_clk`` on their reset pins, and the flops behind
       ``halt_req``, ``irq`` and ``fn_rst_req`` take it as a synchronous
       clear, so each of them and its whole cone change only just after
       clock edges. The APB response stays on the pin net, because the
       debug reset is also the APB's PRESETn.
     - ``top/dbg_reset_stop_cut``, ``top/dbg_reset_time``,
       ``monitor/dbgrst_issue``, ``regs/dbg_reset_edge``,
       ``tap/dbg_reset_access``, ``stop_network/dbg_reset_hold``
   * - R27
     - The APB requester shares the debug reset, so PSEL and the payload can
       change at the fall while the request side, now on the clocked net,
       samples them at edge 0: a write can land in another register (an
       RC_IRQ_EN write read as RC_PORT_EN, so ports leave a stop a cycle
       apart, or a write read as DBG_CTRL raising ``fn_rst_req``). The TAP
       payload, cleared on the tck side at the fall, has the same fault.
     - serious
     - The payload is held at the first edge with PSEL high and one flop
       samples PSEL and PENABLE an edge later for the arbitration, so a
       payload held at the fall is never granted (two more wait states). The
       TAP request payload has no reset.
     - ``regs/dbg_reset_edge`` (DBG_CTRL writes in the cycle of the fall),
       ``top/dbg_reset_stop_cut`` (RC_CMD writes cut by the fall)
   * - R28
     - ``cfg_gran`` cleared at the fall is sampled by the shell, which uses
       its flop in the same cycle for a stop, so the W block can change in
       mid-cycle and the shell's W tracking can disagree with the slave.
     - serious
     - PORT_RC.GRAN takes ``dbg_rst_n_clk`` in the port registers.
     - ``top/dbg_reset_stop_cut`` (stops in force through cycle 1)
   * - R29
     - The sink's memory port is gated by ``fn_rst_n_gate``, so AWVALID and
       WVALID can drop in mid-cycle without a handshake at a functional
       reset, while the memory side is not in that reset.
     - serious
     - Every output of the port comes straight from a writer flop, and the
       memory side takes the functional reset through the new output
       ``snk_rst_n`` (the clocked net), so both sides act on the same
       handshakes. The specification states the integration rule and what
       the port does at each reset (see R31 to R36).
     - ``sink/port_fn_reset``, ``sink/port_dbg_reset``,
       ``top/sink_port_fn_reset``, ``top/sink_port_dbg_reset``, with the
       port protocol checker bound in both benches
   * - R30
     - Smaller points of the same review: a match from cycle R-4 counts but
       its action is lost, the APB cycle of a waiting transfer was one off,
       a late fall lets one beat fetched at edge 0 keep its strobes, with
       L = 1 the encoder can take one stale sync request, a transaction
       tracked through a debug reset gets a wrapped latency, and the
       crossing tables had leftover text.
     - minor
     - Specification corrected for the first two and the tables. The beat
       fetched at edge 0 is fixed with R29 (the trace RAM now closes on the
       clocked net, so that beat is the stored word), and the wrapped
       latency with R37. The stale sync request stays a known issue.
     - ``top/dbg_reset_time`` (APB cycle after release),
       ``sink/dbg_reset_late_fall``
   * - R31
     - The first rule let the memory side take ``fn_rst_n`` itself or
       through a short synchronizer. The writer's outputs keep their old
       values in cycle 1, so with L = 2 and raw ``fn_rst_n`` the memory
       side is out of reset at edge 2, takes an orphan W beat (or sees
       WVALID drop without a handshake), and the rewritten burst then lands
       one beat off with strobes on.
     - serious
     - The block drives ``snk_rst_n`` from its clocked functional-reset net,
       and the memory side must take it (or a reset with the same timing
       at every L from 1 and with a late fall), so it is in reset at exactly
       the edges at which the writer is cleared.
     - ``sink/port_fn_reset``, ``top/sink_port_fn_reset``
   * - R32
     - AWCACHE was bufferable, so a write buffer on the path may send B
       before the data reaches memory. A functional reset of that path
       then loses a burst that SNK_WRPTR already counts as written, and the
       loss is counted nowhere.
     - serious
     - AWCACHE is 4'b0010 (non-bufferable), so B comes from the memory.
     - every memory-mode sink test (the bench checks the AW attributes),
       the model's AW line in ``dv/model/test_nd_model.py``
   * - R33
     - BVALID and BRESP were sampled by two flops while the memory side's
       reset could change them at any time, so an error response at the
       fall could be counted as OKAY.
     - serious
     - With the memory side on ``snk_rst_n`` its outputs change only just
       after clock edges, and this crossing is gone.
     - ``sink/port_fn_reset`` (responses at edges 0 to 2). Simulation takes
       one value for a sampled input, so the old fault could not be shown
       there.
   * - R34
     - The text on a reset of the memory side alone said the sink would only
       wait for lost responses. In fact it keeps sending the beats of the
       abandoned bursts, which the memory side can pair with a later AW.
     - minor
     - The text says that such a reset breaks the integration rule and
       leaves the ring invalid until a CLEAR.
     - none (specification text)
   * - R35
     - The reset crossing tables of ``doc/architecture.rst`` and the reset
       summary still described the gated port and WSTRB zero for a whole
       burst, against the new text.
     - minor
     - Tables and summary rewritten with the RTL change.
     - none (specification text)
   * - R36
     - Points two implementers would read differently: the regulator's
       value after a functional reset (a full bucket lets 266 beats into a
       window that spans a short reset), which bursts are stale when a
       response is taken at edge 1 or 2, which reset wins when both act at
       one edge, whether a functional reset retries a burst after an error,
       how far apart AWs can be raised and whether an AW waits for its 16
       words, and the names of the port's VALID and READY.
     - minor
     - Each is now stated: the regulator starts empty, the stale count is
       the number of bursts still open after each edge 2 to L+2, the
       functional reset wins, no retry after an error until a CLEAR, AWs at
       least two edges apart and only with all 16 words in the RAM, and the
       port table lists every signal.
     - ``sink/port_dbg_reset``, ``sink/dbg_reset_late_b``,
       ``sink/mem_refill_stall``, ``sink/mem_error``
   * - R37
     - A transaction open across a debug reset keeps an ISSUE time from the
       old time base. If debug is enabled again before it completes, DONE
       minus ISSUE wraps and enters the latency statistics, the histogram
       and the trace record's latency as a huge value (listed in R30 as
       minor, but it is wrong data).
     - serious
     - Each table entry carries a flag that is cleared at the first edge
       that samples the debug reset. An old entry still pairs its
       responses, but its beats make no match and it completes as
       untracked, so it enters no statistic, signature or record.
     - ``monitor/dbg_reset_open``, ``top/dbg_reset_open_stats``
   * - R38
     - With the first boundary (cycle 0 old, cycle 1 new), a command taken
       while the debug reset holds the time base gets ISSUE 0. With L = 50
       an AR in cycle 1 whose last R comes in cycle 70, after debug is
       enabled again in cycle 58, enters a latency of 18 instead of 69.
     - serious
     - An entry allocated while the clocked net is low or at the edge after
       it rises is old too, so the boundary is cycle L+1 old and L+2 new,
       the first cycle with a true ISSUE time.
     - ``monitor/dbg_reset_open`` (commands in cycles L+1 and L+2),
       ``top/dbg_reset_open_stats``, mutant M40
   * - R39
     - With L = 1 and a late fall, a B taken in cycle 0 reaches the compare
       stage in cycle 2, before the flag clears at edge 3, and leaves at
       edge 3 when the event unit already runs again, so one completion of
       the old session can enter the new session's statistics (with a
       correct latency from the old time base).
     - minor
     - Not fixed; listed with the stale sync request of the same case.
     - none (the benches do not apply L = 1 with a late fall)
   * - R40
     - The per-unit table of the debug reset did not name the trace
       encoders, and the text used "tracked" for both an entry in the table
       and the TRACKED field.
     - minor
     - The table names the encoders (queue, record state and loss count,
       cleared at the fall) and the text says "keeps its table entry".
     - none (specification text)
   * - R41
     - Stage 0 watches DMA writes into a region, stage 1 a cluster read of
       it with TIMEOUT 1,000 and a stop. Writes at cycles 0, 200, 400, 600
       and 800 and a read at 1,100: stage 1 was entered at cycle 0, times
       out at 1,000 and the read 300 cycles after the last write is missed.
     - serious
     - A RESTART bit per stage: an event of the previous stage's mask while
       the stage is current enters it again with count and timer cleared.
       Completion beats restart, restart beats timeout.
     - ``top/seq_restart`` (restart on and off), ``stop_network/seq_priority``,
       the timeout proof of ``make formal``
   * - R42
     - The sequencer is armed while software writes stage 1's mask, and
       stage 0 completes as the write takes effect, so stage 1 runs on a
       mask that software no longer reads back. The 69-bit mask takes three
       writes, so a running stage can see half of it. A "next event
       completes" flag loaded only at stage changes never completes a stage
       with COUNT of 2 or more.
     - serious
     - Stage registers and LAST are writable only while the sequencer is
       disabled, and a write while enabled gets an error and changes
       nothing. The flag is reloaded at every counted event and restart.
     - ``top/seq_armed_writes``, ``stop_network/seq_regs``,
       ``top/seq_counts`` (COUNT 1, 2 and 65,535)
   * - R43
     - Software stops one port alone for a commit (RC_PORT_EN set to it)
       and a sequence completes in that window. The network already counts
       as stopped, so the sequenced stop reaches that port alone and
       RC_STOP_SRC, RC_STOP_TIME and the stop interrupt do not change.
     - minor
     - Not changed in run control, because RC_PORT_EN scopes every stop.
       DONE, SEQ_DONE_TIME and RC_IRQ_STATUS[2] record the completion, and
       the specification and the known issues state the limitation.
     - ``top/seq_port_alone``, ``stop_network/seq_merge``
   * - R44
     - Stage 1 has a timeout of 10,000 cycles after a stage 0 that stops.
       The debugger takes milliseconds before continue, stage 1 times out
       while the fabric is frozen and its event right after continue is
       missed.
     - minor
     - The timer counts only cycles in which the network is not stopped.
     - ``top/seq_stop_long``, ``stop_network/seq_timeout_stopped``
   * - R45
     - A filter that only feeds the sequencer saturates its 32-bit counter
       after minutes of polling traffic, or is cleared, and an event
       defined as "the counter adds a nonzero count" disappears.
     - minor
     - The event is the monitor's nonzero match count with ``dbg_en`` high
       and the filter enabled, independent of the counter.
     - ``event_unit/seq_event`` (a saturated counter, a clear in the same
       cycle, THRESH 0, no ACTION), ``top/seq_counter_state`` (a counter past
       its threshold, THRESH 0 and counters cleared while counting; a 32-bit
       counter cannot be saturated at the top level in simulation)
   * - R46
     - The specification gave SEQ_DONE_TIME once as the time of the
       completion and once as two cycles later, equal to RC_STOP_TIME, so a
       model and the RTL could differ by two.
     - minor
     - Both places say the cycle two after the completion.
     - ``stop_network/seq_basic``, ``top/seq_random`` (done time against
       the model)
   * - R47
     - EN is cleared at stage 2 with count 3, then ``dbg_en`` falls. One rule
       kept the status for software, another returned to stage 0 in every
       cycle with ``dbg_en`` low.
     - minor
     - The return on ``dbg_en`` low applies only while EN is set.
     - ``stop_network/seq_dbg``, ``top/seq_resets``
   * - R48
     - Stage 1 with TIMEOUT 1,000 is entered at cycle 4. A stop of port 3
       alone for a commit freezes the timer from 98 to 4,996 while port 0
       runs, so a read at 4,000 still completes the stage.
     - minor
     - Not changed in the design. The specification states that every
       network stop and the steps in it freeze the timer, names the timed
       cycle, and gives the example. Listed as a known issue.
     - ``stop_network/seq_timeout_stopped``, ``top/seq_stop_long``
   * - R49
     - An intermediate stage fires its interrupt and then times out. The
       handler finds RC_IRQ_STATUS[0] set, no TRIG_STATUS bit and the
       sequencer back at stage 0, with no record that it fired.
     - minor
     - Not changed. The specification says that only the last stage leaves
       a record and that software clears EN and reads SEQ_STATUS before
       arming again.
     - none (specification text)
   * - R50
     - A filter stop and a stage with only the interrupt action complete in
       one merge cycle. RC_STOP_SRC could read with or without bit 22.
     - minor
     - Bit 22, like the port bits, shows only a stop action that fired.
     - ``stop_network/seq_merge``
   * - R51
     - The network is stopped, a STEP merges in the cycle of a stage that
       completes with a stop, and the step is dropped with no status that
       shows it.
     - minor
     - Not changed. The merge rule is older than the sequencer, and a
       dropped continue leaves the network stopped. Listed as a known
       issue.
     - ``stop_network/seq_merge`` (the dropped step is checked against the
       bench model)
   * - R52
     - The trace trigger and halt request rules, the debug reset table and
       the PSLVERR and TAP error rules did not name the sequencer, so a
       model written from them gave no trace pulse for a stage and no error
       for a refused write.
     - minor
     - Those rules name the sequencer and refused writes.
     - ``top/seq_armed_writes``, ``top/seq_tap``, ``stop_network/seq_basic``
   * - R53
     - With ``NUM_CLUSTERS`` other than 4 the halt lines, SEQ_MASK_EXT and
       the pin line were undefined, and the event table used one letter for
       the cluster and the cycle.
     - minor
     - The sequencer supports up to four clusters, lines of absent clusters
       are never present and the pin is always line 68.
     - ``make lint`` (two-port build), specification text
   * - R54
     - Functional reset, L = 3: AWVALID and WVALID are high in cycle 1 while
       ``snk_rst_n`` is low. With a memory side that samples ``snk_rst_n`` at
       edges, BVALID and BREADY are high in cycle 1 too, so the wires show AW,
       W and B handshakes at edge 2 that neither side takes.
     - serious
     - Port copies of AWVALID, WVALID and BREADY take ``snk_rst_n``'s own net
       on their reset pins and fall just after edge 1. The writer's flops are
       unchanged. The specification states the edge rule.
     - ``sink/port_fn_reset`` (L = 1, 3 and 4 to 11, a late fall, an
       asynchronous and a clocked memory side), the checker's reset rule in
       every sink and top-level reset test, mutant rows of the port flops
   * - R55
     - ``snk_rst_n`` moved one flop later: AWVALID rises just after edge L+3
       together with ``snk_rst_n``, and a B raised at edge 1 is handed over
       at edge 2 after the writer has cleared, so memory acknowledges a burst
       that the writer never counts and writes again.
     - serious
     - Not adopted. Port copies instead (R54).
     - ``sink/port_fn_reset`` (release checks, a B raised at edge 1)
   * - R56
     - ``snk_rst_n`` falling after the writer's clear edge and rising after
       L+2: with a late fall and L = 1 it never goes low, the writer sends a
       half-sent burst again from beat 0 and the memory appends those beats
       to the old burst.
     - serious
     - Not adopted. Port copies instead (R54).
     - ``sink/port_fn_reset`` (L = 1 with a late fall)
   * - R57
     - The port's reset put on the writer's own flops: a B taken at edge 1
       is cleared before it is counted, and a CLEAR or STATUS at edge 2 sees
       the VALIDs already low.
     - minor
     - Separate port flops drive the pins. ``ax_b_take_q`` and the writer
       flops keep their clear at edge 2.
     - ``sink/port_fn_reset`` (a B at edge 1), ``sink/mem_fn_reset``
   * - R58
     - A memory side that samples ``snk_rst_n`` at edges still drives BVALID
       in cycle 1, while ``snk_rst_n`` is low.
     - minor
     - The specification says that the block ignores the memory side's
       outputs from cycle 1 and that BREADY is low there. The checker treats
       edge 2 as in reset.
     - ``sink/port_fn_reset`` (clocked memory model)
   * - R59
     - Debug reset alone with a late fall: AWs are raised at edges 0 and 2,
       but the reset table allowed only one.
     - minor
     - The table allows two AWs (edges 0 and 2) with a late fall.
     - ``sink/dbg_reset_late_fall``
   * - R60
     - Stream mode, port 3 has two secure records staged, a full record A
       and a compact record B with deltas against A. ``sec_dbg_en`` falls,
       the reader pads A, secure debug returns before the reader reaches B,
       and B goes out whole. The decoder applies B's deltas to the record
       before A and gets a wrong address and time with nothing to show it.
       A non-secure compact record after A fails the same way, and a loss
       count carried in A's TAIL disappears.
     - serious
     - After padding a record of a port, the reader pads every later compact
       record of that port until a full or loss record of it goes out,
       whatever ``sec_dbg_en`` does meanwhile. Padded records and the loss
       counts they carried are counted, so delivered records and losses
       still add up to the records offered.
     - ``top/stream_secure`` (secure and non-secure compact records after
       the padded one, accounting checked)
   * - R61
     - Secure records are staged or stored, ``spiden`` falls and LOCKED is
       set. A non-secure debugger clears ENABLE and writes CLEAR, which
       clears LOCKED and leaves the RAM as it was, and then reads the old
       secure words through SNK_BUF_DATA. A debug reset opens the same path.
       The hole already exists in buffer and memory mode, and a stream-mode
       CLEAR with words staged makes it certain.
     - serious
     - In every mode a read through SNK_BUF_DATA of a word not written since
       the last CLEAR or debug reset returns zero.
     - ``top/stale_buffer``, ``top/stale_memory``, ``top/stale_stream`` (buffer, memory and stream mode, a non-secure
       CLEAR and separately a debug reset)
   * - R62
     - The port fetches through the AXI writer's fetch path, whose bank
       select is in the functional domain and clears at edge 2 of a
       functional reset. A word fetched from the odd bank in cycle 1 is
       captured from the even bank, so the capture device gets one word
       twice and misses the next, in the very trace of the reset that stream
       mode is meant to deliver.
     - serious
     - The port has its own fetch request, bank select and read data
       register in the debug domain, so nothing on the stream's path takes
       the functional reset.
     - ``top/stream_fn_reset`` (fetches in cycles 0, 1 and 2 on both banks,
       no word lost or doubled)
   * - R63
     - Stream fairness was planned as a pass, but at W = 16 with ``trc_clk``
       equal to ``clk`` a weight-1 source among weights 1 to 4 expects 13 to
       17 records per 8,192-cycle window, and a window can hold 14 of 599
       (6.5 % low). At W = 4 even equal weights give a source 9 of 159
       against 9.94 expected (9.4 % low).
     - serious
     - The target stands. Stream fairness is measured at W = 16, ``trc_clk``
       equal to ``clk`` and equal weights, close to the record rate of
       memory mode at the default share, and the specification states the
       floor for stream mode as it does for memory mode.
     - ``top/fairness_stream`` and ``top/fairness_mesh_stream`` (every
       window checked on all records and on transaction records alone)
   * - R64
     - A CLEAR or a debug reset clears the pin flops asynchronously in
       mid-period. If that lands at the falling edge of ``trc_clk_out`` in
       the last transfer of a word, the capture device samples
       ``trc_valid`` high with part of the data cleared and logs a whole,
       wrong word.
     - minor
     - The pin flops clear at a ``trc_clk`` edge from the synchronizer's
       clocked output.
     - ``top/stream_reset_phase`` (debug reset and CLEAR at random phases
       of ``trc_clk``)
   * - R65
     - The AXI writer fetches whole 16-word bursts. Taken as "exactly as in
       memory mode", the port leaves up to 15 words on chip when traffic
       stops, for example the records around a trigger during a global
       stop, and IDLE never rises after ENABLE is cleared.
     - minor
     - The port fetches each word as soon as it is written.
     - ``top/stream_partial_block`` (every word leaves and IDLE rises)
   * - R66
     - Port 3 sends a full record F1 at 0x8000_0000 whole. A secure full
       record F2 at 0x1000_0000 is staged, ``sec_dbg_en`` falls before its
       header is pushed and F2 is padded. The encoder's next record R3 is
       full because of the fall and redacted, so it goes out whole and ends
       the padding rule, but it leaves the encoder's address base at F2.
       Secure debug returns, and the secure compact record C4 carries its
       address delta against 0x1000_0000. C4 goes out whole, and the decoder
       adds the delta to 0x8000_0000.
     - serious
     - A port stays held until a full record without REDACTED, or a loss
       record, of that port goes out whole. A redacted full record does not
       release it, so redacted compact records after it are replaced too
       and counted. One held bit per port is enough that way.
     - ``top/stream_secure`` with a redacted full record between the padded
       record and a secure compact record sent after secure debug returns
   * - R67
     - Port 2 loses one completion at its encoder (FN_LOSS 2 reads 1), and
       its next record is a secure full record carrying TAIL = 1.
       ``sec_dbg_en`` falls before the header is pushed, so SNK_PORT_HELD
       and SNK_PORT_LOST both read 1 and nothing reaches the pins. Two
       records were offered, but the stated sum gives 0 + 1 + 1 + 1 = 3,
       because the loss carried in TAIL is already in FN_LOSS. The sum also
       mixes counters that clear at different commands (FN_CTRL.CLEAR and
       the sink's CLEAR).
     - serious
     - Records delivered plus FN_LOSS plus SNK_PORT_HELD equal the records
       offered, counted from a debug reset or from a CLEAR with nothing
       staged together with an FN_CTRL clear. SNK_PORT_LOST closes the
       second sum: losses carried on the pins plus SNK_PORT_LOST equal
       FN_LOSS. Loss records are never replaced, and the text says so.
     - ``top/stream_secure`` (accounting checked with a lost completion in
       front of the padded full record)
   * - R68
     - Stream mode with ``trc_clk`` stopped just after the last word of a
       block. Port 5's full record F is in the RAM, and a compact record C
       with deltas against F waits in the funnel. ENABLE is cleared and a
       CLEAR is accepted, which discards F and counts nothing. After
       ENABLE, C is written at index 0 and goes out whole, because the
       CLEAR also cleared the padding rule. The capture device sees a
       complete block and then a block start, so nothing marks the gap, and
       it decodes C against an older base. The accounting is short by every
       discarded record as well.
     - serious
     - Every accepted CLEAR holds every port, so each port's compact
       records are replaced and counted until its next full record without
       REDACTED, or loss record, goes out whole. The specification states
       that records a CLEAR discards are counted nowhere, so the sums of R67
       hold only from a CLEAR that finds nothing staged.
     - ``top/stream_clear_staged``: CLEAR with words in the RAM and compact
       records waiting in the funnel, ``trc_clk`` stopped at a block end and
       running, decoded by the model across the CLEAR
   * - R69
     - Buffer mode with LOCKED set, ENABLE low and the sink idle. A secure
       APB read of SNK_BUF_DATA_LO fetches a secure word and latches its
       upper half. Before the matching HI read, the TAP writes CLEAR, which
       clears LOCKED but not the latch, and then reads SNK_BUF_DATA_HI,
       which returns 32 bits of the secure word.
     - serious
     - A CLEAR zeroes the latched half as a debug reset does, so
       SNK_BUF_DATA_HI returns zero until the next LO read.
     - ``sink/stale_read`` (a LO read, a CLEAR and a HI read), and
       ``top/stale_buffer``, ``top/stale_memory``, ``top/stale_stream``
   * - R70
     - The width copy is cleared by the clocked net and loads only while the
       port side is in reset, so the only edges at which it can load are
       edges 1 and 2 after the fall, where the old word still goes on. A
       CLEAR changes W from 16 to 8 while word X has its last two transfers
       at edges 1 and 2. With the new width they carry {8'h00, X[39:32]}
       and {8'h00, X[47:40]} with ``trc_valid`` high, and the capture device
       logs four transfers as a whole, wrong word.
     - minor
     - The width copy has no reset and loads the width in use at every
       ``trc_clk`` edge at which the clocked net is low. It then changes
       from edge 3, together with the pin clear, and before the first
       transfer.
     - ``sink/stream_clear`` (a CLEAR at a new width with words staged and
       a word on the pins)
   * - R71
     - The port reset falls just after a ``clk`` edge, at any phase of
       ``trc_clk``. When it falls within a setup time of ``trc_clk`` edge 1,
       the first clocked synchronizer flop can still take the old value,
       the clocked net falls one edge later and the pins are low from edge
       4. A W = 16 word with its last transfer at edge 3 then completes,
       although the text says it is cut, and a model written from the text
       flags it.
     - minor
     - As for ``clk``, the text says that every ``trc_clk`` edge given for
       the port reset can come one edge later when the fall is within a
       setup time of edge 1, and the model accepts a word that ends at
       edge 3 either whole or cut.
     - ``top/stream_reset_phase`` (fall placed just before a ``trc_clk``
       edge)
   * - R72
     - Memory mode with two bursts outstanding and the memory stalled,
       ENABLE low. Software writes SNK_CTRL with CLEAR and MODE 2. "In
       stream mode ENABLE low is enough" can be read with the MODE being
       written, and the CLEAR then clears the AXI writer with AWVALID
       raised, which AXI4 forbids, and the late responses reach a cleared
       writer. After a debug reset the same write would skip the stale
       count.
     - minor
     - The mode in use decides. A CLEAR that selects stream mode from
       buffer or memory mode still needs the sink idle, and only a CLEAR
       while stream mode is in use is accepted with words staged.
     - ``sink/stream_registers`` (a CLEAR into stream mode while the sink
       is not idle is ignored)
   * - R73
     - W = 16, ``trc_clk`` equal to ``clk``, the FIFO empty and word A on
       the pins. Word B is written at the edge before A's last transfer. It
       is fetched in that cycle, pushed one or two cycles later and seen on
       the ``trc_clk`` side only after the two-flop synchronizer, so idle
       transfers follow A while the RAM held B. "While the RAM holds staged
       words, no idle transfer between words" fails at the start of every
       burst, and a throughput test written from it fails.
     - minor
     - The rule covers words staged ahead of the port, and the
       specification gives the latency from the RAM write to the earliest
       load on the ``trc_clk`` side (push at ``clk`` edge c+2, load at the
       third ``trc_clk`` edge after it).
     - ``top/stream_throughput`` (every width, bursts starting from an empty
       RAM)
   * - R74
     - Target port 9 is stopped and settled with an AR from the NoC held
       back. The withheld VALID was the shell's waiting bit, which is low
       because downstream ARVALID never rose, so ``NI_AR_CTRL`` showed no
       request and the head of the NoC's queue towards port 9 was missing
       from the picture.
     - serious
     - VALID is upstream VALID with no handshake on that channel in the
       capture cycle (``sh_held``). The waiting bit is reported beside it as
       WAIT.
     - ``top/ni_walk_all`` (all 16 ports stopped and walked, cross-checked
       against the NoC model's queues, every queue head towards a stopped
       target read as withheld)
   * - R75
     - A walk was taken as consistent when the allocations read before and
       after it agreed. While stopped no command allocates, but R beats, B,
       owed W beats and the coupling cases move BEATS, DATA_DONE, freed
       entries and the withheld W beat, so a walk that read an entry before
       a beat and the summary after it passed.
     - serious
     - ``NI_CHANGE`` advances for every cycle with a handshake on any of the
       five channels, and a capture takes the entry, the summary, the
       withheld requests and its own count in one cycle. Software walks
       again when the count moved.
     - ``top/ni_walk_moving``
   * - R76
     - Secure W data was shown with ``sec_dbg_en`` low whenever the head of
       the W order was non-secure. Case A: an untracked secure AW is ahead
       of the tracked non-secure head, so the beat upstream is the secure
       write's. Case B: a beat step passes the WLAST of non-secure write A,
       and the first beat of secure write B is upstream one cycle later,
       while the lists still name A.
     - serious
     - ``NI_W_CTRL.NONSECURE`` is high only for a tracked head with no
       untracked AW ahead of it, PROT[1] high and no W handshake in cycle
       C-1. Otherwise DATA and STRB read zero without secure debug.
     - ``top/ni_secure`` (both cases)
   * - R77
     - A functional reset while stopped empties the table and the untracked
       and early counts without a handshake, so ``NI_CHANGE`` read before and
       after it agreed, and a walk across the reset mixed entries from
       before with a summary from after.
     - serious
     - ``NI_CHANGE`` advances once at the edge at which the monitor sees its
       tracking cleared (edge 2, or edge 3 when the clocked net acts late).
     - ``top/ni_fn_reset``
   * - R78
     - The selection shared the monitor's indexed read paths and loaded in
       a cycle without a lookup. A long read returning a beat every cycle
       has an R lookup in every cycle, so a capture written during the
       burst never loaded.
     - minor
     - The selection has its own registered path from the table's flops
       and shares nothing with the lookups.
     - ``top/ni_long_read``
   * - R79
     - Software ordered the entries of one ID by ISSUE time. A read from
       before a debug reset keeps its ISSUE from the old time base and sorts
       after a younger read with a small ISSUE from the new one, and
       commands taken while the reset holds the time base all carry ISSUE 0.
     - minor
     - Entries carry OLD, and the order comes from the links (NEXT_ID,
       NEXT_W) starting at the list heads in ``NI_SUM_HEADS``, which
       tracking keeps through a debug reset.
     - ``top/ni_dbg_reset``
   * - R80
     - The fabric cross-check of the bench required every transaction that
       the NoC had delivered to a target to be in that target port's table.
       A target port with more than 38 open keeps the rest untracked, so the
       check failed on correct RTL.
     - minor
     - The check accepts as many unmatched transactions at a target port as
       its UNTRACKED_OPEN reads.
     - ``top/ni_walk_all`` (a target port past 38 open)
   * - R81
     - A port stopped at beat granularity, a first W beat raised and held
       with its AW still to come, an AR raised two cycles later and then a
       step. The step picked the W beat, opened its AW too, passed the beat
       downstream ahead of its address, kept the AR withheld and stayed
       pending until the AW came. The shell bench's own pick had the same
       rule, so the random tests agreed with it.
     - serious
     - A beat step picks a W beat only while W is owed. The bench, the
       Murphi models and the step proof follow the specification's table,
       and the proof and checker assert that a step passes a W beat ahead
       of its AW only as the first beat of an AW that is raised.
     - ``shell/beat_step_w_before_aw``, ``shell/burst_step_w_before_aw``,
       ``shell/txn_step_w_before_aw``, ``top/step_w_before_aw``,
       ``make formal`` (shell step task), ``make model``
   * - R82
     - A full record carrying a loss count N waits in its funnel FIFO with a
       record that has the secure tag, and secure debug is withdrawn. The
       flush counted the dropped records on ``fn_drop``, but N was gone, so
       the TAIL counts of the port fell short of FN_LOSS (492 against 538
       after 13 withdrawals). A tagged push in the falling cycle and a
       record that did not fit lost their counts the same way.
     - serious
     - The funnel keeps the sum of the counts of its records not yet
       started and gives back those of every dropped full or loss record
       on ``fn_drop_loss`` two cycles after the drop. The encoder adds them to its
       pending count.
     - ``funnel/drop_loss``, ``encoder/drop_loss``,
       ``encoder/drop_loss_sat``, ``top/loss_sec_flush``, ``make formal``
       (funnel)
   * - R83
     - The SDC cut every port named ``dbg_rst_n``. In the funnel, sink,
       monitor, event unit, encoder, port registers and port slice that
       port is the synchronizer's pin net, so the recovery and removal
       checks of their flops were never timed in their layouts and
       syntheses.
     - minor
     - The raw pins are cut only in the designs that hold their
       synchronizers. Elsewhere ``dbg_rst_n`` is a timed ``clk`` input, and
       the timing steps report the worst recovery and removal check.
     - ``make pnr`` and ``make synth`` (``reset_release`` lines)
   * - R84
     - ``clk`` and ``tck`` were one asynchronous clock group, which also
       removed the TAP's request and response payload paths from timing. A
       payload bit routed the long way could make a TAP write land at the
       wrong register.
     - minor
     - The clocks are related by exceptions: hold cut, one ``clk`` period
       on the toggles and the payload in both directions, the rest cut.
     - ``make pnr UNIT=regs`` and ``make synth`` (``tap_request`` and
       ``tap_response`` lines)
   * - R85
     - The give-back summed the TAIL of the record pushed in a cycle into the
       funnel's 33-bit loss-count sums in that same cycle, and the late push,
       start and flush decisions then picked among them. With the input
       delay that the SDC gives every input from outside a unit, the
       full-size funnel missed setup at the slow corner.
     - serious
     - The count of a push is registered before any sum takes it, so every
       loss-count sum is formed from flops and only the start decision picks
       between two of them. A flush gives back its count one cycle later, and
       ``fn_drop_loss`` is presented two cycles after the drop. The encoder
       had the same pattern with ``fn_drop_loss`` in its pending-count sums
       and now registers the input before adding it.
     - ``make synth UNIT=funnel``, ``make pnr UNIT=funnel``,
       ``make pnr UNIT=encoder``,
       ``funnel/drop_loss``, ``funnel/drop_idle``, ``encoder/drop_loss``,
       ``top/loss_sec_flush``,
       ``make formal`` (funnel)

The reviewers also recomputed the stop pipeline (six cycles for a command
match and for early write data), the stage timing at the slow corner (the
deepest stage is the read-beat lookup), the storage per port slice and the
CRC depth, and found no fault there. The timing figures that ``make synth``
measured are in the README.
