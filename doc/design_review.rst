Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. A second set of cases (S) was
worked through the plan later, and a third (N) through the additions that
brought the dump feed, the bump-jump and sync units, the channel-event merge
and PPS steering. N13 and N14 were found afterwards in the restart rules and
led to the run tags. Each row gives the failing case, its severity, the fix now
in the specification, and the test or run that covers it. A row whose fix is
not built says so, and the README lists it as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A move at a boundary leaves the integration's end boundary behind, so
       a secondary-code sync or a backward slew gives one-sample dumps or a
       dump over several epochs that breaks the accumulator bound.
     - high
     - The end boundary is always the first code-epoch boundary after the
       phase once any move has applied; a dump never covers more than one
       epoch; shorter dumps are flagged partial (``engine.rst``).
     - ``engine_slew_wrap`` (backward whole-period slews across the
       25-period wrap, a -0.3 chip slew at the 4,092-chip wrap);
       ``meas_epochs`` (a -2.5 chip slew at a measurement epoch)
   * - R2
     - A +0.5 chip jump at a chip boundary needs a chip that has not been
       fetched.
     - high
     - Taps are limited to half a chip; chip n-1's entry is refilled with
       chip n+2 once the prompt passes the middle of chip n; an assertion
       checks that no tap reads an unfilled entry.
     - engine checker assertion ``a_tap_filled``; ``engine_r2_late``,
       ``engine_r2_early`` and ``engine_r2_slow`` (a jump on all eight
       channels of an engine while each crosses a chip on both codes);
       ``r2_top`` (half-chip slews on all 32 channels at one chip crossing,
       with a measurement latch in the same sample)
   * - R3
     - The bump-jump unit acts on the dump integrated before its own jump and
       jumps twice.
     - high
     - Every dump carries the jump count at its first sample, and the unit
       freezes until a dump shows the jump.
     - ``bj_r3`` (the dump integrated before the jump reaches the unit after
       the request and no second request follows); ``bjstat_pullout`` (every
       jump shows in the second dump after its request, one jump per trial);
       ``bj_top_early``, ``bj_top_late`` (top level)
   * - R4
     - A contiguous 4 ms dwell straddles a secondary-code or data transition
       at the same fraction in every dwell, and the search misses the
       accuracy target.
     - high
     - Dwells staggered by 6 ms, odd dwells realigned by N/2, replica summed
       over the resampler's intervals, five-bit snapshot, optional two-code
       search (``acq.rst``).
     - ``acq_map`` (the epoch at mid-dwell under an alternating secondary
       code); ``acq_accuracy`` (the 100-snapshot run at 38 dB-Hz, outside
       ``make test`` because of its run time)
   * - R5
     - Bursts in flight are outside the ring accounting, so an error
       response loses records uncounted, and a ring with records in flight
       can overwrite an unread slot.
     - high
     - Allocation index per ring; fullness and sequence numbers at
       allocation; on an error every record from the failing slot on is
       counted and both indices return to it.
     - ``ring_error`` (top level), ``dma_random`` and ``dma_stall`` (unit)
   * - R6
     - A reset in mid-burst leaves the bus half written.
     - medium
     - ``rst_n`` is the ARESETn of both AXI interfaces, so the attached
       ports are reset with the block; a ring disable finishes its accepted
       bursts first.
     - ``reset_burst`` and ``ring_disable`` (top level), ``dma_reset``
       (unit)
   * - R7
     - A PPS command armed inside the compare latency fires late or never.
     - medium
     - Minimum lead K = 16 cycles from the arming handshake; a shorter lead
       is skipped and flagged; the error is computed from the firing cycle.
     - ``pps_unit`` (leads of K-1, K and K+1 cycles, commands after their
       time); ``pps_steered`` (the same at the top level)
   * - R8
     - The first two twiddle stages fit neither single-port macros nor logic
       as read-only tables.
     - medium
     - RAMs filled by a CORDIC after reset; searches refused until the fill
       is done.
     - ``acq_refuse``
   * - S1
     - The strobe is placed at a fixed count from the reset release, so
       each reset moves the sampling point against the front end's data by
       up to seven cycles.
     - high
     - ``dm_fe`` finds the data's change position from its transitions
       after every reset and samples a programmed number of cycles after it.
     - every top-level test (the front-end model changes its data at a
       phase drawn from the seed); ``fe_unit``
   * - S2
     - The partial dump after a -0.5 chip jump meets the full dump still
       waiting in the channel's only dump slot.
     - high
     - Two dump entries per channel; partial dumps go to the record ring
       without a loop run; moves stay pending at a boundary that ends a
       partial dump.
     - ``engine_r2_early`` (the engine side); ``bj_top_queue`` (a -0.5 chip
       jump with the partial dump queued behind the full one in the loop
       processor, neither lost)
   * - S3
     - After a handoff 70 Hz off, the carrier loop settles 125 Hz off, where
       pilot signs alternate, and secondary-code sync never matches.
     - high
     - The sync unit also tests for the secondary code times an alternating
       sequence and steps the carrier by 125 Hz.
     - ``sync_half`` (unit); ``sync_loop_plus`` and ``sync_loop_minus`` (the
       loop processor and the sync unit in closed loop after +70 Hz and
       -70 Hz handoffs)
   * - S4
     - The 3.8 m/s code-rate step biases a narrow DLL by over 10 ns.
     - medium
     - The loop processor keeps extra fractional bits of the code rate and
       carries the rounding remainder into the next update.
     - ``trk_s4`` (a 0.1 Hz DLL at code rates just above an NCO step)
   * - S5
     - A channel start or capture commanded for a sample already past has no
       defined outcome.
     - medium
     - Minimum leads for starts, captures and measurement starts; a late
       command is refused and flagged.
     - ``start_lead`` (top level), ``acq_refuse`` (late capture)
   * - S6
     - A capture during a search changes the snapshot between the two
       Doppler passes.
     - medium
     - A capture is refused while a search reads the snapshot, and a search
       while a capture runs.
     - ``acq_refuse``
   * - N1
     - A sync slew computed from the old run is sent after a firmware
       restart and moves the new run's code count by whole periods.
     - high
     - ``dm_regs`` discards a held sync slew of a channel that was restarted
       or stopped since the request appeared, or that ``dm_trk`` marks
       stale, and old-run dumps never reach the sync unit (``registers.rst``,
       ``trk.rst``).
     - ``regs_sync_restart``
   * - N2
     - A loop update computed from the old run reaches the engine after the
       START and replaces the commanded rates, with its jump.
     - high
     - A START or STOP marks the channel stale in ``dm_trk`` until its START
       dump; stale dumps are recorded without a loop run or update, and a
       run in service withholds its update (``trk.rst``).
     - ``trk_restart``
   * - N3
     - A carrier step or jump held in ``dm_trk`` survives a restart.
     - medium
     - The stale mark clears the pending jump and step and ignores requests
       for the channel until its START dump.
     - ``trk_restart``
   * - N4
     - A +0.5 chip jump at the sync slew's boundary makes the sync unit's
       check miss the applied slew, so sync restarts its search and reports
       a zero slew.
     - medium
     - The first dump whose slew count changed is the check dump, full or
       partial, and a short JUMPED dump (the half chip after a -0.5 chip
       jump) lowers the expected code count by one (``sync.rst``).
     - ``sync_jump_slew`` (+0.5 and -0.5 chip jumps at the slew's boundary
       on 32 channels)
   * - N5
     - A sync slew sent while a firmware slew is pending replaces it without
       a trace.
     - medium
     - A sync slew waits while the channel's SLEW_PENDING is set or a
       firmware SLEW of the channel was sent in the previous sample.
     - ``regs_sync_restart``
   * - N6
     - PPS and time-mark records lost uncounted when two events meet the
       single holding register.
     - high
     - Two-entry queues per source, round-robin, a loss count and LOST flag
       in the next record; a free-running series waits for queue space
       (``time.rst``).
     - ``pps_unit`` (back-to-back skips, fire then late re-arm, a past
       series flooding while epochs drop); ``epoch_dropped`` (past commands
       five cycles apart, and more meeting a dropped-epoch record);
       ``pps_past`` (series far in the past, and their waiting reports
       dropped by a new command and by a mode change)
   * - N7
     - A START dump that meets both dump entries occupied is dropped, so the
       loops never initialize for the new run.
     - high
     - A START dump always takes an entry and evicts the newest non-START
       one, which is counted as an overrun.
     - ``trk_restart``
   * - N8
     - An armed PPS survives a front-end realign and fires at the old index
       of the new count.
     - medium
     - Firmware realigns only with no PPS command armed (``fe.rst``).
     - none (a firmware rule)
   * - N9
     - The engine's command window is described with the sample bus index,
       which has moved on in its last two cycles.
     - low
     - Every lead is stated from the command's ``cmd_index``, and the engine's
       held copy of the sample index, which equals it in the whole window, is
       described as such (``engine.rst``).
     - engine checker assertion ``a_command_window``; ``engine_cluster``
   * - N10
     - Enabling bump-jumping on a locked channel was described as holding
       its lock off.
     - low
     - Only the gain of code lock waits for the verification (``bj.rst``).
     - ``trk_exact`` (the gate toggled at random)
   * - N11
     - Word 1 of the bump-jump and sync events has different meanings.
     - low
     - Both conventions are stated in the event table (``interface.rst``).
     - ``bj_random``, ``sync_symbols``
   * - N12
     - Stale text on units not built, and a sync loss flag whose fate at a
       restart is not stated.
     - low
     - A restart clears LOST before it queues a record still open, and the
       pending LOSS flag is kept until an accepted symbol record carries it
       (``sync.rst``).
     - ``sync_restart_loss``
   * - N13
     - A START that the engine refuses as late still marks its channel stale,
       so the run that goes on gets no loop update, jump, carrier step or sync
       slew until a later START.
     - high
     - The engine reports each START and STOP that it accepts with a run tag,
       and only that report restarts the channel in ``dm_trk``; ``dm_regs``
       discards a sync slew only while ``trk_stale`` is set (``trk.rst``,
       ``registers.rst``).
     - ``engine_unit`` (every ``run_valid`` pulse and dump tag against the
       model, refused STARTs included); ``regs_sync_restart`` (a sync slew
       held across a START of its channel is sent while the channel is not
       stale); ``chan_late_start`` (a locked channel keeps tracking through a
       refused START)
   * - N14
     - A START dump of an earlier START that reaches ``dm_trk`` after a later
       START or STOP clears the stale bit early, so an update of the old run
       reaches the new one.
     - high
     - Every dump carries the run tag of its run. A dump whose tag is not the
       channel's is stale, and only the START dump of the channel's current
       run clears the stale bit (``trk.rst``).
     - ``trk_restart`` (two restarts, then the first START dump and a full
       dump of its run); ``chan_restarts`` (a STOP and a second START two
       and three samples before the first START's boundary, with 32 channels
       dumping there and the memory held)

