dm_bj bump-jump unit
====================

dm_bj watches every dump of every channel on the dump feed of ``dm_trk``. For
each full pilot dump it compares the power of the very early and very late
taps, half a chip either side of the prompt, with the prompt power. Two
up/down counters per channel count how often a side tap beats the prompt, and
when one reaches the channel's threshold dm_bj asks ``dm_trk`` for a jump of
half a chip toward that side. After every channel start it also runs a
handoff verification, and the channel may gain code lock in ``dm_trk`` only
once the verification has passed. Every request and every verification
outcome leaves as an event record.

The feed brings one dump at a time, at least 16 cycles apart, so one
pipeline of seven stages serves all 32 channels. The per-channel state is
held in flops. A feed beat is reduced to three powers, the channel's state is
read, a decision is made and the state is written back before the next beat
can arrive.

============== ================================================================
Module         Contents
============== ================================================================
dm_bj          feed capture, block scaling, squares, powers and compares
dm_bj_chan     per-channel counters, freeze and verification state, decisions,
               requests, status words and event entries
dm_bj_evt      event FIFO, loss count and event record writer
============== ================================================================

Jump and freeze
---------------

The very early tap leads the prompt by the VE spacing and the very late tap
trails it by the same amount. Bump-jumping assumes a VE spacing of half a chip
(``0x8000`` in CH_SPACING), which firmware must set on every channel that has
BJ_ENABLE. dm_bj cannot see the spacing and does not check it.

When the very early tap holds the peak, the prompt lies half a chip behind it,
so the request is ``DM_JUMP_LATE`` (+0.5 chip). When the very late tap holds
it, the request is ``DM_JUMP_EARLY`` (-0.5 chip).

A request made from dump *k* reaches ``dm_trk`` while that dump's loop run is
still going, so the update of dump *k* carries the jump. The update applies at
the boundary that ends dump *k* + 1, which was integrated before the jump and
still shows the old jump count. The jump shows first in dump *k* + 2, which
carries the JUMPED flag and the new count and is partial. A request that
reaches ``dm_trk`` after the update of dump *k* has been sent goes out with
the next update instead, and the jump shows one dump later.

After a request the channel is frozen. Its counters do not move, it makes no
further request, and its verification does not advance, until a dump of the
channel shows a jump count other than the one of the dump that made the
request. That dump ends the freeze and clears the counters. A dump that
arrives while the channel is frozen is never used for a decision, even the
one that ends the freeze.

If the jump never shows, because ``dm_trk`` lost the request or the engine
discarded the pending jump, the eighth dump of the channel after the
requesting dump that still shows the old count ends the freeze. It sets the
TIMEOUT bit of the status word, which stays set until the next start, clears
the counters and is itself not used for a decision. Normal operation shows
the jump in the second dump after the request, or the third when a partial
dump holds the move back, so eight dumps leave a wide margin.

Feed handling
-------------

Each feed beat of channel *c* is handled in the following order. A beat for
a channel at or above 8 x ``ENGINES`` is ignored. ``ch_bj_cfg``,
``ch_bj_enable``, ``ch_pilot_replica`` and ``trk_status`` of the channel are
sampled in the cycle of the feed beat.

1. **Start.** With the START flag the channel's state is reset: both counters
   0, not frozen, freeze age 0, verification state VERIFY with run and window
   counts 0, request count 0, last direction 0, TIMEOUT clear.
2. **Jump seen.** When the channel is frozen and ``feed_jumps`` differs from
   the stored count, the freeze ends, and the counters and the run count are
   cleared. When the channel is frozen and the count is the same, the freeze
   age increments, and on reaching 8 the freeze ends by timeout as above.
   When the channel is not frozen and the dump carries JUMPED, the counters
   and the run count are cleared (a jump that dm_bj did not request, see
   below).
3. **Mode change and slew.** With MODE_APPLIED or SLEWED the counters and the
   run count are cleared. A slew moves the code phase on which the counts
   were gathered, and a mode change can change the replica or the threshold.
