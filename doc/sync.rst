dm_sync secondary-code sync unit
================================

dm_sync finds the 100 ms secondary-code boundary of every E1 channel, sets
the channel's code count to it with a slew of whole code periods, and then
tells dm_trk to wipe the pilot with the CS25 code. It also recognizes a
carrier loop that has settled 125 Hz away from the signal and steps it back,
resolves the polarity of the data symbols, and packs the E1-B soft symbols
into records.

The unit sees every dump on the dump feed of dm_trk. A beat is processed by a
pipeline of 15 cycles, so one beat is finished before the next can
arrive 16 cycles later. The pipeline reads the channel's state from a
single-port RAM when the beat arrives and writes it back before its end
(see Storage). It shifts the sign of the pilot prompt into a 25-dump history,
forms the 25 rotations of the channel's secondary code and the 25 rotations
of the code times an alternating sequence, and counts the mismatches of all
50 hypotheses at once with pipelined popcounts. Records leave through a queue
of 64 records in a second single-port RAM, and a writer turns each record
into one 64-byte unit on ``m_rec``.

============== ==============================================================
Module         Contents
============== ==============================================================
dm_sync        beat capture, channel state RAM, requests, outputs
dm_sync_fsm    state machine and the results of a beat
dm_sync_beat   magnitudes, sign history, code-count checks, soft symbol,
               step power and slew chips
dm_sync_corr   50 hypotheses, popcounts, match, encoding and offset
dm_sync_rec    queue decisions, queue-loss flags, record images and their
               writes
dm_sync_queue  record queue RAM, occupancy and record writer
============== ==============================================================

Conventions
-----------

*c* is the channel of a beat and *K* its ``feed_epoch``. ``sums`` word *w* is
``feed_sums[32w + 31 : 32w]``, so the pilot prompt is P_I = word 4 and
P_Q = word 5, and the data prompt is D_I = word 10. The channel's secondary
code C is ``sec_code[25s + 24 : 25s]`` with ``s = ch_sec_sel[2c + 1 : 2c]``,
and a bit of 1 is the chip value -1. The phase-lock bit of the channel is
``trk_status[16c + 11]``. A dump is full when its PARTIAL flag is 0. All
arithmetic on code counts is modulo 25, written ``mod 25`` with a result in
0 to 24. SYNC_CFG, ``sec_code``, ``ch_sec_sel``, ``trk_status``, the
channel's slew-sent bit and whether the slew request register is free are
sampled in the cycle of the beat.

Channel state
-------------

Each channel has the following state. It is cleared by reset and by a beat
with the START or the GPS flag.

============ ===== ===========================================================
State        Bits  Meaning
============ ===== ===========================================================
STATE        3     0 SEARCH, 1 CONFIRM, 2 SLEW, 3 SYNCED, 4 STEP_MEASURE,
                   5 STEP_SETTLE, 6 STEP_AFTER, 7 STEP_BACK
HIST         25    pilot prompt signs of the last full dumps, newest in bit 24
FILL         5     valid signs in HIST, 0 to 25
LAST_EPOCH   5     *K* of the last full E1 dump, with a valid bit
LAST_SLEWS   8     ``feed_slews`` of the last full E1 dump
D            5     code-count offset of the candidate, 0 to 24
HALF         1     the candidate is a half-rate pattern
POL          1     pilot polarity of the candidate or of the sync
COUNT        5     dumps counted in the current state
BEFORE, ACC  32    prompt power before a step, power accumulator
DATA_POL     1     data polarity applied to the symbols
STEPS        3     carrier steps since the start, wrapping
symbols      --    open symbol record: count, first index, first number,
                   first code count, polarity and 16 soft symbols
NUMBER       32    number of the next symbol
============ ===== ===========================================================

NUMBER is cleared only by reset, so symbol numbers of a channel run on across
restarts.

Beat processing
---------------

Every beat sets the GPS status bit to its GPS flag, and is then handled in
the following order.

1. START or GPS flag: an open symbol record of the channel is closed and
   queued, and the channel state other than NUMBER is cleared (STATE is
   SEARCH). ``sync_done[c]`` and ``sync_polarity[c]`` become 0, without an
   event record or interrupt, because a start is commanded by firmware.
   Nothing more is done.