Run tags and PPS series review
------------------------------

A later review of the run tags, the refused START and the free-running PPS
series against the requirements found the cases below. P1 to P6 concern the
series rules of ``time.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - START A is accepted (tag 1), then 16 STOPs that each replace the
       pending one take tags 2 to 15, 0 and 1 while A's START dump is still
       integrating. That dump then matches the channel's tag and clears the
       stale bit of a stopped channel.
     - low
     - The engine refuses a START or STOP whose new tag is live: the run tag
       while the channel runs and for 32 cycles after, the tag of a pending
       or waiting START, and the tags of the channel's occupied ``dm_trk``
       entries, which ``dm_trk`` shows on ``trk_slot_tags``. A refused
       command changes nothing and gives event 0x16, CH_STATUS.RUN_REFUSED
       and IRQ_STATUS.RUN_REFUSED (``engine.rst``, ``trk.rst``,
       ``registers.rst``).
     - ``chan_run_tags`` (refusals while the run's own tag is live);
       ``engine_tag_entry``, ``engine_tag_start`` and ``engine_tag_tail``
       (unit); checkers ``a_run_tag_free_entry``, ``a_run_tag_free_run``,
       ``a_run_tag_free_tail``, ``a_run_tag_free_start``, ``a_run_refused``
   * - F2
     - A running channel has a MODE pending after CH_MODE and APPLY, and a
       START with *S0* < *c* + 64 is refused. ``dm_regs`` had made the
       shadow loop fields active at the START write and dropped the pending
       set, so the loop, bump-jump and sync units used the new replica and
       secondary code on dumps of the old mode, and the later
       ``mode_applied`` did nothing.
     - medium
     - ``dm_regs`` acts on a START only at the engine's ``run_valid`` report
       of the channel. The START's loop fields are active from 4 cycles
       after the handshake cycle, and a refused START changes nothing but
       START_LATE, so the pending set applies at the engine's
       ``mode_applied`` (``registers.rst``).
     - ``regs_start_refused`` (refused and accepted STARTs around a pending
       set); ``regs_sync_random``, ``regs_sync_busy`` (every channel's
       active fields against the model each cycle); checker
       ``a_active_source``, ``a_start_report``
   * - F3
     - A SYNCED channel holds 10 symbols in its open record and is stopped
       for good. The STOP dump is stale and not fed, so the symbols are held
       until a START or GPS beat.
     - low
     - Built later. An accepted START or STOP marks the channel, and a close
       beat closes and queues its open record (``sync.rst``, Close beats).
     - ``sync_stop`` (unit)
   * - F4
     - A STOP is pending on a running channel when a START is accepted at
       *c*, and the STOP's boundary comes in samples *c* to *c* + 3, before
       the START takes effect. A MODE written by APPLY in samples *c* + 1 to
       *c* + 3 was cleared with the old run's pending registers at that
       boundary, so the START's run never applied it and
       CH_STATUS.APPLY_PENDING stayed set. A SLEW written there was lost
       the same way.
     - medium
     - The STOP still ends the run at its boundary with the old run's tag,
       and clears the update, the jump and the MODE and SLEW marked older
       than the START. A MODE or SLEW written after the START stays pending
       for the START's run (``engine.rst``).
     - ``engine_late_stop`` (boundary at *c* to *c* + 3, a MODE, a
       slot-change MODE or a SLEW written at *c* + 1 to *c* + 3 over an
       older SLEW or MODE, and the channel status against the model in
       every sample)
   * - P1
     - A series 2^32 edges in the past, at the shortest period, with the
       event port held, fills the skip-report backlog, and the next check
       then waits for the event port, although the text said the port never
       delays the checks. The stated lag needed to reach it was wrong.
     - low
     - Removed with the fix of P2: there is no backlog, and the event port
       never delays the checks or the searches of a series (``time.rst``).
     - ``pps_skip_behind``, ``pps_skip_unit_behind`` (series 2^32 edges
       behind at the shortest period)
   * - P2
     - A series 2^32 edges behind at a 16-sample period writes one skipped
       record per edge, some 4.6e9 records, and floods the event ring for
       every source that shares it.
     - low
     - Late edges step to the next edge as before, and every 16th late
       edge of a run starts a search of 256 cycles (60 shift-and-subtract
       steps) that finds the first edge that can still fire on time. Each
       run of consecutive skipped edges gives one skipped record with the
       time of its first edge and a 64-bit edge count in word 4
       (``time.rst``, Free-running mode and Skip reports).
     - ``pps_skip_behind``, ``pps_past``, ``pps_skip_unit_behind``,
       ``pps_skip_unit_jump``; proof ``time_pps_search`` (make formal)
   * - P3
     - The late rule was given twice, as a signed difference and as bit 66
       of *X* - (*R* + 16), which disagree for *X* - *R* from 2^66 to
       2^66 + 15. A series more than about 2^63 samples behind counts as
       ahead.
     - low
     - One rule, bit 66 of *X* - (*R* + 16) mod 2^67, with both limits
       stated (``time.rst``, Edge pipeline).
     - ``time_pps_any`` (make formal); ``pps_unit`` (commands and a series
       across the wrap)
   * - P4
     - A series re-armed in the cycle of an edge's late decision, or a skip
       report pulsed in the cycle of an arm or mode change: whether that
       edge or report is counted as lost is not stated.
     - low
     - Stated. An arm or mode change in cycle *t* drops the check of an edge
       whose decision would fall in *t*, uncounted, and closes a report that
       is open, which is then written as P6 states. A report whose pulse is
       in *t* is written (``time.rst``, Skip reports).
     - ``pps_skip_unit_rearm``, ``pps_skip_unit_mode`` (from 3 cycles after
       the arm, the late decisions' cycles and the report's pulse included),
       and from 5 and 7 cycles after the arm ``pps_skip_rearm``,
       ``pps_skip_mode``
   * - P5
     - A late decision in the cycle after the last backlog report: whether
       the edge finds the backlog empty and is reported directly, or joins
       the backlog, is not stated.
     - low
     - Replaced by the rules of the single report. A late decision while a
       closed report waits joins it, and one in the cycle in which the report
       is given opens a new report. Both need a bus that jumps
       (``time.rst``, Skip reports).
     - the first case in ``pps_skip_unit_held`` (a late edge after a jump
       of the bus that joins a closed report waiting behind a held port);
       the second is reached by no test (``verification.rst``, Not covered)

Sign-change hypotheses
----------------------

The second transform lane and the FLIP search option (``acq.rst``) were
reviewed against the requirements before they were built. No case was found
that loses or corrupts a result. Rows H9 and H10 are ambiguities of the text.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Measuring the accuracy target with FLIP in place of the existing run
       would replace a failing test with a passing one.
     - medium
     - ``acq_accuracy`` stays without FLIP and ``acq_accuracy_flip`` is
       added with the same seeds, C/N0, span, pass rule and snapshot count;
       the README names the option of each figure.
     - ``acq_accuracy``, ``acq_accuracy_flip`` (make stats)
   * - H2
     - With FLIP a noise cell's frame power is ``max(|y|^2, |z|^2)``, whose
       mean is ``1 + 0.5 sqrt(1 - rho^2)`` times the power without FLIP, rho
       being the correlation of the two lanes' noise at the cell, so the
       mean cell power and the peak to mean ratio change scale. The review
       estimated the factor at 1.16 near tau = 0 to 1.51 at tau = N/2 with
       one dwell, and 1.33 to 1.43 with four staggered dwells. No script or
       test of the project computes or measures these figures, and 1.51
       lies above the expression's limit of 1.5.
     - low
     - Stated in ``acq.rst`` and in the ACQ_SEARCH description.
     - none (a documented property)
   * - H3
     - A refused search record did not say whether FLIP was asked for.
     - low
     - Record bit 14 means that the command requested FLIP, in refused
       search records too.
     - ``acq_refuse`` (a refused search with FLIP)
   * - H4
     - The flags of a refused capture record were not all stated.
     - low
     - Bits 11, 12 and 14 are zero in a refused capture record.
     - ``acq_refuse``
   * - H5
     - The acquisition record summary in ``interface.rst`` listed the word 0
       flags in bits 9 to 13 only.
     - low
     - FLIP in bit 14 is listed there.
     - none (text)
   * - H6
     - Each lane had its own twiddle RAMs, filled with the same writes and
       read at the same address in every cycle.
     - low
     - The lanes share one pair of twiddle RAMs and the octant logic, with
       one twiddle register per lane for the fan-out.
     - ``acq_spectrum`` (lane 0's code frames against the model),
       ``acq_map`` (odd bins read set 1, which lane 1's forward frames make)
   * - H7
     - The snapshot was said to be released when the first inverse frame
       starts, but the last forward frame still reads it for two more
       cycles.
     - low
     - The snapshot is released in the cycle after its last read, cycle
       N + 1 of the last forward frame's slot, and the checker asserts that
       point.
     - ``acq_refuse`` (a capture while the snapshot is read and one after
       its release), checker ``snapshot_release_point``
   * - H8
     - The RAM table gave the second butterflies' delay lines as 64 bits
       wide, although they keep 17-bit sums.
     - low
     - First butterflies 64 bits, second butterflies 68 bits.
     - none (text)
   * - H9
     - The stagger was said to spoil at most half of the dwells; with the
       epoch at 0.25 of the even dwells it is at 0.75 of the odd ones, and
       every dwell with a sign change loses half its amplitude.
     - low
     - The claim is replaced by the amplitude ``|1 - 2x|`` and the remark
       that FLIP recovers these dwells.
     - none (text)
   * - H10
     - The folded profile's word layout was not stated.
     - low
     - One cell per word in bits [39:0], the upper half zero.
     - ``acq_map`` (1,023-chip code, folded)

Run close and late STOP review
------------------------------

Two rules were reviewed against the requirements and the specification after
they changed: a MODE or SLEW written after a START survives a pending STOP
whose boundary comes before the START takes effect (``engine.rst``, STOP),
and an accepted START or STOP closes the channel's open symbol record within
``CLOSE_LEAD`` cycles of the run pulse (``sync.rst``). The S numbers go on
from the first set. S9 and S13 to S15 are gaps of the text that the tests
need settled.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S7
     - 32 synced E1 channels each hold 9 to 15 symbols in their open
       records, and firmware writes a STOP to every channel back to back. A
       register write takes three cycles, so the pulses come 3 cycles apart,
       the last 93 cycles after the first, and every close is due by cycle
       157. A close reads state words 0, 2, 3, 4 and 5 (record polarity,
       first index, both symbol words, count and number) and writes word 5
       back. The 32 closes need 192 cycles of the single state port, more
       than the 158 there are with no beat at all. With partial-dump beats
       16 cycles apart the port is free 4 cycles in 16, so already the fourth
       close of a burst misses the bound. The storage section gives the close
       no port cycles and no queue slot. At 6 port cycles a close and 4 free
       cycles in 16, 32 marks take 768 cycles, so a close can come after the
       new run's START beat, which is 480 cycles after its pulse at the
       earliest.
     - medium
     - Close beats are served one at a time, lowest channel first, while
       ``feed_hold`` stops the reads of ``dm_trk``. The bound is 30 + 16 *m*
       cycles, with *m* the closes served first, which meets ``CLOSE_LEAD``
       only for *m* of 2 or less. The bound is stated in ``sync.rst`` and
       listed in the README.
     - ``sync_stop_burst`` (unit)
   * - S8
     - ``dm_sync`` has no input for the run pulse. Its port table lists no
       ``run_valid`` or ``run_channel``, and the design's run start
       connection goes from the engines to ``dm_trk`` only. ``trk.rst`` also
       lets a beat of the old run reach the feed in the pulse's own cycle
       (read in cycle *r*, feed in *r* + 3, pulse in *r* + 3 is not stale),
       so whether that beat counts as taken before the pulse depends on a
       timing the text does not give.
     - medium
     - ``run_valid`` and ``run_channel`` are inputs of ``dm_sync``, driven
       as for ``dm_trk``, and ``feed_hold`` is an output. A beat in the
       cycle of the pulse is one of the old run's.
     - ``sync_stop`` (unit)
   * - S9
     - A channel's check dump has just made it synced, so its record is
       empty. Its next full dump is taken before a STOP and fed in the
       pulse's cycle, and its beat adds the first symbol of a new record.
       At the pulse the channel has no open record, so by "a pulse of a
       channel that has no open record does nothing" that symbol stays held
       in a stopped channel.
     - low
     - A mark is dropped for an empty record only in a cycle with no beat in
       the pipeline, after the open bit of the last beat is written, so the
       symbol of that beat is closed by the close beat.
     - ``sync_stop`` (unit)
   * - S10
     - The queue is full when a synced channel is restarted, so the close at
       the START's pulse is dropped and sets LOST. The START beat comes at
       least 480 cycles later, finds no open record and clears LOST, so LOST
       no longer shows the loss of the closing record as the queue section
       says. Where every START has its run pulse, the START beat no longer
       closes a record. ``sync_restart_loss`` restarts its channels with no
       run pulse, so there the START beat still closes the open record, but
       the test does not count how many of those records carry LOSS.
     - low
     - Not changed. The START beat still clears LOST, so the loss of a
       record closed for that START shows as LOSS on the channel's next
       accepted symbol record and in the drop count, not in LOST. Stated in
       ``sync.rst``.
     - ``sync_stop_full`` (unit)
   * - S11
     - A channel runs a 4,092-chip code. A START into a 1,023-chip slot is
       written in sample *c*, a SLEW of +3,000 chips in *c* + 1, and a
       pending STOP ends the run at *c* + 2. The SLEW is now kept for the
       new run, but the text does not say with which *L* and *S* a slew is
       normalized after its commit. With those in force it gives *r* =
       3,000 and *q* = 0, and in the new run *C* + 3,000 needs more than the
       one carry of the digit add, so *C* leaves 0 to 1,022. The model, which
       adds the move to Phi modulo the new run's *M*, expects *r* = 954 and
       *qK* = 2. The same SLEW held by a START without a late STOP has the
       gap too.
     - medium
     - The START text now states that a SLEW that arrives after a START
       that is pending or waiting for its *S0* is normalized with *L* and
       *S* of that START's pilot slot. The engine already does so, because
       its slew divider takes the code of the pending or waiting START for a
       SLEW that is not marked older, so the RTL is unchanged. The swap set
       of such a slew is formed once the run has begun, with the run's *L*,
       which is the START's.
     - ``engine_cmd_order`` (the case above with and without the late STOP,
       a START and a backward SLEW of 3,000 to 5,046 chips in one sample,
       and a SLEW of about two periods into a 4,092-chip code written while
       the START is pending or waiting)
   * - S12
     - Rows F1 and F3 above, and the README lines they cite, still say that
       a late STOP clears a MODE or SLEW written after the START and that a
       STOP leaves the record open until a START or GPS beat.
     - low
     - F1, F3 and the README's known issues were updated with the new
       rules.
     - none (text)
   * - S13
     - The queue has one free place. Channel A's pulse comes in cycle *p* and
       a beat of channel B queues a symbol record in *p* + 20. The close may
       take its place anywhere up to *p* + 64, so either record can be the
       one dropped, and their order on ``m_rec`` is either way. The
       reference model takes each beat with the inputs of its cycle and
       cannot choose, while the sync tests compare every record in order.
     - medium
     - The close beat's cycles are stated (``sync.rst``, Close beats), and
       the unit bench's model takes the run pulses as inputs. The order of a
       close against another channel's record at a full queue is stated as
       not fixed.
     - ``sync_stop_full`` (unit)
   * - S14
     - A MODE pending from before a START in sample *c* is marked older. An
       APPLY in *c* + 1 sends a MODE that replaces it, and a pending STOP
       ends the run in *c* + 2. Whether the replacing MODE keeps the mark of
       the one it replaced is not stated. If it does, it is cleared, no
       ``mode_applied`` comes, and APPLY_PENDING stays set while
       ``dm_regs`` holds its pending set. The same holds for a SLEW, and for
       a MODE that arrives in sample *c* before the START and is still
       staged when the START arrives.
     - low
     - The START text now states that commands take their order from their
       arrival, also within one sample, and that a MODE or SLEW that
       replaces a marked one after the START arrived is not marked. The
       engine stages the commands of a sample in arrival order and gives a
       replacing MODE or SLEW the mark of its own arrival, so the RTL is
       unchanged.
     - ``engine_cmd_order`` (a MODE and a SLEW that replace marked ones
       before a late STOP, a MODE before a START in one sample, a MODE, a
       START and a MODE in one sample, and a STOP before or after a START
       in one sample)
   * - S15
     - START A in sample 0 with *S0* = 64, STOP P in sample 60 and START B
       in sample 62. P is older than B and due in sample 64, the first
       sample of A's run. Whether B replaced the waiting A, whether A's run
       begins for samples 64 and 65, and whether P ends it at 64 are not
       stated. The late STOP text calls for a dump at 64, but no dump is
       taken at the first sample of a run. The latch records' running bit,
       ``ch_state`` and a ``mode_applied`` for a MODE written after A differ
       between the readings.
     - low
     - The START text now states that a START replaces a START that is
       pending or waiting for its *S0*, so A never begins and P is only
       cleared. The engine ends the wait of A when B commits, so the RTL is
       unchanged.
     - ``engine_cmd_order`` (the case above, and B written in the sample
       before A's *S0* and in that sample, with the channel status compared
       in every sample)

Interference mitigation review
------------------------------

The mitigation unit (``ifm.rst``, ``ifm_notch.rst``), the two timelines of
``interface.rst`` and the mitigation registers were reviewed against the
requirements by working cases through the text, while their first RTL was
being written. The
stage count, the cycle plan of a section (two multipliers, one 16 x 16
product per stage, recursions that close from cycles 4 and 5 and from cycles
6 and 7 of the sample before, which the retimed plan of ``ifm_notch.rst``
later moved to cycles 5 and 6 and cycles 7 and 8), the CORDIC range and accuracy, the widths of
the powers and the angle step, and the rounding of the gain stage were
recomputed and hold. Rows I1 to I5 are the faults of the plan that the
specification sets out to fix. The fixes of I2 and I4 held in the cases
worked. At the time of the review I1 was fixed in ``interface.rst`` but not
yet in ``time.rst`` (I6), and the fixes of I3 and I5 left the cases of I7, I9
and I10. The Fix column gives what was changed afterwards. The notch figures
in I8 and I9 come from a short calculation of the section arithmetic of
``ifm_notch.rst`` with the recommended settings, tones in Gaussian noise at
the bus and no blanking. It is not a script of the project and was not
compared with the RTL or the reference model. The figures of I17 come from
a similar calculation on a copy of the reference model's section arithmetic
with the warm-up added, not a script of the project either.

Rows I19 to I24 come from a later review of the RTL of ``dm_ifm`` and of the
front-end AGC in ``dm_fe``, after release 1.0. I23 and I24 are weaknesses
that are kept without a change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - ``dm_ifm`` delays every sample by 1,032 samples. A command whose index
       came from ``dm_fe``'s bus would name a sample 1,032 samples ahead of
       the one the engines see, and the engines' reports would not agree
       with the capture time of the PPS and the time marks.
     - high
     - Two timelines. Command indices and leads, TIME_NOW, run reports,
       epochs, the latch, the acquisition capture and every record's sample
       index use the bus timeline. Only the PPS compare, its lead and the
       time-mark stamp use the capture timeline (``interface.rst``, Sample
       time).
     - ``ifm_top_slew_sync`` (make stats: a firmware SLEW in the sample
       before the first examination of a channel's sync request, in that
       sample and in the sample after it, every dump and slew against the
       model); ``ifm_top_pps_leads`` (PPS leads of K - 1,
       K and K + 1 from the capture timeline); the whole top-level suite with
       the latency in the model
   * - I2
     - A blanked sample enters a notch as zero, so the section gives minus
       its prediction and writes the tone back into the gap at full
       amplitude.
     - high
     - On a blanked sample each filter takes its own prediction as input and
       gives zero, and the adaptation, averages and detection are held
       (``ifm_notch.rst``, Sample arithmetic).
     - ``ifm_gaps`` (blanked gaps under a tone, bus and section state against
       the model); ``ifm_fig_combined`` (make stats)
   * - I3
     - The blanker decides at the blank stage, over 1,000 samples after
       ``dm_fe`` has put the same samples into its AGC count and DC
       estimate, so pulses still drive the AGC and the DC estimate.
     - medium
     - The input stage raises ``fe_exclude`` for a sample inside a window
       already open when it is taken, and ``dm_fe`` leaves that sample out
       of the AGC count and the DC update. The hot sample and its
       pre-window stay counted (``ifm.rst``, Input stage and exclusion).
     - ``fe_unit``, ``fe_carry`` (exclusion in the AGC count and DC update
       against the unit model); ``ifm_thresholds``, ``ifm_random``
       (``fe_exclude`` against the model); ``agc_dc``, ``ifm_top_active``
       (top level); ``ifm_fig_pulse_*`` (AGC word within one step)
   * - I4
     - A tone whose ratio sits at SET, or an overload that changes state at
       every AGC window, gives one event record per transition and floods
       ring 3.
     - medium
     - At most one event of each kind per section per measurement epoch.
       Later transitions are counted in the kind's next record, and every
       transition is counted in the front-end record (``ifm.rst``, Events).
     - ``ifm_top_record`` (a flapping DETECT and an overload, at most one
       event of a kind and section per epoch, the transition counts,
       IRQ_STATUS.IFM); ``ifm_thresholds``
   * - I5
     - With both sections on the same input, both converge on the same tone
       of two, and the other tone is never removed.
     - high
     - Section 2 always takes section 1's output (``ifm.rst``, Section
       interface).
     - ``ifm_tones`` (two tones starting together and apart, every mode);
       ``ifm_fig_two_tones_10db``, ``ifm_fig_two_tones_20_0db``
   * - I6
     - ``time.rst`` of this specification still gives ``dm_time`` one sample
       bus, "from ``dm_fe``", and takes both the epochs and the PPS
       positions from it. It has no ``epoch_index``, ``epoch_armed`` or
       ``latch_epoch`` output for ``dm_ifm`` and writes no front-end record.
       Read as written, ``latch_now`` comes in capture sample *E*, which the
       engines see as bus sample *E* - 1,032, so every channel is latched
       18.3 us before the epoch index that its record carries, and the
       latch checker's index assertion fails. Fed from ``dm_ifm`` instead,
       the PPS fires 8,256 cycles after its commanded time and every
       time-mark stamp is 1,032 samples late. The timeline of word 1 of a
       PPS skipped record (``sample_index`` in the cycle of the pulse) is
       not stated either.
     - high
     - ``time.rst`` gives the PPS compare, its lead and the time-mark stamp
       the capture bus (``fe_sample_*``) and every other part of ``dm_time``
       the sample bus, with ``epoch_index``, ``epoch_armed`` and
       ``latch_epoch`` for ``dm_ifm`` (Measurement epochs, PPS steering).
     - ``ifm_top_pps_leads``; ``pps_steered``, ``pps_free``,
       ``pps_time_mark``, ``meas_epochs`` against the model with both
       timelines
   * - I7
     - ``ifm.rst`` does not say whether an excluded sample fills the AGC
       window of ``dm_fe``. Take the reading in which a window holds 2^*W*
       samples that were not excluded. BLANK_MODE 1, THRESHOLD 512, POST
       16, and a CW tone of amplitude 28 at J/N +20 dB, so *p(n)* is about
       600 to 1,000 in every sample. Every sample is hot, *e* never returns
       to 0, and every sample from the second on is excluded, so no AGC
       window closes. Overload is decided only when a window closes, so it
       never starts. Every bus sample is blanked to zero while the tone
       lasts, the sections never see the tone, the front-end gain is frozen
       and *B* has no bound. BLANK_MODE 2 gives the same, because the mean
       leaves out hot and excluded samples and never rises to the tone. So
       does a pulse train whose hot samples are at most POST apart (1 us
       pulses at 10 % duty are 562 samples apart, with POST 600). In the
       other reading a window with a fraction *f* excluded counts (1 - *f*)
       of its large components, and the AGC raises the gain while the
       blanker is busy.
     - high
     - Every AGC window spans exactly 2^W samples. An excluded sample fills
       the window and can close it but adds nothing to the count (``fe.rst``,
       AGC; ``ifm.rst``, Input stage and exclusion), so a tone hot in every
       sample closes windows and overload starts after one window.
     - ``fe_unit``, ``fe_carry``; ``ifm_fig_tone_20db_*``,
       ``ifm_fig_drift_20db`` (a +20 dB tone through ``dm_fe`` and
       ``dm_ifm``: detected within 0.17 ms, not blanked)
   * - I8
     - Two tones at J/N 0 dB each, anywhere in the band. Section 1's input
       power is 3 *N*, and its acquisition filter removes at most one tone,
       so its output power is at least 2.07 *N* and rho is at most 1.6 dB,
       below the recommended SET of 2.0 dB (170). Section 1 never detects.
       In the calculation (-20 and +3 MHz, three seeds, 70,000 samples each)
       section 2 went to the same tone and did not detect either, so
       automatic mode inserted nothing and both tones stayed on the bus. The
       targets ask for detection within 1 ms and 30 dB of suppression for
       two tones at J/N 0 to +20 dB.
     - high
     - Recommended and reset SET 80 and CLEAR 40 (``ifm_notch.rst``,
       Recommended settings), with a detection warm-up after every start
       (I17).
     - ``ifm_fig_two_tones_*``, ``ifm_fig_tone_0db_*`` (make test)
   * - I9
     - Two tones start together, for example at +5 MHz (J/N +10 dB) and -12
       MHz (+6 dB). Both sections start from the same angle with the same
       settings, and section 1's narrow notch does not remove its tone
       while the zero still moves with the acquisition step, so section 2
       sees the same tone and detects it too (409 samples after the onset,
       against 194 for section 1). Section 1 then removes that tone, and
       section 2 holds DETECT on an empty notch, because in tracking it
       adapts only on its narrow filter, until HOLD x 1,024 + 1 samples
       below CLEAR. It found the second tone 59,355 samples (1.06 ms) after
       the onset. Four of five two-tone cases in the calculation did this,
       at 1.05 to 1.10 ms, and the fifth found its second tone in 80 us.
     - medium
     - None yet. Section 2 can hold DETECT on section 1's tone for its clear
       hold after two tones start together, so the second tone can be found
       later than 1 ms, which misses the detection target for two tones.
     - ``ifm_fig_two_tones_10_6db`` (this case), ``_20_3db``, ``_0_0db``,
       ``_14_14db``, ``_10db`` and ``_20_0db``, each tone counted as found
       only by a section whose zero is on it; five of the six find their
       second tone after 1.145 to 3.101 ms (known issues)
   * - I10
     - With excluded samples outside the 2^*W* of a window, as in I7, *B* is
       compared with the samples that were not excluded while not
       overloaded, and with the whole window while overloaded, where nothing
       is excluded. BLANK_MODE 1, PRE 0, POST 99, *W* = 10, SET 128 (50 %),
       CLEAR 110 (43 %), and one hot sample every 250 samples, so 40 % of
       the samples are blanked. Not overloaded, 151 of every 250 samples are
       counted, a window spans about 1,695 samples with *B* about 678, and
       678 x 256 > 128 x 1,024, so overload starts (it does for any SET up
       to 169). Overloaded, *B* is about 410, and 410 x 256 < 110 x 1,024,
       so overload ends after HOLD windows and starts again one window
       later. Blanking turns on and off every few windows for as long as
       the train lasts, at a duty below SET.
     - medium
     - As I7. The would-be-blanked count B is taken over 2^W samples in both
       states (``ifm.rst``, Overload).
     - ``ifm_thresholds``, ``ifm_random`` (overload against the model);
       ``ifm_fig_pulse_20us_10pct_*``
   * - I11
     - Automatic mode inserts section 1 when only section 2 detects, and
       section 1's output has no notch on section 2's tone. Tones A and B,
       with section 1 on A and section 2 on B (source 2). A ends, and about
       1 ms later *d1* falls, so the source becomes 1 and B reaches the bus
       without a notch until section 1 has acquired and detected B. Where
       section 2 detects a tone that section 1 does not (a ratio below SET
       in section 1, as in I8), the source stays 1 and that tone is never
       removed.
     - low
     - In automatic mode the source is section 2 whenever section 2 detects,
       section 1 when only section 1 does (``ifm.rst``, Source selection).
     - ``ifm_modes``, ``ifm_tones``, ``ifm_random``, ``ifm_restart``
   * - I12
     - The blank stage reads *h(n* + *P)* with *P* = PRE of sample *n*.
       PRE goes from 0 to 100 at an apply with first sample *E*. Sample
       *E* - 1 reads *h(E* - 1) and sample *E* reads *h(E* + 100), so the
       hot flags of samples *E* to *E* + 99 are never read. A 1 us pulse in
       *E* + 20 to *E* + 75 opens no window and reaches the bus at full
       power, although ``dm_fe`` has excluded the samples after it.
     - low
     - Stated (``ifm.rst``, Blanking): raising PRE at an apply leaves the hot
       flags of the samples between the old and the new window unread, so
       firmware raises PRE with the blanker off.
     - ``ifm_pre_raise`` (the unread flags with the blanker on, and the rule)
   * - I13
     - Both latch banks are full at epoch *k*, so the epoch is dropped with
       its front-end record. Nothing says that ``latch_epoch`` skips a
       dropped epoch, so the counts restart at *E(k)*, and the blanked,
       saturated, inserted and transition counts of the interval before it
       appear in no record. The plan asks for a front-end record that waits
       rather than drops.
     - low
     - Stated (``ifm.rst``, Front-end record; ``time.rst``): a dropped epoch
       loses its front-end record with its channel records, the counts
       restart there, and the next record carries EPOCH_DROPPED.
     - ``epoch_dropped`` (top level, with the record off);
       ``epoch_dropped_record`` (RECORD set: no record of the dropped epoch,
       EPOCH_DROPPED in exactly one record, and the next front-end record
       counting from the dropped epoch, against the model)
   * - I14
     - The Coefficient section gives *X0* as the CORDIC gain of 16
       iterations times 2^18. That product is 431,688. *X0* = 159,188 is
       2^18 divided by the gain (159,187.7), which is the value that gives
       a coefficient of magnitude 1.
     - low
     - Text corrected (``ifm_notch.rst``, Coefficient).
     - text only
   * - I15
     - The correlator bound in ``ifm.rst`` and ``engine.rst`` gives a sum of
       262,143 products of 7,936 as at most 2,080,367,424. The product is
       2,080,366,848. The bound still holds.
     - low
     - Text corrected to 2,080,366,848 (``ifm.rst``, ``engine.rst``,
       ``design.rst``). The checker's bound stays at 2,080,367,424, which
       still holds.
     - text only
   * - I16
     - ``ifm.rst`` places word *w* of the front-end record at ``rec_words``
       [64 *w* - 129 : 64 *w* - 192]. For word 2 that is bits -1 to -64,
       and word 7 lands on bits 319 to 256, so words 2 to 7 do not fill the
       384-bit port. A reference model and ``dm_time`` that read the
       formula as written place every field one word off. Bits
       [64 *w* - 65 : 64 *w* - 128] fit the port.
     - low
     - Text corrected (``ifm.rst``, Front-end record).
     - ``ifm_full``, ``ifm_random`` (record fields against the model)
   * - I17
     - *Pin* and *Pout* start from 0 after a reset, a realign or a restart,
       and the ratio of the two short averages reaches SET on noise alone in
       the first twenty or so samples. DETECT rises, a tone event is raised,
       and in automatic mode the section is inserted for at least the clear
       hold (about 1 ms). At the recommended settings, with noise of 2.5
       input steps rms per component, 39 of 400 starts raised DETECT, with
       ratios up to 163 units against SET 80.
     - medium
     - DETECT cannot rise during a warm-up of 2^(AVG+2) unblanked samples
       after a start (``ifm_notch.rst``, Warm-up). The same calculation
       with the warm-up gave no detection on noise in 400 starts, a largest
       ratio of -15 units after the warm-up, and detection of a tone at J/N
       0 dB within 0.44 ms of its onset, an onset at the start included.
     - the checker's ``a_warm_detect`` in every mitigation test, and
       ``ifm_realign`` (events on, realigns and resets) once the model has
       the warm-up
   * - I18
     - E1 at 45 dB-Hz, a +15 dB CW tone at 1.023 MHz from 1 ms and 10 us
       pulses at 5 % duty and +30 dB, 110 ms, with BLANK_MODE 2. The tone
       raises the running mean of *p* to about 100, so the relative
       threshold (MULT 120, about 750) lies above 512, the largest *p* of a
       4-bit sample. No pulse sample is hot from 0.06 ms after the onset,
       and the scene loses 11.26 dB against 1.58 dB for the tone and
       0.37 dB for the pulses alone, 9.31 dB above the sum against 1 dB.
     - medium
     - The recommended blanker mode is BLANK_MODE 1 with THRESHOLD 384
       (``ifm.rst``, Recommended blanker settings). The blanker comes before
       the notch, so a relative threshold follows the tone, while the AGC
       holds tone and noise at its target and clipped pulse samples still
       reach about 512. The same scene then loses 2.28 dB against 1.57 dB
       and 0.26 dB, 0.44 dB above the sum, and every other mitigation
       figure is met.
     - ``ifm_fig_combined`` (make stats)
   * - I19
     - IFM_GAIN_TARGET 0x3FFFFF and IFM_GAIN_HYST 1, gain mode automatic.
       The upper bound TARGET + HYST is 2^22, which the 23-bit signed bound
       of ``dm_ifm_gain`` reads as -2^22. Every closed window's count lies
       above it, so the gain steps down at every window to 1 instead of
       rising. Any TARGET + HYST of 2^22 or more does the same.
     - low
     - The bounds are 24-bit signed values, and the comparison is exact
       (``ifm.rst``, Digital gain).
     - ``ifm_gain_bounds``
   * - I20
     - A set is taken at a step in the same cycle as a realign. The realign
       ends the flight and loads every stage copy from ``cfg_in``, which
       still holds the old set in that cycle, while ``cfg_in`` takes the new
       set. With nothing in flight, every stage then runs on the old
       settings until the next apply, while ``cfg_in`` and the input stage
       use the new ones.
     - medium
     - A realign in the cycle of a take loads every stage copy from the set
       being taken (``ifm.rst``, Settings, apply rule).
     - ``ifm_realign_take``; the checker's ``a_copies_settled`` (every stage
       copy equals ``cfg_in`` while no set is in flight) and
       ``c_realign_take`` in every test that binds it
   * - I21
     - A section holds DETECT with HOLD 255 (*H* = 261,120), and its clear
       count has reached 100,000 when an apply lowers HOLD to 16 (*H* =
       16,384). The earlier rule "when *c* = *H*" no longer matches, and
       the 18-bit count runs to 2^18 - 1, wraps to 0 and counts up to 16,384
       again, so DETECT falls 178,529 samples (3.2 ms) after the apply. The
       delay can reach about 262,000 samples.
     - low
     - The run ends when *c* >= *H*, so DETECT falls on the next unblanked
       sample below CLEAR after HOLD is lowered under the count
       (``ifm_notch.rst``, Sample arithmetic, step 7).
     - ``ifm_hold_lowered``
   * - I22
     - FE_AGC_TARGET 0x3FFFFF and FE_AGC_HYST 1 in ``dm_fe``. As in I19, the
       upper bound of 2^22 wraps negative in the AGC's 23-bit signed bound,
       so the AGC steps the gain word down at every window to
       ``fe_agc_gain_min``. This is also the case in release 1.0.
     - low
     - The bounds are 24-bit signed values, and the comparison is exact
       (``fe.rst``, AGC).
     - ``fe_agc_bounds``
   * - I23
     - The CORDIC of a notch section runs two iterations in one cycle
       (``dm_ifm_notch.v``, ``half_*`` and ``full_*``). The path chains two
       20-bit add or subtract steps on *x* and *y*, each behind a variable
       shift, with the 24-bit angle add of the first iteration choosing the
       direction of the second. The worst setup slack of the layout build
       at the slow corner was +160.8 ps before the fixes of I19 to I22 and
       +118.2 ps after them (``make pnr``), so little margin is left for a
       change of library, corner or floorplan.
     - low
     - None. The path meets timing. One iteration per cycle would need 16
       cycles per coefficient against the period of eight, so a split needs
       a second CORDIC or a new cycle plan (``ifm_notch.rst``, Outputs and
       timing).
     - ``make pnr`` (timing only)
   * - I24
     - The delay line of ``dm_ifm_line`` holds 1,025 stages of 15 bits, about
       15,000 flops, and every one of them is clocked at each step. A RAM of
       1,024 words of 13 bits, written and read once per sample, with the
       valid and hot flags left in flops for the pre-window tap, would cost
       less area and power.
     - low
     - None. The line is built of flops (``ifm.rst``, Stages and latency).
       Its area and power were not measured on their own.
     - not applicable (area and power)

PPS skip and run-tag review
---------------------------

The skip report and catch-up search of a free-running PPS series
(``time.rst``, Free-running mode and Skip reports) and the refusal of a
START or STOP whose run tag is live (``engine.rst``, Run tags) were reviewed
against the requirements by working cases through the text. The search was
checked against its bounds. The quotient of *D* - 1 by *P'* is below 2^60,
so 60 steps are enough, *H* is the earliest time that is not late against
*R* + 256, a series resumes within 376 cycles of its first late edge, and
edges are at least 128 positions apart after a fire. No fault was found
there. For the run tags, the cases worked were 16 STOPs behind a running
START (F1), STARTs that replace a waiting START, a STOP whose boundary comes
before a START takes effect, a command in the two cycles after a ``dm_trk``
entry is read, a START that waits for a distant *S0*, and sync slews and
loop updates around an accepted and a refused START. None delivered a dump,
update, jump, slew or feed of an old run to a new one, so this section has
no F row.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P6
     - A series is armed a million periods in the past. Its first late
       decision opens a report, and steps and a search follow. Firmware
       writes PPS_TIME_HI again 100 cycles later, during the steps. The arm
       drops the open report as one lost PPS record, so ``pps_skipped``
       never pulses. PPS_STATUS.SKIPPED and IRQ_STATUS.PPS_SKIPPED stay
       clear, and the time and count of the skipped edges appear nowhere.
       The only trace is LOST in the next PPS record, which can come a
       whole period later. A record lost to a full queue still sets the
       status (``interface.rst``, PPS and time mark), and every skipped
       edge is to be counted once.
     - low
     - The command closes an open report two cycles later with the edges
       decided late before it, and the report is given as any closed report,
       with PPS_STATUS.SKIPPED and IRQ_STATUS.PPS_SKIPPED. A replaced
       series' report that still waits is given at once at the new series'
       first late decision, and is lost only if the PPS queue is then full
       (``time.rst``, Skip reports; ``interface.rst``).
     - ``pps_skip_unit_rearm``, ``pps_skip_unit_mode`` (edge 0 and the count
       of the closed report at every drop offset, no edge fired);
       ``pps_unit`` (a closed report behind a held port, and a replaced
       series' waiting report given into a queue with room and into a full
       one); ``pps_skip_rearm``, ``pps_skip_mode``, ``pps_past`` (the report
       written with SKIPPED and PPS_SKIPPED at the top level)
