Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. A second set of cases was worked
through the plan later. Each row gives the failing case, its severity, the
fix now in the specification, and the test or run that covers it. A test
named as not written yet is part of the test plan and does not exist in the
suite.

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
       channels of an engine while each crosses a chip on both codes); the
       32-channel top-level case is not written yet
   * - R3
     - The bump-jump unit acts on the dump integrated before its own jump and
       jumps twice.
     - high
     - Every dump carries the jump count at its first sample, and the unit
       freezes until a dump shows the jump.
     - not written yet (the bump-jump unit is not built)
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
     - ``reset_burst`` (top level), ``dma_reset`` (unit)
   * - R7
     - A PPS command armed inside the compare latency fires late or never.
     - medium
     - Minimum lead K = 16 cycles from the arming handshake; a shorter lead
       is skipped and flagged; the error is computed from the firing cycle.
     - not written yet (the PPS unit is not built)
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
     - ``engine_r2_early`` (the engine side); the loop-processor side with a
       -0.5 chip jump is not written yet
   * - S3
     - After a handoff 70 Hz off, the carrier loop settles 125 Hz off, where
       pilot signs alternate, and secondary-code sync never matches.
     - high
     - The sync unit also tests for the secondary code times an alternating
       sequence and steps the carrier by 125 Hz.
     - not written yet (the sync unit is not built)
   * - S4
     - The 3.8 m/s code-rate step biases a narrow DLL by over 10 ns.
     - medium
     - The loop processor keeps extra fractional bits of the code rate and
       carries the rounding remainder into the next update.
     - not written yet: a 0.1 Hz DLL at a rate just above an LSB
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