4. **Decision.** The dump is a decision when the channel was not frozen after
   step 1 (before step 2), the dump is not PARTIAL, and BJ_ENABLE is 1. A
   dump that is not a decision changes nothing more.

A decision updates the counters, may request a jump, and advances the
verification, all from the powers below. With BJ_ENABLE 0 a full dump that
would otherwise be a decision sets both counters and the run count to 0 and
leaves everything else as it is.

Powers and compares
-------------------

The six pilot values VE I, VE Q, P I, P Q, VL I and VL Q (32 bits signed,
``feed_sums`` words 0, 1, 4, 5, 8 and 9) are scaled by a common shift to 16
bits, squared and summed.

* ``o`` is the OR over the six values of ``x XOR sext(x[31])`` and ``p`` the
  index of the most significant 1 of ``o`` (0 when ``o`` is 0).
* The shift is ``s = p - 14`` when ``p > 14`` and 0 otherwise (0 to 16).
* Each value becomes ``n = x >>> s``, so ``-2^15 <= n < 2^15``.
* ``VE2 = n_VEI^2 + n_VEQ^2``, ``P2 = n_PI^2 + n_PQ^2`` and
  ``VL2 = n_VLI^2 + n_VLQ^2``, each an unsigned 32-bit value (at most 2^31).

Small dumps keep their full resolution, and the compares below are exact on
the scaled values. No rounding takes place anywhere.

With the effective threshold ``T = THRESHOLD`` (32 when the field is 0), the
decision on a BOC(1,1), CBOC(+) or CBOC(-) channel is:

* ``early_win = VE2 > P2 and VE2 > VL2``, ``late_win = VL2 > P2 and VL2 > VE2``
  (at most one wins, and a tie wins nothing);
* early counter: ``e' = e + 1`` when ``early_win``, otherwise
  ``e' = min(max(e - 1, 0), T - 1)``; the late counter ``l'`` likewise with
  ``late_win``;
* a request is made when ``early_win and e' >= T`` (``DM_JUMP_LATE``) or
  ``late_win and l' >= T`` (``DM_JUMP_EARLY``).

A request freezes the channel, stores ``feed_jumps`` of the dump, clears the
freeze age, sets both counters and the run count to 0, increments the request
count (8 bits, wrapping) and stores the direction. Otherwise the counters take
``e'`` and ``l'``. After every decision both counters are below T, so they fit
in 5 bits, unless the threshold has been lowered since the last decision, in
which case the next decision brings them below it.

A BPSK replica has no side peak. On a BPSK channel a decision sets both
counters to 0 and never requests a jump. Its verification runs as on any other
replica.

Handoff verification
--------------------

The verification state of a channel is VERIFY, PASSED or FAILED. Reset and
every start put it in VERIFY. Each decision of a channel in VERIFY does the
following.

* The window count increments (13 bits, saturating at 8191).
* The dump qualifies when ``P2 > VE2``, ``P2 > VL2`` and the CN0 field of the
  channel's ``trk_status`` (1/16 dB-Hz) is at least
  ``320 + 32 x CN0_MIN``, that is 20 + 2 CN0_MIN dB-Hz. The run count becomes
  ``run + 1`` when the dump qualifies and 0 otherwise.
* When the run count reaches ``PASS`` (16 when the field is 0) the state
  becomes PASSED and a 0x31 event is written.
* Otherwise, when the window count has reached ``32 << WINDOW`` and the
  decision made no request, the state becomes FAILED, ``bj_irq_fail`` pulses
  and a 0x32 event is written.

A qualifying dump never wins a side, so a pass and a request never meet. A
request in the decision that reaches the window holds the failure back until
a later decision without one, so each feed beat gives at most one event.

The status word of ``dm_trk`` is that of the channel's previous loop run, and
a START clears it, so the first full dump after a start never qualifies. A
channel that handed off on a side peak makes its jump first, and its run count
starts again from the first decision after the jump. A channel with no signal
rarely has the prompt above both side taps for PASS dumps in a row with C/N0
above the floor, so its window runs out and it fails.

