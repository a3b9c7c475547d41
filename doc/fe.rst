Front end (dm_fe)
=================

``dm_fe`` registers the 4-bit I and Q inputs every cycle, finds the cycle in
which the front end changes them, and takes one sample every eight cycles a
programmed number of cycles after that change. Each sample has its DC
estimate removed and is shown with its 64-bit index on the unit's own bus,
the capture bus, which feeds the interference mitigation unit ``dm_ifm``
(``ifm.rst``). ``dm_ifm`` drives the sample bus that the rest of the block
uses, *L* = 1,032 samples later, and the capture bus itself is also read by
the PPS and time-mark logic of ``dm_time`` (``interface.rst``, "Sample
time"). The same samples drive the AGC, which steps the 6-bit gain word sent
back to the front end. ``dm_ifm`` can leave a sample out of the AGC and the
DC estimate while a pulse is being blanked. Three modules make up the unit:
``dm_fe`` (input register, alignment, capture, bus and time base),
``dm_fe_dc`` (one estimator per component) and ``dm_fe_agc``.

Conventions
-----------

Edge *e* is a rising edge of ``clk`` and cycle *e* is the clock period that
follows it. A register loaded at edge *e* shows its new value in cycle *e*,
and an input is sampled at edge *e* with the value it has in cycle *e* - 1.
Inputs are two's complement. ``floor`` rounds toward minus infinity, and
``x >>> k`` is ``floor(x / 2^k)``.

Edges are numbered from the start of an alignment. After a reset, edge 0 is
the first edge at which ``rst_n`` is sampled high. After a realign, edge 0 is
the edge that follows the one at which ``fe_realign`` is sampled high. *v(e)*
is the value of ``{fe_i, fe_q}`` that the input register takes at edge *e*.

Alignment
---------

The unit compares *v(k)* with *v(k* - 1) for *k* = 1 to 2,048 and counts a
transition at position *k* mod 8 whenever any of the eight bits differ. The
change position *T* is the position with the largest count, the lowest
position on a tie, and 0 when no transition is seen. The counts are final
after edge 2,049, the decision takes edges 2,050 to 2,057, and at edge 2,058
the unit reads ``fe_phase`` and sets the capture position

   *C* = (*T* + ``fe_phase``) mod 8.

``fe_aligned`` rises in cycle 2,058, ``fe_aligned_event`` is high for that
one cycle, and ``fe_change_position`` shows *T* from that cycle on. A front
end that changes its outputs only at edges *k* with *k* mod 8 = *P* gives
*T* = *P*, provided it changes them at least once in the 2,048 cycles.

Sample *n* (*n* = 0, 1, ...) is *v(m(n))*, taken at the capture edges

   *m(n)* = *m(0)* + 8 *n*, where *m(0)* = 2,056 + *C* for *C* >= 2 and
   *m(0)* = 2,064 + *C* for *C* < 2.

So *m(0)* is the first edge at or after edge 2,058 whose position is *C*.
``fe_phase`` takes values 1 to 7 and is read only at edge 2,058, so a later
write takes effect at the next alignment. A phase of 0 places the capture on
the change itself and must not be used.

Capture bus
-----------

The bus of ``dm_fe`` is registered and shown two cycles after the capture
edge. Its signals are named ``sample_*`` and ``slot`` at the unit's ports and
``fe_sample_*`` and ``fe_slot`` in ``dm_top``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Cycles
     - Value
   * - ``sample_valid``
     - 1
     - *m(n)* + 2
     - 1 for one cycle per sample, 0 otherwise
   * - ``slot``
     - 3
     - *m(n)* + 2 + *s*
     - *s*, for *s* = 0 to 7
   * - ``sample_index``
     - 64
     - *m(n)* + 2 to *m(n)* + 9
     - *n*
   * - ``sample_i``, ``sample_q``
     - 6 each
     - *m(n)* + 2 to *m(n)* + 9
     - *y(n)* of each component, signed, one fractional bit (DC removal below)

The bus therefore has a fixed latency of two cycles from the capture edge,
and slot *s* of sample *n* is cycle *m(n)* + 2 + *s*. Units that use the bus
must start on ``sample_valid``. From reset or a realign until the first
sample, ``sample_valid`` is 0 and ``slot`` and ``sample_index`` are 0.
``sample_i`` and ``sample_q`` hold their last values outside the samples and
mean nothing there. Commands take their index from the sample bus of
``dm_ifm``, which stays at index 0 for a further *L* samples.

``sample_index`` is the 64-bit time base. ``dm_ifm`` passes each sample's own
index on to the sample bus, so both buses count the same time. It counts samples from 0 at the
first sample after each alignment, so a realign restarts time, and it is
updated in two 32-bit halves between samples, so the whole value is stable
for the eight cycles of a sample.

DC removal
----------

Each component has its own estimator with the same configuration. For sample
*n* let *x(n)* be the 4-bit input component (-8 to 7) and *A(n)* the
estimate before the sample, a 30-bit signed value. *A(n)* / 2^24 estimates
the DC level in output steps (half an input step), so it has 24 fractional
bits on the output scale. With *E*, *F* and *S* the values of
``fe_dc_enable``, ``fe_dc_freeze`` and ``fe_dc_shift`` sampled at edge
*m(n)* + 1:

   *R(n)* = (*A(n)* + 2^23) >>> 24

   *y(n)* = 2 *x(n)* - *R(n)* when *E* = 1, and 2 *x(n)* when *E* = 0

   *k* = min(*S*, 24)

   *A(n+1)* = *A(n)* + ((2^25 *x(n)* - *A(n)*) >>> *k*) when *E* = 1 and
   *F* = 0, *A(n)* when *E* = 1 and *F* = 1, and 0 when *E* = 0.

*R(n)* is the estimate rounded to the output step, halves rounded up.
*A(n+1)* lies between *A(n)* and 2^25 *x(n)*, so *A* is always in -2^28 to
14 x 2^24, *R(n)* is in -16 to 14, and *y(n)* is in -30 to 30. The 6-bit
output therefore holds *y(n)* exactly and never saturates. A shift of
*k* gives a time constant of about 2^*k* samples (2^16 samples, 1.17 ms, at
the reset value).

*A(n+1)* = *A(n)* as well when sample *n* is excluded (Exclusion below).

*A* is 0 after reset and is kept across a realign. With ``fe_dc_enable`` low
the estimate is held at 0, so enabling it starts from 0. ``fe_dc_freeze``
holds the estimate and keeps subtracting it. ``fe_dc_i`` and ``fe_dc_q`` show
*R(n+1)* from cycle *m(n)* + 5 on (0 after reset).

AGC
---

The AGC counts, over a window of 2^*W* samples, the components whose
magnitude reaches a threshold, and at the end of each window steps the gain
word by at most one. All fields below except ``fe_agc_manual`` and
``fe_agc_manual_gain`` are sampled at edge *m(n)* + 1 for sample *n*.

* *W* = min(max(``fe_agc_window``, 4), 20), so a window is 16 to 1,048,576
  samples.
* Sample *n* contributes *b(n)* = [\|*x(n)*\| >= *H*] for I plus the same for
  Q, where *x(n)* is the 4-bit input before DC removal, \|-8\| = 8, and *H* is
  ``fe_agc_threshold``. A threshold of 0 counts every component and one above
  8 counts none.
* With *s* the number of samples already in the window, sample *n* closes it
  when *s* >= 2^*W* - 1. The count of a closed window is the running sum plus
  *b(n)*, and the next window starts empty with the next sample. Lowering
  *W* below the samples already counted closes the window with the next
  sample.
* When sample *n* closes a window with count *N*, ``fe_agc_count`` shows
  *N* and ``fe_agc_window_event`` is high in cycle *m(n)* + 2. With *G* the
  target and *D* the hysteresis of sample *n*, the step is +1 if *N* < *G* -
  *D*, -1 if *N* > *G* + *D*, and 0 otherwise. The bounds are exact signed
  integers, so *G* + *D* can reach 2^23 - 2 and *G* - *D* can be negative.
* Unless ``fe_agc_freeze`` of sample *n* is set, the gain word in cycle
  *m(n)* + 4 becomes min(max(*g* + step, ``fe_agc_gain_min``),
  ``fe_agc_gain_max``), with the limits of sample *n* and *g* the word
  before. A step of 0 still applies the limits. If the minimum exceeds the
  maximum, the result is the maximum.
* While ``fe_agc_manual`` is high, the gain word in each cycle is the value
  of ``fe_agc_manual_gain`` in the cycle before, and window steps are
  ignored. Windows are still counted and reported. When manual mode ends,
  the AGC steps from the manual value.

An excluded sample is one of the samples *s* like any other and can close
the window, but it contributes *b(n)* = 0. Every window therefore spans
exactly 2^*W* samples (unless *W* changes while it is open), so a pulse
train or a tone that keeps samples excluded still closes windows, and
``dm_ifm`` decides overload on a fixed number of samples.

A larger gain word means more gain, so too many large components step the
word down. ``fe_agc_gain`` is 32 after reset. A realign restarts the window
with an empty count and keeps the gain word, ``fe_agc_count``, and any step
already due.

Exclusion
---------

``fe_exclude`` comes from ``dm_ifm``, which raises it for a sample that falls
in a blanking window already open when the sample is taken (``ifm.rst``,
"Input stage and exclusion"). ``dm_fe`` samples it at edge *m(n)* + 2, with
its value in cycle *m(n)* + 1, the cycle before sample *n* is shown on the
capture bus. When it is 1, sample *n* is excluded:

* the DC estimators hold *A(n+1)* = *A(n)*, while *y(n)* is still formed
  with *R(n)* and shown as usual,
* the sample fills its AGC window and can close it, but adds nothing to the
  count, as stated above.

Everything else about the sample is unchanged. With ``fe_exclude`` held at 0
the unit behaves exactly as without the input. A hot sample itself and the
samples before it are taken by ``dm_fe`` before ``dm_ifm`` decides, so they
are never excluded.

Realign
-------

A ``fe_realign`` pulse restarts the alignment at once. ``sample_valid``,
``slot`` and ``sample_index`` return to 0, ``fe_aligned`` falls, and the
alignment runs again from edge 0 as after reset. A sample whose bus cycle
(*m(n)* + 2) would be at or after the edge that samples the pulse is
discarded: it is not shown, counted by the AGC or used by the DC estimator.
Estimator updates and gain steps of samples already shown complete as
usual. ``fe_change_position`` keeps the old value until the new alignment
ends. Because the sample index restarts, firmware realigns only while no
channel, measurement epoch or capture is running and no PPS command is armed
(PPS_MODE off or time-mark capture). An armed PPS time keeps its old meaning
and would fire at that index of the new count.

Reset
-----

``rst_n`` is synchronous. Control state, the estimates, the AGC count and the
gain word take the values above. The input register and the captured sample
are not reset, and the first alignment ignores the comparisons at edges 0
and 1, so an undriven input during reset does not reach the counts.

Registers
---------

``dm_regs`` holds the fields below and drives them as levels. Each status
value is a level unless marked as a pulse.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Reset
     - Meaning
   * - ``fe_phase``
     - 3
     - 4
     - capture position after the change position, 1 to 7, read at the end
       of an alignment
   * - ``fe_realign``
     - 1
     - pulse
     - restart the alignment
   * - ``fe_dc_enable``
     - 1
     - 1
     - DC removal on
   * - ``fe_dc_freeze``
     - 1
     - 0
     - hold the DC estimates
   * - ``fe_dc_shift``
     - 5
     - 16
     - estimator shift *k*; values above 24 act as 24
   * - ``fe_agc_window``
     - 5
     - 12
     - log2 of the window in samples, 4 to 20 (clamped)
   * - ``fe_agc_threshold``
     - 4
     - 6
     - magnitude counted as large
   * - ``fe_agc_target``
     - 22
     - 256
     - target count of large components per window
   * - ``fe_agc_hysteresis``
     - 22
     - 32
     - half width of the dead band around the target
   * - ``fe_agc_gain_min``
     - 6
     - 0
     - lowest automatic gain word
   * - ``fe_agc_gain_max``
     - 6
     - 63
     - highest automatic gain word
   * - ``fe_agc_freeze``
     - 1
     - 0
     - hold the gain word, windows still counted
   * - ``fe_agc_manual``
     - 1
     - 0
     - gain word from ``fe_agc_manual_gain``
   * - ``fe_agc_manual_gain``
     - 6
     - 32
     - manual gain word
   * - ``fe_aligned``
     - 1
     - 0
     - status: alignment done, samples flowing
   * - ``fe_change_position``
     - 3
     - 0
     - status: change position *T* of the last alignment
   * - ``fe_agc_count``
     - 22
     - 0
     - status: count of the last closed window
   * - ``fe_agc_gain``
     - 6
     - 32
     - status and output: gain word
   * - ``fe_dc_i``, ``fe_dc_q``
     - 6 each
     - 0
     - status: rounded doubled DC estimates *R*, signed, one fractional bit
   * - ``fe_aligned_event``
     - 1
     - pulse
     - an alignment ended
   * - ``fe_agc_window_event``
     - 1
     - pulse
     - an AGC window closed

The reset values suit a front end whose noise spans about 2.5 input steps
rms: a component reaches 6 in about 3% of samples, and 256 of the 8,192
components of a 4,096-sample window is 3.1%.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``fe_i``, ``fe_q``
     - in
     - 4 each
     - front-end samples, two's complement
   * - ``fe_agc_gain``
     - out
     - 6
     - gain word, registered
   * - ``sample_valid``, ``slot``, ``sample_index``, ``sample_i``,
       ``sample_q``
     - out
     - 1, 3, 64, 6, 6
     - capture bus, registered
   * - ``fe_exclude``
     - in
     - 1
     - leave the sample out of the DC update and the AGC count, from
       ``dm_ifm``
   * - configuration and status
     - in, out
     -
     - the fields of the register table above

Verification
------------

``dv/unit/fe/tb_fe.sv`` compares every output in every cycle with a cycle
model of this specification (``dv/unit/fe/fe_unit_model.c``): random change
positions, input values, DC offsets and configuration changes, realigns at
random times and one at the last edge of an alignment, constant input, a tie
between two positions, gain steps against the lower limit, and an upward
step from word 63 clamped to a lower maximum. In two of the three random
runs ``fe_exclude`` is high in a quarter of the cycles, drawn at random, and
the model leaves the excluded samples out of the DC update and the AGC
count while they still fill the window. The run fails if fewer than 300
samples were excluded. A run with ``+carry`` presets
the time base near 2^32 to check the carry into its upper half and leaves out
the bound checker, whose index assertion the preset breaks.
``dv/checkers/dm_fe_checker.sv`` asserts the strobe spacing, the slot
sequence, the held sample and index, the output range and the timing of gain
steps, and it covers an AGC window closed by an excluded sample.
