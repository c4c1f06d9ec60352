Verification
============

The block is verified in layers. A Murphi model checked the shell's stop and
step protocol while its RTL was written. SymbiYosys proves the shell's
handshake rules, the funnel's accounting, the trigger sequencer's stage
rules and the trace port's clock-crossing FIFO at small sizes. Every unit that
carries protocol or arithmetic has a testbench of its own with an
independent reference model, and the top level is driven by a system bench
whose port and command logs a Python transaction-level model reads. OpenOCD
drives the TAP of the real top level over remote_bitbang. Expected values
come from the models or from zlib, never from the design.

Everything listed under "Tests" runs in ``make test``, which builds each
testbench with Verilator (assertions on, unknown values randomized) and runs
every test and seed listed in ``dv/tests/cases/<unit>.tests``, except the
lines that end in ``regress``. Those are the further seeds and the long
measurement runs of the top-level tests, that is every line of
``top.tests`` except the seeds that ``make test`` runs (listed under
"Top-level targets over seeds"), and ``make regress`` runs them together
with the rest.
CI runs ``make test``, so it keeps every test name with at least one seed. A test prints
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
       ``same_cycle``, ``fn_reset``, ``dbg_reset``, ``dbg_reset_edge``,
       ``fn_reset_edge``, ``target_open``, ``random_all``, ``mc_f1`` to
       ``mc_f6``, ``beat_step_w_before_aw``, ``burst_step_w_before_aw``,
       ``txn_step_w_before_aw``
     - Wire identity with stops disabled. Stops and steps at every
       granularity under random traffic, checked against the bench's model
       of what the shell may and must admit, with a unit count per step.
       Slaves that wait for both AWVALID and WVALID, write data ahead of its
       address (also with a burst-granularity stop), beat steps on
       interleaved read IDs, a first W beat raised about 200 cycles ahead
       of its AW on a stopped, settled port (the step takes a read raised
       after it, or waits for the AW and takes it with its first beat, or
       at burst and transaction granularity with its whole burst),
       granularity changes while stopped, stop,
       continue and step in one cycle, functional and debug resets in
       mid-traffic with a handshake in the first cycle after release. The
       bench drives the raw reset inputs through two ``nd_rst_sync``
       instances, as the top level does, checks their six nets against the
       reset tables of the interface specification, and takes every reset
       cycle of its model from those tables. The model counts handshakes
       before the reset gate, as the shell does, so a reset that falls
       between its mid-cycle sample and the edge changes none of its
       decisions. The ``*_reset_edge`` tests assert and release the resets
       between clock edges on a stopped port, from just after an edge (+1)
       to just before the next (+8 of 10). The enables stay high through the
       debug reset, so the port must stay unchanged until edge 0, stay
       stopped in cycles 0 and 1 and block nothing from cycle 2, when the
       run-control reset arrives. This is checked with a VALID waiting
       downstream on AW, W, AR or AW and W together, and a transfer offered
       in cycle L+1 must pass. A functional reset must drop every VALID and
       READY at once and keep them low to the end of cycle L+1 while both
       neighbours drive every VALID and READY high from cycle 1, open the
       port in cycle L+2, and keep the stop and its granularity. In
       ``fn_reset_edge`` a step command comes in the cycle before the fall,
       in the cycle of the fall (with the fall before or after the model's
       sample) or in cycles 0 to 2. A step taken up to cycle 0 must be over
       by edge 2, and a later one is dropped with ``sh_step_pending`` high
       in its own cycle only and without taking a new granularity.
       ``target_open`` keeps 256 writes and 256 reads open at a slave that
       holds its responses, stops the port at transaction granularity with
       more requests waiting, and checks that a step passes nothing while
       the responses are held, ends without a new unit once they drain, and
       that the next step takes exactly one. The ``mc_*`` tests replay the
       protocol model's counterexamples.
   * - monitor
     - ``b2b_beats``, ``single_read``, ``reuse``, ``full32``, ``overflow``,
       ``id_reuse``, ``wlead256``, ``fnrst``, ``fnrst_untraced``, ``dbgrst``,
       ``dbgrst_issue``, ``dbg_reset_open``, ``random``,
       ``random_lead``, ``random_overflow``, ``random_enables``
     - Every match count, completion bundle and untracked count compared
       each cycle with an independent model of beat addresses, attribution
       and filter matches. Back-to-back matching beats, single-beat reads,
       immediate reuse of a freed entry, exactly 32 outstanding with reissue
       in the next cycle, overflow and resumption, ID reuse around an
       overflow, a 256-beat write whose data leads its address, functional
       and debug resets. The bench makes the reset nets of both resets as
       ``nd_rst_sync`` does, with the gates closed from the fall to cycle
       L+1, and the global time comes from a flop on ``dbg_rst_n_clk``, so it
       reads 0 from cycle 1 to L+2 of a debug reset and 1 in cycle L+3.
       ``fnrst`` places eight resets per seed, half of them next to a traced
       completion, and covers each of the four ways a fall near edge 0 can
       resolve (gates or clocked net one edge late), checking the lost count
       and every output around the reset against the model.
       ``dbgrst_issue`` places eight debug resets per seed, half with the
       clocked net one edge late and L from 1 to 6, with an AW and an AR
       handshake in every cycle from -4 to L+4. ``dbg_en`` follows DBG_CTRL
       (low from cycle 1) and is set again from cycle L+3, before the
       transactions from cycles -4 to 4 complete. A command up to cycle L+1
       is old, whether the clocked net is late or not, and must complete
       untracked, with only WRITE, ID and RESP set. For every later command
       the ISSUE and DONE fields are checked against the reset rule (0
       through cycle L+2), a value that is neither the running time nor 0 is
       reported as such, a filter without conditions must show in MATCH
       exactly when ``dbg_en`` was high at the command, and a completion
       must appear exactly when ``dbg_en`` was high at its B or last R
       handshake. In the bench model every later beat of an old transaction
       matches nothing, which ``dbgrst`` checks under random traffic.
       ``dbg_reset_open`` places eight debug resets per seed in the same
       way with L from 3 to 6 and an AW and an AR in each of cycles -3 to
       3, L+1 and L+2, so the last old and the first new command are both
       present. Their W data and responses wait until debug is enabled
       again, and every beat carries a pattern that three data filters
       take, so an old transaction whose beats were still judged shows up
       in the match counts. Every completion must be seen once, untracked
       for the old commands and tracked with ISSUE 0 for the new ones.
   * - monitor_small
     - ``random_lead``, ``random_overflow``
     - The monitor bench with ``WAHEAD_BEATS`` at 16, where early bursts
       longer than the buffer are dropped and their AWs go untracked.
   * - event_unit
     - ``triggers``, ``clear``, ``snapshot``, ``statfilter``, ``secure``,
       ``saturation``, ``random``, ``seq_event``
     - Match counters, thresholds and trigger timing (two filters in one
       cycle), latency statistics and histograms, the CRC against zlib's
       ``crc32`` through DPI-C, snapshot consistency, clear during counting,
       saturation. ``seq_event`` compares the sequencer event lines with
       the model in every cycle (a match of an enabled filter while
       ``dbg_en`` is high, whatever the counter, THRESH and ACTION), with
       the counters forced to saturation, frequent clears, filters whose EN
       switches on and off, and filters with THRESH 0 or no ACTION.
   * - encoder
     - ``basic``, ``enable``, ``period``, ``loss``, ``saturate``,
       ``secure``, ``securelate``, ``sync``, ``timejump``, ``fnreset``,
       ``fnreset_edge``, ``random``, ``idle_quiet_last``,
       ``idle_drain_last``, ``idle_held``, ``idle_fnreset``,
       ``idle_dbgreset``, ``saturate_loss``, ``drop_loss``,
       ``drop_loss_sat``
     - Every record decoded by an independent decoder: time and address
       reconstruction, a full record every 256, loss records and counts,
       records plus losses equal traced completions, saturated FIFOs that
       still deliver transaction records, secure redaction and withdrawal,
       sync requests, functional reset accounting. The functional reset
       comes through ``nd_rst_sync``, and a queue model marks every
       completion that a full queue or a flush loses, which must never
       become a record. ``fnreset_edge`` lets the reset fall and rise 1 ps
       to half a period before or after an edge, in a burst that fills the
       queue, with the monitor's lost count in one of the cycles around
       edge 0. Its funnel always has room, so every other completion must
       come out as a record. In every test the bench keeps the pending loss
       count as the losses happen and expects a standalone loss record in
       exactly the cycles in which the source is idle, with that count.
       The ``idle_*`` tests overflow the queue in bursts and then go quiet.
       The loss record must be built in cycle max(c + 17, e), after the
       quiet time (``idle_quiet_last``) or after a FIFO drain at one word
       every 1 to 8 cycles (``idle_drain_last``). ``idle_held`` holds the
       FIFO full or with 1 to 4 words for up to 1,500 cycles and adds a
       loss while a loss record is on the port. ``idle_fnreset`` and
       ``idle_dbgreset`` reset with a count pending. ``saturate_loss``
       pauses between bursts for longer than the quiet time but never lets
       the FIFO run empty, and no loss record may appear before the end.
       The bench's funnel gives back on ``fn_drop_loss`` the counts of the
       records its flushes drop, two cycles after the flush. The bench
       adds a count presented in cycle p to the pending count in cycle
       p + 1 and expects the records built from p + 2 on to be full. Every
       test checks that the TAIL counts reaching the sink, plus those given
       back, cleared by a debug reset or lost to saturation, equal the
       losses. ``drop_loss`` injects small give-backs and
       ``drop_loss_sat`` counts near 2\ :sup:`29`, which must drive the
       saturated pending count plus the losses of a cycle to 2\ :sup:`30`
       or more in at least ten cycles in which no record takes the count
       (counted from the bench's own model).
   * - funnel
     - ``regs``, ``fair_equal``, ``fair_weights``, ``weights_random``,
       ``bursty_stall``, ``one_word``, ``secure_withdraw``, ``drop_loss``,
       ``drop_idle``, ``count_wrap``, ``sec_flush_count``,
       ``loss_drop_count``, ``clear_busy``
     - Whole records in order per source, no interleaving, no bubble, the 5 %
       fairness target in every 8,192-cycle window (equal weights and 1 to
       4), delivered plus lost equals offered, secure withdrawal.
       ``fn_drop_loss`` is compared every cycle with the bench's own model
       of the FIFO. The counts dropped in cycle c are expected in cycle
       c + 2 and zero is expected in every other cycle. ``drop_loss`` drops
       full and loss records by every cause (a withdrawal flush, a flush
       beside a record that starts in that cycle, a cancelled grant, a
       tagged push in and after the fall cycle, a record that does not fit,
       saturation). ``fn_idle`` is also compared every cycle. The bench
       expects it high exactly when no accepted record is waiting or
       streaming, every drop has been reported on ``fn_drop`` and there was
       no drop in the two cycles before. ``drop_idle`` drops records at an
       otherwise idle funnel, some just as a record of another source
       finishes, so that the report or the give-back alone holds
       ``fn_idle`` low (at least 200 cycles of each per seed).
       The first nine tests read the counters once, after the drain,
       against the totals (``regs`` also after a CLEAR of the idle funnel).
       The last four read FN_LOSS, FN_RECORDS and FN_SEC_DROP
       of every source while traffic runs, against a model that books each
       increment to the cycle of its event. A read on the bus in cycle w
       returns the value of cycle w + 1, and a CLEAR on the bus in cycle w
       acts in cycle w + 1 (as for the event unit) and keeps the increments
       of that cycle. ``count_wrap`` takes every counter of every source
       past 2,560, ten turns of its low byte (FN_LOSS reached about
       140,000 in the three seeds).
       ``sec_flush_count`` withdraws secure debug 300 times behind a
       stalled sink, so at least 1,000 records per source are flushed, 50
       flushes take a full FIFO and a push of the fall cycle, and 50 drop 16
       records or more in one cycle. ``loss_drop_count`` needs 1,000 cycles
       per source in which ``enc_loss_inc`` and a funnel drop land together
       (20 of them with a flush). ``clear_busy`` writes FN_CTRL 200 times,
       a CLEAR in cycles with deliveries, losses, secure drops or a flush
       (in the clear's own cycle or the bus cycle before it), and writes
       with bit 0 or its strobe low that must not clear, and reads every
       counter after each write. Saturation at 2\ :sup:`32` - 1 is in the
       model but out of reach in simulation.
   * - sink
     - ``regs``, ``buf_basic``, ``buf_wrap``, ``buf_stop``, ``post_trig``,
       ``enable_no_clear``, ``secure_lock``, ``mem_basic``, ``mem_share``, ``mem_refill_stall``,
       ``mem_stop_full``, ``mem_fn_reset``, ``mem_dbg_reset``,
       ``dbg_reset_issue``, ``fn_reset_edge``, ``mem_error``,
       ``port_fn_reset``, ``port_dbg_reset``, ``dbg_reset_late_fall``,
       ``dbg_reset_late_b``
     - Every word in the buffer or in memory against the stream fed in,
       padding at block ends, the regulator in every sliding 1,024-cycle
       window (including a stall across a refill with a full bucket),
       post-trigger fill, wrap and stop-on-full, a functional reset during
       ring writes, a debug reset with WVALID raised, a debug reset falling
       0 to 17 cycles after an AW decision and in three runs just before an
       AW handshake with the next burst ready, so that AW is raised at edge 1
       (16 beats and a response for every AW, no AW outside the ring or from
       edge 2, strobed beats equal to the ring words of their offset, then
       idle and restarted), an error response, secure lock of the buffer.
       ``fn_reset_edge`` drops the functional reset just before or after the
       edge of a B response or a beat fetch (24 times, with the memory side
       on the clocked functional reset, as ``snk_rst_n`` at the top) and
       with a CLEAR decided at edges -1 to 3 of the reset (idle, bursts
       open, error with bursts open). It checks SNK_WORDS, SNK_WRPTR,
       SNK_ERR_ADDR and STATUS.ERROR against the response handshakes on the
       port, a quiet port from cycle 1 to cycle L+2, a register read raised
       in cycle L+3, the AW for the oldest burst without a response in cycle
       L+3 and its handshake at edge L+4, and the ring contents after the
       bursts are written again. A response that the memory side takes at
       edge 0 or 1 is counted. The bench drives the reset-pin and clocked
       nets with the timing of the interface tables.
       The ``port_*`` tests hold the memory so that an AW, a W beat in the
       middle of a burst or a B response is taken four edges ahead, and let
       the reset fall so that this edge becomes edge -3 to 2 of the reset,
       which gives 18 resets per run. AWREADY and WREADY stay low from that
       edge to cycle L+2. In ``port_fn_reset`` the memory side takes the
       clocked functional reset, as ``snk_rst_n``, on its reset pins or
       sampled at clock edges (then it still drives its outputs of edge 1
       in cycle 1), with L of 1, 3 or 4 to 11 and a late fall in about half
       of the resets. AWVALID, WVALID and BREADY must be low from cycle 1
       (cycle 2 with a late fall) to cycle L+2, the waiting AW, W beat or B
       must be taken if its edge is edge 1 or earlier (edge 2 with a late
       fall) and not otherwise, no handshake may show on the wires from the
       next edge to edge L+3, the first AW after the reset must go to
       the oldest burst without a response, and a read of SNK_WRPTR,
       SNK_WORDS or STATUS raised in cycle L+1 or L+3 (the other two follow)
       must agree with the response handshakes on the port. In
       ``port_dbg_reset`` the memory side stays live. Every AW or W beat
       waiting at the reset must be taken at its READY, at most one AW may
       be raised at edges 0 and 1 and none from edge 2, every burst raised
       before edge 2 gets one response from edge 2 on, only the first beat
       taken from edge 2 may carry strobes, strobed beats must equal the
       ring word of their offset, and a read raised in cycle L+3 must find
       SNK_WRPTR and SNK_WORDS at 0 and STATUS at 0 while the stale bursts
       wait for their responses. After the stale responses SNK_WRPTR and
       SNK_WORDS must still read 0 and STATUS 0x80. ``dbg_reset_late_fall`` lets the debug reset fall one time
       unit before or after the edge of a beat fetch (12 resets), and
       ``dbg_reset_late_b`` holds two or more responses across the reset
       and lets them come 200 to 400 cycles later. A CLEAR written while
       they are out must be ignored, no burst may be raised before the last
       of them, they must not move SNK_WRPTR, and after them a CLEAR starts
       a new ring whose first burst goes to offset 0. Each of these tests
       ends with the ring contents, SNK_WORDS, SNK_WRPTR and STATUS against
       the stream fed in.
   * - regs
     - ``apb_basic``, ``arb``, ``commit``, ``secure``, ``dbg_reset``,
       ``dbg_reset_edge``, ``random``, ``port_map``, ``commit_all``
     - The register block with all 16 port blocks. APB4 protocol with wait
       states, PSLVERR, PSTRB, secure and non-secure writes of ``SEC_EN``,
       shadow registers and commit at the idle boundary, APB and TAP
       requests in one cycle, a debug reset with an access in the first
       cycle after it. ``port_map`` writes and reads every word of every
       port block and checks that sampled words in the event-unit halves
       (no target in this bench), in 0x0500 to 0x0FFF and in every 0x200
       block from 0x3000 up give an error. ``commit_all`` commits many
       ports at once and lets each port copy when its own idle inputs
       rise, in random order. The bench takes the pin net from
       ``nd_rst_sync`` and makes the clocked net beside it, checked
       against ``nd_rst_sync`` except where a fall just before edge 0 is
       made to reach it one edge late. Its model runs ``DBG_CTRL``, the pin
       synchronizers and the enables on the clocked net, and checks
       ``dbg_en``, ``sec_dbg_en`` and ``fn_rst_req`` at every edge through
       the reset. These three and every register bus request signal may
       change only at a rising edge of ``clk``. ``dbg_reset_edge`` places
       the fall at eight points across cycle -1, from 1 ps after the edge
       to 1 ps before edge 0, while an APB transfer and in some rounds a
       TAP read wait. The outputs must be the same 1 ps before and after
       the fall. From samples in the middle of every cycle, ``dbg_en`` and
       ``sec_dbg_en`` must be low and the bus idle from cycle 1 to L+2,
       ``fn_rst_req`` low from cycle 2, and the waiting APB transfer on
       the bus again in cycle L+5 with the right data. The bench's TAP
       master acts as the TAP's clock side, so a TAP read that waits at the
       fall is lost, either answered with an error in cycle 0 or 1 or
       dropped when the clocked net falls. In every fourth round a
       ``DBG_CTRL`` write is on the bus in the cycle of the fall, and in
       the next one in cycle 0.
   * - tap
     - ``idcode``, ``bypass``, ``window``, ``busy``, ``dbg_reset``,
       ``dbg_reset_access``, ``trst_phantom``, ``trst_in_flight``
     - The TAP at 24 MHz TCK against the 96 MHz clock: IDCODE, BYPASS,
       window reads and writes, busy on an early scan, the stated
       Run-Test/Idle count, a TAP reset alone after an odd number of
       accesses with a scan right after it, a debug reset during an access.
       ``dbg_reset_access`` lets the debug reset fall from 60 ns before to
       260 ns after the Update-DR of a read or write. The first scan after
       the reset must report an error with zero data or the right result
       of that access, its address must not reach the register bus after
       the release, and the register must then read its reset value. The
       clock-side request and acknowledge may change only at a rising edge
       of ``clk``.
   * - stop_network
     - ``latency``, ``two_triggers``, ``stop_continue``, ``halt_pin``,
       ``step_mask``, ``irq``, ``time``, ``time_hi_first``, ``dbg_en_low``,
       ``random``, ``dbg_reset_edge``, ``dbg_reset_hold``, ``seq_basic``,
       ``seq_priority``, ``seq_timeout_stopped``, ``seq_regs``,
       ``seq_merge``, ``seq_halt_pin``, ``seq_dbg``, ``seq_random``
     - Trigger to ``rc_stop`` latency on every port, two triggers in one
       cycle, stop and continue in one cycle, halt inputs and the pin
       through their synchronizers, step masks, interrupt status, stop time.
       The debug reset comes through ``nd_rst_sync`` and a copy of its
       clocked net, as in the regs bench. The time base and ``dbg_en`` are
       made as the other units make them, so time counts on in cycle 0 and
       ``dbg_en`` falls with the clocked net. The model keeps the merge and
       fan-out flops, ``RC_PORT_EN``, ``RC_STEP_MASK``, ``RC_HALT_CTRL``,
       ``RC_IRQ_EN``, ``RC_IRQ_STATUS``, ``halt_req`` and ``irq`` to edge 2
       and clears them there, and merges nothing new from the fall. Every
       output may change only at a rising edge of ``clk``.
       ``dbg_reset_edge`` lets the debug reset fall and rise just before or
       after an edge while triggers and a command are in flight.
       ``dbg_reset_hold`` places the fall at eight points across cycle -1
       with the interrupt and halt requests set, triggers in cycles -4 to
       -2 and a command on the bus in one of them. The outputs must be the
       same 1 ps before and after the fall, and samples in the middle of
       every cycle must show ``rc_port_en`` and a raised ``irq`` held
       through cycle 1, and no pulse, halt request or interrupt and every
       port enabled from cycle 2 to L+2.
       The ``seq_*`` tests run the trigger sequencer inside the network
       against the bench's model of it. ``seq_basic`` programs sequences of
       one to four stages on port lines with COUNT 0 to 2 and checks the
       status after every event, the done time, the interrupt and the
       actions of every stage, and that a line of another stage changes
       nothing. ``seq_priority`` makes completion, restart and timeout of
       one stage meet in one cycle, and also the events of two stages,
       several lines of one mask, and a stage-0 event in the cycle of the
       return to stage 0. ``seq_timeout_stopped`` checks that the timer
       stands still from the merge of a stop to the merge of the continue,
       also for a stage entered while stopped, whatever ports the stop
       reached and with steps taken meanwhile. ``seq_regs`` covers refused
       and accepted writes, the arming cycle, ARM and disable.
       ``seq_merge`` lets sequenced actions meet a filter trigger stop, a
       halt or pin stop, a continue or step command, a network already
       stopped and ``RC_PORT_EN`` scoping in one merge cycle.
       ``seq_halt_pin`` takes halt and pin edges as events with their stop
       sources off and on, one event per rising edge. ``seq_dbg`` drops
       ``dbg_en`` and applies a debug reset in mid-sequence, with a register
       access in the first cycle the bus can carry one. ``seq_random``
       drives random event lines, triggers, pins, ``dbg_en``, commands and
       register traffic, with a new sequence every 40 or so accesses.
   * - stop_network_small
     - ``regs``, ``refused``, ``stages``
     - Two stop networks at two ports, one with four clusters and one with
       two, on one register bus, with the expected register values written
       from the specification, so the bits of absent lines must read 0.
       ``regs`` checks reset values, all ones and all zeros, random writes
       by byte lanes and a debug reset. ``refused`` checks that a stage
       write or a LAST change while EN is set is refused whole, gets no hit
       and changes nothing, while a ``SEQ_CTRL`` write that keeps LAST is
       taken. ``stages`` runs two stages on port lines that fire a stop and
       a trace trigger, then two on a port line and a halt line with the
       network's own halt and pin sources disabled.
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
       ``filter_rewrite``, ``target_256_reads``, ``target_256_writes``,
       ``target_255_reads``, ``target_255_writes``,
       ``beat_step_interleaved_r``, ``stop_funnel_full``,
       ``global_stop_settled``, ``fairness_equal``, ``fairness_weights``,
       ``fairness_mem``, ``fairness_mesh``, ``sink_share_default``,
       ``sink_share_other``, ``loss_idle``, ``loss_frozen``,
       ``loss_mem_stall``, ``loss_fnreset``, ``loss_dbgreset``,
       ``fn_reset_edge``, ``fn_reset_edge_dir``, ``fn_reset_edge_clear``,
       ``dbg_reset_edge``, ``port_en_change``, ``dbg_reset_stop_cut``,
       ``dbg_reset_time``, ``dbg_reset_open_stats``, ``sink_port_fn_reset``,
       ``sink_port_dbg_reset``, ``seq_random``, ``seq_counts``,
       ``seq_restart``, ``seq_armed_writes``, ``seq_port_alone``,
       ``seq_stop_long``, ``seq_counter_state``, ``seq_same_cycle``,
       ``seq_halt_pin``, ``seq_resets``, ``seq_tap``, ``step_w_before_aw``,
       ``loss_sec_flush``, the trace port tests
       listed under "Trace port" and the read-out tests listed under
       "Network interface read-out"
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
       under traffic. In ``target_256_reads`` and ``target_256_writes`` all
       eight initiators keep 32 transactions open at one target that holds
       its responses, and ``RC_QUIESCENT``, ``RC_SETTLED`` and a transaction
       step on that port are checked before and after the release. The
       ``target_255_*`` variants keep one transaction fewer open, the limit
       the specification states.
       ``beat_step_interleaved_r`` steps an initiator port at beat
       granularity while the R beats of its reads interleave, one AR per
       step. ``stop_funnel_full`` stops the fabric from a filter while the
       sink's memory port is stalled and the funnel is full, and checks that
       records plus losses equal the matches once the memory is released.
       ``global_stop_settled`` stops every port at transaction granularity
       with commands inside the NoC and checks that only the ports that can
       drain become settled.
       The ``fairness_*`` tests saturate all 16 sources
       (every port traces every transaction, and every FN_LOSS must grow
       while the windows are measured) and check each source's share of
       delivered records in every 8,192-cycle window against its weight
       share, within 5 % and with at least 20 records, once over all
       records and once over transaction records alone. They run buffer mode
       with equal weights and weights 1 to 4, and memory mode with equal
       weights at a share of 512. ``fairness_mesh`` (and
       ``fairness_mesh_stream`` in stream mode) sends from every initiator
       to every target, whose READY is random between 40 and 90 %, and a
       probe bound to the funnel samples ``fn_free`` of every source in
       every cycle from 1,000 cycles before the measured span to its end.
       The test fails if any source's FIFO reads empty there, so every
       source is shown saturated, and the model fails it if a loss record
       is delivered in the span.
       The ``loss_*`` tests trace all 16 ports under saturation, with
       weight 1 on one port and 4 on the others, and then stop the traffic
       of that port. The bench expects exactly one loss record after the
       port's last transaction record, carrying the pending count, built
       at least 20 cycles after the port's last B or last R handshake and
       after the previous record has left the funnel, and FN_RECORDS plus FN_LOSS equal to
       EV_MATCH on every port. ``loss_idle`` lets the sink run,
       ``loss_frozen`` freezes it after a trigger's post-trigger count with
       the count pending and then restarts it, ``loss_mem_stall`` stalls
       the memory port in memory mode and then releases it, and
       ``loss_fnreset`` and ``loss_dbgreset`` apply each reset with a count
       pending in mid-traffic. ``loss_sec_flush`` withdraws secure debug
       six times under saturating traffic with 40 % secure transactions,
       then lets the fabric drain, and every port's TAIL counts of full and
       loss records must add up to FN_LOSS. ``step_w_before_aw`` stops one
       port, raises a first W beat about 200 cycles ahead of its AW and an
       AR after it, and steps at beat, burst and transaction granularity
       (seed 1 starts at beat, 2 at burst, 3 at transaction). The model
       predicts the unit of every step from the Steps table and the turn.
       The ``sink_share_*`` tests write the ring
       against the DDR model with random AWREADY, WREADY and B delays and
       three stalls of 1,100 to 2,000 cycles with WVALID raised, and count
       the W beats in every sliding 1,024-cycle window at the default share
       and at 500 or 100 (by seed).
       ``fn_reset_edge`` and ``dbg_reset_edge`` move both edges of each
       reset to a random point inside a cycle, a different one per seed and
       per reset. In the three ``fn_reset_edge`` tests the bench models see
       the functional reset one edge late and leave it with the pin. In
       between, the bench raises every VALID the block takes from edge 0 to
       edge L and every READY up to edge L+2, so the block alone keeps the
       ports quiet in every cycle of the reset. Its side of every channel
       of all 16 ports is checked at every edge and in the middle of every
       cycle from the fall to cycle L+1, and 1 ps after the fall, and the
       sink port's AWVALID, WVALID and BREADY from cycle 2 to cycle L+2. ``fn_reset_edge`` traces on
       every port with and without data compares, resets four or five times
       while running or with part of the ports stopped, and checks that
       commands accepted in cycle L+2, the first open cycle, are traced and
       that records plus ``FN_LOSS`` equal the traced transactions on every
       port. ``fn_reset_edge_dir`` places the fall so that an event lands
       on edge 1, 0 or -1 of the reset, once with the fall just after the
       edge before edge 0 and once just before edge 0. The events are a B
       or last R handshake whose completion leaves the monitor, a command
       whose match leaves the monitor, and the edge after a B or a W
       handshake on the sink port, which runs in memory mode (24 resets).
       After each release a register read set up in cycle L+1 must end
       with PREADY six cycles later, in cycle L+7, and a command must pass
       in cycle L+2. At the end, every port's transaction records in the ring plus its ``FN_LOSS``
       must equal its ``EV_MATCH`` of filter 0, which matches every
       command, and the model checks the records, ``SNK_WRPTR``,
       ``SNK_WORDS`` and every burst the sink writes again.
       ``fn_reset_edge_clear`` places the fall in the same way around the
       edge at which a CLEAR of the sink acts (edges 2 to -2) and, in every
       other round, around an error response from the memory. Each of its
       ten rounds uses a ring of 4 to 32 KiB at a new base. After the CLEAR
       the pointers, ``SNK_WORDS``, ``SNK_ERR_ADDR`` and ``SNK_STATUS``
       must read as cleared, and the model checks every burst address and
       the pointer registers against its replay of the sink port.
       ``port_en_change`` stops the fabric by command with one port left
       out of ``RC_PORT_EN``, takes it into a second stop, and then clears
       its bit during that stop, which must release it alone.
       ``dbg_reset_edge`` asserts the debug
       reset while stopped at beat granularity with a VALID waiting
       downstream, and once while running. The shell outputs must not
       change between clock edges from the fall until the first read after
       release, the stop must hold to the letter through cycle 1 and nothing
       is withheld from cycle 2, every raised VALID stays until its
       handshake, and a read set up in the first cycle after release ends
       with PREADY seven cycles later. Trace is then committed under light
       traffic, so responses to commands issued before the reset must
       still pair as the model predicts.
       ``sink_port_fn_reset`` and ``sink_port_dbg_reset`` trace every
       command into a 1 MiB ring and stall the DDR port so that a sink AW,
       a W beat in the middle of a burst or a B response is taken at an
       edge of their choice, then let the reset fall so that this edge is
       edge -3 to 2 of the reset (18 resets each). A read of SNK_WRPTR,
       SNK_WORDS or STATUS is set up in the first cycle after each release.
       After every debug reset the bench waits for the stale bursts and
       their responses and programs trace and the ring again, and the last
       session is read out. The model checks every sink burst, the stale
       bursts of a debug reset, the register reads, the records decoded from
       the ring from its first block and records plus ``FN_LOSS`` against
       the traced transactions on every port.
       ``dbg_reset_stop_cut`` keeps requests pending on all 16 ports and
       stops every port, by ``RC_CMD`` (seed 1), by a filter trigger (seed
       2) or by both in turn (seed 3). In 36 rounds the debug reset falls
       4 cycles before to 4 cycles after the first stopped cycle, early,
       in the middle, 1 ps before the edge or on the edge itself. In every
       cycle no port may withhold while another passes a request that no
       stop rule lets through. A stop in force before the fall must hold
       through cycle 1 and every port must pass from cycle 2, or cycle 3
       for a fall on the edge. A stop due in cycle 0 or 1 may come, on
       every port, and one due later must not. ``halt_req`` and ``irq``,
       raised by every stop, must change only on clock edges, which is
       checked on every change and by sampling after each edge, in
       mid-cycle and before the next edge, and must be low from cycle 2.
       ``dbg_reset_time`` sends commands into a held target across a
       debug reset, reads ``TIME_LO`` and ``TIME_HI`` in the first access
       after release (time 3, PREADY seven cycles after setup), enables
       debug once the time has passed that of the fall, releases the
       target and has the model check every latency statistic and
       histogram bin of every port through snapshots. Commands in cycles 1
       to L+1 are old there, and those in cycle L+2 carry ISSUE time 0. It
       then traces all ports and takes a stop, so the model checks record
       times and ``RC_STOP_TIME`` against the new time base. ``dbg_reset_open_stats`` holds one
       target's responses across four debug resets while most commands go
       there, with commands needed in every cycle from -3 to 3 and in
       cycles 1 to L+2 at that port. Debug is enabled again before the
       target is released, and the filters, statistics and histogram
       settings are written and committed, which each port takes once it is
       idle. The model checks every latency statistic, histogram bin and
       CRC of every port through snapshots after each reset, and fails the
       run if any snapshot read was not compared. Old transactions, those
       with commands up to cycle L+1, must add nothing, and the new ones
       count from ISSUE time 0. Trace is enabled
       after the last reset and the decoded stream is compared with the
       model. An old transaction cannot be traced at the top level, because
       a port takes its new filters only once it is idle.
       The ``seq_*`` tests run the trigger sequencer in the full block, and
       the model replays it (see "Stop network and trigger sequencer").
       ``seq_random`` programs ten random sequences of one to four stages
       per seed under random traffic, on filter, halt and pin lines with
       random counts, timeouts, restarts and actions, the last stage always
       stopping the fabric, and needs at least three of them to complete.
       ``seq_counts`` uses COUNT 1 (seed 1) or 0 (seed 2), then 2 and
       65,535, with the fabric stopped by command every few thousand cycles
       so that the count can be read while it holds still. ``seq_restart``
       is the DMA-then-read example of the specification: DMA writes every
       200 cycles and a cluster read of the same region 300 cycles after
       the last, against a TIMEOUT of 1,000 that only RESTART keeps from
       running out. ``seq_armed_writes`` writes every offset of the stage
       block and changes LAST while the sequencer is enabled, places
       refused writes two cycles before to two after a stage change, and
       disables, enables with a new LAST and arms again.
       ``seq_port_alone`` completes a sequence while one port, an initiator
       (seed 1) or a target (seed 2), is stopped alone for a commit.
       ``seq_stop_long`` stops the fabric for 5,000 cycles in a stage with
       TIMEOUT 500 on the pin (seed 1) or a filter (seed 2). An event 100
       cycles after the continue must complete it and one 700 cycles after
       it must not. ``seq_counter_state`` counts the matches of a filter
       that fired long ago and of a filter with THRESH 0 while the counters
       are cleared. ``seq_same_cycle`` lets events, timeouts, restarts and
       commands meet in one cycle, among them a sequenced stop in the merge
       cycle of a filter trigger or a continue and a stage-0 line around the
       arming cycle. ``seq_halt_pin`` uses the halt lines, in stage order
       (seed 1) or shuffled (seed 2), and the pin with their stop sources
       off, and a line already high at arming must give no event.
       ``seq_resets`` applies a functional reset, a debug reset and
       ``dbg_en`` low (by ``DBG_CTRL`` in seed 1, by the ``dbgen`` input in
       seed 2) in mid-sequence, with a read (seed 1) or a write (seed 2)
       waiting through the debug reset. ``seq_tap`` writes the stages
       through the TAP window, arms the sequencer and has writes refused
       there, runs the sequence to done and compares the registers read
       through the TAP with their APB reads.
   * - model
     - ``selftest``
     - The reference model's own hand-worked cases (beat addresses, matching,
       redaction, deltas, full-record period, losses, the monitor at a
       functional reset, old table entries after a debug reset, CRC bytes
       against zlib, histogram bins) and checker
       runs on hand-written logs with planted faults, among them stops with
       ``RC_PORT_EN`` changed between and during them, a handshake in the
       last closed cycle of a functional reset, the sink's ring with a
       burst written again and an error response, and a debug reset with
       its time base, a stop held through cycle 1, ``halt_req`` cleared at
       edge 2, ``RC_CMD`` writes caught by the fall and a read open across
       it that must not count. The trigger sequencer model is checked rule
       by rule: COUNT 0, 1, 2 and 65,535, timeouts with and without
       RESTART, completion before restart before timeout before count, the
       events of two stages in one cycle, a stage-0 event in the cycle of a
       return, stopped cycles, the arming cycle, disable, ``dbg_en`` low,
       a done sequence, refused writes, LAST 0 and the DMA-then-read
       example of the specification with RESTART on and off. Hand-written
       logs then check a sequenced stop with its ``RC_STOP_SRC``, done
       time, interrupt status, irq output and a refused write, with a
       planted fault in each, a sequenced halt cleared by a continue while
       the network runs, a pin edge two or three cycles before the merge,
       and a TAP write whose window holds an event.

Top-level targets over seeds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The targets in the README are measured by thirteen top-level tests, and
the five ``loss_*`` tests measure the bound on loss reporting. Every seed
of a row has its line in ``top.tests``. ``make test`` runs the seeds in the
third column, and the other lines end in ``regress``, so ``make regress``
repeats the whole measurement. The figures below come from one
``make regress`` run of the current design, each run with the model
check: 2,148 s with ``JOBS=6`` on six cores shared with a gate-level run,
699 runs passed and none failed. The table gives the worst figure
over those seeds, as printed by the bench (stop latency, passthrough,
stream throughput) or by ``nd_check.py`` (sequenced stops, fairness and
share).

.. list-table::
   :header-rows: 1
   :widths: 22 12 14 40 12

   * - Test
     - Seeds run
     - In ``make test``
     - Worst figure
     - Limit
   * - ``stop_latency``
     - 1 to 12
     - 1
     - 6 cycles in all 144 stops, with ports withholding in the predicted
       cycle every time and none before it
     - 6 cycles
   * - ``stop_funnel_full``
     - 1, 2
     - 1
     - 6 cycles, with the funnel full and the sink's memory stalled
     - 6 cycles
   * - ``seq_random``
     - 1 to 12
     - 1
     - 4 to 6 cycles over the 113 sequenced stops that withheld a
       handshake. ``nd_check.py`` prints only the range for each seed, so
       the latency by cause (a port's match, or a halt input or the pin)
       cannot be read from this ``make regress`` run
     - as a filter stop
   * - ``passthrough``
     - 1 to 3
     - 1
     - identical in every cycle, at least 97,735 handshakes on one port
     - identical
   * - ``fairness_equal``
     - 1 to 12
     - 1
     - 0.69 % on both measures (seed 9, at least 135 records per source
       and window)
     - 5 %
   * - ``fairness_weights``
     - 1 to 12
     - 12
     - 1.77 % on both measures (seed 12, source 8 with 54 records against
       55.0)
     - 5 %
   * - ``fairness_mem``
     - 1 to 12
     - 5
     - 1.42 % on both measures (seeds 5, 6, 8 and 12, at least 63 records
       per source and window)
     - 5 %
   * - ``fairness_mesh``
     - 1 to 12
     - 1
     - 0.69 % on both measures (seed 6, at least 135 records), no FIFO
       empty in any measured cycle
     - 5 %
   * - ``sink_share_default``
     - 1 to 12
     - 1
     - 256 W beats in a 1,024-cycle window
     - 256
   * - ``sink_share_other``
     - 1 to 12
     - 1, 2
     - 500 at share 500 (seed 9, 499 on the other odd seeds), 100 at share 100 (even seeds)
     - the share
   * - ``stream_throughput``
     - 1
     - 1
     - 64.00, 32.00, 16.00, 8.00 and 4.00 ``trc_clk`` cycles per word at
       W = 1, 2, 4, 8 and 16, and 0 idle transfers
     - 64/W, no idle transfer
   * - ``fairness_stream``
     - 1 to 12
     - 1
     - 2.76 % on both measures (seed 10, 33 records against 33.9)
     - 5 %
   * - ``fairness_mesh_stream``
     - 1 to 12
     - 1
     - 2.76 % on both measures (seed 6, at least 33 records), no FIFO
       empty in any measured cycle
     - 5 %
   * - ``loss_idle``, ``loss_frozen``, ``loss_mem_stall``,
       ``loss_fnreset``, ``loss_dbgreset``
     - 1 to 3
     - 1
     - standalone loss records within the bound of the specification
       wherever the model could apply it. The quiet port's record came 651
       to 928 cycles after its last completion with the sink running, 3,576
       to 3,957 with the sink frozen and restarted, 4,469 to 4,571 with the
       memory port stalled and released. Records after a functional reset
       are checked for their count only. A passing test prints neither the
       number of standalone loss records nor the number after a functional
       reset, so neither count can be read from this ``make regress`` run
     - the bound

CI runs one seed of every top-level test, because a system bench run takes
up to 103 s on one core (``passthrough`` with its model check), and two
cores must finish the whole of ``.ci/run`` within the hour. The CI time
row of the README gives the measured time. The seed is seed 1, except
that ``fairness_weights`` runs seed 12 and ``fairness_mem`` seed 5, the
passes closest to the limit in the run of the table above. Where the seed
picks the case, every case runs: ``sink_share_other`` 1 and 2 (share 500
and 100), ``dbg_reset_stop_cut`` 1 to 3, and seeds 1 and 2 of
``seq_counts``, ``seq_port_alone``, ``seq_stop_long``, ``seq_halt_pin``
and ``seq_resets``. The other seeds of the tests above, ``seq_random``
seeds 2 to 12 (the README's sequenced stop row) and the further seeds of
the corner, reset, sequencer and trace port tests end in ``regress``.
Every line of the unit testbenches runs in ``make test``, because their
runs take seconds.

The fairness target counts every delivered record, loss records included.
The tests also hold the share of transaction records alone to the same 5 %,
because a saturated source must still deliver transaction records. An
encoder sends a standalone loss record only when its source is idle, with
its funnel FIFO empty, so no loss record was delivered in any measured
window of the 72 fairness runs above, and the two measures gave the same
worst figure in every test. A source whose completions pause for a few
cycles while its FIFO is full must therefore not spend a turn on a loss
record. The ``fairness_mesh`` tests make such pauses by sending from every
initiator to every target with random READY delays.

Trace port
~~~~~~~~~~

Stream mode is checked at two levels. The sink bench (``tb_sink``) drives
the funnel side and a ``trc_clk`` of its own, and its stream tests compare
every word on the pins with the bench's prediction of the RAM stream, with
the records the specification says are replaced predicted as zero words.
They are short (2 to 6 s), so the mutants of the port run against them. The
system bench adds a ``trc_clk`` generator (equal to ``clk`` with a fixed or
a drifting phase, a quarter, an unrelated ratio, stopped in mid-word) and
the capture-device model ``dv/tb/nd_tb_capture.sv``, which samples the pins
at the falling edge of ``trc_clk_out``, rebuilds words from ``trc_valid``
and ``trc_start``, checks the framing and idle pins, allows a cut word only
inside a port reset window that the test declares, and logs every word in
``trc_words.log``. ``dv/model/nd_stream.py`` decodes that log from the
first block start like the ring, and ``nd_check.py`` compares every port's
records with the model's and checks both sums of the specification:
records delivered plus FN_LOSS plus SNK_PORT_HELD equal the records
offered, and the losses carried on the pins plus SNK_PORT_LOST equal
FN_LOSS.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``top/stream_w1`` to ``top/stream_w16``
     - random traffic at each width, decoded against the model
   * - ``top/stream_clk_drift``, ``stream_clk_quarter``,
       ``stream_clk_ratio``, ``stream_clk_stop``
     - port clock equal to ``clk`` with a drifting phase, a quarter of it,
       an unrelated ratio, and stops and restarts in mid-word
   * - ``top/stream_throughput``
     - every width with a saturated source: ``trc_clk`` cycles per word and
       idle transfers while the RAM holds words (README row)
   * - ``top/stream_ram_full``
     - ``trc_clk`` stopped until STATUS.FULL and the funnel backs up, then
       the drain, with every loss counted
   * - ``top/fairness_stream``, ``fairness_mesh_stream``
     - 16 saturated sources at W = 16, ``trc_clk`` equal to ``clk``, equal
       weights, every 8,192-cycle window on both measures, the second with
       every initiator sending to every target
   * - ``top/stream_trigger``, ``stream_enable_drain``,
       ``stream_mode_change``
     - trigger and post-trigger freeze, ENABLE cleared with words staged,
       and MODE from stream to buffer and back through CLEAR
   * - ``top/stream_secure``
     - secure records staged, secure debug withdrawn and restored before
       later secure and non-secure compact records of the same port, with
       a redacted full record in between (R60, R66, R67)
   * - ``top/stale_buffer``, ``stale_memory``, ``stale_stream``
     - secure records written and drained from the funnel, secure debug
       withdrawn, a non-secure CLEAR and separately a debug reset, then
       non-secure reads of the stale words with LOCKED clear (R61, R69)
   * - ``top/stream_fn_reset``
     - functional resets in mid-stream with fetches in cycles 0, 1 and 2 on
       both banks (R62)
   * - ``top/stream_reset_phase``
     - debug reset and CLEAR at random phases of ``trc_clk`` (R64, R71)
   * - ``top/stream_partial_block``
     - traffic stops with a partial block staged, every word leaves and
       IDLE rises (R65)
   * - ``top/stream_dbg_reset``, ``stream_clear_staged``,
       ``stream_clear_stopped``
     - each reset alone in mid-stream with a register access in the first
       cycle after it, and the first transfer after it a block start (R68)
   * - ``sink/stream_widths``, ``stream_clocks``, ``stream_secure``,
       ``stream_clear``, ``stream_dbg_reset``, ``stream_full``,
       ``stream_idle``, ``stale_read``, ``stream_registers``,
       ``stream_buf_reads``
     - the same rules at the sink's own ports, fast enough for the mutants,
       including a CLEAR at a new width with words staged (R70), a CLEAR
       from another mode into stream mode (R72) and buffer reads on both
       banks while the port fetches

The FIFO has its own proof (``dv/formal/nd_async_fifo.sby``): two free
clocks, free resets with the read side in reset whenever the write side is,
and a tracked word that must leave exactly once, in order and unchanged, with
no push while full and no pop while empty. It is proven unbounded by
k-induction (length 4, with strengthening invariants that are proven too) at
2, 4 and 8 entries, and by abc pdr at 2 entries. The same properties run as
concurrent assertions in ``nd_async_fifo_checker`` in every bench that
contains the sink. ``nd_trace_port_checker`` checks the pin protocol
(consecutive transfers, no idle transfer while the FIFO holds a word at a
word boundary, ``trc_start`` only on a block's first word, idle pins low)
and the redaction rules and counters at the reader.

Network interface read-out
~~~~~~~~~~~~~~~~~~~~~~~~~~

The read-out is checked where its parts live and then across the fabric.
The shell, monitor and regs benches each check their part against their own
model. The system bench walks stopped ports through APB and the TAP, and the
reference model predicts every capture. The OpenOCD bench walks a port as a
debugger would. Expected values come from the logs and from what the benches
drove, never from another read-out of the design.

``nd_check.py`` predicts every capture from ``ports.log`` and ``cmds.log``.
An ``NI_INDEX`` write with PREADY in cycle k takes its capture in cycle
k-2, so the model replays the port's handshakes up to cycle k-4 and holds
the table, the untracked count, the early beats and the change count as the
monitor holds them then. Entry numbers are the design's own choice, so the
model does not predict them. Each valid captured entry must be one of the
transactions the model holds open and tracked, with its fields, BEATS,
DATA_DONE, OLD and ISSUE, and an entry number must keep its transaction
until that transaction completes. Over a walk whose two ``NI_CHANGE`` reads
agree, the valid entries must be exactly the model's open tracked
transactions as a set, and following the list heads and the NEXT_ID and
NEXT_W links must give the model's order per ID and its W order. The
withheld requests follow from the BLOCK and RAISE lines, with the payload of
the request's own handshake after the stop, because AXI holds it unchanged
until then. Every ``NI_CHANGE`` and ``NI_CAP_CHANGE`` read must equal the
model's count for its cycle, every access must be answered or refused as the
access rules say, and every address, strobe and data word must be zero where
the secure rule asks for it with ``sec_dbg_en`` of the request cycle. A TAP
access has no known bus cycle, so TAP reads are compared only within a walk
whose ``NI_CHANGE`` reads agree.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``top/ni_walk_all``
     - all 16 ports stopped by command under random traffic, half the
       initiators addressing one target that holds its responses and the
       other half every target, and every port walked until no
       ``NI_CHANGE`` moved. The bench cross-checks the walks against its NoC
       model. Every transaction that an initiator port shows open must be
       open at its target port, withheld there as the head of the NoC's
       queue towards it, or further inside the NoC, and every queue head
       towards a target must read as withheld there. The held target keeps
       more than 38 open, so the check accepts as many unmatched
       transactions there as its UNTRACKED_OPEN reads (R74, R80)
   * - ``top/ni_gran_beat``, ``ni_gran_burst``, ``ni_gran_txn``
     - a stop at each granularity under random traffic with the responses
       held, a walk that must be stable and find the port's transactions,
       then one single step and a walk after it. The responses are let go
       until the port settles before the step. At burst granularity they
       are held again for the step, so the walk after it must find the
       stepped transaction open; at transaction granularity the step ends
       only with nothing outstanding, so that walk must find no valid
       entry. The step must pass a request, and ``NI_CHANGE`` must have
       moved if the port had a handshake around the step
   * - ``top/ni_walk_moving``
     - a walk at a burst stop while R beats and owed W beats pass and the
       target holds B, so the two ``NI_CHANGE`` reads must differ. Then W,
       B and R are held and the walk is repeated until the reads agree. It
       must find a write still open (R75). Its NEXT_W links are checked,
       but on seeds 1 to 3 no write of the repeated walk had a younger write
       still owing data, so no NEXT_W link was compared there
   * - ``top/ni_long_read``
     - captures during 256-beat reads that return a beat every cycle, each
       of which must load the selected entry (R78)
   * - ``top/ni_secure``
     - secure and non-secure entries and withheld requests captured and read
       with ``sec_dbg_en`` low and then high, and both NONSECURE cases of
       R76 (an untracked secure AW ahead of a non-secure head, and the first
       beat of a secure write one cycle after a beat step passed the WLAST
       of a non-secure one)
   * - ``top/ni_fn_reset``
     - a functional reset in the middle of a walk of a stopped port. The
       table and counts must read empty afterwards and ``NI_CHANGE`` must
       move once (R77)
   * - ``top/ni_dbg_reset``
     - a debug reset with transactions open across it. The old entries must
       read with OLD set and be ordered by their links, and the model checks
       that ``NI_CHANGE`` restarted (R79)
   * - ``top/ni_refused``
     - every ``NI_*`` offset read while the port runs, ``NI_INDEX`` written
       while it runs, a few offsets with ``dbg_en`` low, accesses in the
       cycle of ``rc_continue`` and right after a continue write, and the
       first accesses after a debug, functional and TAP reset, through APB
       (PSLVERR) and the TAP (ERROR). After the debug reset ``NI_INDEX``,
       ``NI_CAP_CHANGE`` and ``NI_ENT_CTRL`` must read zero, and
       ``NI_INDEX`` must be kept through a functional reset
   * - ``top/ni_early_w``
     - write data ahead of its address at stopped ports, with EARLY_BEATS
       and a withheld W beat whose AW has not passed
   * - ``top/ni_interleave``
     - reads of many IDs with interleaved R beats after beat steps, walked
       once per ID through LIST_ID, with every per-ID read list checked
       through the links. The port carries no writes

Every walk of these tests also checks every NEXT_ID and NEXT_W link and
every list head against the bench's own view of the port, and the model
checks every capture. The W order is checked through NEXT_W only where a
walk finds two writes still owing data, which the tests print as the count
of NEXT_W links checked.

Reading the tests against this plan found cases they leave out, which are
listed under "Read-out cases the top-level tests leave out" among the known
issues at the end of this document.

The unit benches check the parts in every cycle, which the top level cannot
do at the rate of APB accesses. The shell bench compares ``sh_held`` with
upstream VALID and the handshakes on both sides, stopped and running, at
every granularity, in steps and through both resets. The monitor bench takes
captures in random cycles under random traffic, overflow and both resets,
among them captures in the cycle of a handshake, of a completion in the
compare stage and of the edge at which tracking is cleared, and compares
each one and ``ni_change`` in every cycle with its model of the table. The
regs bench drives the shell status, ``dbg_en``, ``sec_dbg_en``, the withheld
bits and the monitor's capture itself, and checks ``NI_INDEX``, the capture
strobe, the access rule on every ``NI_*`` offset (including the cycle in
which the port stops reporting stopped) and the secure rule on every word.

The OpenOCD bench stops its two-port block by command with transactions of
both masters open and held by its slaves, walks both ports through the TAP
window from a Tcl script (``NI_CHANGE``, every entry and the summary, then
``NI_CHANGE`` again), and compares the entries and withheld requests with
what the bench's masters and slaves hold. After the continue, an access
must report ERROR.

The bound checkers assert the parts' rules in every unit bench and in all 16
slices of ``tb_top``. The shell checker asserts that ``sh_held`` is upstream
VALID without a handshake and low while ``fn_rst_n_clk`` is low. The monitor
checker asserts that ``ni_change`` follows the counting rule of the
specification (one per cycle with a handshake in the input stage, one at the
edge that clears tracking), that the capture changes only in the cycle after
``ni_capture``, and that a captured invalid entry reads as zero. The table
checker asserts that a valid selected entry is busy and of the direction it
shows, that its NEXT_ID link names another busy entry of the same direction
and its NEXT_W link another busy write, that an invalid selection shows zero
control and link words, and that READS plus WRITES lie between the busy
count less two (a B and an R closing in the compare stage) and the busy
count. The port registers checker asserts the access and secure rules of
each ``NI_*`` read two cycles after its request, that a refused
``NI_INDEX`` write takes no capture and leaves the index, and that the
captured withheld requests change only after a capture. Its cover points
reach an answered read of every ``NI_*`` register, a refused access while
running and with ``dbg_en`` low, a refused ``NI_INDEX`` write, a walk whose
second ``NI_CHANGE`` read differed, a secure entry address read with
``sec_dbg_en`` low and high, and a withheld W beat read with NONSECURE high
and low.

A SymbiYosys proof of ``nd_port_regs`` alone proves the access and secure
rules. The register bus, the shell status, ``dbg_en``, ``sec_dbg_en``, the
withheld bits, the upstream payloads and the monitor's capture are free. An
``NI_*`` access must get a hit exactly when the port was stopped with
``dbg_en`` high in its request cycle, a refused access must return zero and
change nothing, only an accepted ``NI_INDEX`` write may raise ``ni_capture``,
an address word must read zero for PROT[1] low without ``sec_dbg_en``, and
W DATA and STRB must read zero unless NONSECURE or ``sec_dbg_en`` is high.
The five tasks (``access``, ``entry_addr``, ``command_addr``, ``w_beat`` and
``cover``) each passed in under 20 s when run alone. Four deliberate test
bugs were applied by hand, each to a copy of ``rtl/nd_port_regs.v``, and the
task named beside each was run on the copy. All four failed:

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Fault in the copy
     - Task
     - Failed property
   * - ``pr_ni_open`` without ``dbg_en``
     - ``access``
     - ``as_capture``
   * - ``pr_ni_aw_secret`` forced low
     - ``command_addr``
     - ``as_aw_addr``, at step 4
   * - ``pr_ni_entry_secret`` from the live ``sec_dbg_en`` instead of that
       of the request cycle
     - ``entry_addr``
     - ``as_entry_addr``
   * - ``pr_ni_w_nonsecure`` without the monitor's owner flag
     - ``w_beat``
     - ``as_w_nonsecure`` and ``as_w_strb``

Bound checkers
~~~~~~~~~~~~~~

The checkers in ``dv/checkers`` are modules of concurrent assertions and
cover points, one or two for each unit in the table below. The file of a
checker also holds its ``bind`` statement, so a testbench binds the checker into every instance of the unit
by listing the file, and ``make coverage`` finds the cover points by the
same ``bind``. The system bench lists all fourteen files in
``dv/tb/nd_tb_checkers.f``, so in ``tb_top`` every checker runs in every
instance of its unit, sixteen times for the units of the port slice. A
failing assertion stops the simulation before the test prints its result,
so the run fails.

.. list-table::
   :header-rows: 1
   :widths: 34 22 24 20

   * - Checker
     - Bound into
     - Unit testbenches
     - Instances in ``tb_top``
   * - ``nd_shell_checker``, ``nd_shell_formal_props``
     - ``nd_shell``
     - shell
     - 16 each
   * - ``nd_port_monitor_checker``
     - ``nd_port_monitor``
     - monitor, monitor_small
     - 16
   * - ``nd_port_monitor_table_checker``
     - ``nd_port_monitor_table``
     - monitor, monitor_small
     - 16
   * - ``nd_event_unit_checker``
     - ``nd_event_unit``
     - event_unit
     - 16
   * - ``nd_trace_encoder_checker``
     - ``nd_trace_encoder``
     - encoder
     - 16
   * - ``nd_trace_funnel_checker``
     - ``nd_trace_funnel``
     - funnel
     - 1
   * - ``nd_trace_sink_checker``
     - ``nd_trace_sink``
     - sink
     - 1
   * - ``nd_trace_port_checker``
     - ``nd_trace_port``
     - sink
     - 1
   * - ``nd_async_fifo_checker``
     - ``nd_async_fifo``
     - sink
     - 1
   * - ``nd_stop_network_checker``
     - ``nd_stop_network``
     - stop_network, stop_network_small
     - 1
   * - ``nd_trigger_sequencer_checker``
     - ``nd_trigger_sequencer``
     - stop_network, stop_network_small
     - 1
   * - ``nd_regs_checker``
     - ``nd_config_regs``
     - regs, tap
     - 1
   * - ``nd_tap_checker``
     - ``nd_tap``
     - tap
     - 1

``nd_snk_port_checker`` is not bound. ``tb_sink`` and ``tb_top`` instantiate
it on the sink's memory port with the reset their memory model takes, and a
violation goes through the bench's own fail path. While the memory side is
out of reset it checks that AWVALID and WVALID stay with their payload until
their handshake, that every burst has 16 beats with WLAST on the last, that
no WVALID comes before the AW of its burst is raised, that AWVALID is low in
the cycle after an AW handshake, and that every B response follows the last
beat of a burst without a response. At every edge at which the memory
side's reset is low, a concurrent assertion checks that AWVALID and WVALID
are low, as AXI4 asks of a master during reset. At all times it checks that
no output of the port changes except at a rising clock edge.

``nd_shell_formal_props`` carries the shell's proof properties as
concurrent assertions over an observer of its own. Two of them judge a
stopped port outside a step against the "Stopping" table of the interface
specification. ``ap_stop_only_closes`` checks every handshake, and
``ap_stop_raises_only_allowed`` checks every VALID the shell raises
downstream. A VALID counts as raised when it is high and was not waiting at
the last edge, so a new transfer right after a handshake is raised as well.
The second check is needed because a VALID raised against the table would
wait, and its handshake a cycle later would pass the first. At beat
granularity a stopped port may raise only what a waiting VALID is coupled
to, that is W beats while an AW waits for its first beat, and the AW of a
waiting W beat whose AW has not passed. At burst and transaction granularity
it may also raise the W beats that close open bursts and the AW of write
data that went ahead of it. The cover points ``c_stop_raises_coupled`` and
``c_stop_raises_closing_w`` of ``nd_shell_checker`` show that both kinds
occur. The 74 shell bench runs hit them 6,860 and 21,195 times.

The observer follows the granularity from the register and the shell's
stopped and step-pending outputs. Every step leaves the shell at the
granularity it was sent with, closing or not. A step sent in the cycle
after one ended cannot be told from an ignored one, so when such a window
saw two granularities, the observer keeps the coarser one and judges no
step and no settled status until the next stop or the end of a step sent on
its own. In five shell bench runs this held in 0 to 51 of 2,370 to 15,290
stopped cycles. An observer that kept the old granularity there judged a
correct step as a stopped port in ``shell/fn_reset`` seed 2.

The few environment rules in the checkers hold at the top level as well.
The shell checker's ``assume`` properties (a neighbour keeps a raised VALID
until its handshake) are checked like assertions in simulation, so in
``tb_top`` they check the initiator, NoC and target models. The register
checker's APB master rules check the bench's APB master in the same way.
The OpenOCD bench lists the same file, so every checker also runs in its
two-port block, twice for the units of the port slice and once for the
others. Its seven runs were last counted on a tree whose checkers had 38
cover points, and they hit 8 of them, among them a TAP scan that sees busy
and a TAP reset with a window access in flight.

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
block. The bench writes four logs, which ``dv/model/nd_check.py`` reads to
predict every record, counter and stop point.

The stop points are kept per port. A port takes a stop or a continue when
its ``RC_PORT_EN`` bit is set in the fan-out cycle, as the bit stood then,
and clearing the bit releases a stopped port from the cycle after the
register changes. At a functional reset the model follows the monitor, whose
tracking clears just after edge 1. Every handshake before the fall leaves
the monitor, the last ones in cycles 0 and 1, a completion among them becomes
a record or an encoder loss, and every tracked transaction still open with a
traced match is a lost record. No port may hand shake up to cycle L+1, and
the sink port not up to cycle L+2.

While a port is stopped with no step, the model allows one AR and, at beat
granularity, one AW (the one that may have been waiting at the stop).
Further AWs may pass only up to the own AW of a W beat left waiting at the
stop, because such a beat keeps AW open when write data runs ahead of its
address, and the model takes that beat to be the first W handshake from the
block cycle on unless a BLOCK W comes before it.

The bench also logs every new downstream VALID on AW, W and AR
(``valid.log``), so the model (``dv/model/nd_stop_raise.py``) can tell
when a stopped shell raised one. From the first blocked cycle until the
continue, or up to the cycle of the first step command, every new VALID
must be one that the "Stopping" table lets pass:

- an AW while a W beat waits whose own AW has not passed,
- a W beat while an AW waits whose data has not started,
- at burst and transaction granularity, an AW while data is ahead and a W
  beat while W is owed or a burst is open.

A new ARVALID is never allowed. Each rise is judged with the pairing
counters and the waiting channels as they stood at the start of its cycle.
A functional reset clears both, because its gates drop every VALID, so a
command offered again after the release must be withheld. A stop that
starts in cycles 0 and 1 of a debug reset (or in cycle 2 after a fall on an
edge) is not checked, because its pulse may not come. After a fall on an
edge the ports may pass one cycle before the model's release, so that cycle
is not checked either. Every AW, W and AR handshake must pair with a rise in
its own or an earlier cycle, and no rise may come while its channel waits,
so a gap in ``valid.log`` fails the run. A run with a stop and no
``valid.log`` fails too. The hand-written logs of the self-tests have no
such file and pass ``--no-valid-log``, which skips the check with a note.

In memory mode the model also replays the sink port
(``dv/model/nd_ring.py``). Every burst must start where the acknowledged
data of the ring ends, plus the bursts already outstanding, so after a
CLEAR the first one goes to the base and after a functional reset the sink
starts again at the oldest burst without a response. A burst written again
must carry the beats of its earlier attempt. ``SNK_WRPTR``, ``SNK_WORDS``
and ``SNK_ERR_ADDR`` are compared when the predicted value held for the
eight cycles before PREADY. The specification does not say whether
``SNK_WORDS`` counts bursts acknowledged after an error response, so the
model accepts either count there.

Stop network and trigger sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the logs are replayed, the model runs the stop network again cycle by
cycle with the trigger sequencer (``dv/model/nd_sequencer.py``) inside it.
The sequencer is a small class that is stepped once per cycle with the
event lines present, the network's stopped flag, ``dbg_en`` and the
register writes of that cycle, and it returns the actions that join the
merge of that cycle. The replay keeps the stopped flag (``RC_STATUS`` bit
0), ``RC_IRQ_STATUS``, ``RC_STATUS`` bit 4 and the irq output. Sequenced
stops and halts join the stop requests of the filters, pins and commands,
so the checks of BLOCK lines, ``halt_req`` and ``RC_STOP_SRC`` cover them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Sequencer input
     - Cycle in the replay
   * - line 4p+f
     - four cycles after the handshake of a match of filter f on port p
       (the merge cycle), when ``dbg_en`` is high in the cycle before
   * - halt and pin lines
     - two cycles after a logged rising edge, or three in a second replay
   * - APB write, PREADY in k
     - bus cycle k-3, so the arming cycle is k-2
   * - TAP write
     - 100 cycles before its log line, and in a second replay 500 cycles
       before it or just after the bench's previous access if that is later

The specification lets a halt or pin edge reach the merge two or three
cycles after the change. When the log has such edges, the run is replayed
with all of them at two cycles and then at three, and it passes if one of
the two replays explains every check. Their timing relative to each other
therefore stays exact. The bus cycle of a TAP access is not known, so a
TAP write to the sequencer is placed at both ends of its window and both
replays must pass. A test may use it only where no sequencer event falls
in that window.

Reads of 0x0500 to 0x05FF, ``RC_IRQ_STATUS``, ``RC_IRQ_EN`` and bits 0, 3
and 4 of ``RC_STATUS`` are compared with the values the register held in
cycles k-3 to k-1 of a read whose PREADY is in k. The read is exact when
they agree and must equal one of them otherwise. Without ``shell.log``,
``RC_STOPPED`` is compared in the same way with the ports' stop intervals.
A write to the sequencer must end with PSLVERR (or the TAP error bit)
exactly when the model refuses it, and the model applies the writes it
accepts whatever the log says. Every change of the irq output must come
in the cycle predicted, two cycles after the merge or one after the W1C
write takes effect, except in cycles 0 to 2 of a debug reset, where it must
be low at the end.

A test whose name starts with ``seq_`` fails without a compared
``SEQ_STATUS`` read. A mistake in the stimulus could leave the model and
the design agreeing that nothing happened, so ``MARK seq_expect_done`` and
``MARK seq_expect_not_done`` make the next compared ``SEQ_STATUS`` read fail
when the model's own prediction is not done, or done. For every sequenced
stop that found the network running, the run prints the cycles from the
completing event to the first BLOCK line of any port after the merge
cycle. That is 6 from the handshake for a port line and 4 from the logged
change for a halt or pin line that reaches the merge two cycles later.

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
- Cycle n of a reset whose input change is logged at cycle c is logged at c+n+1 (the cycle after
  release, L+1, is logged at c+2). The same holds for the functional reset.
- With ``RST DBG 0`` logged at cycle f and ``RST DBG 1`` at cycle c, an event logged at cycle k up to
  f+1 (cycle 0 of the reset) carries the running time, from f+2 to c+3 it carries time 0, and from
  then on time k - c - 3. Time 1 is therefore cycle L+3, logged at c+4.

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
    <cycle> RST DBG 0 edge
    <cycle> APBCUT <addr> <data>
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
  initial levels are logged at cycle 1 (all resets 0 at cycle 1, released later). ``RST DBG 0 edge``
  means the fall was applied in the same time step as edge ``<cycle>``, so every effect of the
  reset may come one edge later.
- APBCUT: a write that the debug reset caught before its PREADY, logged at the cycle its PREADY
  would have come. An ``RC_CMD`` caught this way can still deliver its pulse in cycles 0 and 1 of
  the reset. The transfer completes after the release and is logged again then as APBW.
- MARK names a test phase (for example ``MARK weights_1_to_4``), so the model can check per phase.
  ``MARK seq_expect_done`` and ``MARK seq_expect_not_done`` ask the model to check its own prediction
  at the next compared SEQ_STATUS read (see "Stop network and trigger sequencer").
- END is the last line: the last cycle the bench ran.

shell.log
~~~~~~~~~

Written only by the corner tests. Each line gives the request channels of a port whose downstream
VALID is high and not accepted at that edge (bit 0 AW, bit 1 W, bit 2 AR), logged whenever the value
changes:

::

    <cycle> <port> WAIT <bits>

When the file is present, ``dv/model/nd_shell_status.py`` replays it with ports.log and cmds.log to
predict the stopped, settled, step pending and quiescent bits and the wait bits of every port. It
compares each read of ``RC_STOPPED``, ``RC_SETTLED``, ``RC_STEP_PENDING``, ``RC_QUIESCENT`` and
``PORT_STATUS`` whose predicted value does not change in the six cycles before PREADY. It also checks
that an AR passes a stopped port only when it was waiting or a step admits it, that a closing step
admits no AR, and that a beat step admits one unit.

valid.log
~~~~~~~~~

One line for every new downstream (``m_*``) VALID on a request channel (chan = AW, W or AR):

::

    <cycle> <port> RAISE <chan>

A VALID is new at edge c when it is high there and the channel was not waiting at edge c-1 (VALID
high and READY low). Every AW, W and AR handshake of ports.log therefore has exactly one RAISE line
in its own cycle or before, and a VALID that the gates of a functional reset dropped is logged again
when it comes back.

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

Building the bench
~~~~~~~~~~~~~~~~~~

Verilator inlines every task a test calls into the initial process that
dispatches the tests, so all top-level tests become one C++ coroutine of
about 141,000 lines. It also unrolled the NoC model's routing loops together
with the 64-entry ID map search inside them, which made the clocked block of
each system copy about 155,000 lines. At -Os gcc spent most of the build on
these three functions. ``--output-split-cfuncs 5000`` leaves all three
whole (we looked at the generated C++ and did not compile it), because each
is a single process. We now keep the search and the initiator scan as
loops (``unroll_disable`` in ``nd_noc_model.sv``), and ``dv/run_tests.py``
builds every bench in two steps. After Verilator has written the C++, the
files whose function text is almost all initial processes (95 %) are moved
to Verilator's slow list, so they are compiled without optimization
(``OPT_SLOW``) like the rest of the code that runs once.

The builds below were timed while the generated code was still compiled at
-Os and only the system bench moved files to the slow list. Each used two
jobs with coverage on, on the eight-core machine while other builds and
layout runs kept it loaded (load average 8 to 12).
The longest compile of a single generated file was taken from the process
list every 5 s.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build of ``tb_top``
     - Verilator
     - Longest compile
     - Whole build
   * - Before
     - 167 s
     - 468 s
     - 1,412 s
   * - NoC loops kept, test code at -Os
     - 47 s
     - 386 s
     - 466 s
   * - NoC loops unrolled, test code as slow code
     - 164 s
     - 362 s
     - 1,163 s
   * - Both, at that time
     - 70 s
     - 44 s
     - 323 s

Before, the two NoC files took 376 s and 370 s each, and with the loops kept
they compile in under 15 s. With the unrolled NoC model Verilator also wrote
twice as much C++ for the port slices (61 MB against 29 MB), so keeping the
loops saves more than those two files. Neither change is meant to alter
the stimulus, and we checked this by running six tests on the old and the
new build side by side (``passthrough``, ``fairness_equal``, ``e2e_trace``
and ``secure`` on seed 1, ``stop_latency`` on seed 2 and ``resets`` on seed
1). Their ``ports.log``, ``cmds.log`` and ``trace.log`` and their output
were identical, and they took 424 s on the new build against 436 s on the
old one.

The current build differs from the last row of the table in three more
ways. The generated code is compiled at -O1 (``OPT_FAST``) instead of -Os,
the system bench is built without Verilator's gate pass (``-fno-gate``),
and ``--output-groups 0`` stops Verilator from concatenating the C++ into
one file per build job, so the few large test functions no longer compile
one after another. The table was measured before these changes.

Run time of the bench
~~~~~~~~~~~~~~~~~~~~~

The same inlining made the bench slow to run. Verilator gives a
nonblocking assignment in an inlined task a value and a flag of its own at
every call, and it tests every flag each time it commits nonblocking
assignments. The APB master's ``access`` task drove its seven pins that
way, and its 2,888 inlined calls left 28,880 flags, whose tests took about
60 % of a ``passthrough`` run under ``perf``. The task now sets the next
pin values in ``next_pins`` and fires the event ``drive_pins``, and one
``always`` block makes the nonblocking assignment to the pins. The pins
still change in the nonblocking region of the same time step, so the
stimulus is unchanged.

We checked this on eight tests at seed 1 (``passthrough``,
``fairness_equal``, ``fairness_mesh``, ``seq_counts``,
``sink_port_dbg_reset``, ``fn_reset_edge``, ``stream_w4``, and
``dbg_reset_stop_cut`` at seed 2), run on a build of the tree before the
change and compared with the same tests in the two-core CI run. Their
``sim.log`` (apart from the run times), ``model.log``, ``ports.log``,
``valid.log``, ``cmds.log``, ``trace.log``, ``ni.log`` and ``coverage.dat``
were identical. All 95 top-level runs of that CI run also left the same
logs as an earlier six-core CI run whose funnel RTL differed, apart from
``coverage.dat``. Each simulation below, pinned to one core of a machine that other
jobs kept loaded, took this long by Verilator's own count.

.. list-table::
   :header-rows: 1

   * - Test, seed 1
     - Before
     - After
   * - ``passthrough``
     - 169 s
     - 57 s
   * - ``fairness_equal``
     - 173 s
     - 51 s

A run now spends about 56 % of its time in the port slices, 20 % in
Verilator's assertion control, which every cover and assert property of the
checkers calls, and 11 % in the bench (``perf`` on ``fairness_equal``). The
reference model's check after the run (``nd_check.py``) takes 35 to 45 s on
the longest tests, close to their simulation time.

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

The step follows the RTL as well. The write and read sides take turns at the
pick, with the write side first after a stop. Above beat granularity a step
opens only its AW, and the W burst of that write is withheld until the AW has
passed or waits downstream. A step after a granularity change only closes
what is open, under the coarser of the old and new granularity, and the new
one applies when that step ends.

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
sides has 4.9 million states and passes, but it ran for 345 s on one shared
core, which is over the limit below.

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
no W ahead of an unraised AW        a step passes a W beat ahead of its AW
                                    only while that AW is raised, at beat
                                    granularity only as its first beat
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
AW for its first W, a burst step with data ahead of its address, a burst step
withholding W while its AW is neither passed nor waiting, a pick at the read
side's turn with a write also eligible, a closing step that keeps the coarser
granularity before a change to beat, a transaction step waiting for
quiescence, a step that closes a burst left open at beat granularity, a stop
with data ahead of its address, a beat stop that lets owed W beats through
for a waiting AW, the mixed slave holding a first W beat ahead of its
address, and interleaved read IDs. A cover that is never hit fails the run.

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
nd_shell_write    368,964   2,048,736    14 s
nd_shell_read     221,586   1,262,397    7 s
================  ========  ===========  ========

The run times were taken with the verifier pinned to one core that another
job was also using.

To be sure that the checks can fail, the write model was also run with each
of these rules broken on purpose, and each run failed:

==========================================================  =================================
Broken rule                                                  Failure found
==========================================================  =================================
beat step may pick AW while a W beat is still owed           step admitted more than one unit
beat step may pick a W beat whose AW has not passed          step admitted a W beat ahead of its AW
W not kept open for a waiting AW                             cover "burst step with data ahead of its address" not hit, and without that cover stopped port settles (liveness)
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

Elaboration checks
------------------

``make elab`` reads the whole design into Yosys and fails on a latch, a
combinational loop, or an undriven or multiply driven net. It then flattens
the two-port design and fails on any conflicting driver.

The same target also checks the inputs that ``syn/constraint.sdc`` lists in
``slice_flop_names``. These unit inputs get a short input delay when a unit
is laid out alone, which holds only while the port slice drives them
straight from a flop. The script reads the list from the SDC, elaborates
the slice at its layout size and flattens it, and every bit of each listed
input must then come from the Q output of a flop with nothing but wires in
between. A gate, a constant or a slice input in that place fails the target
and names the input, and so does a listed unit or port that is not found in
the slice. With bit 0 of ``cfg_filter`` inverted in a copy of ``rtl/``, the
check failed on the three units that take ``cfg_filter``.

Formal proofs
-------------

The shell, the trace funnel, the trigger sequencer, the trace port's
clock-crossing FIFO and the read-out rules of the port registers are proven
with SymbiYosys, in five files of ``dv/formal`` with 32 tasks in all. ``make formal`` runs ``dv/formal/run.sh``
in ``build/formal``, which starts every task of every ``.sby`` file,
``FORMAL_JOBS`` at a time with one core each. Make sets ``FORMAL_JOBS`` to a
third of ``JOBS`` when ``JOBS`` is above 5 and to 1 otherwise, because CI
runs the proofs beside ``make test``. Once all tasks have ended, the script
prints one line per task in the order of the files and their tasks, with
its mode, depth, result and run time, then the last lines of the log of
every failed task, and then a line ``N passed, N failed``. A task that
fails, stays undecided or is still running after 900 s
(``FORMAL_TASK_TIMEOUT``) counts as failed, and then ``make formal`` fails.
Every task runs in a folder of its own (``build/formal/nd_shell/stop`` for
example) with its own copy of the ``.sby`` file, and so with its own sby
work folder and status database. Tasks started from one copy shared that
database, which ``sby -f`` deletes when it finds no WAL file beside it, and
three FIFO tasks of one eight-core CI run ended at their start with a
``disk I/O error`` from it. With the per-task folders, ``make formal`` was
run three times with ``FORMAL_JOBS=2`` and four times with
``FORMAL_JOBS=8``, one of them with an empty ``HOME``, each in a fresh
build folder on two cores shared with other jobs (``taskset -c 2,3``). All
23 tasks passed in all seven runs, which took 243, 340 and 257 s with two
jobs and 269, 424, 301 and 259 s with eight, before the five tasks of the
port registers were added.
The harnesses read the RTL through ``read_slang`` and use immediate
assertions over observer registers. The shell's and the funnel's properties
are also written as concurrent assertions in
``dv/checkers/nd_shell_formal_props.sv`` and
``dv/checkers/nd_trace_funnel_checker.sv``, which are bound into the RTL in
the unit testbenches. The FIFO proof is described under "Trace port", and
the proof of the port registers under "Network interface read-out".

Proof results
~~~~~~~~~~~~~

In the two-core CI run of the current tree (see the README's CI time row)
all 32 tasks passed and ``make formal`` took 1,686 s beside ``make test``.
There the funnel tasks took 6, 205, 167, 175, 2, 11 and 3 s in the order of
the table. The table lists the tasks in the order in which
``run.sh`` prints them. The FIFO tasks ``depth1``, ``depth2`` and ``depth3``
prove the FIFO at 2, 4 and 8 entries, ``depth1_pdr`` at 2 entries with the
second engine, and ``cover`` runs at 4 entries.

=================================  ======  =====  ===============
Task                               Mode    Depth  Engine
=================================  ======  =====  ===============
nd_async_fifo/depth1               prove   4      smtbmc yices
nd_async_fifo/depth2               prove   4      smtbmc yices
nd_async_fifo/depth3               prove   4      smtbmc yices
nd_async_fifo/depth1_pdr           prove   \-     abc pdr
nd_async_fifo/cover                cover   48     smtbmc yices
nd_port_regs/access                prove   \-     abc pdr
nd_port_regs/entry_addr            prove   \-     abc pdr
nd_port_regs/command_addr          prove   \-     abc pdr
nd_port_regs/w_beat                prove   \-     abc pdr
nd_port_regs/cover                 cover   12     smtbmc yices
nd_shell/handshake                 prove   \-     abc pdr
nd_shell/complete                  prove   \-     abc pdr
nd_shell/stop                      prove   \-     abc pdr
nd_shell/coupling                  prove   \-     abc pdr
nd_shell/coupling_later            prove   \-     abc pdr
nd_shell/step                      prove   \-     abc pdr
nd_shell/cover                     cover   24     smtbmc yices
nd_trace_funnel/fair               prove   1      smtbmc yices
nd_trace_funnel/count0             prove   1      smtbmc bitwuzla
nd_trace_funnel/count1             prove   1      smtbmc bitwuzla
nd_trace_funnel/loss               prove   1      smtbmc yices
nd_trace_funnel/counter            prove   1      smtbmc yices
nd_trace_funnel/cover              cover   20     smtbmc yices
nd_trace_funnel/counter_cover      cover   2      smtbmc yices
nd_trigger_sequencer/stage_step    prove   \-     abc pdr
nd_trigger_sequencer/stage_last    prove   \-     abc pdr
nd_trigger_sequencer/last_once     prove   \-     abc pdr
nd_trigger_sequencer/complete      prove   10     smtbmc yices
nd_trigger_sequencer/timeout       prove   10     smtbmc yices
nd_trigger_sequencer/model         prove   10     smtbmc yices
nd_trigger_sequencer/regs          prove   \-     abc pdr
nd_trigger_sequencer/cover         cover   16     smtbmc yices
=================================  ======  =====  ===============

The per-task times below come from earlier runs, made before the FIFO and
sequencer proofs existed. With ``taskset -c 0,1 make formal`` on two cores,
the whole run took 254 s, and the shell tasks took 2, 67, 18, 94, 37, 17
and 4 s and the funnel tasks 5, 6 and 4 s in the order of the table. The
abc pdr times vary from run to run (``stop`` took 97 s and ``coupling``
22 s in another run on the same two cores), so we allow a task 900 s.

After the shell's tracking moved to the clocked functional reset, every task
was run again with ``taskset -c 0-3 make formal`` on four cores shared with
other builds, and all ten shell and funnel tasks passed. The shell tasks
took 1 s, 38 s, 17 s, 33 s, 27 s, 337 s and 4 s in the order of the table. ``step`` took 39 s when run
again beside the previous version's ``step`` (30 s), so we read the 337 s as
load on the shared cores. The harness compares the shell's own counters
with the observer's only in ``coupling_later``. Tracking now counts the
handshakes before the reset gate and the observer after it, and with that
comparison ``coupling`` took 697 s against 51 s for the previous version on
the same cores.

Every task is a full proof except the cover tasks. The depth of a k-induction
proof is the induction length, and the depth of a cover task is the bound
within which every cover statement must be reached. abc pdr takes no depth.

Shell
~~~~~

The shell is proven per port with a master and a slave that are legal AXI4
but otherwise free: VALIDs are held until their handshake, at most four
writes and four reads are outstanding, write data may run up to four bursts
ahead of its address, the slave answers only complete writes and issued
reads, and READY on both sides is arbitrary. ``rc_stop``, ``rc_continue``,
``rc_step``, ``dbg_en``, ``cfg_stop_en``, ``cfg_gran`` and the debug reset are
free. Both resets reach the shell through ``nd_rst_sync`` as at the top
level. The functional reset is applied only in the first cycle, and the
properties hold from the fifth, when the port is open and tracking and run
control have left the reset. The granularity register does not change in the
cycle of a stop or a step. The step tasks also assume that a step is not sent in the cycle after one in
which a step was pending, because a step in that cycle cannot be told from
an ignored one at the ports. The harness sets the shell's counter width
(``COUNT_W``) to 3, enough for four outstanding transactions.

=================  =================================================
Task               Properties
=================  =================================================
handshake          a handshake on one side is a handshake on the
                   other, no VALID or READY appears that the other
                   side did not raise, a VALID waiting downstream is
                   never dropped, B and R pass unchanged
complete           accepted writes and reads, pairing and open
                   bursts are the same on both sides, a completion
                   is only passed for an accepted transaction, at
                   most four outstanding, and the status bits
                   (``sh_wait``, ``sh_quiescent``) match the
                   observer's counts
stop               a stopped port outside a step passes only waiting
                   VALIDs, their coupled partners and, above beat
                   granularity, what closes an open burst.
                   ``sh_settled`` matches the observer
coupling           a waiting AW keeps W open until its first beat
                   has passed, a waiting first W beat keeps AW open
                   until its AW has passed
coupling_later     a waiting later W beat of a write whose AW has
                   not passed keeps AW open
step               a step on a settled port admits exactly one unit
                   (beat: one handshake, an AW with the first beat
                   of its own burst counting once; burst: one
                   command and its whole W burst; transaction: the
                   same, then nothing until quiescent), a step that
                   follows a granularity change admits no new unit,
                   every step ends settled, and a beat step passes a
                   W beat whose AW has not passed only as the first
                   beat of an AW raised and withheld at the last edge
cover              the corner cases above are reachable
=================  =================================================

Trace funnel
~~~~~~~~~~~~

The funnel is proven with two sources and FIFOs of four words, the
smallest that still holds a four-word record. ``run.sh`` writes a copy of
``nd_defs.vh`` with ``ND_FIFO_WORDS`` set to 4 into
``build/formal/proof_size`` and the funnel tasks read that copy, so every
other definition is the product one. The loss counts in TAIL are 29 bits
wide and the counters 32 bits, as in the product. Record pushes, lengths,
secure tags, loss increments, sink READY, ``sec_dbg_en`` and the register
bus are free, and so are the weights (any value from 0 to 255). The debug
reset is applied only at the start. At the product FIFO size of 16 words
the induction step of the record accounting did not finish within 10
minutes, so the proof is not run at that size.

=================  ========  ==========================================
Task               Engine    Properties
=================  ========  ==========================================
fair               yices     service bound of the arbiter
count0, count1     bitwuzla  record accounting, FIFO invariants and
                             ``as_carry`` of source 0 and of source 1
loss               yices     balance of loss counts, ``fn_drop_loss``
                             and ``fn_idle``
counter            yices     step of FN_LOSS, FN_RECORDS and FN_SEC_DROP
cover              yices     corner cases from reset
counter_cover      yices     saturation and carry of the counters
=================  ========  ==========================================

``fair`` shows that a source is served within a bound. While a source is
backlogged and not flushed, the other sources together receive at most the
sum of their weights in grants before it is granted. The count starts again
at any register write, because a weight changed in mid-round has no fixed
bound. The arbiter is proven for any backlog, flush and arbitration timing,
because ``src_backlog``, ``src_flush`` and ``arb_en`` are cut points.

``count0`` and ``count1`` show, each for its own source, that records
emitted plus losses counted equal the records offered. The records offered
minus the records delivered and the drops reported on ``fn_drop`` equal the
records still inside the funnel (not yet granted, granted and waiting, in
the output stage, or dropped and not yet reported). That difference is
never negative and is zero whenever ``fn_idle`` is high. They also show
that ``carry_in`` is the sum of the loss counts of the records not yet
started (``as_carry``). ``carry_in`` is ``carry_q`` plus the count of the
record accepted in the cycle before. In the cycle after a flush it reads
``carry_q`` as zero, because ``carry_q`` then still holds the count that the
flush gives back.

``loss`` shows for both sources that the loss counts of the full and loss
records offered, less those taken by the sink and those given back, equal
the count of a first word in the output stage plus ``carry_in`` plus the
count on its way back (``drop_loss_sum``). A count is taken as given back in
the cycle ``drop_loss_sum`` carries it, before saturation. Three more
properties cover the port:

* ``fn_drop_loss`` is ``drop_loss_sum`` of the cycle before, saturated at
  2\ :sup:`29` - 1 (``as_drop_loss_sat``).
* ``fn_drop_loss`` is zero unless the source flushed, or dropped a full or
  loss record, two cycles before (``as_drop_loss_zero``).
* While ``fn_idle`` is high, ``fn_drop_loss`` and ``drop_loss_sum`` are both
  zero (``as_idle_no_back``), so no dropped count is still on its way back.

For example, a flush in cycle *c* that drops a held record with count 5
and a pushed loss record with count 3 leaves 5 in ``carry_q`` and 3 in
``push_tail_q``. ``drop_loss_sum`` is 8 in cycle *c* + 1, and
``fn_drop_loss`` is 8 in cycle *c* + 2.

Neither the service bound nor the record accounting is inductive on its
own, and abc pdr did not decide them (it reached frame 152 in 25 minutes).
We therefore added invariants that tie the observer counters to the RTL
state, and with them every funnel task closes by k-induction at depth 1.

For ``fair`` we number the grants of a round as slots. Source *o* owns one
slot in each pass from 1 to its weight, and the slots are ordered by pass and
then by source. The arbiter's round state (``arb_pass_q``, ``arb_pos_q``)
names the slot of the last grant. A waiting source can only have lost the
slots of other sources since its own last slot, so the grants it waited for
never exceed that count, which in turn never exceeds the sum of the other
weights. For example, with weights 1 and 3 source 0 owns slot (1, 0) and
source 1 owns (1, 1), (2, 1) and (3, 1). Source 0 waits at most for the
three grants of source 1.

For ``count0`` and ``count1`` the FIFO of a source is described by its
pointers. The read pointer comes first, then the end of the record being
streamed (where a granted record of the source starts), then the grant
pointer and last the write pointer, all within four words of the read
pointer. Walking the length fields from the grant pointer must land exactly
on the write pointer after as many records as ``ungranted_q`` counts.

===================  ========================================================
Invariant            Meaning
===================  ========================================================
as_waited_slots      grants waited for are at most the other sources' slots
                     since the source's own last slot
as_waited_pos        a source only waits after a first grant
as_pass, as_pos      the pass lies between 1 and 255, the position at most
                     the number of sources
as_used, as_free     the FIFO holds at most four words and ``fn_free`` is the
                     space left
as_unloaded,         read pointer, end of the streaming record and grant
as_granted           pointer are in order within the used words
as_nxt_start,        a granted record of the source starts where the
as_nxt_end           streaming one ends, and the grant pointer follows it
                     by its length, otherwise the grant pointer is at the
                     end of the streaming record
as_chain             the waiting records end exactly at the write pointer
as_ungranted         ``ungranted_q`` is the number of waiting records
as_sec_pend          ``sec_pend_q`` is the number of tagged records among
                     the granted and the waiting ones
as_rep               at most 7 drops wait to be reported, so the drop
                     counter never wraps
as_drop_back         a count on its way back comes from a drop of the
                     cycle before (``loss``)
as_cur_out,          a streaming record has its current word in the
as_out_more,         output stage, and a word that is not the last one
as_cur_left          has more to follow
as_clear             the clear decoded from the register bus is the one the
                     RTL applies
===================  ========================================================

The harness keeps the difference of loss counts in one register. With
three running sums (offered, taken and given back) each step has to
regroup a five-term sum. That form took yices 123 s for ``loss`` at 4-bit
TAIL and was undecided after 300 s at 29 bits (also with bitwuzla), while
the one-register form took 1 s and 26 s. The balance is written with
``drop_loss_sum`` subtracted from that register. With it added on the right
instead, yices left the step undecided after 15 minutes and bitwuzla took
281 s, while the subtracted form took yices 85 to 96 s. The balance and the
``fn_drop_loss`` properties need none of the FIFO invariants, because
``carry_in`` and ``drop_loss_sum`` together always hold ``carry_q`` plus
``push_tail_q``. That sum changes in every cycle by exactly the count pushed
less the count started, and the started count is the one that appears in the
output stage. ``as_drop_loss_zero`` looks two cycles back, so at depth 1 it
needs ``as_drop_back`` as a step, and ``loss`` proves that too.

``as_carry`` ties ``carry_in`` to the FIFO contents, so its step must show
that a sum over the slots that hold a record not yet started moves exactly
by the counts pushed and started, with the slots at any position. Earlier
proofs therefore ran with 4-bit TAIL. At 29 bits yices left the loss-count
invariants undecided after 15 minutes, and ``as_carry`` alone after
300 s. With the invariants of both sources
in one task, bitwuzla decided it in 268 s, while boolector was undecided
after 200 s. Each of ``count0`` and ``count1`` therefore asserts the
invariants of its own source only, together with those of the output
stage, and runs with bitwuzla, which took 80 to 100 s for either task in
four runs. With ``as_carry`` on ``carry_in`` they took 84 and 86 s, and
112 and 129 s in a run beside an undecided ``loss``. Leaving out the other source's invariants only removes
hypotheses from the induction, so the two tasks together prove every
invariant of both sources. Two other forms of the sum did not help. One
ghost count per slot, summed in slot order, was undecided after 240 s with
yices and with bitwuzla, and after 150 s when the FIFO invariants were
assumed rather than proven. A sum in the order of the record chain was
undecided after 60 s already at 4 bits.

In copies of the RTL with a push drop that gives back nothing,
``fn_drop_loss`` saturated one bit late, or a start that takes out only the
low 28 bits of its count, ``loss`` failed each time, and ``count0`` and
``count1`` failed on the last one with ``as_carry``.

After the give-back moved to two cycles after the drop, ``loss`` and
``count0`` were run as 12-step BMC on four more copies, and each failed:

=========================================  =================================
Broken copy                                Failed property (step)
=========================================  =================================
flush gives back ``carry_q`` but not the   ``as_count_balance`` (3)
count of the push it dropped
``fn_drop_loss`` presented one cycle       ``as_drop_loss_sat``,
early (``drop_loss_nxt``)                  ``as_drop_loss_zero`` (2)
``fn_idle`` ignores ``drop_back_q``        ``as_idle_no_back`` (3)
``carry_in`` does not mask ``carry_q``     ``as_count_balance`` (3),
after a flush                              ``as_carry`` in ``count0`` (3)
=========================================  =================================

A copy whose ``fn_idle`` ignores ``flushed_q`` passed the same BMC at 4-bit
TAIL, and at 29 bits the BMC was stopped at step 5 without a result. We
expect no failure there. A flush that gives back a count has dropped at
least one record, so ``rep_q`` is nonzero in the next cycle and ``fn_idle``
is low anyway. The ``flushed_q`` term of ``fn_idle`` is therefore redundant
but harmless. ``loss`` cannot show this at depth 1, because it does not know
how ``carry_q`` relates to ``rep_q``, and its step fails there on
``as_idle_no_back``.

``counter`` proves the step of FN_LOSS, FN_RECORDS and FN_SEC_DROP
(``loss_cnt_q``, ``rec_cnt_q`` and ``sec_cnt_q``) of every source. The
harness takes the RTL's increments of the cycle (``loss_inc`` plus
``drop_count``, ``delivered`` and ``sec_count`` of the source), adds them to
the counter as a 33-bit sum and expects that sum saturated at
2\ :sup:`32` - 1 in the next cycle. After a write of FN_CTRL.CLEAR the sum
starts from zero, so the increments of the clear's own cycle are kept. The
harness decodes the clear from the register bus itself, one cycle after the
request, and ``as_clear`` checks that the RTL applies the same one. None of
this uses ``sat_add``. The step holds in every state, so k-induction at
depth 1 closes on it alone, and in the induction step the solver picks the
counter value freely, saturated values included. In copies of the RTL with
the saturation taken out of ``sat_add``, the carry into the upper bits
dropped, saturation detected one bit early, the increments of a clear's
cycle dropped, or the top bit of ``sec_count`` cut off, ``counter`` failed
each time in the induction step, while the depth-1 base case passed. The
counter steps are not in the funnel checker.

A counter saturates only some 2\ :sup:`28` cycles after reset, so
``counter_cover`` starts from any state and ties the decoded clear to the
RTL's by an assumption. It shows that the step which ``counter`` checks
includes, for each counter, a sum that reaches 2\ :sup:`32` - 1 (for
FN_LOSS one above it, clipped) and a carry out of the low eight bits, and a
clear with increments in its own cycle.

The goals and invariants also run as concurrent assertions in
``nd_trace_funnel_checker.sv`` in every funnel unit test, at the full size
of 16 sources and 16-word FIFOs. There the unreported drops are bounded by
19, and by 16 while ``sec_dbg_en`` was high in the previous cycle, because
a flush can add up to 18 drops but never in two cycles in a row. The
system bench binds the same checker, so the goals and invariants are also
checked in every top-level test.

The ``cover`` task reaches a wait of two grants, a wait that meets the bound
of three, a flush with records queued, a drop for a full FIFO, idle after
traffic and FN_LOSS above 255 (in step 17), each for both sources. For the
give-back it reaches, in the cycle after a flush, a held count given back
together with the count of the dropped push (step 3), a held count given
back after a flush that started a counted record (step 4) or cancelled a
waiting grant (step 5), and a sum above 2\ :sup:`29` - 1 that
``fn_drop_loss`` presents saturated (step 4). ``fn_idle`` is also reached in
the cycle after ``fn_drop_loss`` was nonzero (step 4).

Trigger sequencer
~~~~~~~~~~~~~~~~~

The sequencer is proven alone at two ports and two halt inputs, which gives
it eight port lines, two halt lines and the pin. The harness
(``dv/formal/nd_trigger_sequencer_formal.sv``) keeps a cycle model of the
register file and the stage rules beside the RTL. Software is assumed to
write COUNT below 4 and TIMEOUT below 8, so the model's timer is four bits
wide, and register addresses are word aligned, as ``nd_config_regs`` drives
them. Every other input is free, the debug reset, ``dbg_en``, the stopped
flag and the event lines included. abc pdr proves four of the tasks as they
stand. The other three close by k-induction of length 10 with invariants
(``STRENGTHEN``) that the design holds the model's register file and stage
state, and while the sequence runs also the current stage's registers and
the time left on the timer.

=============  ===========================================================
Task           Properties
=============  ===========================================================
stage_step     in every cycle the stage stays, moves up by one or returns
               to stage 0
stage_last     while the sequence runs the stage never passes LAST
last_once      the last stage fires at most once per arming
complete       a stage fires and advances only when the model completes
               it, with a selected event and its count reached, and a
               completion always advances it
timeout        a stage times out exactly TIMEOUT counted cycles after its
               entry or its last restart
model          actions, the done flag, SEQ_STATUS and SEQ_DONE_TIME equal
               the model's
regs           an access gets a hit exactly when it is not refused, the
               stage and control registers read back as the model holds
               them, and the read data is zero outside a read
cover          completion in each of the four stages, each of the four
               actions, a restart with a count, a timeout in stage 2 on a
               running network, a refused ``SEQ_CTRL`` write, and done with
               LAST 3
=============  ===========================================================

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
rows. A line-gone row no longer holds the line it names, so a later draw can
place a row there. The round is one past the random sources already in the build folder,
and ``--round`` sets it in a fresh folder (the fifth draw was
``draw.py --add 0 1 --round 5``).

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
     - place of the drawn line in the current RTL, moved with the line when
       the RTL changes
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
A survivor needs a new test, a proof of equivalence (eqy, or a SymbiYosys
miter where eqy's partitions cannot carry the argument), or one of at most
two waivers, each with its reason below.

Running
~~~~~~~

``dv/mutants/run.py`` handles every selected row in its own folder under
``build/mutants/<id>``. It looks for the ``old`` text at the drawn line or
within 40 lines of it and reports line-gone if the text is not there. The
spacing inside a line is not compared, so a realigned line is still found. It
copies ``rtl/``, replaces that line in the copy with the ``new`` text, writes
a file list in which the ``rtl/`` entries point to the copy, builds the unit
testbench and runs the named test. The build uses the Verilator options of
``dv/run_tests.py`` without the coverage counters and compiles the C++ at
``-O0``, because no verdict reads coverage and a unit test runs for a few
seconds, while compiling at ``-Os`` took about twice as long.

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

A killed mutant counts as a pass, and a survivor, a time-out, a mutant that
does not build and one whose line is gone as a failure. A survivor whose row
is already marked equivalent or waived, and a row the table already lists as
line-gone, count as neither. The script ends with ``N passed, N failed``. For example::

   python3 dv/mutants/run.py --units dv/mutants/ci_units.txt
   python3 dv/mutants/run.py --ids M14 --sweep
   python3 dv/mutants/run.py --ids M27 --prove

``--units`` takes unit names or a file of them, ``--ids`` takes row ids
separated by commas or spaces, and ``dv/mutants/ci_units.txt`` names the
units whose own tests pass, so CI runs only their rows. ``--record`` writes
the outcomes into the status column. ``--sweep`` runs every test of the unit
on a mutant and only prints the outcomes, which we use to see whether another
test already catches a survivor. ``--prove`` runs the eqy file
``dv/mutants/<id>.eqy`` of every selected equivalent row, or its sby file
``dv/mutants/<id>.sby`` where it has no eqy file, with ``gold/`` linked to
the repository and ``gate/`` to the mutated copy, and passes a row only on a
PASS. A row without either file fails.
``make mutants`` builds and runs ``JOBS`` mutants at a time, each build on
one core (``--jobs $(JOBS) --build-jobs 1``), because verilating, linking
and the test run use one core anyway. The mutants start in the order of the
second column of ``ci_units.txt``, the seconds one mutant of the unit took
to build and run on two cores, longest first, so that the last to finish
are short. Almost all of that time is the C++ build.
The builds go through ccache, and the first build of a unit fills the
cache, after which a mutant of the unit compiles little more than the file
with its changed line (a sink mutant builds in 11 s instead of 44 s). So while a
unit's first build runs, the other workers take mutants of other units. Nine
mutants of the sink, stop network and register block, two at a time on two
cores with an empty cache, took 156 s this way and 176 s in the plain order.

Results
~~~~~~~

The status column of ``mutants.tsv`` holds these counts over its 132 rows,
M01 to M132.

.. list-table::
   :header-rows: 1

   * - Status
     - Rows
   * - killed
     - 106
   * - equivalent
     - 7 (M27 and M91 by eqy, M43, M50, M55, M65 and M84 by sby)
   * - waived
     - 2 (M24, M34)
   * - survived
     - 0
   * - line-gone
     - 17 (M16, M23, M29, M38, M103 to M114, M117)

In the two-core CI run of the current tree ``make mutants`` ran every
counted row and took 1,157 s, with 106 passed and 0 failed.

The rows come from thirteen draws and a few rows set outside them. A draw
with ``--since`` takes its lines only from those of ``rtl/*.v`` that
changed since that revision. ``--since`` takes anything ``git diff``
accepts, so a range gives the lines of one commit.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Rows
     - Draw
     - Lines
   * - M01 to M30
     - first draw, 15 control and 15 data lines
     - all candidate lines
   * - M31, M32
     - ``draw.py --add 1 1``
     - all candidate lines
   * - M33
     - ``draw.py --add 0 1``
     - all candidate lines
   * - M34
     - ``draw.py --add 1 0``
     - all candidate lines
   * - M35
     - ``draw.py --add 0 1 --round 5``
     - all candidate lines, in place of M16
   * - M36 to M40
     - added with the memory-port and debug-reset changes
     - the sink and the monitor
   * - M41 to M58
     - ``draw.py --add 9 9 --since b6dc8d8 --round 6``
     - the trigger sequencer, the stop network and the sink's AXI writer
   * - M59 to M84
     - ``draw.py --add 13 13 --since 78280d1 --round 7``
     - the 183 candidate lines of stream mode (trace port, its FIFO, the
       framer and the sink)
   * - M85, M86
     - ``draw.py --add 2 0 --since 818d68e --round 8``
     - the only two candidate lines of the encoder's rule that holds a
       standalone loss record back until the funnel FIFO is empty
   * - M87 to M100
     - ``draw.py --add 7 7 --round 9``, with ``--since`` naming the release
       1.2 commit (0caa5af)
     - 94 candidate lines of the read-out
   * - M101
     - set on the shell's step-pick line with the operator list of
       ``draw.py``, because a draw cannot target that line alone
     - ``rtl/nd_shell.v``
   * - M102 to M105
     - ``draw.py --add 2 2 --round 10``, over the lines changed since
       c506735
     - the 23 candidate lines of the funnel and encoder for the loss
       give-back
   * - M106 to M111
     - ``draw.py --add 3 3 --since 8e8b213^..8e8b213 --round 11``
     - all six candidate lines of the encoder's loss sums, three control
       and three data
   * - M112 to M117
     - ``draw.py --add 3 3 --since e4852a3^ --round 12``
     - six of the twelve candidate lines of the funnel's loss-count sums
       (four control, eight data), on the waiting term of the flush count,
       the drop count and the carry sums
   * - M118 to M132
     - ``draw.py --add 8 7 --since b32f543 --round 13``
     - 15 of the 29 candidate lines (16 control, 13 data) of the change
       that registers the give-back in the funnel and the encoder, ten in
       the funnel and five in the encoder

The draws placed no row in ``nd_tap.v``, ``nd_timestamp.v``,
``nd_fabric_debug.v`` or the event unit, and 18 in the funnel (M34, M102,
M112 to M119, M122 to M126, M128, M129 and M132).

Every row names the test closest to its line, unless that test does not
kill it. M12, M13 and M14 then name another test of the suite, and M09,
M25, M26 and M67 a test written for them (``sink/enable_no_clear``,
``stop_network/time_hi_first``, ``monitor/fnrst_untraced`` and
``sink/stream_buf_reads``, whose buffer reads have random gaps so that
they do not lock to the port's fetch period). M02, M08 and M27 name
``regs/random``, which was chosen while ``regs/dbg_reset``,
``regs/apb_basic`` and ``regs/arb`` still failed on the unchanged design.
All three pass now and are lines of ``make test``.

Most rows are killed by their test's own compare. These are killed
otherwise:

- M66 by the sink bench's cycle watchdog after 600,000 cycles (152 s on an
  idle core),
- M90 by the table checker's ``a_ni_valid_busy``,
- M102, M118, M126, M128, M129 and M132 by the funnel checker's
  ``a_count_balance`` in ``funnel/drop_loss``,
- M52 only by a bench at two ports (see the table below).

M85 and M86 are killed by ``encoder/idle_quiet_last`` and
``encoder/idle_held``, and M101 by ``shell/beat_step_w_before_aw``. M91 is
proven equivalent by ``dv/mutants/M91.eqy``
(``run.py --ids M91 --prove``). It changes the entry that an index out of
range selects, and such a selection is never valid, so its capture reads
as zero either way.

The rows over the loss give-back of the funnel and the encoder are killed
as follows. We ran every funnel and encoder row that is in the count
(``run.py --units funnel encoder --jobs 4 --build-jobs 1``), 25 rows on
four cores that another job was also using, and it took 188 s. All were
killed except M34, which survived under its waiver.

.. list-table::
   :header-rows: 1

   * - Rows
     - Fault
     - Killed by
   * - M118, M126, M128, M129
     - the upper bits set in the count that a start takes out (M118) and in
       the pushed count that ``carry_in`` adds (M126), the two outcomes of
       ``carry_nxt`` swapped (M128), and ``tail_in`` all ones after a dropped
       push (M129)
     - the funnel checker's ``a_count_balance`` in ``funnel/drop_loss``
   * - M132
     - top bit of ``drop_loss_sum`` set, so ``fn_drop_loss`` is saturated in
       every cycle
     - the funnel checker's ``a_count_balance`` in ``funnel/drop_loss``
   * - M115, M116
     - upper bits set in the waiting term of ``flush_count`` and in the
       drop count outside a flush
     - the funnel checker's ``a_balance`` and ``a_rep`` in
       ``funnel/secure_withdraw``
   * - M119, M123
     - reset value of ``drop_back_q`` and of ``tail_back_q`` set to 1
     - the funnel bench's ``fn_idle`` check in cycle 1 of
       ``funnel/drop_idle``, the first cycle after reset, in which no drop
       has happened and ``fn_idle`` must be high
   * - M124, M125
     - ``drop_back_q`` not inverted in ``src_drop_done`` (M124), and the
       compare of ``rep_q`` with zero inverted (M125)
     - the funnel bench's ``fn_idle`` check in cycle 1 of
       ``funnel/drop_idle``
   * - M122
     - ``drop_back_q`` set from ``flushed_q & tail_back_q``, so a dropped
       push without a flush no longer holds ``fn_idle`` low in the second
       cycle after the drop
     - the funnel bench's ``fn_idle`` check in cycle 8 of
       ``funnel/drop_idle``, two cycles after the dropped secure record
   * - M120, M130
     - the two outcomes of ``enc_take_back`` swapped (M120) and those of
       ``enc_base`` swapped (M130)
     - the encoder bench's loss count check at cycle 43 of
       ``encoder/drop_loss``
   * - M121
     - reset value of ``enc_back_q`` set to ones, which adds a saturated
       count right after reset
     - the encoder bench's loss count check at cycle 12 of
       ``encoder/drop_loss``
   * - M127, M131
     - a one above the base (M127) or above this cycle's losses (M131) in
       the operands of ``enc_low``, which inverts the low carry, so 1,024 is
       added in every cycle without a carry
     - the encoder bench's loss count check at cycle 12 of
       ``encoder/drop_loss``

A row counts as line-gone only when its old text is nowhere in its file.
M16, M23 and M29 are described in the table below. M38's line went when
the memory port's WVALID moved to a port flop (``ax_port_wvalid_q``). M103
to M114 and M117 name lines of earlier loss sums of the encoder (M103 to
M111) and of the funnel's carry sums (M112 to M114, M117). The change that
registers the give-back replaced those lines, and M118 to M132 were drawn
over the present ones. M104, M106 to M114 and M117 were all killed on
the sums they named. M08 and M31 name the nearest line that holds their
text, the reset polarity of the chain in ``nd_sync`` (M08) and of the stop
network's stop state, ``rc_stopped_q`` and ``rc_async_prev_q`` (M31), and
both are killed. M35 fills the upper bits of the AXI writer's issue offset
in ``nd_trace_sink_axi`` with ones, which moves every burst inside the
8 KiB ring of ``sink/mem_basic``, so that test kills it. M39 is killed only
through the sink bench's model of a fall that the synchronizer misses,
because with a normal fall the beat it spoils is sent with WSTRB zero
anyway.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Outcome
   * - M16 (shell)
     - AW handshake of ``nd_shell`` with ``|`` instead of ``&``
     - Line gone. The handshake is now formed from the offered AW
       (``sh_aw_offer``), and the row is kept as a record.
   * - M29 (monitor)
     - the per-ID head read for a new AR in ``nd_port_monitor``
     - Line gone. That read was dropped when the monitor was made smaller,
       and the row is kept as a record.
   * - M23 (encoder)
     - carry into the loss-count sum of ``nd_trace_encoder``
     - Line gone, and the row is kept as a record.
   * - M27 (regs)
     - reset value of ``cfg_own_rdata_s1_q`` in ``nd_config_regs``
     - Equivalent. The ones reach ``cfg_own_rdata_s2_q`` and the response
       OR for one cycle after the debug reset's pin net is released. The
       request side is released from ``dbg_rst_n_clk`` one edge later and
       needs two more edges to bring an access to bus cycle 2, so no
       response flop loads them. eqy proves the register block equivalent at
       its ports behind ``nd_rst_sync`` (``dv/mutants/M27.eqy`` with the
       wrapper ``dv/mutants/nd_config_regs_reset.v``), starting from the
       state after a debug reset and with further resets at any time. The
       block is proven behind the synchronizer because at its own ports the
       two reset nets would be independent inputs. Yosys sat proved all
       1,189 partitions in about seven minutes. Run without the bus stages
       and the synchronizer inside the partitions, the same file fails on
       ``cfg_prdata_q``, so the proof rests on the order of the reset nets.
   * - M24 (monitor)
     - reset value of ``desc_ahead_q`` in ``nd_port_monitor_early``
     - Waived. A descriptor slot is read only while it is between head and
       tail, and every slot is written when it is allocated, so the reset
       value is never read. eqy cannot show this, because the output
       property needs an invariant on which slots were written since reset,
       which its partitions cannot express.
   * - M34 (funnel)
     - reset value of ``out_sop_q`` in ``nd_trace_funnel``
     - Waived. ``fn_sop`` is read by the sink only through ``frm_take``,
       which needs ``fn_valid``, and the first word loaded after reset sets
       ``out_sop_q`` in the same edge that raises ``out_valid_q``. So the
       reset value never reaches a flop or an output of the block. It does
       reach the funnel's own ``fn_sop`` port, so eqy at the funnel's ports
       cannot prove it. No eqy run of the funnel and the sink together was
       made. This is the second of the two waivers the sign-off allows.
   * - M26 (monitor)
     - ``ar_traced`` with ``|`` instead of ``&``
     - Survived every monitor test, because in ``fnrst`` every read matches
       a traced filter. The test ``fnrst_untraced``, with open reads that
       match no traced filter at the functional reset, was added and kills
       it.
   * - M52 (stop_network)
     - default of the stage mask's read view ``seq_reg_view`` in
       ``nd_trigger_sequencer`` set to ones
     - Killed at two ports. At 16 ports and four clusters every bit of the
       69-bit view is assigned after the default, so the mutant survived
       ``stop_network/seq_regs``. With fewer ports or clusters the mask bits
       of absent lines would read as ones, while the specification has them
       read 0. The bench ``tb_stop_network_small`` runs two stop networks at
       two ports, one with four clusters and one with two, on one register
       bus, with the expected register values written from the
       specification. ``stop_network_small/regs`` fails at its first read of
       SEQ_MASK_LO (0xFFFFFF00 instead of 0). In the mutant run the
       sequencer checker's read-back assertion fires first, and the bench
       fails on its own when it is built without the checkers.
   * - M43, M50, M55 (stop_network)
     - reset values of the merge flops ``seq_stage_last_q``,
       ``seq_cur_action_q`` and ``seq_cur_mask_q`` in
       ``nd_trigger_sequencer`` set to ones
     - Equivalent. After a debug reset the sequencer is inactive
       (``seq_active_q`` low), so nothing counts and no action fires. Only
       arming makes it active, and the arming cycle reloads the three flops
       from the stage registers before the first counting cycle. None of
       them can be read. eqy's partitions cannot carry the invariant that
       the flops differ only while the sequencer is inactive, so these rows
       have SymbiYosys files (``dv/mutants/M43.sby`` and so on), and
       ``run.py --prove`` runs sby where a row has no eqy file. The shared
       script ``dv/mutants/nd_trigger_sequencer_miter.ys`` reads the
       sequencer and its mutated copy at the default size (``NUM_PORTS`` =
       16, ``NUM_CLUSTERS`` = 4), starts both from the state after a debug
       reset, with the reset free afterwards, and builds a miter over every
       output and every flop except these three. ``abc pdr`` proves each row
       in 75 to 82 s with four proofs running at once on two cores. Over the
       outputs alone it took about six minutes at two ports, because it then
       had to find every flop equality itself. A copy without the reload of
       ``seq_stage_last_q`` at arming fails at step 3, after a mask write, an
       enable and an event, so the script finds differences that need an
       armed sequencer. The sequencer is proven alone with every input free,
       which covers every use in the stop network. The state before the
       first debug reset is not covered.
   * - M65, M84 (sink)
     - clamp of the width copy ``out_width_q`` in ``nd_trace_port_out``
       with ``>=`` instead of ``>``, and the reset value of ``out_left_q``
       set to ones
     - Equivalent. The clamp gives 4 for a code of 4 either way, and
       ``out_left_q`` is read only while ``trc_valid`` is high, which is low
       after every reset. Both rows have SymbiYosys files
       (``dv/mutants/M65.sby``, ``dv/mutants/M84.sby``) on the shared script
       ``dv/mutants/nd_trace_port_out_miter.ys``, which builds a miter of the
       port's pin side and its mutated copy. Both sides start from the state
       after four ``trc_clk`` cycles of port reset, the reset stays free
       after that, and abc pdr proves the miter.

Planted faults
~~~~~~~~~~~~~~

Where reading a check shows a gap, we also plant a fault by hand. These are
deliberate test bugs like the mutants and are applied the same way, to a
copy of ``rtl/`` only. They are kept apart in ``dv/mutants/planted.tsv``,
in the columns of ``mutants.tsv``, so ``make mutants`` does not run them and
they are not counted above. They are run with::

   python3 dv/mutants/run.py --table dv/mutants/planted.tsv --build build/planted --keep --ids P01,P03
   build/planted/P01/obj/Vtb_shell +test=stop_beat +seed=1 +no_model
   python3 dv/mutants/run.py --table dv/mutants/planted.tsv --build build/planted --build-timeout 3600 --ids P02,P04

The shell bench compares every VALID with its own model of the shell and
fails at the first difference, so the second command runs the kept binary
without that model and leaves the fault to the checkers. A top-level row
needs the longer build limit, because ``run.py`` builds ``tb_top`` with
Verilator's gate pass. On two busy cores the build of P02 ran past the
default 900 s, and with the longer limit P02 took 1,786 s in all.

Both faults let a stopped shell raise a VALID downstream while READY is
low, so the VALID waits and its handshake comes later as a waiting one,
which ``ap_stop_only_closes`` allows. The AW fault also needs WVALID low
upstream, because a slave whose AWREADY waits for WVALID would otherwise
close a combinational loop through the fault. Both lines are in
``rtl/nd_shell.v``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Rows
     - Line
     - Fault
     - Caught by
   * - P01, P02
     - ``wire sh_ar_pass = sh_ar_pend_q | sh_need_ar_q;``
     - ``wire sh_ar_pass = sh_ar_pend_q | sh_need_ar_q | ~m_arready;``
     - ``shell/stop_beat`` seed 1 at cycle 81, by the bench's model
       (``m_arvalid expected 0 seen 1``) and with ``+no_model`` by
       ``ap_stop_raises_only_allowed``. ``top/stop_latency`` seed 1 at
       cycle 2660 on port 4, by ``ap_stop_raises_only_allowed`` and the
       bench's stop check.
   * - P03, P04
     - ``| (~sh_rule_beat & sh_w_ahead);`` (last term of ``sh_aw_pass``)
     - ``| (~sh_rule_beat & sh_w_ahead) | (~m_awready & ~s_wvalid);``
     - ``shell/stop_beat`` seed 1 at cycle 73, by the bench's model
       (``m_awvalid expected 0 seen 1``) and with ``+no_model`` by
       ``ap_stop_raises_only_allowed``. ``top/stop_latency`` seed 1 at
       cycle 2665 on port 7, by ``ap_stop_raises_only_allowed`` and the
       bench's stop check.

In ``tb_top`` ``ap_stop_raises_only_allowed`` also fails P01 in
``burst_stop_early_w`` at cycle 2156 on port 14 and in
``beat_step_interleaved_r`` at cycle 2057 on port 4. P03 is not caught by
``beat_step_interleaved_r`` seed 1. ``as_stop_only_closes`` looks at
handshakes only and passes on both faults, so the ``stop`` task of
``dv/formal/nd_shell.sby`` also proves ``as_stop_raises_only_allowed``, the
one-expression form of the same check, which fails on both faults at
step 5.

The reference model was run on P01's fault as well, in ``tb_top`` built
from a copy of ``rtl/`` with the fault and with the checkers of the
previous revision, so that the simulation ran on to the model.
``top/two_triggers`` seed 1 passed the bench, and the model failed it at
cycle 2164 (47 ARs through port 0 after its stop). ``top/stop_latency``
seed 1 failed in the bench at cycle 2660, and the model on its logs failed
at the same cycle with a new ARVALID raised downstream of stopped port 4.
On P03's fault, built the same way, the bench passed ``two_triggers``
seed 1 and the model failed it at cycle 2169 with a new AWVALID raised
downstream of port 7, stopped at transaction granularity. The model also
failed ``stop_latency`` seed 1 at cycle 2665 and ``burst_stop_early_w`` seed
1 at cycle 2161 with a raised AWVALID, in the cycles where the bench failed.


Coverage
--------

Every testbench is built with ``--coverage-line --coverage-user`` in
``make test``, and every run writes its own ``coverage.dat`` into its run
folder. ``make coverage`` builds and runs nothing of its own. It merges the
data of the passing runs of the last ``make test`` with
``verilator_coverage`` and measures ``rtl/*.v`` over the unit testbenches,
the OpenOCD bench and the system bench together. If ``build/test`` holds no
runs yet, it runs ``make test`` first.

A line counts as covered when any block or branch point on it ran, which is
the same verdict as the annotated sources in ``build/coverage/annotate``.
Every point other than a block entry is one branch: each arm of an ``if``
and its ``else``, each ``case`` item and each side of a ``?:``. The
instances of a module are summed, so a line is covered when any instance ran
it.

=====================================  ==================
Check                                  Goal
=====================================  ==================
lines of ``rtl/*.v``                   90 %
branches of ``rtl/*.v``                90 %
each ``cover property`` in a bound     hit at least once
checker (``dv/checkers``)
=====================================  ==================

The target also fails when a run did not pass, unless the run is listed in
``dv/tests/known_failures.txt``. The data of a run that did not pass is
never counted. It fails as well when a data file cannot be parsed, when an RTL or bench file changed after its
testbench was built, when an exclusion names no coverage point or one that
ran, and when our own line count disagrees with the annotated sources. The
script ends with ``N passed, N failed``, in which the two figures and every
cover point hit are passes and every problem above is one failure. The full
report, with the largest uncovered blocks of every file, is
``build/coverage/coverage_report.txt``.

Sharing the build
~~~~~~~~~~~~~~~~~

We build once for both targets because building the benches takes about
half of ``make test`` on two jobs, and ``make test``, ``make mutants`` and
``make formal`` each write to a build folder of their own (``build/test``,
``build/mutants``, ``build/formal``), while ``make coverage`` writes only to
``build/coverage``. The counters cost little. The monitor bench took 131 s
of CPU time to build with them and 119 s without, and eight of its random
and corner tests took 2.3 s and 1.8 s of CPU time. These were measured with
``time`` on a loaded machine, and the system bench was not measured this
way.

The counters are placed in ``rtl/`` and ``dv/checkers`` only, because
``dv/coverage.vlt`` turns coverage off for ``dv/tb``. With counters in the
testbench code as well, Verilator ran some of the bench's processes in a
different order, and where two of them draw from ``$urandom`` in the same
time step the stimulus differed from a build without coverage. For example,
``funnel/secure_withdraw`` seed 1 saw 3,392 secure drops without coverage and
4,449 with counters in the bench. Without them, on an earlier tree, the logs
of all 29 funnel and stop network runs of the time and of eight monitor
runs were identical to those of a build without coverage.

``dv/mutants/run.py`` builds without counters and compiles at ``-O0``. On
an earlier tree we ran the 26 tests then named in the mutant table on the
unchanged RTL in that build and in the build of ``make test``. All of them
passed in both. The logs of the encoder, funnel, monitor, register, shell
and stop network tests were identical, but the sink bench draws other
stimulus when the RTL has counters.
For example, ``sink/buf_basic`` seed 1 checks 3,047 buffer words with
counters and 3,038 without. A sink build without counters at ``-Os`` gives
the same logs as at ``-O0``, so the difference comes from the counters.

Coverage results
~~~~~~~~~~~~~~~~

These figures come from ``make coverage`` in the two-core CI run of the
current tree, over the data of its ``make test``: 477 passing runs of the
unit testbenches, the OpenOCD bench and the system bench with every unit
checker bound, and no failing run. The port registers, the monitor's table
and the shell reach all of their lines and branches.

==================================  ===========  =====  =======
Measure                             Covered      Total  Percent
==================================  ===========  =====  =======
lines of ``rtl/*.v``                2,403        2,407  99.8 %
branches of ``rtl/*.v``             1,098        1,114  98.6 %
cover points in bound checkers      105          105
==================================  ===========  =====  =======

In the same run every file was at 90 % or more of its lines and branches,
the lowest being ``nd_tap.v`` with 90.7 % of its branches, and the system
bench alone reached 98.8 % of the lines and 95.0 % of the branches. The
points below were not reached. They can be reached by design, so none is
excluded.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Place
     - What was not reached
   * - ``nd_tap.v`` 97-101
     - The IR path through Pause-IR and Exit2-IR, and Capture-IR straight to
       Exit1-IR. An OpenOCD test with ``irscan -endstate IRPAUSE`` and
       ``pathmove`` reaches it.
   * - ``nd_trace_encoder_queue.v`` 110-111
     - Drops added to the mark of a tail slot in a cycle without a take.
   * - ``nd_trace_sink.v`` 505, 513
     - Writes of ``SNK_RING_SIZE`` and ``SNK_PORT_WIDTH`` with byte 0 not
       strobed.
   * - ``nd_trace_port_out.v`` 111
     - A width code above 4 loaded into the port's width copy.
   * - ``nd_port_monitor.v`` 704, ``nd_trace_funnel.v`` 527-528,
       ``nd_trace_port.v`` 193, ``nd_trace_sink.v`` 438
     - Saturation of the untracked, funnel, held-word and sink word
       counters, which needs a very long run or a counter forced close to
       its limit. The funnel counters' saturation is proven by the
       ``counter`` task instead.

Exclusions
~~~~~~~~~~

Each line of ``dv/coverage_exclusions.txt`` names a file, a line or line
range and the reason. Only code that cannot be reached by design is
excluded.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lines
     - Reason
   * - ``nd_event_unit_crc.v`` 37-58
     - ``crc_matrix`` is a constant function. It is called only for the
       ``CRC_ONE`` and ``CRC_TWO`` localparams, so it runs at elaboration and
       never in simulation.
   * - ``nd_port_regs.v`` 218
     - ``default`` of the filter write decode. ``rb_addr[1:0]`` is always
       zero because ``nd_config_regs`` aligns every access, and every
       aligned offset up to ``ND_REG_FLT_ACTION`` has its own item.

Known issues
------------

Tests that fail on the current design stay in the suite and are listed in
``dv/tests/known_failures.txt``. ``make test`` reports them but does not
fail on them. The list is empty on the current design. These are the open points, each with its reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Hold before placement at the trace buffer macros
     - ``make synth`` gives negative hold slack at both corners (see the
       whole-block and sink rows of the README), from the write data staging
       flops of the sink to the data inputs of both SRAM macros, whose hold
       time is 0.87 ns at the slow corner. The clock is ideal before placement, so
       no RTL change is made, and the layout's hold repair inserts the delay
       (see the sink layout). Every other path of the block meets setup and
       hold at both corners before placement.
   * - Loss give-back at the top level
     - ``loss_sec_flush`` cannot aim a tagged full record at the cycle in
       which secure debug falls. It relies on six falls at random phase
       under saturating traffic with 40 % secure transactions, and the
       funnel bench's ``drop_loss`` covers that cycle. The trace model
       accepts a full or loss record from 8 cycles before to 4 cycles after
       a fall of secure debug that lacks a given-back count, if the records
       after it make the count up. The encoder bench's stand-in for the
       funnel keeps a count on its way back through a debug reset, and no
       encoder test puts a debug reset next to a flush or a give-back.
   * - Reset crossings left with one sampling flop
     - Every flop that a flop outside the debug reset samples, and every
       output that the debug reset clears, changes only just after a
       clock edge, except the APB response, which the specification puts in
       the same reset as the requester (PRESETn). A few paths still start at
       a flop cleared at the fall of a reset and have exactly one sampling
       flop, which can take the old or the new value and is read a cycle
       later: the stop network's merge flops and interrupt status (from the
       event units' triggers and the command flops). Simulation cannot show
       them, because Verilator takes one value for every flop. The sink's
       response flops are not among them, because the memory side takes
       ``snk_rst_n``, so BVALID and BRESP change only just after clock edges.
   * - A debug reset with L = 1 and a late fall (minor)
     - When the input falls within a setup time of edge 0 and rises at edge
       1, units on the pin net load again from edge 3 while the clocked net
       acts only from edge 3. The encoder can then take the sink's sync
       request from before the reset and send one extra sync record, and a
       transaction whose B or last R came in cycle 0 still completes
       tracked at edge 3 (its flag clears at edge 3) and can enter the new
       session's statistics and signature, with a correct latency from the
       old time base. These are findings R30 and R39 of the design review.
       They are not simulated, because the benches do not apply L = 1 with
       a late fall.
   * - A sequenced stop is scoped by RC_PORT_EN (minor)
     - Like every stop, a stop fired by the trigger sequencer reaches only
       the ports that RC_PORT_EN enables. While software has stopped one port
       alone to force a commit, a sequence that completes stops that port
       alone, and because the network already counts as stopped, RC_STOP_SRC,
       RC_STOP_TIME and RC_IRQ_STATUS[1] do not change. DONE, SEQ_DONE_TIME
       and RC_IRQ_STATUS[2] still record the completion (``top/seq_port_alone``).
   * - The sequencer's timer stands still in every network stop (minor)
     - The timeout counts only cycles in which the network is not stopped,
       whatever ports the stop reached, so a stop scoped by RC_PORT_EN and
       the steps taken while stopped freeze it while other ports run on. A
       read 4,000 fabric cycles after a write can then still complete a
       stage with TIMEOUT 1,000 (design review R48). The specification states
       it and asks software not to scope RC_PORT_EN while such a stage is
       current.
   * - Only the sequencer's last stage leaves a record, and a dropped command
       leaves none (minor)
     - An earlier stage that fires its interrupt and then times out leaves
       nothing in SEQ_STATUS (R49). A STEP or CONTINUE that loses to a stop in
       the same merge cycle, now also to a sequenced stop while the network is
       stopped, is dropped with no status bit (R51). Both are stated in the
       specification and not changed.
   * - APB transfers have five wait states
     - A transfer whose setup phase finds the bus free ends with PREADY in
       its sixth access cycle, because the payload is held at the end of the
       setup phase, the request one edge later, and the grant follows. The
       requester shares the debug reset, so its outputs can change at the
       fall, and a payload held at that edge must never be granted.
   * - The memory side of the sink's port must follow the integration rule
     - The block cannot see the memory side's reset. A memory side that is
       reset alone, or that does not take ``snk_rst_n`` (or a reset with its
       timing), can pair the beats of an abandoned burst with a later AW and
       leave the ring invalid until a CLEAR (see the sink's "Resets").
   * - The trace RAM can take an unknown access after power-up
     - The RAM closes on ``dbg_rst_n_clk``, so in the first two cycles
       after power-up, before the clocked resets act, its enables and
       address come from flops that are still unknown. The contents are
       undefined then anyway. The SRAM model of ``make gates`` therefore
       checks the enables from the third clock edge.
   * - Pre-placement timing rests on the flow's buffering
     - The synthesized netlist is timed after ``remove_buffers`` and
       ``repair_design -pre_placement``, which add 367,966 buffers to the
       full block. Unbuffered, the monitor's table index (``b_idx_s2``)
       drives thousands of pins through one net and showed -91.382 ns, and
       the chains of smallest buffers from synthesis cost the funnel over
       five nanoseconds. Wires add no delay before placement.
   * - Instances share one module by an experimental slang option
     - ``make synth`` passes ``--disable-instance-caching=false`` to the
       slang frontend so that the sixteen port slices are one module. The
       option is marked experimental, and no equivalence check of the
       netlist against the RTL has been run. The two-port netlist of
       ``make gates`` is synthesized with the same option, so its two port
       slices share one module, and it passes the top-level tests there.
   * - Gate-level checks use a synthesized netlist, not a routed one
     - ``make gates`` runs on the netlist from the flow's synthesis step at
       the reduced top size of ``syn/units.sh`` (NUM_PORTS = 2,
       NUM_OUTSTANDING = 4, WAHEAD_BEATS = 16), because the top level is not
       laid out. Only initiator ports are in the two-port block, so no
       target-side port is tested on the netlist. The reference model keeps
       its 256-beat early-write buffer, and the four runs never filled the
       16-beat one (at most 6 beats ahead of their AW).
   * - Some checker cover points are reached only in the unit testbenches
     - Every checker also runs in ``tb_top`` and the OpenOCD bench (see
       "Bound checkers"). Some cover points, such as an error response on
       the sink's memory port, need stimulus that only the unit benches
       apply.
   * - Mutant rows whose lines are gone
     - M16, M23, M29, M38, M103 to M114 and M117 name text that is nowhere
       in their files, so they are kept as line-gone and not run (see
       "Results").
   * - Equivalence proofs of mutants are not in ``make mutants``
     - The proofs of M27 (eqy) and of M43, M50, M55, M65 and M84 (sby) run
       with ``python3 dv/mutants/run.py --ids M27 M43 M50 M55 M65 M84 --prove``.
   * - Buffer-mode fairness windows rest on a probe inside the block
     - The buffer holds half a window, so ``fairness_equal`` and
       ``fairness_weights`` place each record by the cycle the sink took its
       header, from a probe bound to the sink's funnel input. The probe log
       is checked against SNK_WORDS, SNK_WRPTR, FN_RECORDS and the buffer
       read back, but it is not a port of the block.
   * - Memory-mode fairness runs at a share of 512
     - At the default share of 25 % a source expects about 33 records per
       window, below the floor of 20 times (weight + 2) that the
       specification states for the target, so ``fairness_mem`` programs a
       share of 512 per 1,024 cycles.
   * - The TAP's 5 Run-Test/Idle cycles rest on a calculation
     - Simulation does not model metastability. The TAP bench
       (``tb_tap``), whose ``+rti=`` argument sets the count, never
       reported busy with 3 cycles and did with 2, which leaves a margin of
       two cycles. Those runs are not lines of ``tap.tests``.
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
       proven. The proofs run with 3-bit open counts.
   * - Funnel proof size and assumptions
     - The funnel is proven with two sources and four-word FIFOs. At the
       product size of 16 words the induction step of the record
       accounting did not finish in 10 minutes, so at that size the
       invariants are only checked in simulation. ``count0`` and
       ``count1`` take 80 to 100 s with bitwuzla, close to the two minutes
       a task may take. The service bound starts again at every register
       write, and the debug reset is applied only at the start.
   * - Early-write buffer corner
     - An AW claiming its early data in the same cycle as a new early beat
       arrives with the buffer full is never reached by the random traffic.
       A 16-beat buffer (``monitor_small``) reaches the full buffer often.
   * - Monitor lost count is 7 bits
     - It fits while the table has 127 entries or fewer, which holds for
       NUM_OUTSTANDING up to 121.
   * - Event unit saturation test
     - It forces internal counters close to saturation, so a rename of those
       signals breaks the test.
   * - The RAM macro branch of ``nd_ram_sp`` is simulated with our own
       model only
     - ``make gates`` runs the sink tests on it with the behavioural model
       in ``dv/gates``, which follows the datasheet's operation table. The
       macro's BIST mode and its clock-to-output time are not simulated.
   * - A VALID raised during a step is not judged as raised
     - ``ap_stop_raises_only_allowed`` in ``nd_shell_formal_props``
       checks every VALID that a stopped shell raises downstream outside a
       step against the "Stopping" table, in the shell bench and in all 16
       shells of the system bench, and it catches the planted faults P01 to
       P04 (see "Planted faults"). The model also checks every new downstream VALID of
       a stop against that table (``valid.log``), up to the first step
       command of the stop, and its self-tests fail a raised AR and a raised
       AW. Still not checked are a VALID raised during a step that is still
       waiting when the step ends, because the step properties count
       handshakes, and steps taken while the observer is unsure of the
       granularity after steps sent back to back. The SymbiYosys ``stop``
       task proves the raise form as well, under its assumption that no
       step is sent while one is pending.
   * - The model's loss-record checks rest on three readings of its own
     - The specification gives the build cycle of a standalone loss record
       but not every delay the logs see it through. ``nd_loss.py`` takes a
       completion to reach the encoder 3 cycles after its handshake, lets
       one word of the previous record be loaded for the sink before it is
       taken and ``fn_free`` lag by up to 2 cycles, and compares FN_LOSS
       with the carried counts only when the logs show the sink ready and
       idle for 64 cycles before the end.
   * - The encoder checker misses completions during a queue flush
     - ``a_loss_idle`` counts the quiet time from the queue's takes and
       drops. Completions presented while a functional reset flushes the
       queue are neither, so there the quiet time it sees can be longer
       than the encoder's, and the check is weaker in those cycles.
   * - Trace port checks that rest on thresholds
     - The system bench's throughput check reads "RAM not empty" only at the
       two ends of each window, and its IDLE check allows 16 cycles after the
       last transfer. Some stream tests check replaced records against a
       run-wide allowance rather than per port, and ``stream_trigger``
       skips the per-source loss bounds. The sink bench checks the timing of
       a CLEAR's port reset with two cycles of tolerance.
   * - Trace port cases not simulated
     - ``trc_clk`` that never starts, and a port reset that falls within a
       setup time of a ``trc_clk`` edge (zero-delay simulation never
       produces the late case, so only the model's acceptance of both
       outcomes is exercised). The FIFO proof does not model metastability.
   * - A debug reset clears SNK_PORT_HELD and SNK_PORT_LOST one edge early
     - They take the port reset, which falls just after edge 1, while the
       other sink registers clear at edge 2. No register access can complete
       in between.
   * - Clock groups of ``trc_clk``
     - OpenSTA drops a ``set_max_delay`` between asynchronous clock groups,
       so ``clk`` and ``trc_clk`` are not declared as groups. Hold is cut
       between them and every crossing of the port is named with its
       exception. A new crossing that is not named would be timed as a
       path of one clock, which is pessimistic but not flagged.
   * - ``nd_fabric_debug.v`` is a little over the 600-line guideline
     - 617 lines of logic, most of them the port lists of its instances.
   * - ``.ci/run`` close to the hour on two cores
     - The target is 60 minutes on two cores, and the two-core run in the
       CI time row of the README left a small margin. The two cores are busy
       throughout, so only less work shortens the run. The largest shares
       are the mutants, the system bench's runs, of which the reference
       model's check is near a third, and its build.
   * - Read-out model tolerances
     - ``nd_ni.py`` accepts an access within one cycle of a stop, continue
       or ``dbg_en`` change as answered or refused, lets ``NI_CHANGE``
       restart up to two cycles late after a debug reset, leaves WAIT open
       in the first cycle of a functional reset, and only counts NEXT_ID
       and NEXT_W links whose target entry the walk never captured. A TAP
       access has no known bus cycle, so TAP reads are compared only inside
       a walk whose ``NI_CHANGE`` reads agree.
   * - Read-out cases the top-level tests leave out
     - No capture is taken while a step runs. No fifth early burst is
       produced at the top level, so EARLY_BEATS is not shown there to leave
       a dropped burst out. The monitor bench's model counts only stored
       early beats, and whether its traffic dropped a burst while a capture
       was compared was not measured. ``sec_dbg_en`` is never changed between a capture and
       its reads at the top level (the regs bench and the ``entry_addr``
       proof cover it). The withheld bits in ``ni_fn_reset`` are compared
       while the bench's masters are in reset too, so ``as_held`` in the
       shell checker and the shell bench carry that rule. Of the captured
       registers only ``NI_INDEX`` is read back after a functional reset
       without a new capture. The read-only ``NI_*`` offsets are never
       written at the top level, and ``ni_interleave`` carries no writes,
       so the W order is checked only where another test's walk finds two
       writes owing data.
   * - Read-out fields not shown
     - The count of untracked commands ahead of an entry, the untracked
       tail of the W order and the early-write bursts' own order are not
       readable. ``NI_CHANGE`` wraps at 2^32 handshake cycles, so two reads
       that far apart may agree although the port moved.