The outcome holds until the next start. Jumps go on after PASSED or FAILED.
``bj_verified[c]`` is 1 while the channel's state is PASSED or its BJ_ENABLE
is 0. The decisions, which need BJ_ENABLE, are the only way the state
advances, so enabling bump-jumping on a running channel keeps it from
gaining code lock until it has passed. A channel that is already locked
stays locked, because ``dm_trk`` holds only the gain of lock on
``bj_verified``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - request from a dump that carries SLEWED (a whole-period slew, so the
       dump is full)
     - the slew clears the counters first, then the dump is a decision; with
       a threshold of 1 it can request
   * - request pending in the engine when a firmware slew applies at the same
       boundary
     - both moves apply together and the dump shows JUMPED and SLEWED and the
       new count, which ends the freeze; a slew that applied one boundary
       earlier makes the next dump partial and the jump shows a dump later
   * - request pending when the channel is stopped
     - the engine clears its pending jump, no more dumps arrive, and the
       channel stays frozen; the next START resets it
   * - request pending when a mode change applies
     - the mode applies first and the jump at the same boundary; the dump
       shows MODE_APPLIED and the new count and clears the counters; the new
       CH_BJ is in force from one cycle after the mode applies, so the dump
       that ended at that boundary is already judged with it
   * - BJ_ENABLE cleared while frozen
     - the freeze still ends on the new count or by timeout; no further
       request is made while BJ_ENABLE is 0
   * - restart while frozen
     - the START dump resets the channel, ending the freeze; the engine
       cleared its pending jump at the start
   * - jump that dm_bj did not request (JUMPED while not frozen)
     - the counters and the run count are cleared; this follows a timeout
       after which the jump applied late, or a request that ``dm_trk`` still
       held when the channel stopped and sent with the first update of the
       next run
   * - feed beat of a channel during reset
     - ignored

Configuration
-------------

CH_BJ (16 bits of ``ch_bj_cfg`` per channel, channel *c* at
``[16c + 15 : 16c]``) belongs to the channel's shadow set and becomes active
with the other loop fields, at an accepted start or one cycle after a mode
applies (``registers.rst``).

======= ========== ===========================================================
Bits    Field      Meaning
======= ========== ===========================================================
4:0     THRESHOLD  counter value that requests a jump (0 means 32)
8:5     PASS       qualifying dumps in a row that pass the verification
                   (0 means 16)
11:9    WINDOW     the verification fails after ``32 << WINDOW`` decisions
                   (32 to 4,096)
15:12   CN0_MIN    C/N0 floor of a qualifying dump, 20 + 2 CN0_MIN dB-Hz
======= ========== ===========================================================

``ch_bj_enable[c]`` is BJ_ENABLE of CH_MODE and ``ch_pilot_replica`` the
PILOT_REPLICA field (0 BPSK, 1 BOC(1,1), 2 CBOC(+), 3 CBOC(-)), two bits per
channel.

The statistics bench (``bjstat_pullout`` and ``bjstat_falsejump``) runs with
THRESHOLD 10, PASS 8, WINDOW 3 (256 decisions) and CN0_MIN 4 (28 dB-Hz) on a
CBOC(-) pilot with 4 ms dumps, and these are the recommended settings for
such a channel. A side tap beats the prompt in about one decision in ten at
35 dB-Hz on the main peak, so a threshold much below 10 gives false jumps.
At low C/N0 the runs of qualifying dumps are short, so a larger PASS needs a
larger WINDOW to avoid failing good handoffs.

Status
------

``bj_status`` holds 16 bits per channel (channel *c* at ``[16c + 15 : 16c]``),
shown in CH_BJ_STATUS.

======= ========= =============================================================
Bits    Field     Meaning
======= ========= =============================================================
0       VERIFIED  the verification passed since the last start
1       FAILED    the verification failed since the last start
2       FROZEN    a request is outstanding
3       TIMEOUT   a requested jump did not show within 8 dumps since the last
                  start
5:4     DIR       direction of the last request since the last start (0 none,
                  1 +0.5 chip, 2 -0.5 chip)
