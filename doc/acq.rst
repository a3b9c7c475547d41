dm_acq acquisition engine
=========================

dm_acq searches the front-end signal for one satellite at a time over code
delay and Doppler. A capture command resamples the 56.25 Msps sample stream to
4.096 Msps with a boxcar fractional resampler and stores up to ``DWELLS``
dwells of ``FFT_POINTS`` samples in the snapshot RAM. A search command then
correlates the snapshot with the spectrum of a code held in code memory, by
FFT, over a grid of Doppler bins, accumulates the correlation power over the
dwells, keeps for every delay the largest power over Doppler, and reports the
peak, the second peak and the mean cell power in an acquisition record.

Two radix-2\ :sup:`2` single-path delay-feedback FFT lanes, each of one
sample per cycle, run in lockstep and do every transform of a search, forward
and inverse, with frames back to back. Each dwell is transformed once with two
prerotations half a bin apart, one in each lane, so the Doppler grid has
half-bin steps although the bin rotation moves whole bins.

A data or secondary-code sign change at the code epoch inside a dwell cancels
the circular correlation at the true frequency and splits its power to both
sides. A search with the FLIP option therefore also correlates every dwell
under the hypothesis of a sign change at the epoch, in the second lane, and
keeps for every delay the larger of the two powers before the noncoherent sum.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``FFT_POINTS`` (N)
     - 16384
     - 4096
     - transform length and dwell length in resampled samples
   * - ``DWELLS``
     - 4
     - 1
     - dwells held in the snapshot

Only these two values of ``FFT_POINTS`` are supported. The resampled rate is
4.096 Msps in both builds, so a dwell is 4 ms at 16,384 points and 1 ms at
4,096 points. The bin spacing is 4.096 MHz / N (250 Hz and 1 kHz) and the
Doppler step of a search is half of it (125 Hz and 500 Hz). At 4,096 points a
4,092-chip code is correlated over its first 1,023 chips only, because the
replica covers one dwell, so the layout build acquires 1,023-chip codes
properly and 4,092-chip codes only with the loss of a partial correlation.

Conventions
-----------

All numbers are two's complement unless marked unsigned. ``>>`` on a signed
value is an arithmetic shift (floor). "Round half away" means
``(v + 2^(k-1)) >> k`` for ``v >= 0`` and ``(v + 2^(k-1) - 1) >> k`` for
``v < 0``. "Round half up" means ``(v + 2^(k-1)) >> k``. "Clip" limits a
16-bit result to [-32767, 32767], so that negation never overflows. No other
operation rounds.

Capture
-------

Resampler
~~~~~~~~~