2. A partial dump has no further effect, except the check dump of a slew
   (SLEW, below).
3. A full E1 dump computes ``sign = P_I[31]``, ``cont`` (LAST_EPOCH is valid
   and *K* = LAST_EPOCH + 1 mod 25) and ``slewed`` (LAST_EPOCH is valid and
   ``feed_slews`` differs from LAST_SLEWS). The state machine below runs,
   and LAST_EPOCH, its valid bit and LAST_SLEWS then take *K* and
   ``feed_slews``.

Sign history
~~~~~~~~~~~~

In SEARCH, CONFIRM and SYNCED a full E1 dump updates the history. When the
phase-lock bit is 0, FILL becomes 0 and HIST is kept. Otherwise
``HIST = {sign, HIST[24:1]}``, and FILL becomes ``min(FILL + 1, 25)`` when
``cont`` is 1 and 1 when it is 0. In SEARCH and CONFIRM a dump that clears or
restarts the history (phase lock 0 or ``cont`` 0) also returns STATE to
SEARCH.

Correlation
~~~~~~~~~~~

With the updated history H, dump *j* of the window (0 oldest, 24 newest) is
in ``H[j]``. For *r* from 0 to 24, ``R_r[j] = C[(r + j) mod 25]`` and
``A[j] = j mod 2``. The mismatch counts are

* ``n_r = popcount(H XOR R_r)``, the normal hypotheses,
* ``h_r = popcount(H XOR R_r XOR A)``, the half-rate hypotheses.

With E = MAX_ERRORS, a hypothesis matches with polarity 0 when its count is at
most E and with polarity 1 when it is at least 25 - E. The half-rate
hypotheses are left out when STEP_OFF is 1. The evaluation has a unique match
when exactly one of the 100 (hypothesis, polarity) pairs matches. It then
gives *r*, HALF and POL, and the offset ``D = (r - K - 1) mod 25``. D is the
number of code periods by which the channel's code count lags the signal's
secondary-code chip, and it stays constant from dump to dump.

An evaluation is made only on a full E1 dump whose updated FILL is 25.

State machine
~~~~~~~~~~~~~

SEARCH
   An evaluation with a unique match stores D, HALF and POL, clears COUNT and
   enters CONFIRM.

CONFIRM
   Every dump that keeps the history increments COUNT. When COUNT reaches 25,
   so that the window holds none of the signs of the candidate's window, the
   evaluation is compared with the candidate. It confirms when it has a
   unique match with the same D and HALF and, for a normal candidate, the
   same POL. A half-rate candidate does not compare POL, because the phase
   of the alternating sequence within the window changes with every dump. A
   confirmed normal candidate enters SLEW and a confirmed half-rate
   candidate enters STEP_MEASURE, both with COUNT and ACC cleared. An
   evaluation that does not confirm but has a unique match becomes the new
   candidate with COUNT cleared. Otherwise STATE returns to SEARCH. Evaluations
   while COUNT is below 25 are not used.

SLEW
   On entry the channel's slew-sent bit is cleared and the slew request is
   loaded if the request register is free. The request carries
   ``sync_slew_chips = Ds * 4092``, where ``Ds = D`` for D <= 12 and D - 25
   otherwise, so a slew moves the code count forward by D periods with the
   smallest move. The handshake on ``sync_slew_ready`` sets the channel's
   slew-sent bit. On each later full dump of the channel:

   * slew-sent 0: the request is loaded if the register is free (a request
     of this channel that is still held counts as loaded);
   * slew-sent 1 and ``slewed`` 1: the dump is the check dump (below);
   * slew-sent 1 and ``slewed`` 0: COUNT is incremented, and at 8 the
     channel returns to SEARCH with FILL 0, because the slew was replaced.

   With slew-sent 1, the first E1 dump, full or partial, whose
   ``feed_slews`` differs from LAST_SLEWS is the check dump. It starts at
   the boundary where the slew applied, so a bump jump applied there is in
   it too. Its expected code count is LAST_EPOCH + 1 + D mod 25, less one
   when it carries JUMPED and its length is below 2^16 samples. That short
   dump is the half chip left after a -0.5 chip jump, which takes the
   phase back into the previous code period, while a +0.5 chip jump leaves
   the code count as it is and only shortens the dump. When *K* equals the
   expected count the channel enters SYNCED, otherwise it returns to SEARCH
   with FILL 0. LAST_EPOCH, its valid bit and LAST_SLEWS then take *K* and
   ``feed_slews`` of the check dump, also when it is partial.

   The phase-lock bit and the history are not used in SLEW.