7:6     zero
15:8    REQUESTS  jump requests since the last start, wrapping
======= ========= =============================================================

Reset clears every status word.

Timing
------

A feed beat in cycle *t* is captured at the end of cycle *t*. The shift is
found in cycle *t* + 1, the values are scaled in *t* + 2, squared in *t* + 3,
summed in *t* + 4 and compared in *t* + 5, where the channel's state is also
read. The decision is made in *t* + 6. In cycle *t* + 7 ``bj_valid``,
``bj_irq_jump`` and ``bj_irq_fail`` are high for one cycle when the decision
asks for them, and the new status word and ``bj_verified`` are visible. A
beat that arrives 16 cycles later therefore sees the state written by this
one. ``bj_irq_jump`` pulses with every ``bj_valid``.

``bj_verified[c]`` in cycle *u* is VERIFIED of the status word in cycle *u*
OR NOT ``ch_bj_enable[c]`` of cycle *u* - 1. Outputs of channels at or above
8 x ``ENGINES`` are 0.

Event records
-------------

Every event is an eight-beat record of type ``DM_REC_EVENT``. Its event
index (word 1) is the end of the deciding dump, ``feed_first_index +
feed_length`` (64 bits, wrapping), which is the first sample of the
integration that follows it.

====== ========= ==============================================================
Word   Bits      Field
====== ========= ==============================================================
0      3:0       4 (event)
0      9         LOST: events were lost since the previous event that entered
                 the FIFO
0      23:16     code: 0x30 jump requested, 0x31 verification passed, 0x32
                 verification failed
0      31:24     channel
1      63:0      end index of the deciding dump
2      1:0       direction of the request (0x30), 0 otherwise
2      15:8      ``feed_jumps`` of the deciding dump
2      23:16     ``feed_slews`` of the deciding dump
2      29:24     early counter ``e'`` of the decision
2      37:32     late counter ``l'`` of the decision
2      63:48     status word after the decision
3      31:0      VE2
3      63:32     P2
4      31:0      VL2
4      36:32     shift s
4      63:48     ``trk_status`` word of the channel sampled with the beat
5      15:0      CH_BJ sampled with the beat
5      17:16     PILOT_REPLICA sampled with the beat
5      24:20     run count after the decision
5      44:32     window count after the decision
5      63:46     ``feed_length`` of the deciding dump
7      15:0      events lost since reset, saturating at 65,535
====== ========= ==============================================================

Unlisted bits and word 6 are 0. Bits [63:32] of word 0 are 0, and ``dm_dma``
fills in DROP and the sequence number. ``e'`` and ``l'`` are the values the
decision computed, before a request clears them, so the winning counter of a
0x30 event equals T. They are 0 on a BPSK channel.

Event FIFO
----------

A decision writes its event into a FIFO of 8 entries in cycle *t* + 6. The
writer takes the oldest entry into its own record register when it is idle,
so the record being sent takes no FIFO place, and sends one beat each cycle in
which ``m_evt_ready`` is high. A record leaves ``m_evt_valid`` low for one
cycle after its last beat. ``m_evt_data`` and ``m_evt_last`` are stable while
``m_evt_valid`` is high and ``m_evt_ready`` low.

Each feed beat gives at most one event and beats are at least 16 cycles
apart. ``dm_dma`` holds its channel-event port ready, and ``dm_rec_mux``
shares it with ``dm_sync`` and ``dm_ifm`` by whole eight-beat records in
turn, so a record of dm_bj waits at most for one record of each other
source. The writer therefore drains one record in at most 27 cycles, or 18
while ``dm_ifm`` sends nothing. In a burst of all 32 channels deciding back
to back the FIFO then holds at most 13 events, or four, so eight entries
hold such a burst only while ``dm_sync`` and ``dm_ifm`` do not both send a
record in every turn. Events beyond that are lost and counted as below.

An event that finds the FIFO full is lost. The loss count (16 bits,
saturating) increments, and the next event that enters the FIFO carries LOST
and the count. Requests, pulses and status are never held back by the record
port.

