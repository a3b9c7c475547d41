dm_trk loop processor
=====================

dm_trk closes the code and carrier loops of all 32 channels. The correlator
engines dump into per-channel slots, a round-robin scheduler hands one ready
slot at a time to a multi-cycle sequencer, and the sequencer reads the
channel's loop state from a single-port RAM, runs the discriminators, the C/N0
estimator, the lock detectors and the loop filters, writes the state back and
sends new rates to the engine. Every dump, full or partial, also leaves as a
correlator-dump record, and every lock change leaves as an event record.

The sequencer is built around three pipelined units that it uses one
operation at a time: a CORDIC with vectoring and linear modes, one 18 x 18
multiplier, and a block normalizer that scales a group of values to 16 bits.
The multiplier registers its operands, forms two 18 x 9 partial products in
the next stage and adds them (27 bits) in the third, so its result is ready
three cycles after the operands are issued.
Wider sums (48-bit loop states, 64-bit sample indices) are split into 24-bit or
32-bit halves over consecutive cycles, so no stage holds more than one 32-bit
add or one multiply.

The run is one step register in ``dm_trk_seq``. The other modules of the run
decode the step and own the registers that it writes, so every register is
written in exactly one module.

============== ================================================================
Module         Contents
============== ================================================================
dm_trk_slots   dump slot RAMs, entry flags and run tags, stale bits and the
               round-robin scheduler
dm_trk_seq     step register, unit waits, the dump under service and its
               configuration words and secondary-code chip
dm_trk_alu     multiplier, normalizer and CORDIC with their operands, the
               coefficient term, the split 48-bit adder, the normalized
               difference and the carrier-aiding product
dm_trk_loop    state RAM, initialization, wipe and coherent sum, discriminators,
               loop filters and rate outputs
dm_trk_lock    C/N0 and phase-lock statistics, dB-Hz conversion, lock
               detectors, carrier mode and the lock events of a run
dm_trk_chan    per-channel flags and pending requests, update port, record
               words and status
dm_trk_rec     correlator-dump record writer
dm_trk_evt     event FIFOs and event record writer
============== ================================================================

Conventions
-----------

All numbers are two's complement unless marked unsigned. ``>>>`` is an
arithmetic right shift (floor), ``<<`` a left shift, and ``sext`` sign
extension. "Wraps" means the result is taken modulo 2^n in the stated width.
No operation rounds unless its rule says so.

The loops assume the following conventions of the engine, which the C model
and dm_corr share:

* The engine multiplies each sample by the conjugate of the replica carrier,
  so the prompt angle ``atan2(Q, I)`` is the phase of the received carrier
  minus the phase of the replica carrier, and a positive angle calls for a
  higher carrier rate.
* The early tap leads the prompt: its code phase is the prompt phase plus the
  E spacing of the mode, and the late tap's is the prompt phase minus it. The
  early-late spacing d is therefore twice the E spacing, and ``|E| > |L|``
  calls for a higher code rate.
* The front end delivers complex baseband at zero IF, so the carrier rate is
  the Doppler plus the reference-oscillator error, and carrier aiding of the
  code rate uses the ratio 1/1540.

Units of the loop quantities:

============ ======= =========================================================
Quantity     Width   Unit
============ ======= =========================================================
code rate    32      2^-32 chip per sample (unsigned, NCO)
carrier rate 32      2^-32 cycle per sample (signed, NCO)
CODE_INT     48      2^-48 chip per sample
VEL          48      2^-48 cycle per sample
ACC          48      2^-48 cycle per sample, added to VEL once per loop update
phi          16      2^-16 cycle (PLL discriminator)
f            16      2^-16 cycle per loop update (FLL discriminator)
e            16      2^-15 (DLL discriminator, dimensionless)
u, m         16      2^-15 (C/N0 and phase-lock per-dump statistics)
R            24      2^-23 (C/N0 statistic average, unsigned)
LM           25      2^-23 (phase-lock metric average)
CN0          10      1/16 dB-Hz (unsigned, saturated at 1023)
============ ======= =========================================================

Dump slots and scheduling
-------------------------

Each engine has its own slot RAM of 16 entries (two per channel) and 619 bits,
written in the cycle after the dump arrives, so the four engines never share
a write port. Each channel has two entry-valid bits, a START bit and a run
tag per entry, and an order bit that names the older entry. A dump goes to a
free entry. A dump without the START flag that finds both entries of its
channel occupied is dropped. A dump with the START flag is never dropped: it
replaces the newer entry that does not hold a START dump (the newer entry when
both do), and it becomes the newer entry. In both cases a dump record is lost,
the engine's bit of ``trk_dump_overrun`` pulses for one cycle and the
channel's break flag is set. Because an entry is freed in the cycle its
contents are read, the only case with two occupied entries is a full dump
waiting for its run followed by the short partial dump of a -0.5 chip jump,
and a START dump that arrives then replaces the jump's partial dump.

Entry layout (bit 0 first): the twelve sums (384 bits, port order), first
index (64), length (18), code phase (44), epoch (5), secondary count (16),
jump count (8), slew count (8), code rate (32), carrier rate (32), flags (8).