Entering SYNCED
   A full check dump sets ``HIST = {sign, HIST[24:1]}`` and FILL = 1, and a
   partial one leaves HIST and sets FILL = 0, because its prompt covers only
   part of a code period. DATA_POL = POL XOR DATA_INVERT.
   ``sync_done[c]`` becomes 1 and ``sync_polarity[c]`` becomes POL at the end
   of the beat, the sync-gained record (0x40) and the polarity record (0x43)
   are queued in that order and ``sync_irq`` pulses.

SYNCED
   Every full E1 dump first yields a soft symbol (below) and then updates the
   history. Sync is lost, checked in this order, when

   1. the phase-lock bit is 0 (reason 2, FILL 0);
   2. ``slewed`` is 1 and ``cont`` is 0, because a slew moved the code count
      (reason 3);
   3. FILL is 25 and the errors at the synced phase reach the limit
      (reason 1). The synced phase is *r0* = (*K* + 1) mod 25, and the
      errors are ``n_r0`` when POL is 0 and ``25 - n_r0`` when POL is 1. The
      limit is LOSS, with 0 meaning 8.

   On a loss the open symbol record is closed after this beat's symbol,
   STATE becomes SEARCH with the history as updated, ``sync_done[c]`` and
   ``sync_polarity[c]`` become 0, the sync-lost record (0x41) is queued and
   ``sync_irq`` pulses. A jump does not end sync, because it leaves the code
   count in step with the signal, and a gap in the code counts without a slew
   only restarts the history.

STEP_MEASURE
   ACC gains the power of the dump and COUNT is incremented. At COUNT = 8
   BEFORE takes ACC, a step of +125 Hz is requested (``sync_step_dir`` 0),
   the step record is queued, STEPS is incremented, ``sync_irq`` pulses, and
   the channel enters STEP_SETTLE with COUNT cleared.

STEP_SETTLE
   COUNT is incremented, and at 2 the channel enters STEP_AFTER with COUNT
   and ACC cleared. dm_trk applies the step in the run of the next full dump
   and its rates reach the engine one dump later, so the two dumps skipped
   here are the last ones at the old frequency.

STEP_AFTER
   ACC gains the power of the dump and COUNT is incremented. At COUNT = 8 the
   power has fallen when ``ACC + (ACC >> 1) < BEFORE``. The channel then
   requests a step of -125 Hz, queues its step record with BACK set,
   increments STEPS, pulses ``sync_irq`` and enters STEP_BACK. Otherwise it
   returns to SEARCH with FILL 0.

STEP_BACK
   The second step of -125 Hz is requested and reported in the same way, and
   the channel returns to SEARCH with FILL 0. The two back steps take 250 Hz
   off, so a first step in the wrong direction is undone and the carrier
   ends 125 Hz on the other side. They are requested on two different full
   dumps, because dm_trk keeps only one pending step per channel.

The step states ignore the phase-lock bit and the history, so a PLL that
drops out after a step in the wrong direction does not stop the sequence.

The power of a dump is ``(|P_I| >> 4) + (|P_Q| >> 4)``, with ``|x|`` taken
as a 32-bit unsigned value (``|-2^31|`` = 2^31). Eight of them fit 32 bits.

Soft symbols
~~~~~~~~~~~~

A full E1 dump processed in SYNCED gives one soft symbol,
``v = sat((DATA_POL ? -D_I : D_I) >>> SYMBOL_SHIFT)``, where the negation is
exact (33 bits) and ``sat`` limits to -127 to 127. Symbols are collected per
channel into an open record:

* when the record holds symbols and ``cont`` is 0, it is closed before the
  symbol is added, so a record covers consecutive code epochs;
* the first symbol of a record sets its first sample index
  (``feed_first_index``), its first number (NUMBER), its first code count
  (*K*) and its polarity (DATA_POL);
* each symbol takes the number NUMBER, which then increments;
* the record is closed when it holds 16 symbols, when the beat ends sync,
  and by a START or GPS beat.

An accepted START or STOP also closes the record. The engine's run pulse
(``run_valid`` with ``run_channel``) marks the channel, and once every beat of
a dump that ``dm_trk`` took before the pulse has been handled (a feed beat in
the cycle of the pulse is one of them), the channel's open record, if it holds
symbols, is closed and queued by a close beat (below). The record is queued no
later than 30 + 16 *m* cycles after the pulse, where *m* is the number of
close beats of other channels served before it. That is within ``CLOSE_LEAD``
(64) cycles while at most two other closes wait, and within 526 cycles when
all 32 channels are marked at once. No beat of the old run comes after that,
because every dump of the old run taken after the pulse is stale
(``trk.rst``), so the symbols of a channel stopped for good are delivered
without a new START. The close leaves STATE, the history, ``sync_done[c]`` and
``sync_polarity[c]`` as they are; the START beat of a new run clears them as
above. A pulse of a channel that has no open record does nothing, and reset
clears the marks.

Every symbol of a channel is therefore in exactly one record, and the numbers
in consecutive records of a channel are consecutive unless a record was lost.

Close beats
~~~~~~~~~~~

Each channel has a close mark and an open bit outside the state RAM, both
cleared by reset. The open bit is updated at the end of every beat of the
channel, to 1 when the open record then holds symbols. A run pulse sets the
mark of its channel. A START or GPS beat clears the mark of its channel at the
end of the beat, and in a cycle with no beat in the pipeline every mark whose
open bit is 0 is cleared.

``feed_hold`` is high from the cycle after a mark is set for as long as any
mark is set, and ``dm_trk`` starts no read of a dump while it is high
(``trk.rst``). A feed beat follows
its read by three cycles, so once ``feed_hold`` has been high for three
cycles and the last beat started at least 16 cycles before, the lowest channel
with a mark and an open record gets a close beat. The channel is chosen one
cycle ahead from a registered priority encoder. The close beat clears the
mark and runs the pipeline of a feed beat with no flags. It reads the
channel's state, queues the open record in the slot of the record closed
before the symbol, with the LOST and LOSS handling of any record, and writes
the state back with a symbol count of 0. It changes no status word, no
``sync_done`` or ``sync_polarity`` bit and no request, and does not pulse
``sync_irq``. ``feed_hold`` stays high until 12 cycles after the close beat,
so the next feed beat comes at least 16 cycles after it.

A pulse in cycle *P* lets ``dm_trk`` read until cycle *P* + 1, so the last
feed beat comes by *P* + 4, the close beat starts by *P* + 20 and queues its
record in cycle *P* + 30. Each close beat served first adds 16 cycles.

Queue and records
-----------------

Records are queued in the order they are made within a beat: the symbol
record closed before the symbol, the symbol record closed after it, then the
events 0x41, 0x40, 0x43 and 0x42. A beat queues at most three records. The
queue holds 64 records and is emptied in order onto ``m_rec``, one 8-beat
unit per record, with ``m_rec_last`` on the eighth beat. A record that finds
the queue full is dropped, the channel's LOST status bit is set, and the next
symbol record of the channel carries the LOSS flag.

A START or GPS beat clears LOST, and then queues a record only if one is
still open, as on a GPS beat or a START beat whose close mark was not yet
served. LOST therefore shows a loss of the new run only, or the loss of that
record. A close beat leaves LOST as it is and sets it when its record is dropped, so the
loss of a record closed for a START is cleared from LOST by the START beat and
shows as LOSS on the channel's next accepted symbol record. The order of a
close beat's record against the records of other channels' beats depends on
the cycle of the pulse, so a test that fills the queue must not rely on which
of them is dropped.
The pending LOSS flag is kept across the restart. The first symbol record of
the channel accepted after the loss carries LOSS, whether it is a record closed
by a close beat or the first one of the new run, because symbol
numbers run on across restarts and the gap in them must be flagged. Only an
accepted symbol record and reset clear the pending flag. dm_dma counts records
lost at a full ring on its own. ``m_rec`` follows the valid/ready rules:
once valid is high, the beat and ``m_rec_last`` stay stable until ready.