Reset
-----

``rst_n`` is synchronous and active low. While it is low the feed is
ignored. At each edge at which it is low ``bj_valid``, ``bj_irq_jump``,
``bj_irq_fail`` and ``m_evt_valid`` go low, every channel's state returns to
that after a start (not frozen, counters 0, VERIFY), the FIFO and the writer
are emptied and the loss count is cleared, so these hold from the cycle after
the first cycle of the reset. A record in the middle of being sent is
abandoned. A feed beat in the first
cycle after reset is handled normally. The datapath registers of the pipeline
and the FIFO entries are not reset, because each is written before it is
read.

Ports
-----

ENGINES is 4 or 1, and the channel count NCH is 8 x ENGINES.

======================= ===== ============== ==================================
Port                    Dir   Width          Description
======================= ===== ============== ==================================
clk                     in    1              core clock
rst_n                   in    1              synchronous reset, active low
feed_valid              in    1              one dump in this cycle
feed_channel            in    5              global channel
feed_flags              in    8              engine dump flags
feed_sums               in    384            VE, E, P, L, VL, data P, I then Q
feed_first_index        in    64             first sample index
feed_length             in    18             samples
feed_epoch              in    5              code count, not used
feed_second             in    16             secondary count, not used
feed_jumps              in    8              jump count at the first sample
feed_slews              in    8              slew count at the first sample
ch_bj_cfg               in    16 x 32        active CH_BJ per channel
ch_bj_enable            in    32             active BJ_ENABLE per channel
ch_pilot_replica        in    2 x 32         active PILOT_REPLICA per channel
trk_status              in    16 x 32        ``dm_trk`` status words
bj_valid                out   1              jump request, one cycle
bj_channel              out   5              channel of the request
bj_dir                  out   2              1 +0.5 chip, 2 -0.5 chip
bj_verified             out   32             handoff verified or BJ disabled
bj_status               out   16 x 32        status words
bj_irq_jump             out   1              IRQ_STATUS bit 18 event
bj_irq_fail             out   1              IRQ_STATUS bit 19 event
m_evt_valid             out   1              event record beat
m_evt_ready             in    1
m_evt_data              out   64
m_evt_last              out   1              last beat of a record
======================= ===== ============== ==================================

``bj_channel`` and ``bj_dir`` hold their values between requests.

Verification of the unit
------------------------

The unit testbench (``dv/unit/bj``) drives the feed directly and compares
every request, pulse, status word, ``bj_verified`` level and event record with
a reference model written in C from this document. A C stand-in for the
engines and the loop processor answers each request as the engine would,
applying the jump at the boundary after the next one, so the dump integrated
before the jump always reaches the unit after the request. The record port
sees random backpressure, and every test starts from a random initial state
with the checker's assertions on.

=============== ================================================================
Test            Case
=============== ================================================================
``bj_random``   32 channels with random peaks, replicas, settings, starts,
                stops, slews, partial dumps, lost and late requests
``bj_layout``   the same with ENGINES = 1, with beats for absent channels
``bj_r3``       threshold 1 and 3 from both side peaks: one jump each, none
                on the dump integrated before the jump
``bj_meet``     a request meeting a slew at the same boundary, a slew one
                boundary earlier, a SLEWED deciding dump, a stop and restart,
                a mode change at the jump and one that clears BJ_ENABLE
``bj_bpsk``     BPSK on both side peaks and on the main peak
``bj_restart``  restart while frozen, with the jump lost and with it pending
``bj_verify``   a pass, a side-peak handoff that jumps and passes, a no-peak
                and a low-C/N0 handoff that fail, BJ_ENABLE 0
``bj_timeout``  a lost request that times out and a request one update late
``bj_reset``    resets in mid-traffic, some while an event loss is pending,
                each followed by beats that give events in the first cycles
``bj_stall``    long record-port stalls that lose events and count them
=============== ================================================================

The bump-jump statistics (pull-in from half a chip at 40 dB-Hz and false
jumps at 35 dB-Hz) are not measured by these tests.
