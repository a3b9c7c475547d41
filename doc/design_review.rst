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
     - not written yet: slews of +/-0.5 chip and a backward slew at the
       4,092-chip wrap and at the 25-period wrap, against the model
   * - R2
     - A +0.5 chip jump at a chip boundary needs a chip that has not been
       fetched.
     - high
     - Taps are limited to half a chip; chip n-1's entry is refilled with
       chip n+2 once the prompt passes the middle of chip n; an assertion
       checks that no tap reads an unfilled entry.
     - engine checker assertion; not written yet: a +0.5 chip move on all 32
       channels while every channel crosses a chip on both codes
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
     - not written yet: the 100-snapshot accuracy run at 38 dB-Hz and a
       capture with the epoch at mid-dwell under an alternating secondary
       code
   * - R5
     - Bursts in flight are outside the ring accounting, so an error
       response loses records uncounted, and a ring with records in flight
       can overwrite an unread slot.
     - high
     - Allocation index per ring; fullness and sequence numbers at
       allocation; on an error every record from the failing slot on is
       counted and both indices return to it.
     - not written yet: an error response on the first of eight outstanding
       bursts; a ring that fills with two records in flight
   * - R6
     - A reset in mid-burst leaves the bus half written.
     - medium
     - ``rst_n`` is the ARESETn of both AXI interfaces, so the attached
       ports are reset with the block; a ring disable finishes its accepted
       bursts first.
     - not written yet: reset in mid-burst with the bus models reset, then an
       access in the first cycle after reset; a ring disable in mid-burst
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
     - not written yet: a search command during the fill
   * - S1
     - The strobe is placed at a fixed count from the reset release, so
       each reset moves the sampling point against the front end's data by
       up to seven cycles.
     - high
     - ``dm_fe`` finds the data's change position from its transitions
       after every reset and samples a programmed number of cycles after it.
     - not written yet: the front-end model changes its data at a random
       phase in every top-level test
   * - S2
     - The partial dump after a -0.5 chip jump meets the full dump still
       waiting in the channel's only dump slot.
     - high
     - Two dump entries per channel; partial dumps go to the record ring
       without a loop run; moves stay pending at a boundary that ends a
       partial dump.
     - not written yet: a -0.5 chip jump followed by the loop run of the
       full dump, against the model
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
     - not written yet: a start and a capture with leads of 63 and 64
       samples
   * - S6
     - A capture during a search changes the snapshot between the two
       Doppler passes.
     - medium
     - A capture is refused while a search reads the snapshot, and a search
       while a capture runs.
     - not written yet: a capture command during a search