Word 0 of every record has ``[3:0]`` the type, ``[31:24]`` the channel, and
``[63:32]`` zero, which dm_dma fills with the sequence number. Unlisted bits
and words 5 to 7 are 0.

Event records (type 4, code in word 0 ``[23:16]``, word 1 the first sample
index of the dump whose beat made the event):

====== ====== ========== ======================================================
Code   Word   Bits       Field
====== ====== ========== ======================================================
0x40   2      [4:0]      D, the code-count offset corrected by the slew
0x40   2      [8], [9]   POL, DATA_POL
0x40   2      [63:32]    ``sync_slew_chips`` of the slew
0x41   2      [1:0]      reason: 1 errors, 2 phase lock, 3 slew
0x41   2      [12:8]     errors at the synced phase for reason 1, else 0
0x42   2      [0], [1]   direction (0 +125 Hz, 1 -125 Hz), BACK
0x42   3      [31:0]     BEFORE
0x42   3      [63:32]    ACC measured after the step, 0 in the first
                         step record
0x43   2      [0], [1]   DATA_POL, POL
====== ====== ========== ======================================================

Symbol record (type 5, one unit on ring 3):

====== ========== ============================================================
Word   Bits       Field
====== ========== ============================================================
0      [9]        POLARITY, DATA_POL of the record
0      [10]       LOSS, a record of this channel was dropped at the queue
                  since its previous symbol record
0      [20:16]    symbol count, 1 to 16
1      [63:0]     first sample index of the dump of the first symbol
2      [31:0]     number of the first symbol
2      [36:32]    code count *K* of the first symbol
3      [63:0]     symbols 0 to 7, symbol *i* in ``[8i + 7 : 8i]``, signed
4      [63:0]     symbols 8 to 15, symbol *i* in ``[8(i - 8) + 7 : 8(i - 8)]``
====== ========== ============================================================

Symbol bytes past the count are 0.

SYNC_CFG
--------

SYNC_CFG resets to 0, which gives exact matches, a loss limit of 8 errors,
carrier steps enabled and no symbol shift.

======= ============= =========================================================
Bits    Field         Meaning
======= ============= =========================================================
0       STEP_OFF      1 leaves out the half-rate hypotheses, so no carrier
                      step is made
3:1     MAX_ERRORS    mismatches allowed in a 25-sign window for a match
7:4     LOSS          errors at the synced phase that end sync, 0 means 8
8       DATA_INVERT   sign convention of the data component against the
                      pilot, XORed into DATA_POL
20:16   SYMBOL_SHIFT  arithmetic right shift of D_I before saturation
======= ============= =========================================================

Other bits are reserved and ignored.

Status
------

``sync_status`` holds 16 bits per channel (channel *c* at
``[16c + 15 : 16c]``), updated at the end of each beat of the channel and
shown in CH_SYNC_STATUS. Bits of channels that do not exist in the build are
0.

======= ========== ===========================================================
Bits    Field      Meaning
======= ========== ===========================================================
2:0     STATE      channel state
3       SYNC       ``sync_done`` of the channel
4       POL        pilot polarity in use (0 while not synced)
5       DATA_POL   data polarity applied to the symbols (0 while not synced)
6       GPS        the last beat carried the GPS flag
7       LOST       a record of the channel was dropped at the queue since the
                   start
12:8    FILL       valid signs in the history
15:13   STEPS      carrier steps since the start
======= ========== ===========================================================

``sync_irq`` pulses for one cycle at the end of a beat that gains or loses
sync or requests a carrier step.

Coherent integration
--------------------