The resampler advances a 32-bit phase by ``RATE = 312,749,975`` per input
sample, which is 2^32 x 4.096 / 56.25 rounded up. Input sample *j* of a dwell
(*j* = 0 at the dwell's first sample) belongs to output sample
``n = floor(j * RATE / 2^32)``. Each output is the sum of its 13 or 14 inputs,
separately for I and Q, and the phase restarts at zero at the start of every
dwell. With this rate a dwell of N outputs uses exactly 225,000 input samples
at 16,384 points and 56,250 at 4,096 points, so the replica of the code
spectrum (below) is exactly periodic over a dwell. The output rate is 4.096
Msps x (1 + 2.1e-9).

The sum S of a component (at most 14 inputs of [-32, 31]) is requantized to
six bits as ``round half away (S / 4)`` clipped to [-31, 31]. At the AGC's
reset setting the input noise is about 2.5 input steps rms, which is 5 units
of the sample bus, so S has a deviation near 18.5 and the snapshot one near
4.6, and the clip lies beyond 6 sigma. The snapshot word is 12 bits, I in
[11:6] and Q in [5:0].

Dwells
~~~~~~

A capture command carries a start index and a dwell count from 1 to
``DWELLS``. Dwell *j* starts at the first sample whose index is at least
``start + 337,500 j`` (6 ms per dwell), which in normal operation is exactly
that sample. Its N outputs are written to snapshot address ``j N + n``. The
capture ends when the last dwell's last output is written, and the snapshot is
then valid with that many dwells. The start compare is a 64-bit subtraction
split over two cycles, and it is made once per sample.

The stagger puts the code epoch at fraction *x* of the even dwells and at
*x* + 0.5 (mod 1) of the odd ones. A sign change of the secondary code or the
data at the epoch leaves a dwell the correlation amplitude ``|1 - 2x|`` of
its fraction, so the stagger only keeps the two parities from being at their
worst together. It does not bound the number of spoiled dwells: with
*x* = 0.25 every dwell that holds a sign change loses half its amplitude,
whatever its parity. FLIP recovers these dwells. At 16,384 points the code
delay in an odd dwell is N/2 samples less than in the even dwells, and the
noncoherent accumulation takes it out by address.

Search
------

A search uses code slot A, and slot B as well when the two-code flag is set,
with the replica (BOC(1,1) or BPSK), the Doppler centre and the FLIP flag of
the command and the half span S and dwell count of the global settings. ``D``
below is the number of dwells used,
``min(max(acq_dwells, 1), dwells in the snapshot)``, and ``C`` the number of
codes (1 or 2).

The two transform lanes are called lane 0 and lane 1. They take their frames
in the same slots and their outputs leave in the same cycles.

Code spectrum
~~~~~~~~~~~~~

The codes are read from code memory, 128 words for a 4,092-chip code or 32
for a 1,023-chip code, into a local buffer per code. Slot *s* below 100 has
word base 128 *s* and slot *s* from 100 to 131 has word base
12,800 + 32 (*s* - 100). Chip *c* is bit ``c mod 32`` of word ``c >> 5``, and
a bit of 0 is chip +1.

The replica at the input rate is defined for input sample *j* of a dwell by
the half-chip count ``h = floor(341 j / 9375)`` (2 x 1.023 / 56.25 half chips
per sample, exactly). Its chip is ``floor(h / 2) mod L`` for a code of L
chips, and its value is the chip sign, multiplied by ``(-1)^(h mod 2)`` for
BOC(1,1) (the sine-phased subcarrier, positive in the first half chip). The
replica sample ``r(n)`` is the sum of the input-rate replica over the inputs
of output *n*, with the same interval rule as the resampler, so it lies in
[-14, 14] and has the same filtering as the signal. At 16,384 points a
1,023-chip code repeats four times in a dwell.

The hardware produces one replica sample per cycle. It follows the interval
start phase and the half-chip remainder ``341 j mod 9375`` from one output to
the next, finds how many of the output's inputs fall before the next half-chip
boundary as ``ceil((9375 - remainder) / 341)`` by a constant multiply, and
forms ``r(n)`` from the two half-chip values. At most one half-chip boundary
falls inside an output.

The code frame feeds ``256 r(n)`` to lane 0, with a zero imaginary part.
Lane 1 gets the replica turned by half a bin over the dwell,
``r(n) exp(-j pi n / N)``. Its cosine c and sine s are those of the
prerotation rule below at the rate F, whose ten phase bits are
``u = n >> (log2 N - 9)`` (0 to 511), and its input is
``round half away (r c / 8)`` and ``round half away (-r s / 8)``. Both
outputs are conjugated and stored in the code spectrum RAM of the code (A or
B), lane 0's as ``G(f)`` in bits [31:0] and lane 1's as ``H(f)`` in bits
[63:32].

Bins
~~~~

The Doppler grid is ``centre + m F`` for m = -S .. S, where F is half the bin
spacing (125 Hz at 16,384 points). The centre is a signed rate in 2^-32 cycle
per resampled sample, and F is 2^(31 - log2 N) in the same unit (2^17 at
16,384 points). With S = 48 the grid is +/-6 kHz in 97 steps.

Every dwell is transformed with two prerotations, ``centre`` (spectrum set 0)
and ``centre + F`` (set 1). A bin of parity p (0 for even m, 1 for odd m)
takes its normal correlation from set p rotated by ``k = (m - p) / 2`` whole
bins, and its sign-change hypothesis from set 1 - p rotated by
``k' = (m + p) / 2`` whole bins. Both then stand for the rate
``centre + m F``, the hypothesis with the extra half bin that it needs.

The bins are processed in two groups, called passes: pass 0 holds the even m
in ascending order and pass 1 the odd m in ascending order. Pass 1 is empty
when S is 0.

Forward transforms
~~~~~~~~~~~~~~~~~~

After the code frames, every dwell used gets one forward frame. The snapshot
sample (I, Q) of dwell *d* at position *n* is rotated by two prerotation
oscillators, for lane 0 and lane 1, whose 32-bit phases are ``n R_0 mod 2^32``
and ``n R_1 mod 2^32`` with ``R_0 = centre`` and
``R_1 = centre + F mod 2^32``. Both restart at every dwell. The top ten phase
bits *u* select the angle ``theta = 2 pi (u + 0.5) / 1024`` from a quarter-wave
table ``T[i] = round(2047 sin((i + 0.5) pi / 512))``, *i* = 0 .. 255.
With quadrant ``q = u[9:8]`` and ``i = u[7:0]`` the cosine and sine are:

.. list-table::
   :header-rows: 1

   * - q
     - cosine
     - sine
   * - 0
     - T[255 - i]
     - T[i]
   * - 1
     - -T[i]
     - T[255 - i]
   * - 2
     - -T[255 - i]
     - -T[i]
   * - 3
     - T[i]
     - -T[255 - i]

The transform input is ``round half away ((I c + Q s) / 4)`` and
``round half away ((Q c - I s) / 4)``, which fit 16 bits without clipping. The
outputs of lane 0 and lane 1 are stored in natural frequency order in the
spectrum RAMs of dwell *d* in set 0 and set 1.

Inverse transforms
~~~~~~~~~~~~~~~~~~

For each bin, in pass order, and within a bin for code A then code B, and
within a code for dwell 0 to D - 1, one inverse frame is made in each lane.
Lane 0 reads the set p spectrum X of the dwell from bin ``(f + k) mod N`` for
f = 0 .. N - 1 and multiplies it by ``G(f)``. Lane 1 reads the set 1 - p
spectrum from bin ``(f + k') mod N`` and multiplies it by ``H(f)``. Each
product of a dwell spectrum value X with a code spectrum value Y is formed
as:

* ``re = X_re Y_re - X_im Y_im`` and ``im = X_re Y_im + X_im Y_re`` (33 bits),
* each rounded half up by 2^15 and clipped.

The product is conjugated and transformed forward, which is the inverse
transform apart from a final conjugation and a gain. The final conjugation is
left out because only the power is used. Apart from rounding, lane 0's output
is ``y(tau) = conj(sum_n x(n + tau) r(n)) / (128 sqrt(N))``, the circular
correlation of the prerotated snapshot x (in its 16-bit units) with the
replica r, where ``tau`` is the delay of the code's first chip in the dwell.
Lane 1's output is, apart from rounding and the steps of the rotation table,

    ``z(tau) = exp(j pi tau / N) conj(sum_{n < N - tau} x(n + tau) r(n) - sum_{n >= N - tau} x(n + tau - N) r(n)) / (128 sqrt(N))``,

which is the same correlation with the snapshot samples before the epoch at
``tau`` taken with the opposite sign. Turning both the snapshot and the
replica by ``exp(-j pi n / N)`` reverses the sign of exactly the terms in
which the circular correlation wraps around the dwell, and these are the
samples before the epoch. This is the exact correlation for a sign change at
that epoch when the dwell holds one code period (a 4,092-chip code at 16,384
points, a 1,023-chip code at 4,096 points). When a 1,023-chip code repeats
four times in a dwell, it covers a sign change at the epoch at ``tau`` only.

In the inverse frames of a search without FLIP, lane 1 is fed zeros and its
output is not used.

With FLIP the power of a noise cell in one frame is ``max(|y|^2, |z|^2)``
instead of ``|y|^2``. For two complex Gaussian outputs of equal variance
whose correlation coefficient has magnitude rho, its mean is
``1 + 0.5 sqrt(1 - rho^2)`` times the mean without FLIP, so between 1 and 1.5
times depending on the delay and the bin. The mean cell power and the ratio
of a peak to the mean are therefore on a different scale with FLIP, and a
detection threshold set on one does not carry over to the other.

Noncoherent map and delay profile
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The power of a lane's output is ``(y_re^2 + y_im^2) >> 3`` (unsigned, at most
2^28). The power of a frame at each position is lane 0's, or, with FLIP, the
larger of lane 0's and lane 1's. The noncoherent map holds one 32-bit cell per
delay. The first frame of a bin writes the power and the following frames of
the bin add to it. At 16,384 points the power of an odd dwell at delay ``tau``
goes to cell ``(tau + N/2) mod N``. The sum of at most eight frames cannot
overflow 32 bits.

The last frame of a bin updates the delay profile instead of writing the map.
The profile holds for each delay a 32-bit value and the signed m of the bin
that set it. A cell takes the new value and m when the value is strictly
greater than the stored one, and always in the first bin of pass 0. Bins are
processed in pass 0 in ascending m, then in pass 1 in ascending m, so a tie
keeps the earlier bin in that order.

For a 1,023-chip code at 16,384 points the profile is folded to 4,096 delays.
Cell c takes the largest of the bin's values at delays c, c + 4,096, c + 8,192
and c + 12,288 before the compare. A folded profile holds one cell per word,
in bits [39:0], and leaves bits [79:40] zero. At 4,096 points a 1,023-chip code needs no
fold, and the profile has N cells in every other case.

Peak search
-----------

After the last bin, two sweeps read the whole profile (L cells, L = N or
4,096 when folded):

#. The peak is the cell with the largest value, the lowest delay on a tie. The
   same sweep sums all cells, and the mean cell power is
   ``floor(sum / L)``.
#. The second peak is the largest cell whose circular distance to the peak
   delay, ``min((d - d_peak) mod L, (d_peak - d) mod L)``, is more than 4
   samples (one chip), again the lowest delay on a tie.

Peak values are in the profile's units: the sum over the search's D C frames
of ``floor(|y|^2 / 8)``, or with FLIP of the larger of ``floor(|y|^2 / 8)`` and
``floor(|z|^2 / 8)``, with y and z as given above. The mean is in the same
units.

Transform
---------

Each lane is a radix-2\ :sup:`2` single-path delay-feedback pipeline of
``log4 N`` stage pairs (7 at 16,384 points, 6 at 4,096). Stage pair *s* (from
0) works on spans of ``N_s = N / 4^s`` samples. It has a butterfly with a
delay line of N_s / 2, a multiplication by -j of the last quarter of the span,
a butterfly with a delay line of N_s / 4, and, except in the last pair, a
twiddle multiplier that applies ``exp(-j 2 pi e / N_s)`` with
``e = n3 (k1 + 2 k2)``, where ``k1`` and ``k2`` are the top two bits of the
position in the span and ``n3`` the rest. The input is in natural order, and
the output at position q is bin ``bitreverse(q)`` (log2 N bits). The
transform is a forward DFT scaled by ``1 / sqrt(N)``. The inverse direction
conjugates the input.

Every datapath value is a 16-bit complex number. The first butterfly of a pair
clips its sum and difference to 16 bits, and the second halves them. The
second butterfly keeps 17-bit sums in its delay line and rounds half to even
on the way out, because rounding half up in the feedback loop biases the low
bins by several LSB. The twiddles are 16-bit values. The RAM stages hold the
CORDIC's values below, and the constant tables ``round(32767 cos)`` and
``round(32767 sin)``. A twiddle product is rounded half up by 2^15 and
clipped.

Twiddles are stored for the first octant only (N_s / 8 entries of cosine and
sine) and the other octants are found by symmetry, with the angle pi/4 as the
constant 23,170. The first two stage pairs read RAMs of N / 8 and N / 32
entries (2,048 and 512 at 16,384 points). The two lanes read the same
address in every cycle, so they share one pair of RAMs and the octant logic,
and each lane has its own copy of the twiddle register after the octant step. A CORDIC of 18 iterations fills the RAMs after
every reset, one entry each 20 cycles, and then raises ``twiddle_ready``
(see Status). The smaller stages use constant tables of 128, 32, 8 and 2 entries, which
``syn/gen_twiddle.py`` writes into ``rtl/dm_acq_twiddle_rom.v``. The same
script writes the prerotation table ``rtl/dm_acq_sine_rom.v``.

Entry a of the RAM of a stage pair of span N_s holds the angle
``2 pi a / N_s``, and the second RAM holds every fourth entry of the first.
The CORDIC starts with x = 159,183, y = 0 and ``z = a 2^24 / N_s`` (in 2^-24
turn). Step k, for k = 0 to 17, sets x to ``x - (y >> k)``, y to
``y + (x >> k)`` and z to ``z - A_k`` when z is not negative, and uses the
opposite signs otherwise. The cosine and sine are ``(x + 4) >> 3`` and
``(y + 4) >> 3``, limited to [0, 32767]. A_k is atan(2^-k) in 2^-24 turn:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - A_k
     - 2097152
     - 1238021
     - 654136
     - 332050
     - 166669
     - 83416
     - 41718
     - 20860
     - 10430
   * - k
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
   * - A_k
     - 5215
     - 2608
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20

Many of the CORDIC's entries differ from the rounded values by one LSB in the
cosine or the sine, and none by more, so the two kinds of stage may differ by
one LSB at the same angle.

A delay line of 256 samples or more is a single-port RAM two samples wide that
writes a pair in one cycle and reads a pair in the next, with ``N_s / 2 - 1``
words. A word is 64 bits in a first butterfly and 68 bits in a second one,
whose delay line keeps 17-bit sums. Shorter lines are flops. The latency of the transform from the input
of a frame's first sample to the output of its first sample is
``LAT = N + 12 log4(N) - 8`` cycles (16,460 at 16,384 points). The lanes
run only while a search is busy. In between, their delay lines and twiddle
RAMs are not accessed and hold their contents, which no later frame uses.

Fixed-point summary
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Rule
   * - boxcar sum S
     - 10
     - sum of 13 or 14 six-bit inputs
   * - snapshot I, Q
     - 6
     - round half away (S / 4), clipped to +/-31
   * - prerotation cosine, sine
     - 12
     - quarter-wave table of 2047 sin
   * - forward input, snapshot
     - 16
     - round half away of the 18-bit rotation / 4
   * - forward input, code, lane 0
     - 16
     - 256 r(n), r in [-14, 14]
   * - forward input, code, lane 1
     - 16
     - round half away (r c / 8), round half away (-r s / 8)
   * - transform data
     - 16
     - first butterfly clipped, second halved and rounded half to even
   * - twiddle
     - 16
     - CORDIC values in the RAM stages, round(32767 cos) and
       round(32767 sin) in the constant tables
   * - stored spectrum, code spectrum
     - 16 + 16
     - transform output, the code's conjugated
   * - product into the inverse
     - 16
     - 33-bit product rounded half up by 2^15, clipped
   * - power
     - 28
     - ``(y_re^2 + y_im^2) >> 3`` of each lane
   * - frame power
     - 28
     - lane 0's power, or with FLIP the larger of the two lanes' powers
   * - map cell, profile value
     - 32
     - unsigned sum of powers
   * - profile Doppler
     - 8
     - signed m
   * - mean
     - 32
     - ``floor(sum / L)``

Sequencing and cycle count
--------------------------

The search runs in frame slots of N cycles. A frame starts only at a slot
boundary, and each lane takes one frame per slot, so frames run back to back.
The sources (replica, snapshot read, spectrum multiply) deliver their first
sample to both lanes 8 cycles after the slot starts. The snapshot read of a
sample leads its delivery by six cycles, so a forward frame reads the
snapshot in cycles 2 to N + 1 of its slot, counting the slot's first cycle
as 0. The slots of a search are, in order:

#. C code frames.
#. D forward frames, then ``G = max(0, 3 - D)`` empty slots, so that a dwell's
   spectra are written before an inverse frame reads them.
#. Pass 0: ``B0 C D`` inverse frames, where ``B0 = 2 floor(S / 2) + 1`` is the
   number of even m.
#. Pass 1: ``B1 C D`` inverse frames, where ``B1 = 2 ceil(S / 2)`` is the
   number of odd m.

The number of slots is ``F = C + D + G + (2 S + 1) C D``, with or without
FLIP. Before the first slot the codes are fetched (``W_c`` words: 128 or 32
per code, times C), and after the last slot the lanes drain, the peak sweeps
read ``W`` profile words twice (W = N / 2, or 4,096 when folded) and the
record is formed. The search cycle count, from the cycle of the
``search_start`` pulse to the first cycle in which beat 0 of the record is
valid, is::

    T = F N + LAT + 2 W + W_c + lambda + 55

where ``lambda`` is the code memory's latency from an accepted request to its
response (3 cycles in ``dm_codemem``) and every request is accepted in the
cycle it is made. The choice between the lanes' powers takes one register
stage in every search, with or without FLIP. Cycles in which ``m_code_ready``
is low add to T, and so do the cycles of a refusal record written ahead of
the search's record.

For the full-build target search (one 4,092-chip code, S = 48, D = 4) this
gives F = 1 + 4 + 196 + 192 = 393 and
``T = 6,438,912 + 16,460 + 16,384 + 128 + 3 + 55 = 6,471,942`` cycles, with
or without FLIP, when no engine fetch delays the code reads. This is below the
7,200,000 of the specification by about 0.73 million. The engines can delay
the 128 code reads by a few hundred cycles at most. A two-code search over
+/-500 Hz (S = 4) with four dwells has F = 2 + 4 + 72 = 78 and
``T = 1,277,952 + 16,460 + 16,384 + 256 + 3 + 55 = 1,311,110`` cycles. These
figures are computed from the formula. ``acq_cycles`` (``make test``) measures
the target search, and its 6,471,942 cycles are given with the results
below. The two-code search and the layout build's search below are not
measured.

In the layout build (N = 4,096, one dwell, so G = 2) a one-code search over
+/-1.5 kHz (S = 3) has F = 1 + 1 + 2 + 7 = 11 and
``T = 45,056 + 4,160 + 4,096 + 32 + 3 + 55 = 53,402`` cycles with a 1,023-chip
code. FLIP works there as in the full build, with the hypothesis split at the
epoch of the 1,023-chip code's single period in the dwell.

Commands
--------

Both commands are taken on a one-cycle pulse with their operands, and the
global settings ``acq_half_span`` and ``acq_dwells`` are sampled in the same
cycle. A command is decided two cycles after its pulse, against the state in
that cycle, so commands on consecutive cycles are decided in order. A search
and a capture decided in the same cycle are taken search first.

A capture is refused when:

* a capture is running,
* a search still needs the snapshot (see below), or a search is accepted in
  the same cycle,
* its dwell count is 0 or more than ``DWELLS``,
* its start index is less than ``ACQ_LEAD`` = 64 samples after
  ``acq_cmd_index``, the sample index of the register write that gave the
  command (late). A command is late only if it is not refused for one of the
  reasons above. The compare is ``capture_index - acq_cmd_index < 64`` as a
  signed 64-bit difference.

An accepted capture invalidates the snapshot at once. A refused capture leaves
the snapshot and its validity as they were.

A search is refused when:

* the twiddle fill has not finished (``twiddle_ready`` low),
* a capture is running,
* a search is running,
* no complete snapshot exists since reset, or the last accepted capture has
  not finished,
* slot A is above 131, or, for a two-code search, slot B is above 131 or the
  two slots have codes of different lengths.

A search needs the snapshot until its last snapshot read, in cycle N + 1 of
the last forward frame's slot (see Sequencing and cycle count), and releases
it in the next cycle. A capture decided in or after the cycle of the release
is accepted, overwrites the snapshot while the search finishes, and the
search record still carries the start index of the snapshot that it used.

Every refused command writes a refused record, and ``cmd_refused`` pulses one
cycle after the decision (once for two refusals in the same cycle).
``capture_late`` pulses with it for a late capture. Refused records wait in a
queue of four and go out ahead of a waiting search record.

The command source must wait while ``cmd_hold`` is high, so that no refusal
can find the queue full: a command pulse may come in cycle c + 1 only if
``cmd_hold`` is low in cycle c. ``cmd_hold`` comes from a register, and it is
high in cycle c + 1 exactly when ``Q + P + 2 + H > 4``, where, in cycle c:

* Q is the number of refused records in the queue, less one when the record
  writer takes a record from the queue in that cycle (its beat 0 is then
  valid in cycle c + 1),
* P is the number of command pulses in cycles c - 2, c - 1 and c, a capture
  and a search in the same cycle counting as two,
* H is 2 when ``cmd_hold`` is low in cycle c, and 0 when it is high.

The terms 2 and H stand for the commands that may still arrive in cycles
c + 1 and c + 2 before the source sees the hold. With the record port held,
the queue and the commands in flight reach three or four entries, and
``cmd_hold`` then stays high until the port moves. In the register file
an ``ACQ_CMD`` write waits for its response while ``cmd_hold`` is high, and
its command index is the sample index of the cycle in which it takes
effect. A reset clears ``cmd_hold``.

Status
------

``twiddle_ready`` rises 20 *N* / 8 + 1 cycles after the first cycle in which
``rst_n`` is high (40,961 at 16,384 points, 10,241 at 4,096) and stays high
until reset. ``capture_busy`` is high from the cycle after an accepted
capture's decision until its last dwell is written, and ``capture_done``
pulses in the cycle after that write. ``search_busy`` is high from the cycle
after an accepted search's decision through the cycle after the one in which
the last beat of its record is accepted, and ``search_done`` pulses in the
next cycle, when ``search_busy`` falls. A search command is refused until
then.

A reset stops a running capture or search at once and empties the refusal
queue and the record writer. The snapshot becomes invalid, the twiddle fill
runs again, and no record of the interrupted search is written. The FLIP
flag, the pass and bin counters and the lanes' frame flags are reset with the
rest of the search state. RAM contents are not reset: both spectrum sets, both
halves of the code spectra, each lane's delay lines and the shared twiddle
RAMs keep what they held, and nothing reads them before it has written them
(a search writes the code spectra and both sets of its dwells before its
first inverse frame, and the fill rewrites the twiddles before
``twiddle_ready`` rises). From a reset until the next search loads its codes
no code buffer, spectrum, map or profile RAM is accessed.

A refused search changes no state but the refusal queue, so the spectra and
the map of an earlier search stay as they were, and no later search reads
them.

Acquisition record
------------------

One 64-byte unit of eight beats on the record port. ``m_rec_valid`` holds
until ``m_rec_ready``, and ``m_rec_last`` marks beat 7.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - record type, 3
   * - 0
     - [7:4], [8]
     - zero (DROP is set by the DMA)
   * - 0
     - [9]
     - REFUSED
   * - 0
     - [10]
     - LATE: a capture refused as late
   * - 0
     - [11]
     - TWO_CODES
   * - 0
     - [12]
     - BPSK
   * - 0
     - [13]
     - CAPTURE: the refused command was a capture
   * - 0
     - [14]
     - FLIP: the command requested the sign-change hypothesis
   * - 0
     - [15]
     - zero
   * - 0
     - [23:16], [31:24]
     - code slot A, code slot B
   * - 0
     - [63:32]
     - zero (sequence number, filled by the DMA)
   * - 1
     - [63:0]
     - capture start index of the snapshot
   * - 2
     - [31:0], [63:32]
     - peak value, second peak value
   * - 3
     - [15:0], [31:16]
     - peak delay in resampled samples (0 to L - 1), peak Doppler as signed m
   * - 3
     - [47:32], [63:48]
     - second peak delay, second peak m
   * - 4
     - [31:0]
     - mean cell power
   * - 4
     - [63:32]
     - search cycle count T
   * - 5
     - [31:0]
     - Doppler centre
   * - 5
     - [39:32]
     - half span S
   * - 5
     - [42:40]
     - dwells used D
   * - 5
     - [47:43]
     - zero
   * - 5
     - [63:48]
     - dwell stagger in ms, 6
   * - 6, 7
     - [63:0]
     - zero

A refused search record carries the command's flags (FLIP among them),
slots, centre and span,
the dwells that it would have used (0 without a snapshot) and the start index
of the last accepted capture (0 if there was none since reset), with words 2
to 4 zero. A refused capture record has CAPTURE set, LATE when late, the
commanded start index in word 1 and the commanded dwell count in word 5
[42:40], with bits 11, 12 and 14 of word 0, the slots, words 2 to 4 and the
centre and span zero.

RAMs
----

Every array is a single-port ``dm_ram_sp``. A RAM that is read and written in
the same stream alternates read and write cycles.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits (full build)
     - Access
   * - snapshot
     - 65,536 x 12
     - capture writes, forward frames read
   * - dwell spectra, sets 0 and 1, one per dwell in each
     - 8 x (16,384 x 32)
     - forward frames write, inverse frames read
   * - code spectra A and B, G in [31:0] and H in [63:32]
     - 2 x (16,384 x 64)
     - code frames write, inverse frames read
   * - noncoherent map
     - 8,192 x 64 (delays d and d + N/2)
     - read on even output positions, written on odd ones
   * - delay profile
     - 8,192 x 80 (two cells of value and m)
     - read on even positions and written on odd ones, or once each per
       four outputs when folded, and read by the peak sweeps
   * - FFT delay lines, in each lane
     - 4,096, 1,024 and 256 x 64 (first butterflies), 2,048, 512 and 128 x
       68 (second butterflies), one word unused in each
     - alternate pair writes and reads
   * - twiddles, shared by the lanes
     - 2,048 x 32 and 512 x 32
     - filled after reset, read every cycle
   * - code buffers
     - 2 x (128 x 32)
     - code fetch writes, replica reads

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``sample_valid``
     - in
     - 1
     - sample strobe, slot 0 of every sample
   * - ``sample_i``, ``sample_q``
     - in
     - 6
     - sample components, taken on the strobe
   * - ``sample_index``
     - in
     - 64
     - index of the sample presented, stable for the sample
   * - ``acq_cmd_index``
     - in
     - 64
     - sample index of the command's register write, with the pulse
   * - ``capture_start``
     - in
     - 1
     - capture command pulse
   * - ``capture_index``
     - in
     - 64
     - start sample index of dwell 0
   * - ``capture_dwells``
     - in
     - 3
     - dwells to capture, 1 to ``DWELLS``
   * - ``search_start``
     - in
     - 1
     - search command pulse
   * - ``search_slot_a``, ``search_slot_b``
     - in
     - 8
     - code slots
   * - ``search_two_codes``
     - in
     - 1
     - search both slots and accumulate them
   * - ``search_bpsk``
     - in
     - 1
     - BPSK replica, else BOC(1,1)
   * - ``search_flip``
     - in
     - 1
     - also search the sign-change hypothesis
   * - ``search_centre``
     - in
     - 32
     - Doppler centre, signed, 2^-32 cycle per resampled sample
   * - ``acq_half_span``
     - in
     - 6
     - half span S in steps of F (level)
   * - ``acq_dwells``
     - in
     - 3
     - dwells to use (level), 0 counts as 1
   * - ``twiddle_ready``
     - out
     - 1
     - twiddle fill finished
   * - ``capture_busy``, ``search_busy``
     - out
     - 1
     - levels, see Status
   * - ``capture_done``, ``search_done``
     - out
     - 1
     - pulses, see Status
   * - ``cmd_refused``, ``capture_late``
     - out
     - 1
     - pulses, see Commands
   * - ``cmd_hold``
     - out
     - 1
     - no command pulse in the next cycle, see Commands
   * - ``m_code_valid``, ``m_code_ready``
     - out, in
     - 1
     - code memory read request handshake
   * - ``m_code_addr``
     - out
     - 14
     - code memory word address
   * - ``m_code_rvalid``, ``m_code_rdata``
     - in
     - 1, 32
     - read response, one per accepted request, in order
   * - ``m_rec_valid``, ``m_rec_ready``
     - out, in
     - 1
     - record stream handshake
   * - ``m_rec_data``
     - out
     - 64
     - record beat
   * - ``m_rec_last``
     - out
     - 1
     - last beat of the record

The code port keeps one request valid with a stable address until it is
accepted and issues the requests of a search back to back. Every output comes
from a register, except ``capture_busy``, which is the OR of two.

Verification status
-------------------

Two self-checks of sub-blocks live in ``dv/unit/acq_fft/``. They build their
testbench with Verilator and compare with NumPy, and each exits with status
1 on a frame outside its tolerance. No make target runs them. The figures
below are computed by these scripts outside the make targets, at both sizes
(``python3 dv/unit/acq_fft/check_fft.py --points 16384`` and
``--points 4096``, the default, and the same options of
``check_replica.py``).

* ``check_fft.py`` streams six frames (noise, a tone between bins, an
  impulse, an inverse frame of noise, a +/-3584 sequence and an inverse
  constant) through ``dm_acq_fft`` with the CORDIC-filled twiddles, with an
  idle gap after the third frame during part of which the transform is
  stopped, and compares every output with
  ``numpy.fft`` scaled by ``1 / sqrt(N)``. A frame passes with an RMS error of
  at most 2 LSB and no error above 12 LSB. All six frames pass at both sizes,
  with RMS errors of at most 1.2 LSB and largest errors of at most 6.5 LSB.
* ``check_replica.py`` loads random codes through the code port (with random
  stalls and latency), makes the replica of four slots, two of each length,
  as BOC(1,1) and BPSK, and compares every sample with a direct NumPy sum of
  the definition above. All 16 frames match exactly at both sizes.

``dv/checkers/dm_acq_checker.sv``, bound by ``dv/checkers/dm_acq_bind.sv``,
checks the code and record handshakes, the record length and type, the command
rules, the frame sources and descriptor queue, that no single-port RAM sees
two accesses in a cycle, that no command pulse follows a cycle with
``cmd_hold`` high, and that every refusal finds a queue entry. For the two
lanes it checks that their butterflies put out their frame syncs in the same
cycles, that both spectrum sets are written and read in the same cycles, and
that lane 1 is fed zeros in every inverse frame of a search without FLIP. It
also checks that the snapshot is read only while the search holds it and is
released exactly in the cycle after the last read, and that no code buffer,
spectrum, map or profile RAM is accessed from a reset until the next search
loads its codes.

The unit testbench, ``dv/unit/acq/tb_acq.sv``, compares the transform output
of every code frame, output by output, with ``dv/unit/acq/acq_spectrum.c``, a
fixed-point model of the replica, the CORDIC and constant twiddles and the
transform written from this document. ``acq_spectrum`` and
``acq_spectrum_layout`` make code frames of both code lengths, both replicas
and both slots, and every other unit test checks the code frames of its own
searches. ``acq_refuse`` holds the record port while eight refused commands
are given two cycles apart, checks ``cmd_hold`` in every cycle against the
rule above, expects exactly four commands to be taken while the port is held
(one record in the writer and three in the queue), and expects all eight
records in order once the port is released. It also resets
the engine in the cycle of a code frame's end pulse and then expects a whole
search, and resets it in the cycle of the prime pulse at the end of a code
load and then expects an idle engine and a whole search. Its refused search
during the twiddle fill requests FLIP, and its captures during a search come
while the snapshot is read and after its release. ``acq_cycles`` measures the
+/-6 kHz cycle count, and ``acq_accuracy`` and ``acq_accuracy_flip``
(``make stats``) measure the accuracy target without and with FLIP, on the
same 100 snapshots.

The code spectrum model gives both lanes bit-exactly, and the testbench
compares every output of both. The unit tests' FLIP searches are compared
with the map of ``dv/scripts/acq_map.py`` with the sign-change hypothesis:

.. list-table::
   :header-rows: 1

   * - Test
     - Checked
   * - ``acq_flip``
     - full build, sign changes at the code wrap and at the last sample of
       a dwell, one or two codes, a peak on the span's edge, code reads and
       records stalled, and the same snapshot searched without FLIP
   * - ``acq_flip_layout``
     - layout build, sign changes at the first, middle, quarter and last
       sample of the dwell, one or two codes, both span edges, a refused
       FLIP search during a capture
   * - ``acq_refused_dwells``
     - a FLIP search refused during a capture that follows a complete
       snapshot, its record with FLIP set, 0 dwells and the settings word
   * - ``acq_e1_flip`` (top level)
     - one dwell of an E1 satellite whose pilot changes sign at a code epoch
       near mid-dwell, searched with FLIP, every word of the record and
       the cycle count checked

The targets of the specification were measured as follows.

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Test (make target)
   * - one-code +/-6 kHz four-dwell search in at most 7,200,000 cycles
     - 6,471,942 cycles
     - ``acq_cycles`` (``make test``)
   * - peak within one sample and 125 Hz in 95 of 100 snapshots at 38 dB-Hz,
       without FLIP
     - 94 of 100, target missed
     - ``acq_accuracy`` (``make stats``)
   * - the same with FLIP
     - 100 of 100
     - ``acq_accuracy_flip`` (``make stats``)

Of the six misses of ``acq_accuracy`` without FLIP, four have the right delay
and a Doppler one and a half or two steps off, and two have the wrong delay.
A data or secondary-code sign change at the code epoch inside a dwell cancels
that dwell's power at the true frequency and moves it to either side, so the
largest sum over the dwells can fall a step or more away. FLIP is the remedy
for these misses. The fixed-point datapath loses almost nothing against the
floating-point map of ``dv/scripts/acq_map.py``: in ``acq_map`` every peak,
second peak and mean is within 0.3% of the map.