The scheduler holds a pointer over the channels. In every cycle in which the
sequencer is idle it looks at the channel under the pointer. If that channel
has an occupied entry, the older entry is read (the read waits for any
cycle in which that engine's RAM is being written) and handed to the
sequencer, and the pointer advances. The read data is registered and reaches
the sequencer two cycles after the read. Otherwise the pointer advances by one.
Every channel with a waiting dump is therefore reached within 32 cycles of the
sequencer becoming idle, and the service is round-robin. Two reads are at
least 16 cycles apart. A read that would come sooner waits, with the pointer
held, which only delays back-to-back partial dumps because every full run
takes longer than that.

While ``feed_hold`` is high no read starts and the pointer is held. ``dm_sync`` raises it after a START or
STOP to run a close beat of its own between feed beats (``sync.rst``). It is
high for at most 31 cycles after a pulse, and 16 more for each further close
beat that waits, and the bound of 32 cycles above counts only cycles in which
it is low.

The dump feed (``feed_*``) is a register output that carries each entry that
is read, full or partial, for one cycle, in the cycle after the entry reaches
the sequencer, unless the dump is stale (see "Channel restarts"). The fields
are those of the dump as it arrived from the engine. Feed beats follow the
reads, so they are at least 16 cycles apart, a dropped or stale dump never
appears, and the dumps of one channel appear in the order of their arrival.

The dump flags are those of the engine (``DM_DUMP_PARTIAL`` to
``DM_DUMP_GPS`` in ``dm_defs.vh``). A partial dump takes the record path
only. It does not run the loops and produces no update. It does affect the
loop state as follows:

* it sets the channel's break flag (see below);
* with the START flag it also clears the channel's initialized bit and
  status word, without event records, because a start is commanded by
  firmware.

A dump overrun also sets the channel's break flag.

Channel restarts
----------------

Every run of a channel has a four-bit run tag. The engine gives each START or
STOP that it accepts the next tag of its channel and pulses ``restart_valid``
with ``restart_channel`` and ``restart_run`` (the tag) in the cycle after the
command arrives (``engine.rst``). A START that the engine refuses as late gets
no tag and no pulse. Every dump carries the tag of the run it belongs to on
``dump_run``, and dm_trk keeps the tag of each entry with it.

Each channel has a run tag and a stale bit in dm_trk. The pulse loads the
channel's run tag with ``restart_run`` and sets the stale bit. When the
sequencer takes a dump, the dump is stale if

* its tag differs from the channel's run tag, or
* a pulse of the channel comes in that cycle or in one of the two cycles
  between the read and the dispatch, or
* it has no START flag and the channel's stale bit is set.

A START dump that is not stale clears the stale bit in the cycle the sequencer
takes it. Only the START dump of the run whose tag the channel holds can do
that, so a START dump of an earlier START that arrives after a later command's
pulse is stale and leaves the bit set. The stale bit is shown on
``trk_stale``.

A stale dump is recorded and then handled as a partial dump: it runs no loops,
sends no update and leaves the record path after at most 30 cycles. Its record
holds the dump as it arrived, with OVERRIDE and words 11 to 15 zero. It sets
the break flag, and with the START flag it also clears the initialized bit and
the status word. It is not presented on the feed, so ``dm_bj`` and ``dm_sync``
see no dump of an old run after the pulse.

A full run that is in service when a pulse of its channel comes (from the
cycle after the sequencer took the dump to the cycle in which it sends the
update) runs to its end and writes its loop state, status word, lock events
and record, but sends no update. Bit 54 of record word 14 marks such a run.
The START that follows reinitializes the loops, so the state it wrote is never
used.

The pulse clears the channel's pending jump and pending carrier step.
``bj_valid`` and ``sync_step_valid`` for the channel are ignored in the pulse
cycle and while the stale bit is set.

Old runs are kept away from new ones as follows.

* Update and jump: a run sends its update only if its dump was not stale and
  no pulse of the channel came during its service. An update sent before the
  pulse reaches the engine before the START takes effect (at least
  ``CMD_LEAD`` samples after the command), and the START clears it there.
* Carrier step and jump request: ``dm_bj`` and ``dm_sync`` make a request at
  most 15 cycles after the feed beat of a dump that was not stale. A pulse
  after that beat clears what is pending and keeps the channel stale until
  the START dump of the new run, which ends its first integration after the
  start index, at least ``START_LEAD`` - ``CMD_LEAD`` samples (480 cycles)
  after the pulse. Every request of the old run therefore meets the stale
  bit.
* Feed beat: every dump of an old run that is taken after the pulse is
  stale, whatever its order of arrival, because its tag is not the channel's.
* Sync slew: ``dm_regs`` discards a held request while ``trk_stale`` of its
  channel is set (``registers.rst``).

The tag tells runs apart because the engine refuses a START or STOP whose
new tag is live (``engine.rst``, Live tags and refused commands). One of the
live tags is that of an occupied entry, which dm_trk shows on
``trk_slot_tags``: for channel *s*, bits 10 *s* to 10 *s* + 9 are {``occ1``,
``tag1``, ``occ0``, ``tag0``} of its two entries, registered from the entry
state, so they show the entries one cycle late. An entry that is being
written is covered by the engine's own rule for a run that has just ended,
and an entry that was read in the cycle before still counts as live. With
the other rules of the engine, no dump whose tag equals the channel's run
tag after a pulse can belong to a run older than that pulse. A dump waits in
a slot at most 13,248 cycles (1,656 samples, see "Cycle budget") after an
integration of at most 262,143 samples, so a refused command is accepted
again at the latest some 2.1 million cycles after the first sample of the
integration whose dump holds its tag.

The order of events at the boundaries gives the following outcomes.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - dump of the old run taken after the pulse, in any order of arrival
     - the dump is stale
   * - pulse in the cycle the sequencer takes a dump of the channel, or in
       one of the two cycles before the dispatch
     - the dump is stale
   * - pulse in the last cycle of a run, in which it sends its update
     - the update is not sent, and bit 54 of the run's record is set
   * - pulse and ``bj_valid`` or ``sync_step_valid`` of the channel in one
       cycle
     - the request is ignored
   * - START dump taken in the cycle a pulse of its channel comes
     - the dump is stale and the stale bit stays set
   * - second START or STOP before the first START dump is taken, whatever
       the order of that dump and the second pulse
     - the first START dump is stale, and only the START dump of the second
       START clears the bit
   * - START refused as late, or START or STOP refused for its run tag
     - nothing changes in dm_trk: the running channel keeps its run tag, is
       not stale, and its dumps, updates, jumps and carrier steps go on as
       before
   * - STOP with no later START
     - the dump at the STOP's boundary is stale, and the channel stays stale
   * - START dump with both entries of its channel occupied
     - the newer non-START entry is lost and counted as an overrun

Reset clears the stale bits and sets every run tag to 0, as the engine does.

Cycle budget
------------

The sequencer steps of a full run add up to at most 320 cycles from the
dispatch to the hand-off of the record (third-order PLL, second-order DLL and a
complete coherent sum), and a partial dump takes at most 30 cycles. In the worst
case every channel has a full dump and a partial dump waiting, and each
dispatch loses at most 32 cycles to the pointer scan, so the last of the 32
updates leaves at most 32 x (320 + 30 + 2 x 32) = 13,248 cycles after the last
dump arrived, against the 100,000-cycle limit. The dm_trk testbench must
measure the worst case of 32 channels dumping in one sample against this
bound. The record port must accept each 16-beat record within that time.
dm_dma holds ``s_dump_ready`` high after reset and discards
a record that finds its queue full, so the record writer never waits more than
the 16 beats of the record before it. With ``DM_UPDATE_LEAD`` of 16,384
samples (131,072 cycles) every update reaches its engine before its
not_before index.

Run sequence
------------

A full run performs the following steps in order. The configuration words are
sampled in the cycle the run starts, and the request inputs (bump jump, carrier
step) are sampled as stated in their sections.

1. Initialization and break.
2. Pending carrier step.
3. Secondary-code wipe and coherent sum.
4. Block normalization of the loop group and of the C/N0 group.
5. Discriminators (only when the coherent sum is complete).
6. C/N0 and phase-lock statistics and their averages.
7. Lock detectors and carrier mode.
8. Loop filters (only when the coherent sum is complete).
9. Rate outputs, update, state write-back, records and events.

Initialization and break
~~~~~~~~~~~~~~~~~~~~~~~~

A full run initializes the channel when the channel's initialized bit is clear
(after reset or after a START partial dump) or the dump carries the START flag.
Initialization sets:

* ``VEL = sext48(carr_rate) << 16``, ``ACC = 0``, ``CODE_RES = CARR_RES = 0``,
  ``phi_last = e_last = 0``;
* ``CODE_INT = (code_rate << 16) - AID(carr_rate)``, with the dump's rates in
  force and AID as defined under "Rate outputs";
* code-lock state PULL_IN, phase lock clear, carrier mode FLL, all lock and
  FLL counters zero;
* a flag that makes step 6 load the averages instead of filtering them.

When the channel was in firmware override on its previous run and is not on
this one, the filter part of the initialization (the first two items) is
performed, and the lock state is kept.

The run is a break when the channel's break flag is set, the dump carries the
START, JUMPED or SLEWED flag, or the run initializes. A break clears the
coherent count, the FLL previous-angle valid bit and the previous-prompt valid
bit before they are used. The break flag is cleared by the run.

Carrier step
~~~~~~~~~~~~

``sync_step_valid`` sets a pending step for ``sync_step_channel`` with the
direction ``sync_step_dir`` (0 adds, 1 subtracts). The next full run of that
channel applies it after initialization: ``VEL = VEL +/- 625499948``
(125 Hz in 2^-48 cycle per sample at 56.25 Msps, rounded). The pending step is
taken when the run starts. A second step for the same channel before that
replaces the first. A restart clears the pending step, and a step request for
a stale channel is ignored.

Secondary-code wipe and coherent sum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel is wiped when ``sync_done[ch]`` is 1 and the dump's GPS flag is 0.
The channel's secondary code C is ``sec_codes[25 s + 24 : 25 s]`` with
``s = ch_sec_sel[2 ch + 1 : 2 ch]``, sampled with ``sync_done`` and
``sync_polarity`` in the cycle the dump is dispatched. The wipe sign is
``w = C[epoch] XOR sync_polarity[ch]`` (1 negates), and an epoch above 24
reads as chip 0.
The pilot E, P and L sums are negated when ``w`` is 1 (negation wraps in 32
bits). The data prompt, VE and VL are never wiped.

The coherent length N follows ``COH`` in CH_LOOP_CTRL (1, 5 or 25 dumps) when
the channel is wiped, and is 1 otherwise. The COH_LENGTH field of CH_MODE is
not used by dm_trk. With N = 1 the coherent E, P and L are the (possibly
negated) dump sums and the sum is complete on every full run.

With N > 1 each wiped component is first shifted, ``c = x >>> 5``, so 25 of
them cannot overflow 32 bits. With ``k = epoch mod N``, and after a break has
cleared the count:

* ``k = 0``: the sums are loaded with ``c`` and the count becomes 1.
* ``k > 0`` and count = k and the stored N equals N: ``c`` is added (32 bits)
  and the count is incremented.
* otherwise the count becomes 0 and the sums are not used.

The sum is complete when the count reaches N, and the count is then cleared.
N is stored with the count so a change of COH or of ``sync_done`` restarts
the sum.

A GPS channel (dump flag ``DM_DUMP_GPS``) is never wiped, because a 1,023-chip
code has no secondary code here. COH therefore has no effect on it, and every
run of a GPS channel closes the loops on its own 1 ms dump with the Costas
discriminators, whatever COH and ``sync_done`` hold.

Block normalization
~~~~~~~~~~~~~~~~~~~

A group of 32-bit values is scaled by a common power of two to the 16-bit
signed range. Let ``o`` be the OR over the group of ``x XOR sext(x[31])`` and
``p`` the index of the most significant 1 of ``o`` (0 when ``o`` is 0). Each
value becomes ``n = floor(x * 2^(14 - p))``, so ``-2^15 <= n < 2^15``.

* Loop group: coherent E I, E Q, P I, P Q, L I, L Q.
* C/N0 group: pilot prompt I, Q of this dump (not wiped) and the companion
  prompt X. X is the data prompt for E1 channels and the previous dump's
  pilot prompt for GPS channels (stored raw, valid unless a break occurred).
  When the previous-prompt valid bit of a GPS channel is clear, X is 0, so
  the group is scaled by the pilot prompt alone.

Normalized difference
~~~~~~~~~~~~~~~~~~~~~

``ND(A, B)`` of two unsigned values (up to 33 bits) is ``(A - B) / (A + B)``
in 2^-15, computed as follows. ``S = A + B`` and ``D = A - B``. When S is 0
the result is 0. Otherwise ``p`` is the index of the most significant 1 of S,
``S' = floor(S * 2^(15 - p))`` and ``D' = floor(D * 2^(15 - p))``, and the
result is the linear-mode CORDIC quotient of D' by S', saturated to
[-32767, 32767].

CORDIC
~~~~~~

The CORDIC has 16 iterations, ``i = 0 .. 15``, on 20-bit x and y (the 16-bit
inputs shifted left by 2) and a 24-bit z.

Vectoring mode takes (x, y). When x < 0 the vector is first negated and
``z0 = +2^19`` if y >= 0, ``-2^19`` if y < 0, otherwise ``z0 = 0``. Each
iteration, with ``a_i`` from the table below, does

* y >= 0: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``, ``z' = z + a_i``
* y < 0: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - a_i``

using the x and y of the start of the iteration. The angle is
``z[19:4]`` (2^-16 cycle, wrapping, so +0.5 cycle reads as -0.5) and the
magnitude is ``x >>> 2`` (the CORDIC gain of 1.6468 is not removed, because
every use is a ratio).

========= ======= ======= ======= ======= ======= ===== ===== =====
i         0       1       2       3       4       5     6     7
a_i       131072  77376   40884   20753   10417   5213  2607  1304
i         8       9       10      11      12      13    14    15
a_i       652     326     163     81      41      20    10    5
========= ======= ======= ======= ======= ======= ===== ===== =====

``a_i = round(2^20 * atan(2^-i) / (2 pi))`` in 2^-20 cycle.

Linear mode takes x > 0 and y and starts with z = 0. Each iteration does
``y' = y - (x >>> i)``, ``z' = z + 2^(15 - i)`` when y >= 0 and
``y' = y + (x >>> i)``, ``z' = z - 2^(15 - i)`` when y < 0. The quotient is z
in 2^-15. In this mode x is never changed.

Discriminators
~~~~~~~~~~~~~~

They are computed only when the coherent sum is complete. ``En``, ``Pn`` and
``Ln`` are the normalized loop group.

PLL: when the channel is wiped, ``phi`` is the vectoring angle of
``(Pn I, Pn Q)``. Otherwise (Costas) the vector is first negated when
``Pn I < 0`` (negating a 16-bit value in 18 bits, so -2^15 is exact), which
limits phi to +/-0.25 cycle.

FLL: ``theta`` is the same angle. With ``d = theta - theta_prev`` (16 bits,
wrapping), ``f = d`` when wiped and ``f = sext16(d[14:0])`` in the Costas case.
f is valid when the previous-angle valid bit is set and the stored
previous-wipe bit equals the current one. An invalid f is 0. The run then
stores theta, sets the previous-angle valid bit and stores the wipe bit.

DLL: ``e = ND(En_I^2 + En_Q^2, Ln_I^2 + Ln_Q^2)``, the normalized
early-minus-late power. Each square is a product of 16-bit values and the sums
are 32 bits unsigned.

C/N0 estimator
~~~~~~~~~~~~~~

The estimator compares the envelopes of two prompts that see the same signal
power and independent noise. For E1 channels they are the pilot and the data
prompt of the same dump, each of which carries half the E1 power. With the
C/N0 group normalized and ``a`` and ``b`` the vectoring magnitudes of the
pilot prompt and of X:

* ``u = ND(a, b)``,
* ``v = (u * u) >>> 7`` (2^-23, at most 2^23),
* ``R = R + ((v - R) >>> k)`` with ``k = AVG`` from CH_LOOP_CTRL, in 25-bit
  signed arithmetic with R kept unsigned, or ``R = v`` on an initializing run.

A GPS run whose previous-prompt valid bit is clear leaves R unchanged, or sets
``R = 2^23`` when it initializes. Every run stores its raw pilot prompt for the
next one and sets the previous-prompt valid bit.

At high SNR ``E[u^2] = 1 / (4 SNR)`` with ``SNR`` the per-prompt coherent
SNR. For E1 the whole-signal C/N0 is ``2 SNR / T`` and for GPS ``SNR / T``,
with T the nominal dump length (4 ms and 1 ms). At low SNR ``u^2`` falls below
``1 / (4 SNR)``, so R is biased low and C/N0 reads high. For an E1 channel at
4 ms the envelope statistics give about +1.2 dB at 30 dB-Hz and less than
0.3 dB from 33 dB-Hz up. A GPS prompt at 1 ms carries the whole signal for a
quarter of the time, so its SNR is that of an E1 prompt at a C/N0 3 dB
higher, and a GPS channel has the same bias 3 dB higher in C/N0: about +3.1 dB
at 30 dB-Hz, +1.2 dB at 33 dB-Hz and less than 0.3 dB from 36 dB-Hz up. The
model reproduces the bias bit for bit.

With AVG of 4 or more, the mean C/N0 that an E1 channel reports with 4 ms
dumps must be within 2 dB of the true C/N0 from 30 to 35 dB-Hz and within
0.5 dB from 36 to 45 dB-Hz. The GPS tolerance covers the same range of
per-prompt SNR: with AVG of 4 or more, the mean C/N0 that a GPS channel
reports with 1 ms BPSK(1) dumps on 1,023-chip codes must be within 2 dB of
the true C/N0 from 33 to 38 dB-Hz and within 0.5 dB from 39 to 48 dB-Hz.
Below 33 dB-Hz no GPS tolerance is stated, and the estimate reads high by
the bias above.

Conversion to dB-Hz:

1. ``R = 0`` gives ``CN0 = 1023``.
2. ``q`` is the index of the most significant 1 of R, ``g`` the 8 bits below
   it (``g = (R << (23 - q))[22:15]``), and
   ``L2 = 256 q + g + T[g[7:4]]`` in 2^-8.
3. ``x = max(0, 5888 - L2)`` (5888 is 23 x 256).
4. ``CN0 = ((x * 12330) >>> 16) + K``, saturated to 1023, with K = 336 for E1
   and 384 for GPS (10 log10 of 1/(2T) and 1/(4T) in 1/16 dB, rounded).

==== === === === === === === === === === === === === === === === ===
j    0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
T[j] 3   9   14  17  20  21  22  22  21  20  18  16  13  10  6   2
==== === === === === === === === === === === === === === === === ===

``T[j] = round(256 (log2(1 + (j + 0.5)/16) - (j + 0.5)/16))``.

Phase-lock statistic
~~~~~~~~~~~~~~~~~~~~

``m = ND(Pp_I^2, Pp_Q^2)`` with Pp the normalized pilot prompt of the C/N0
group (an estimate of cos 2 phi, insensitive to the sign of the prompt).
``LM = LM + (((m << 8) - LM) >>> k)`` in 25-bit signed arithmetic, or
``LM = m << 8`` on an initializing run.

Lock detectors
~~~~~~~~~~~~~~

Code lock has three states: PULL_IN (after initialization), LOCKED and LOST.
A run is above the code threshold when ``CN0 >= 4 * CN0_LOCK``.

* PULL_IN or LOST: a run above the threshold increments the code counter,
  one below clears it. When the counter would then be at least CODE_ON and
  the channel is verified, the state becomes LOCKED, the counter is cleared
  and a code-lock-gained event (``DM_EVT_CODE_LOCK``, 0x10) is sent. When the
  channel is not verified, such a run leaves the counter unchanged, so the
  first verified run above the threshold gains code lock.
* LOCKED: a run below the threshold increments the counter, one above clears
  it. When the counter is then at least CODE_OFF the state becomes LOST, the counter
  is cleared and a code-lock-lost event (``DM_EVT_CODE_UNLOCK``, 0x11) is
  sent.

A channel is verified when ``bj_verified[ch]`` is 1. The bit is sampled in
the cycle the dump is dispatched, with ``sync_done``. It only gates the gain
of code lock, and a LOCKED channel stays LOCKED when the bit falls.

Phase lock is evaluated only on runs that end with code lock and start with
the PLL closed (carrier mode FLL_PLL or PLL). In FLL mode the carrier phase is
not tracked, and a phase that only drifts slowly would otherwise be reported
as phase lock. A run is above
the phase threshold when ``LM >= PHASE_LOCK << 15``. Gain after PHASE_ON runs
above and loss after PHASE_OFF runs below work like code lock, with events
``DM_EVT_PHASE_LOCK`` (0x12) and ``DM_EVT_PHASE_UNLOCK`` (0x13). When code
lock is lost, phase lock is also cleared (event 0x13 if it was set) and the
phase counter is cleared. A count field of 0 means 16.

Every count limit (CODE_ON, CODE_OFF, PHASE_ON, PHASE_OFF and FLL_COUNT) is
compared with ``>=``. A counter can therefore already exceed its limit when
firmware lowers the field, and the next run that increments it changes the
state and sends the event.

Events of one run are sent in this order: 0x13, 0x11, 0x10, 0x12.

Carrier mode and FLL handover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier loop has three modes: FLL (frequency pull-in), FLL_PLL (PLL with
FLL assist) and PLL. The filters of a run use the mode and the code-lock
state held at the start of the run. At the end of the run, only the
transition of the starting mode (items 1 to 3 below) is evaluated, with the
lock state left by the lock detectors of the run, and item 4 takes precedence
over it. A run therefore changes the mode by at most one step, and a channel
spends at least one run in FLL_PLL on its way from FLL to PLL, even when phase
lock is already set.

1. FLL: a run with a complete sum increments the FLL counter when f is valid
   and ``|f| <= FLL_THR << 4`` and clears it otherwise. ``|f|`` is taken
   as 16 bits unsigned, so f = -32768 never counts. Runs without a complete
   sum leave it. When the counter is then at least FLL_COUNT the mode becomes FLL_PLL
   and the counter is cleared.
2. FLL_PLL: when phase lock is set at the end of the run and PLL_ONLY is 1,
   the mode becomes PLL.
3. PLL: when phase lock is clear at the end of the run, the mode becomes
   FLL_PLL.
4. Any mode: when the run ends with code lock lost (LOCKED to LOST), the mode
   becomes FLL and the FLL counter is cleared.

Loss-of-lock behaviour
~~~~~~~~~~~~~~~~~~~~~~

In the LOST state with COAST set, the loops coast: the discriminator inputs of
the filters are forced to 0, so CODE_INT and ACC hold and VEL keeps moving by
ACC. Without COAST the loops keep running in FLL mode. In both cases the lock
detectors keep running, and regaining code lock resumes normal tracking from
FLL mode.

Loop filters
~~~~~~~~~~~~

A coefficient word holds an unsigned mantissa M ([15:0]) and an exponent S
([20:16]). Its product with a 16-bit discriminator x is

``term(K, x) = sext48(x * M) << (S - 16)`` when S >= 16, and
``sext48((x * M) >>> (16 - S))`` when S < 16.

``x * M`` is the 18 x 18 product of x (sign-extended) and M (zero-extended),
exactly 33 bits, so every term fits 48 bits.

On a run with a complete sum, with ``pll_on = (mode != FLL)``,
``fll_on = (mode != PLL)`` and ``coast`` as above:

* ``phi_e = (pll_on and not coast) ? phi : 0``
* ``f_e = (fll_on and not coast) ? f : 0``
* ``e_e = coast ? 0 : e``
* ``ACC = 0`` when the mode is not PLL
* ``phi_a = (mode = PLL) ? phi_e : 0``
* third order only: ``ACC = ACC + term(PLL_K3, phi_a)``
* ``VEL = VEL + (third order ? ACC : 0) + term(PLL_K2, phi_e) + term(FLL_K1, f_e)``
* second-order DLL only: ``CODE_INT = CODE_INT + term(DLL_K2, e_e)``
* ``phi_last = phi_e``, ``e_last = e_e``

Additions are in this order, each 48 bits and wrapping. ACC integrates only
in PLL mode and is cleared in the other modes, so a third-order PLL runs as a
second-order loop while the FLL assists it. Otherwise ACC would wind up on the
large phase errors of FLL_PLL pull-in and drive a slow transient after the
handover that can drop phase lock, or keep a stale ramp after phase lock is
lost. On a run without a
complete sum, ACC, VEL and CODE_INT are unchanged (except for a carrier step)
and phi_last and e_last keep their values, so the proportional terms of the
last complete interval stay in force for the whole coherent interval.

Rate outputs
~~~~~~~~~~~~

On every full run:

* ``CARR48 = VEL + term(PLL_K1, phi_last)``
* ``AID = (h * 43577) << 6 + ((l * 43577) >>> 10)``, where ``h = VEL[47:32]``
  (signed) and ``l = VEL[31:16]`` (unsigned). This is
  ``floor(VEL[47:16] * 43577 / 1024)`` evaluated as two products, in 48 bits,
  with 43577 = round(2^26 / 1540).
* ``CODE48 = CODE_INT + AID + term(DLL_K1, e_last)``
* ``s = CARR48 + CARR_RES``, carrier rate ``= s[47:16]``, ``CARR_RES = s[15:0]``
* ``s = CODE48 + CODE_RES``, code rate ``= s[47:16]``, ``CODE_RES = s[15:0]``

CARR_RES and CODE_RES are unsigned, so the rates sent are the 48-bit values
with the truncation error of each run carried into the next. Over many runs
the mean NCO rate equals the mean 48-bit rate, and a narrow DLL sees no bias
from the 3.8 m/s code-rate step (one LSB, 2^-32 chip per sample).

Because CODE_RES stays below 2^16, the code phase that the NCO accumulates
differs from the phase of the 48-bit rates by less than one LSB of rate held
for one dump. The bias that the 32-bit code rate leaves in the code loop
is therefore below ``L x 2^-32`` chip for dumps of L samples, that is
5.24 x 10^-5 chip (0.05 ns) for 4 ms E1 dumps, at any DLL bandwidth and for
an aided code rate anywhere between two NCO steps.

The carry does not remove two other offsets of a narrow DLL. A first-order
DLL has no integrator, so an offset between ``CODE_INT + AID`` and the true
code rate stays as a bias of the offset divided by 4 Bn. Initialization takes
the 32-bit code rate in force, whose rounding by firmware (up to half an LSB)
alone gives up to 1.6 x 10^-2 chip at 0.1 Hz. A second-order DLL removes that
offset, but ``term`` rounds toward minus infinity, so CODE_INT holds while
``0 <= e * K2 < 1`` (K2 the real value of DLL_K2). The DLL can then rest with e
anywhere below ``1 / K2``, which for a 0.1 Hz loop with CBOC(-) at d = 0.1 chip
is up to 1.4 x 10^-3 chip.

AID during initialization uses ``VEL = sext48(carr_rate) << 16``, so
``CODE_INT + AID`` reproduces the code rate in force.

Update
~~~~~~

Every full run sends one update to engine ``ch >> 3``:

=================== ============================================================
Field               Value
=================== ============================================================
``upd_code_rate``   OVR_CODE_RATE when OVERRIDE is 1, else the loop code rate
``upd_carr_rate``   OVR_CARR_RATE when OVERRIDE is 1, else the loop carrier rate
``upd_jump``        the pending bump-jump request of the channel
                    (``DM_JUMP_NONE`` if none)
``upd_not_before``  first index + length + ``DM_UPDATE_LEAD`` (64 bits,
                    wrapping)
=================== ============================================================

``bj_valid`` sets the channel's pending jump to ``bj_dir``, ``DM_JUMP_LATE``
(1, +0.5 chip) or ``DM_JUMP_EARLY`` (2, -0.5 chip). A later request replaces
an earlier one. The pending jump is cleared in the cycle the update is sent,
unless a new request arrives in that same cycle, in which case the new request
stays pending. A restart clears it, and a request for a stale channel is
ignored. A run whose update is withheld by a restart sends no jump, and bits
52:51 of its record show the pending jump at the end of the run, which the
restart has cleared.

Firmware override
~~~~~~~~~~~~~~~~~

With OVERRIDE set the loops run and report as usual, the update carries the
override rates, and the record's OVERRIDE flag is set. The loop states follow
their own outputs and are reinitialized from the dump's rates in force on the
first run after OVERRIDE clears.

Registers
---------

The unit reads ten words per channel from ``ch_loop_cfg`` (word w of channel c
at bits ``[320c + 32w + 31 : 320c + 32w]``). Reserved bits are ignored.

CH_LOOP_CTRL (word 0)

======= ========== ===========================================================
Bits    Field      Meaning
======= ========== ===========================================================
0       DLL_ORDER  0 first order, 1 second order
1       PLL_ORDER  0 second order, 1 third order
3:2     COH        coherent length after sync: 0 one dump (4 ms), 1 five
                   dumps (20 ms), 2 and 3 twenty-five dumps (100 ms), no
                   effect on GPS channels
4       OVERRIDE   update carries the override rates
5       COAST      hold the loop filters while code lock is lost
6       PLL_ONLY   leave FLL assist once phase lock is set
10:8    AVG        averaging shift k of R and LM (time constant 2^k runs)
23:16   FLL_THR    FLL handover threshold, 2^-12 cycle per loop update
27:24   FLL_COUNT  runs under FLL_THR before the PLL is closed (0 means 16)
======= ========== ===========================================================

CH_DLL_K1, CH_DLL_K2, CH_PLL_K1, CH_PLL_K2, CH_PLL_K3, CH_FLL_K1 (words 1 to 6)

======= ========== ===========================================================
Bits    Field      Meaning
======= ========== ===========================================================
15:0    MANT       unsigned mantissa M
20:16   EXP        exponent S, value ``M * 2^(S - 16)``
======= ========== ===========================================================

CH_LOCK_CFG (word 7)

======= ========== ===========================================================
Bits    Field      Meaning
======= ========== ===========================================================
7:0     CN0_LOCK   code-lock threshold, 0.25 dB-Hz
11:8    CODE_ON    runs above the threshold to gain code lock (0 means 16)
15:12   CODE_OFF   runs below the threshold to lose code lock (0 means 16)
23:16   PHASE_LOCK phase-lock threshold on LM, 2^-8
27:24   PHASE_ON   runs above to gain phase lock (0 means 16)
31:28   PHASE_OFF  runs below to lose phase lock (0 means 16)
======= ========== ===========================================================

CH_OVR_CODE_RATE and CH_OVR_CARR_RATE (words 8 and 9) hold the override code
rate (2^-32 chip per sample) and carrier rate (2^-32 cycle per sample).

``ch_bj_cfg`` is not used by dm_trk.

Coefficients from loop bandwidth
--------------------------------

Firmware computes the coefficients from the noise bandwidth Bn, the loop
update interval ``Tu = N x Td`` (Td = 4 ms for E1, 1 ms for GPS) and
fs = 56.25 MHz. With ``c = 2^32 / fs`` (76.3549 LSB per Hz), the real
coefficient values are:

============== ================================================================
Coefficient    Value
============== ================================================================
DLL_K1         ``4 Bn * 2^33 / (Gd * fs)`` first order, ``2 sqrt(2) w0 * 2^33 / (Gd * fs)`` second order
DLL_K2         ``w0^2 Tu * 2^33 / (Gd * fs)``, ``w0 = Bn / 0.53``
PLL_K1         ``a2 w0 c`` (``a2 = 1.414``, ``w0 = Bn / 0.53``) second order, ``b3 w0 c`` (``b3 = 2.4``, ``w0 = Bn / 0.7845``) third order
PLL_K2         ``w0^2 Tu c`` second order, ``a3 w0^2 Tu c`` (``a3 = 1.1``) third order
PLL_K3         ``w0^3 Tu^2 c`` (third order)
FLL_K1         ``4 Bf c`` for an FLL noise bandwidth Bf
============== ================================================================

w0 is in rad/s for the PLL and DLL formulas and the carrier terms are in
2^-48 cycle per sample per 2^-16 cycle, which is where the factor c comes
from. ``Gd`` is the DLL discriminator gain per chip of code error,
``Gd = 2 |R'(d/2)| / R(d/2)`` for an early-late spacing d and the normalized
autocorrelation R of the replica against the received signal. For BPSK
``Gd = 2 / (1 - d/2)`` and for BOC(1,1) with ``d <= 1/3`` chip
``Gd = 6 / (1 - 3d/2)``. Firmware chooses ``S`` as the largest exponent that
keeps ``M < 65536`` and rounds M.

The update is applied one dump later than the end of the dump it comes from,
so these continuous-time formulas hold for ``Bn Tu`` up to about 0.05. Above
that, firmware must use a discrete design that includes the one-dump delay.

The loop states carry over a change of coefficients. ACC of a wide
third-order PLL holds a noisy frequency ramp that a narrow loop removes only
slowly, so a narrow PLL (for example one for 100 ms coherent integration)
should be second order, or be entered through FLL_PLL, which clears ACC.

Records
-------

Correlator-dump record (16 beats, type ``DM_REC_DUMP``). Words 0 to 10 are
fixed by the interface. Header bits [14:9] are dump flags 0 to 5, bit 15
(OVERRIDE) is set when the update carried override rates, and bit 30 is the
GPS flag. Bit 8 and bits [63:32] are 0, and dm_dma fills in DROP and the
sequence number. A partial dump runs no loops and sends no update, so its
OVERRIDE bit and its words 11 to 15 are 0. Words 11 to 15 of a full dump:

====== ========= ==============================================================
Word   Bits      Field
====== ========= ==============================================================
11     15:0      e (0 on a run without a complete sum)
11     31:16     phi (0 on a run without a complete sum)
11     47:32     f (0 when invalid or without a complete sum)
11     63:48     m, this dump's phase-lock statistic
12     31:0      code rate commanded by the loops
12     63:32     carrier rate commanded by the loops
13     23:0      R after the run
13     56:32     LM after the run
14     15:0      status word after the run
14     23:16     code-lock counter
14     31:24     phase-lock counter
14     39:32     FLL counter
14     44:40     coherent count after the run
14     45        the coherent sum was complete
14     46        f was valid
14     47        the channel was wiped
14     48        the run performed the full initialization
14     49        the run started in LOST with COAST set
14     50        a carrier step was applied
14     52:51     jump carried by the update
14     53        override was active
14     54        the update was withheld because the channel restarted during
                 the run
15     63:0      not_before of the update
====== ========= ==============================================================

Unlisted bits are 0. Bit 48 is set only when the run initializes the loop and
lock state (the channel was not initialized or the dump carries START), not
when the filters alone are reinitialized after override. Bit 49 is set on
every full run that starts in LOST with COAST set, whether or not the coherent
sum is complete. Bits 52:51 hold the same jump code as ``upd_jump``.

Event record (8 beats). Word 0 holds type ``DM_REC_EVENT``, the event code in
[23:16] and the channel in [31:24]. For lock events (0x10 to 0x13), word 1 is
the end index of the dump (first index + length), words 2, 3 and 4 are words
14, 13 and 12 of the dump record of the same run, word 5 is the dump's first
index, and words 6 and 7 are 0. Events forwarded from the engines carry ``ev_index`` in word 1 and
0 in words 2 to 7, with ``ev_code`` as the event code (``DM_EVT_START_LATE``
and ``DM_EVT_UPDATE_LATE``). The engine's event port carries no other field,
so word 2 of a start-late event is 0.

Each engine's events enter a FIFO of 8 entries. An event that finds it full is
dropped, and the engine's bit of ``trk_evt_overrun`` pulses. The writer holds
the record it is sending in its own register and frees the FIFO entry when the
record starts, so the record being sent takes no FIFO place. With the event
port stalled and the writer sending one of its events, an engine has nine
events accepted before the next is dropped, and eight when the writer is
sending a record of another source. Lock events enter
a FIFO of 4 entries, and a run does not finish until there is room for its
events, so they are never dropped. The event writer serves the ENGINES + 1
FIFOs round-robin, one whole record at a time. dm_dma holds
``s_trk_evt_ready`` high after reset, so a record leaves in 8 cycles.

Status
------

``trk_status`` holds 16 bits per channel (channel c at ``[16c + 15 : 16c]``),
updated at the end of each run:

======= ========= =============================================================
Bits    Field     Meaning
======= ========= =============================================================
9:0     CN0       C/N0, 1/16 dB-Hz
10      CODE_LOCK code-lock state is LOCKED
11      PHASE     phase lock
13:12   MODE      carrier mode: 0 FLL, 1 FLL_PLL, 2 PLL
14      OVERRIDE  the last run used override rates
15      INIT      the channel's loop state is initialized
======= ========= =============================================================

Reset clears every status word, every slot, every pending request and FIFO,
the initialized bits, the stale bits and the run tags. The state RAM is not reset, and no run reads it for a
channel before initializing that channel.

Ports
-----

ENGINES is 4 or 1, and the channel count NCH is 8 x ENGINES. Flat per-engine
buses hold engine e at the e-th field, lowest first.

======================= ===== ============== ==================================
Port                    Dir   Width          Description
======================= ===== ============== ==================================
clk                     in    1              core clock
rst_n                   in    1              synchronous reset, active low
dump_valid              in    ENGINES        dump strobe
dump_channel            in    5 x ENGINES    global channel
dump_sums               in    384 x ENGINES  VE, E, P, L, VL, data P (I, Q)
dump_first_index        in    64 x ENGINES   first sample index
dump_length             in    18 x ENGINES   samples
dump_code_phase         in    44 x ENGINES   chip [43:32], fraction [31:0]
dump_epoch              in    5 x ENGINES    code count in the secondary period
dump_second             in    16 x ENGINES   secondary-period count
dump_jumps              in    8 x ENGINES    jump count
dump_slews              in    8 x ENGINES    slew count
dump_code_rate          in    32 x ENGINES   code rate in force
dump_carr_rate          in    32 x ENGINES   carrier rate in force
dump_flags              in    8 x ENGINES    engine dump flags
dump_run                in    4 x ENGINES    run tag
upd_valid               out   ENGINES        update strobe
upd_channel             out   5 x ENGINES    global channel
upd_code_rate           out   32 x ENGINES   new code rate
upd_carr_rate           out   32 x ENGINES   new carrier rate
upd_jump                out   2 x ENGINES    0 none, 1 +0.5 chip, 2 -0.5 chip
upd_not_before          out   64 x ENGINES   earliest sample index
ch_loop_cfg             in    320 x 32       per-channel loop words
ch_bj_cfg               in    16 x 32        not used
bj_valid                in    1              bump-jump request
bj_channel              in    5              channel
bj_dir                  in    2              1 +0.5 chip, 2 -0.5 chip
bj_verified             in    32             handoff verified per channel
sync_done               in    32             secondary-code sync per channel
sync_polarity           in    32             pilot polarity per channel
sync_step_valid         in    1              carrier step request
sync_step_channel       in    5              channel
sync_step_dir           in    1              0 +125 Hz, 1 -125 Hz
restart_valid           in    ENGINES        START or STOP accepted (pulse)
restart_channel         in    5 x ENGINES    its global channel
restart_run             in    4 x ENGINES    its run tag
sec_codes               in    4 x 25         SEC_CODE0 to SEC_CODE3, chip k at bit k,
                                             1 is -1
ch_sec_sel              in    2 x 32         secondary code of each channel
ev_valid                in    ENGINES        engine event strobe
ev_channel              in    5 x ENGINES    global channel
ev_code                 in    8 x ENGINES    event code
ev_index                in    64 x ENGINES   sample index
m_rec_valid             out   1              dump record beat, to ``s_dump_*``
m_rec_ready             in    1
m_rec_data              out   64
m_rec_last              out   1
m_evt_valid             out   1              event record beat, to ``s_trk_evt_*``
m_evt_ready             in    1
m_evt_data              out   64
m_evt_last              out   1
trk_status              out   512            status words
trk_dump_overrun        out   ENGINES        a dump was dropped (pulse)
trk_evt_overrun         out   ENGINES        an engine event was dropped (pulse)
trk_stale               out   32             stale bit per channel, to dm_regs
trk_slot_tags           out   320            {occupied, tag} of both entries per
                                             channel, to the engines
feed_valid              out   1              dump feed beat
feed_channel            out   5              global channel
feed_flags              out   8              engine dump flags
feed_sums               out   384            sums in the order of ``dump_sums``
feed_first_index        out   64             first sample index
feed_length             out   18             samples
feed_epoch              out   5              code count in the secondary period
feed_second             out   16             secondary-period count
feed_jumps              out   8              jump count
feed_slews              out   8              slew count
feed_hold               in    1              no read while high, from ``dm_sync``
======================= ===== ============== ==================================

``sec_codes`` and ``ch_sec_sel`` come from dm_regs (its ``sec_code`` and
``ch_sec_sel`` outputs), ``restart_valid``, ``restart_channel`` and
``restart_run`` are the engines' ``run_valid``, ``run_channel`` and
``run_tag``, ``trk_stale`` goes to the dm_regs input of that name,
``trk_slot_tags`` goes to the engines (80 bits each), and ``ch_loop_cfg`` holds the active loop words of every
channel. The record ports follow the handshake of dm_dma's record
ports: a beat moves when valid and ready are both high, and ``last`` marks the
final beat of a record.