dm_trk integrates COH dumps coherently only while ``sync_done`` is 1, so a
COH of 20 or 100 ms written before sync takes effect at sync. The dump that
shows the slew is dispatched while ``sync_done`` is still 0, and the first
wiped dump is the one after it. The coherent sum starts at the next code
count that is a multiple of N. A partial dump, a jump and a slew are breaks
in dm_trk, so a sum in progress is dropped and restarts at the next multiple
of N. A partial dump and a jump do not change sync, and a slew ends sync only
when it breaks the run of code counts (a slew of a multiple of 25 code
periods keeps it). When sync is lost, dm_trk returns to one-dump sums at the
next dispatch.

GPS channels
------------

A channel on a 1,023-chip code has no CS25 code and no E1-B data. Its beats
(GPS flag 1) clear the channel state as a START does, set the GPS status bit,
and make no symbols or records. ``sync_done`` of the channel stays 0, so
dm_trk keeps one-dump Costas tracking, and firmware decodes the navigation
bits from the correlator-dump records.

Requests and outputs
--------------------

``sync_slew_valid`` rises with its channel and chips and stays high, with
the operands stable, until the cycle in which ``sync_slew_ready`` is 1. There
is one request register for all channels, so a channel that reaches SLEW
while another channel's request is held loads its own at a later beat. A
request still held when its channel restarts is not withdrawn by dm_sync.
``dm_regs`` takes it and discards it without a SLEW, because dm_trk marks the
channel stale from the accepted START or STOP until the new run's START dump
(``registers.rst``), so it never reaches the new run. A START that the engine
refuses leaves a held request as it was.

``sync_step_valid`` is high for one cycle with its channel and direction.
``sync_done``, ``sync_polarity``, ``sync_status`` and ``sync_irq`` are
registers, updated at the end of a beat. ``m_rec_valid`` is low from the
cycle after the first cycle in which ``rst_n`` is low through the first cycle
after the reset, and a feed beat in the first cycle after reset is processed
normally.

Ports
-----

ENGINES is 4 or 1, and NCH = 8 x ENGINES. Outputs of channels NCH and up are
0.

===================== ===== =========== ============================================
Port                  Dir   Width       Description
===================== ===== =========== ============================================
clk                   in    1           core clock
rst_n                 in    1           synchronous reset, active low
feed_valid            in    1           one dump on the feed
feed_channel          in    5           global channel
feed_flags            in    8           engine dump flags
feed_sums             in    384         VE, E, P, L, VL, data P, each I then Q
feed_first_index      in    64          first sample index
feed_length           in    18          samples
feed_epoch            in    5           code count at the first sample
feed_second           in    16          secondary count at the first sample
feed_jumps            in    8           jump count
feed_slews            in    8           slew count
trk_status            in    512         loop status words
ch_sec_sel            in    64          SEC_SELECT per channel
sec_code              in    100         SEC_CODE0 to SEC_CODE3
sync_cfg              in    32          SYNC_CFG
run_valid             in    ENGINES     START or STOP accepted (pulse)
run_channel           in    5 x ENGINES its global channel
feed_hold             out   1           ``dm_trk`` starts no read while high
sync_done             out   32          channel synced
sync_polarity         out   32          pilot polarity per channel
sync_step_valid       out   1           carrier step request
sync_step_channel     out   5           channel
sync_step_dir         out   1           0 +125 Hz, 1 -125 Hz
sync_slew_valid       out   1           whole-period slew request
sync_slew_ready       in    1
sync_slew_channel     out   5           channel
sync_slew_chips       out   32          signed chips, a multiple of 4,092
sync_status           out   512         status words
sync_irq              out   1           sync gained or lost, or carrier stepped
m_rec_valid           out   1           record beat
m_rec_ready           in    1
m_rec_data            out   64
m_rec_last            out   1
===================== ===== =========== ============================================

``feed_length``, ``feed_second`` and ``feed_jumps`` are not used.

Storage
-------

Both RAMs have 64-bit words. With four engines each of them maps onto the
macros that ``dm_ram_tiles`` chooses (``design.rst``), and with one engine the state RAM (48 words) is built from
registers. The pipeline cycles below count from the cycle of the beat
(cycle 0).

The state RAM holds six words per channel at address ``{word, c}``
(192 words for 32 channels). Word *w* is read in cycle *w* and loaded into
the beat's state register in the next cycle, in an order that delivers the
fields of the history and of the power step before they are used. NUMBER
minus the symbol count is the first number of the open record, so that
field is not stored and is formed in cycle 7. The six words are written back
in cycles 10 to 15, which leaves the port free for the next beat.

====== ==============================================================
Word   Contents
====== ==============================================================
0      HIST, FILL, LAST_EPOCH and its valid bit, LAST_SLEWS, D, HALF,
       POL, DATA_POL, STATE, COUNT, STEPS, record polarity
1      ACC, BEFORE
2      first sample index of the open record
3, 4   soft symbols 0 to 7 and 8 to 15
5      NUMBER, symbol count, first code count (bits 41:0)
====== ==============================================================

The queue RAM holds four words per record at address ``{place, word}`` (256
words). A record is accepted, or dropped at a full queue, in its slot cycle,
from cycle 10 for the record closed before the symbol to cycle 15 for the
step record. An accepted record takes one of the 64 places from then on, and
its four words are written one a cycle after those of the records accepted
before it. The three records of the largest beat are written by cycle 23,
before the next beat decides its first record in cycle 26. The channel and
the first sample index of the beat are copied in cycle 10 for these writes,
and every other field is written before the next beat reloads it.

====== ================================================================
Word   Contents
====== ================================================================
0      record word 0 in bits 31:0, record word 2 bits 31:0 in bits 63:32
1      symbols 8 to 15 (record word 4), or record word 2 bits 63:32
2      record word 1
3      record word 3
====== ================================================================

A symbol record keeps its code count in bits 15:11 of queue word 0, which
are zero in every record word 0, and the writer moves it back to record word
2. The writer reads the four words of the oldest record in cycles in which
no record is being written, frees its place, and then sends the eight beats.
At least five cycles without ``m_rec_valid`` therefore separate two records.

Verification
------------

The unit testbench (``dv/unit/sync``) drives the feed from a C model of the
dumps with noise at a set C/N0, a CS25 code, E1-B data bits and a carrier
offset. A C reference model written from this document takes every beat with
the inputs of its cycle, and the testbench compares every record, carrier
step, slew request, ``sync_done``, ``sync_polarity``, status word and
``sync_irq`` count with it. Every test has a feed beat in the first cycle
after reset. The feed follows ``feed_hold`` as ``dm_trk`` does, with no beat
in the three cycles after a cycle in which it is high, and the model closes
the open record of a channel when the testbench sends its run pulse.

The closed-loop testbench runs dm_trk and dm_sync (one engine) on a dump
model that applies the loop's rates and the sync slews, and runs the same
reference model on the feed that dm_trk produces.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``sync_phases``
     - 25 channels at 45 dB-Hz with the code-count offset at each of the 25
       values and alternating pilot polarity, three GPS channels
     - sync on every E1 channel with the code count corrected and the
       polarity of the signal, no sync and the GPS bit on GPS channels
   * - ``sync_cn0``
     - 320 trials (10 per channel) at 35 dB-Hz, MAX_ERRORS 2, channels in
       phase lock from their first dump
     - sync within 60 full dumps in every trial, code count corrected
   * - ``sync_noise``
     - 32 channels of noise alone in phase lock, 10,000 dumps each, MAX_ERRORS
       2
     - no slew request and no sync
   * - ``sync_symbols``
     - 32 channels at 40 dB-Hz with data bits, DATA_INVERT 1, ``m_rec_ready``
       and ``sync_slew_ready`` at 50 %, a half-cycle slip, three dumps
       without phase lock, a +0.5 chip jump
     - symbol signs against the data bits, numbers without gap or repeat,
       two losses and resync
   * - ``sync_half``
     - 8 channels at +125 Hz and 8 at -125 Hz residual
     - one step on the first group, three on the second, no residual left,
       sync on every channel
   * - ``sync_reset``
     - three resets in mid-traffic, backpressure at 60 %
     - the model resets with the design, resync after every reset
   * - ``sync_jump_slew``
     - 32 channels at 45 dB-Hz with code-count offsets of 1 to 24 periods, a
       +0.5 chip jump (even channels) or a -0.5 chip jump (odd channels) at
       the boundary where the sync slew applies, so the dump that shows the
       slew is partial
     - one slew per channel, sync on every channel with the code count
       corrected, every record and output as the model predicts
   * - ``sync_restart_loss``
     - as ``sync_stall``, with 16 channels restarted just after the stall,
       while their pending LOSS flag waits, by a START dump with no run
       pulse, so the START beat closes the open record as if its close mark
       had not been served
     - LOSS exactly on the first symbol record of a channel accepted after a
       drop, LOST cleared by the restart and set only by a later drop, at
       least one LOSS on a record queued at or after the restart. The test
       does not count the records closed by a START beat, so it also passes
       when none of them is the first record accepted after a drop
   * - ``sync_stall``
     - ``m_rec_ready`` held low for 150,000 cycles while 32 channels emit
       symbols
     - the records received are the model's in order with the dropped ones
       left out, LOSS on the next symbol record of a channel after a drop,
       symbol numbers continuous except there, LOST status exactly on the
       channels that lost records
   * - ``sync_stop``
     - run pulses on 32 channels at 45 dB-Hz, on synced channels whose open
       record holds 1, 15 or 2 to 14 symbols and on synced channels with no
       open record, up to 12 cycles after the channel's last beat so that the
       beat is often still in the pipeline, half the channels started again
       and stopped a second time, four channels given a START dump first and
       the pulse up to 12 cycles after it, feed beats held off by
       ``feed_hold``
     - every record closed by a pulse as the model predicts, with the symbols
       of the beats before the pulse, nothing for a pulse with no open record
       or after a START beat that closed the record,
       the first beat of the record on ``m_rec`` within ``CLOSE_LEAD`` + 16
       cycles of the pulse plus 16 for each record ahead of it, no feed beat
       within three cycles of ``feed_hold``
   * - ``sync_stop_full``
     - as ``sync_stop`` on the even channels, with the pulses during a
       150,000-cycle stall of ``m_rec_ready`` while the odd channels run on
     - records closed by a pulse dropped at the full queue, LOST status on
       exactly the channels that lost records, LOSS on the next symbol record
       of a restarted channel
   * - ``sync_stop_reset``
     - as ``sync_stop``, with a reset 2 to 25 cycles after half the pulses
     - the model resets with the design, no record from a mark set before the
       reset, resync after every reset
   * - ``sync_stop_burst``
     - run pulses on the 16 even channels in 16 consecutive cycles, in
       channel order, once all 32 channels are synced
     - every record closed by the burst as the model predicts, each within
       the limit of ``sync_stop``, the odd channels still synced at the end
   * - ``sync_loop_plus``, ``sync_loop_minus``
     - dm_trk and dm_sync closed loop, 8 channels at 45 dB-Hz, handoff error
       +70 Hz and -70 Hz
     - the loop settles 125 Hz off, one step (+70 Hz) or three steps
       (-70 Hz), sync on every channel with under 10 Hz left

Results of ``make test``:

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``sync_cn0``
     - latest sync at full dump 52 of 320 trials (limit 60)
   * - ``sync_noise``
     - 136 candidates, no confirmation, no slew in 320,000 dumps
   * - ``sync_symbols``
     - 7,572 symbols, no sign error (seed 5)
   * - ``sync_stall``
     - 386 records dropped and flagged, 350 received (seed 10)
   * - ``sync_stop``
     - 32 records closed by a pulse, the latest on ``m_rec`` 36 cycles after
       its pulse (seeds 21, 22)
   * - ``sync_stop_burst``
     - 14 records closed by the burst, the latest on ``m_rec`` 229 cycles
       after its pulse (seeds 26, 27)
   * - ``sync_loop_plus``
     - half-rate pattern confirmed by dump 203, sync by dump 296 (4 seeds)
   * - ``sync_loop_minus``
     - half-rate pattern confirmed by dump 268, sync by dump 381 (4 seeds)
