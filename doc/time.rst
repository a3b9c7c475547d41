Measurement epochs (dm_time)
============================

``dm_time`` schedules the measurement epochs, strobes the engines to latch
every channel on the epoch sample, collects the 32 latch records in one of two
latch banks, and writes one measurement record per channel from the bank to
``dm_dma``. A bank is filled at an epoch and freed when its last record has
been accepted, so the writer drains one bank while the other can take the
next epoch. An epoch that finds both banks in use is dropped, counted, and
flagged in the next record written. When the mitigation unit ``dm_ifm``
asks for it, a front-end record follows the channel records of an epoch, and
``dm_time`` gives ``dm_ifm`` the index of the next epoch so that new
mitigation settings take effect there. The same unit steers the PPS output
and stamps time marks. Its event port carries the records of PPS edges, time
marks and dropped epochs.

Conventions
-----------

Cycle *t* is a clock period. A command or level seen "in cycle *t*" is
sampled at the edge that ends cycle *t*, and an output "in cycle *t*" was
registered at the edge that starts it. Sample *n* is the sample that the
sample bus shows with ``sample_valid`` in cycle *t0(n)*, so slot *s* of
sample *n* is cycle *t0(n)* + *s*. Indices and sums are unsigned 64-bit.

The unit sees both timelines of ``interface.rst``. The sample bus
(``sample_valid``, ``sample_index``, ``slot``) is the bus of ``dm_ifm``, and
the epochs, the latch, the records and the event records use it. The capture
bus (``fe_sample_index``, ``fe_slot``) is the bus of ``dm_fe``, *L* = 1,032
samples ahead, and only the PPS and the time marks use it. Slot *s* of
capture sample *n* + *L* is the cycle of slot *s* of sample *n* on the sample
bus.

Epoch schedule
--------------

A start command gives an origin *O* and the sample index *c* of its
register write. It is refused as late when *O* < *c* + 64 (``MEAS_LEAD``).
Otherwise the epochs are

   *E(0)* = *O*, *E(k+1)* = *E(k)* + *p(k)*,

where *p(k)* is the period in force at *E(k)*. Epoch *k* is decided in its
decision cycle, slot 7 of sample *E(k)* - 1, and the epoch itself is sample
*E(k)*.

In the decision cycle *D* of an epoch:

1. If ``global_pending`` is high and ``global_applied`` is low, the pending
   period is taken: the period in force becomes ``global_period`` clamped
   to 562,500 to 56,250,000, and ``global_applied`` is high in cycle *D* +
   1. The new period is *p(k)*, so it governs the interval that starts at
   *E(k)*.
2. The bank other than the one filled at the previous accepted epoch is
   checked. If it is free, the epoch is accepted: ``latch_now`` is high in
   cycles *D* + 1 to *D* + 8 (slots 0 to 7 of sample *E(k)*), the bank
   starts to fill, and ``trk_status`` as it is in cycle *D* is stored for
   the bank. Otherwise the epoch is dropped: ``meas_dropped`` is high in
   cycle *D* + 1, the dropped count rises by one from cycle *D* + 1,
   saturating at 65,535, and a dropped-epoch event record is written.
3. ``meas_epoch`` is high in cycle *D* + 1 for every epoch, accepted or
   dropped, and ``meas_epoch_number`` shows *k* from that cycle on.

Epoch numbers count every epoch since the start, dropped ones included, and
wrap at 2^32. The dropped count counts the dropped epochs since the start.

While epochs are not running and no start is being checked, the pending
period is taken at once: ``global_pending`` high and ``global_applied`` low
in cycle *t* gives ``global_applied`` in cycle *t* + 1. In every case
``dm_regs`` must lower ``global_pending`` by the cycle after the one in
which ``global_applied`` is high, as it does. The period in force is
56,250,000 after reset.

Start and stop
--------------

``meas_start`` in cycle *t* carries ``meas_origin`` (*O*) and
``meas_index`` (*c*). It ends any running epochs at once, and no epoch is
decided in cycle *t* or later under the old start. As for a stop,
``meas_running`` falls in cycle *t* + 1. The check takes four cycles:

* A late start sets ``meas_late`` in cycle *t* + 4 and leaves epochs
  stopped.
* An accepted start sets ``meas_running`` from cycle *t* + 6, with the epoch
  number and the dropped count restarted at 0 from the same cycle.

``meas_stop`` in cycle *t* ends the epochs and cancels a start being
checked. ``meas_running`` falls in cycle *t* + 1, and no epoch whose
decision cycle is *t* or later is taken. A stop in a decision cycle cancels
that epoch, and a stop during a latch leaves the latch and its records to
complete. Banks already filled are written out after a stop. A start pulse
and a stop pulse in the same cycle act as a stop.

``meas_busy`` is high while epochs are running, while a start is being
checked (cycles *t* + 1 to *t* + 5, or to *t* + 3 for a late start), and
while either bank is not free.

Next epoch for the mitigation settings
--------------------------------------

``dm_ifm`` applies a new set of mitigation settings at the input sample whose
index is the next epoch, so that the set reaches the sample bus with the
epoch sample (``ifm.rst``, "Settings"). ``dm_time`` gives it three signals:

* ``epoch_armed`` is high exactly when ``meas_running`` is.
* ``epoch_index`` shows *E(0)* from the cycle in which ``epoch_armed`` rises,
  and *E(k+1)* from cycle *D* + 4 of the decision cycle *D* of epoch *k*,
  accepted or dropped. In cycles *D* + 1 to *D* + 3 it still shows *E(k)*. It
  keeps its value while epochs are stopped.
* ``latch_epoch`` is high in cycle *D* + 1 of every epoch, the cycle of
  ``meas_epoch`` and slot 0 of the epoch sample. ``dm_ifm`` latches the
  fields of the front-end record and starts its next interval there. A
  dropped epoch gets no front-end record, so the counts of the interval that
  ends at it are not reported.

*E(k+1)* is known one period ahead, and a period of at least 562,500 samples
is far longer than *L*, so every epoch after the first is shown long before
its sample reaches the input of ``dm_ifm``. The input runs *L* samples ahead
of the bus, so the first epoch of a start whose origin is less than about
*L* + 1 samples ahead of the bus has already passed the input when
``epoch_armed`` rises. ``ifm.rst`` states how ``dm_ifm`` treats that case.

Latch
-----

Each engine sends one latch record per channel of the epoch sample, on
``latch_valid``, ``latch_channel``, ``latch_sample_index`` and
``latch_data``, in any order and at any time from cycle *D* + 1 until the
next epoch. ``engine.rst`` places them in cycles *t0(E)* + 9 to *t0(E)* + 16.
The record of channel 8 *e* + *s* comes on engine port *e*. The bank stores
``latch_data`` [193:0] and the channel's 16-bit word of the stored
``trk_status`` (bits 16 *c* + 15 to 16 *c* for channel *c*), keyed by
``latch_channel`` [2:0]. ``latch_sample_index``, the upper bits of the
channel number and ``latch_data`` [255:194] are not stored. The bound
checker asserts that every channel arrives once, on its own engine port,
within 64 cycles of the strobe, with the epoch's sample index.

Each bank holds one ``dm_ram_sp`` of eight 210-bit entries per engine, so
the four engines can write in the same cycle. Each of these arrays is 1,680
bits, below the macro threshold, so the wrapper builds it from flops. A bank
becomes full in the second cycle after the cycle of its last latch record
(eight per engine).

Each bank also holds, in flops, the fields of the epoch's front-end record:

* the RECORD bit, ``ifm_record`` in cycle *D* + 1 of an accepted epoch, where
  ``dm_ifm`` shows the RECORD setting in force for the epoch sample *E(k)*
  (IFM_STATUS.RECORD),
* ``ifm_rec_flags`` (7 bits) and ``ifm_rec_words`` (384 bits), taken in the
  cycle in which the bank becomes full. ``dm_ifm`` latches them at
  ``latch_epoch`` and holds them until the next epoch, and a bank becomes
  full two cycles after ``latch_epoch`` at the earliest, so they are the
  fields of *E(k)*.

Record writer
-------------

The writer drains full banks in the order they were filled and writes the
channels of a bank in order 0 to 8 ``ENGINES`` - 1, one 64-byte record of
eight beats each, on ``m_rec_valid``, ``m_rec_ready``, ``m_rec_data`` and
``m_rec_last``. When the bank's RECORD bit is set, one front-end record
follows the last channel record. A beat is held until ready. ``m_rec_last``
marks beat 7 of every record.

The writer timing decides which epochs find a bank free. If the last latch
record of a bank comes in cycle *b* and the writer is idle, beat 0 of channel
0 is shown in cycle *b* + 6. Within a record each beat follows in the cycle
after the previous one is accepted. Beat 0 of the next record is shown three
cycles after beat 7 of the record before it was shown, or in the cycle after
beat 7 is accepted, whichever is later. With ready always high a record
takes ten cycles and a bank of 32 channels 320 cycles, or 330 cycles with the
front-end record, which follows the last channel record by the same rule as
one channel record follows another. A bank becomes free at the end of the
cycle in which beat 7 of its last record is accepted, so an epoch whose
decision cycle is that cycle still finds it in use.

EPOCH_DROPPED goes into the first record, measurement or front-end, whose
beat 0 is shown after the cycle in which ``meas_dropped`` is high. A record
whose beat 0 is shown in that same cycle or before does not carry it.

Measurement record
------------------

Beat *w* carries word *w*. Fields not listed are 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - 1, measurement record
   * - 0
     - [8]
     - DROP, 0 (``dm_dma`` sets it)
   * - 0
     - [9]
     - EPOCH_DROPPED, as above
   * - 0
     - [10], [11]
     - RUNNING and GPS, ``latch_data`` [192] and [193]
   * - 0
     - [23:16]
     - channel
   * - 0
     - [63:32]
     - 0, the sequence number that ``dm_dma`` fills in
   * - 1
     - [63:0]
     - epoch sample index *E(k)*
   * - 2
     - [63:0]
     - ``latch_data`` [63:0]: chip fraction *F* [31:0], chip *C* [43:32],
       code count *K* [48:44], secondary count *N* [14:0] at [63:49]
   * - 3
     - [47:0]
     - carrier phase in 2^-16 cycle, ``latch_data`` [111:64]
   * - 3
     - [55:48], [63:56]
     - slew count ``latch_data`` [183:176], jump count ``latch_data``
       [191:184]
   * - 4
     - [31:0], [63:32]
     - code rate ``latch_data`` [143:112], carrier rate ``latch_data``
       [175:144]
   * - 5
     - [31:0]
     - epoch number *k*
   * - 5
     - [47:32]
     - dropped count at the decision of epoch *k* (epochs dropped before it
       since the start)
   * - 5
     - [63:48]
     - the channel's tracking status in cycle *D*
   * - 6
     - [31:0]
     - period *p(k)* in force at *E(k)*, in samples
   * - 7
     - [63:0]
     - 0

Front-end record
----------------

Beat *w* carries word *w*. The flags come from ``ifm_rec_flags``, {source
[1:0], section 2 INSERT, section 2 DETECT, section 1 INSERT, section 1 DETECT,
OVERLOAD}, and words 2 to 7 from ``ifm_rec_words`` (``ifm.rst``, "Front-end
record"). Fields not listed are 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - 6, front-end record
   * - 0
     - [8]
     - DROP, 0 (``dm_dma`` sets it)
   * - 0
     - [9]
     - EPOCH_DROPPED, as above
   * - 0
     - [14:10]
     - ``ifm_rec_flags`` [4:0]
   * - 0
     - [17:16]
     - ``ifm_rec_flags`` [6:5]
   * - 0
     - [63:32]
     - 0, the sequence number that ``dm_dma`` fills in
   * - 1
     - [63:0]
     - epoch sample index *E(k)*, as in the epoch's measurement records
   * - 2 to 7
     - [63:0]
     - ``ifm_rec_words`` [64 *w* - 65 : 64 *w* - 128]

PPS steering
------------

The PPS logic works in positions on the capture bus. The position *Q(t)* of
cycle *t* is 8 ``fe_sample_index`` + ``fe_slot`` as the capture bus shows
them in that cycle, a 67-bit count of eighths of a sample. The capture bus
lags the capture edge by two cycles (``fe.rst``), so cycle *t* begins at the
clock edge of sample time (*Q(t)* + 2)/8, and *Q* advances by one every cycle
once the front end has aligned. Positions and their sums wrap at 2^67. The
PPS therefore fires on the same clock edges as it would without ``dm_ifm``.
Measured on the sample bus, the minimum lead K below becomes K + 8 *L* =
8,272 cycles.

A PPS time *T* is held as the 96-bit integer *T'* = 2^32 *T* ({HI, LO, FRAC}
on ``pps_time``). Its firing edge *X*, in eighths of a sample, and its
quantization error *q* are

   *X* = (*T'* + 2^28) >> 29, 67 bits,

   *q* = *T'* [28:0] read as a signed 29-bit value and sign-extended to 32
   bits.

*X* is round(8 *T*) with ties up, and *q* = *T'* - 2^29 *X*, from -2^28 to
2^28 - 1. Edge *X* is the edge *X* mod 8 cycles after the capture edge of
sample *X* >> 3. The PPS fires in the cycle *f* with *Q(f)* = *X* - 2, which is
the cycle that begins at edge *X*.

Edge pipeline
~~~~~~~~~~~~~

Every edge has a start cycle *a*, in which its time and the reference *R* =
*Q(a)* are taken. The edge is late when bit 66 of *X* - (*R* + 16) mod 2^67
is 1, that is when *X* - *R* mod 2^67 is below 16 or at least 2^66 + 16. An
edge more than 2^66 + 15 positions (about 2^63 samples) ahead of the bus
therefore counts as past, and the rule holds across the position wrap, where
*R* + 16 itself wraps. In the same way a series more than about 2^63 samples
behind the bus counts as ahead and waits for its first edge. The check works on 32-bit pieces, one add per
stage:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *a*
     - *T'*, *R* and, for a series, the period taken
   * - *a* + 1
     - *X*, *X* - 5 and *R* + 16, bits [31:0]
   * - *a* + 2
     - the same, bits [63:32]; borrow of *X* - (*R* + 16), bits [31:0]
   * - *a* + 3
     - the same, bits [66:64]; borrow, bits [63:32]
   * - *a* + 4
     - difference, bits [66:64], whose bit 66 is the late decision
   * - *a* + 5
     - ``pps_skipped`` high for a late steered command, a step or a search
       started for a late edge of a series (see Free-running mode),
       otherwise the edge armed

An armed edge is found by comparing the bus with *X* - 5. The edge is due
one cycle later, two cycles before ``pps`` rises:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Position
     - Step
   * - *c*
     - *X* - 5
     - {``fe_sample_index`` [28:0], ``fe_slot``} and ``fe_sample_index``
       [63:29]
       compared with *X* - 5
   * - *c* + 1
     - *X* - 4
     - due cycle: the edge is due if both halves matched and it is armed
   * - *c* + 2
     - *X* - 3
     - ``pps`` and the width count loaded
   * - *f* = *c* + 3
     - *X* - 2
     - ``pps`` high, ``pps_fired`` high, ``pps_qerr`` = *q*

An edge that is not late has *X* - 5 at least *R* + 11 modulo 2^67, so its
compare cycle comes at least 11 cycles after its start and well after it is
armed. A late edge never reaches the compare. Nothing is fired later than its edge, because an
edge is only ever fired from an exact position match.

``pps`` is high from cycle *f* for 8 *W* cycles, where *W* is ``pps_width``
in cycle *f* - 1, or 1 if that is 0. An edge that fires while ``pps`` is still
high keeps it high and starts its own width count in its cycle *f*.

Steered mode
~~~~~~~~~~~~

With ``pps_mode`` 2, a cycle *a* with ``pps_arm`` high starts a command with
*T'* = ``pps_time``. ``dm_regs`` raises ``pps_arm`` two cycles after the
handshake cycle of the PPS_TIME_HI write, so *R* is the edge that begins the
handshake cycle and the late rule is the minimum lead of K = 16 cycles. A
command fires once. ``pps_armed`` is high from cycle *a* + 1 to the cycle
before its ``pps_fired`` or ``pps_skipped``.

A ``pps_arm`` in cycle *a'* replaces the command. An edge whose check is
still running (started in *a'* - 4 to *a'* - 1) and an armed edge whose due
cycle comes after *a'* are dropped without an event. An armed edge whose due
cycle is *a'* or earlier still fires with its record, but it no longer
belongs to a series and leaves ``pps_armed`` as the new command sets it.

Free-running mode
~~~~~~~~~~~~~~~~~

With ``pps_mode`` 1, a cycle *a* with ``pps_arm`` high starts a series. Its
period *P'* in 2^-32 sample is {``pps_period``, ``pps_period_frac``} taken in
cycle *a*, or exactly 16 samples when ``pps_period`` is below 16. Edge *k* has
the time *T'(k)* = *T'* + *k* *P'* mod 2^96 and is checked as above with its
own *X*, *q* and start cycle *a(k)*, where *a(0)* is the arming cycle. Every
other edge fires in its cycle *f*, and the next edge is checked from *a(k* +
1) = *p* + 3 when edge *k* fires with ``pps_fired`` high in cycle *p*. Its
time is added 16 bits a cycle in the cycles after each start.

A late edge *k* is followed either by a step or by a catch-up search. The
late edges of a series are numbered within their skip report (see Skip
reports), from 1 for the edge that opens it. The 16th, 32nd and every further
multiple of 16 starts a search, and every other late edge steps:

* after a step, edge *k* + 1 is checked from *a(k* + 1) = *a(k)* + 8;
* after a search, the series skips the *m* edges *k* to *k* + *m* - 1 and
  resumes with edge *k* + *m*, checked from *a(k* + *m*) = *a(k)* + 256.

Each step brings the series at least 120 positions closer to the bus, so a
series up to about 1,800 positions behind catches up by steps and checks
every edge on its own. The search finds the first edge that can still fire
on time when it is checked from cycle *a(k)* + 256. With *R* = *Q(a(k))*, it
takes

   *H* = 2^29 (*R* + 272) - 2^28 mod 2^96,

   *D* = *H* - *T'(k)* mod 2^96,

where *H* is the earliest time whose edge is not late against the reference
*R* + 256. Because edge *k* is late, *D* is at least 1 and below 2^96, and
*m* is the smallest integer of at least 1 with *m* *P'* >= *D*. It is found
by 60 steps of shift and subtract on *D* - 1 with *P'* shifted left by 59
down to 0, three cycles a step, one 32-bit add a cycle, and the time of edge
*k* + *m* is formed from the remainder, so nothing multiplies or divides.
*P'* is at least 2^36, so *m* is at most 2^59 + 2. A series however far
behind therefore resumes within 376 cycles of the start of its first late
edge (15 steps and one search).

On a bus that advances one position a cycle, *R* + 256 is the reference of
edge *k* + *m*, which is then not late and fires in its cycle *f*. Each of
the edges *k* + 1 to *k* + *m* - 1 lies before *H* and would have been late
at its own check. Edge *k* + 1 is at least 128 positions after edge *k*, so
once an edge of a series has fired, no later edge of that series is late. A
bus that jumps ahead, which only a testbench drives, can make edge *k* + *m*
late, and it is then handled as any late edge.

``pps_armed`` stays low in free-running mode. A new ``pps_arm`` replaces the
series as in steered mode, a search in progress is dropped with it, and an
open skip report closes (see Skip reports).

Skip reports
~~~~~~~~~~~~

The skipped edges of a series are reported as one PPS skipped record per run
of consecutive skipped edges, with the time *T'(k)* of the first skipped edge
in words 2 and 3 and the number of skipped edges in word 4 (64 bits). A
report opens at the late decision of a series edge (cycle *a(k)* + 4) and
counts 1 for that edge. Each further step adds 1 and each search adds its
*m*, the count of a step in the cycle after its decision and that of a
search from cycle *a(k)* + 193 on. The report closes in the decision cycle of the
next edge that is not late.

A closed report is given in cycle *u* + 1, with ``pps_skipped`` high, for
the first cycle *u* at or after its closing cycle in which all of these hold:

* the PPS queue of the event writer holds no record,
* ``pps_fired`` and ``pps_skipped`` are low,
* no edge is due in cycle *u* - 1 or *u* (the due cycle of the edge
  pipeline), so ``pps_fired`` is low in cycles *u* + 1 and *u* + 2,
* ``pps_arm`` is low and ``pps_mode`` does not change,
* no steered command is decided late in cycle *u*.

Word 1 of the record is ``sample_index`` of the sample bus in the cycle of the pulse, as for
every skipped record. With an empty queue the report is given in the cycle
after it closes, before the record of the edge that closed it, which fires
at least nine cycles later. A report leaves room for that fired record, so a
series loses no report to a full queue. With the event port held, a report
waits, and fired edges of the series can be written or lost before it. The
event port never delays the checks or the searches of a series.

A late steered command gives its ``pps_skipped`` pulse in cycle *a* + 5, and
its record carries a count of 1.

A late decision of a series in a cycle in which its own closed report
waits, or in the cycle *u* in which it is given, can only come from a bus
that jumps. In the first case the edge joins the waiting report, whose count then also holds edges
that are not consecutive. In the second case it opens a new report.

A ``pps_arm`` or a change of ``pps_mode`` in cycle *t* drops the series and
its search, and closes a report that is open. The report keeps the time of
its first skipped edge and counts the edges of the series whose late
decision came before cycle *t*: 1 for the edge that opened it, 1 for each
step, and for each search the *m* if the drop comes in cycle *a(k)* + 191 or
later, or else 1 for its late edge *k*. Its closing cycle is *t* + 2, which
lets the last count reach both halves of the count, and from then on it is
given as any closed report, with PPS_STATUS.SKIPPED and
IRQ_STATUS.PPS_SKIPPED. A report that already waits in cycle *t* keeps
waiting, and a report given in cycle *t* (decided in cycle *t* - 1) is
written. An edge whose late decision would fall in cycle *t* is dropped with
its check, as every edge in its check is, and is neither fired nor counted.

A report of a dropped series that still waits in the late decision cycle
*u* of an edge of a later series is given in cycle *u* + 1 whatever the
state of the queue, and that edge opens a new report. If the PPS queue is
full in cycle *u* + 1, the record is lost and counted as any record that finds its queue full,
and the pulse still sets the status. A closed report is also not given in
the late decision cycle of a steered command, whose own record goes first.
A reset drops a report without counting it.

Mode changes
~~~~~~~~~~~~

``pps_mode`` is compared with its value in the cycle before. A change in
cycle *t* drops every edge, armed, in its check, in a search or in a series,
without an event, and closes an open skip report, which is then given as in
Skip reports. From cycle *t* + 1 ``pps`` and ``pps_armed`` are low, and
no ``pps_fired`` or ``pps_skipped`` follows for those edges. An edge that
fires in cycle *t* is not dropped: ``pps`` is high in that cycle only, and
the edge is reported as any fired edge. A ``pps_arm`` in cycle *t* is taken
under the new mode. ``pps_arm`` is ignored in modes 0 and 3, so ``pps`` stays
low in time-mark capture mode.

Time-mark capture
-----------------

``time_mark_sync`` is the ``time_mark`` pin after the ``dm_sync2`` wrapper. A
rise is a cycle *r* in which ``time_mark_sync`` is high, it was low in cycle
*r* - 1, and ``pps_mode`` is 3. Its stamp is the position *S* = *Q(r* + 1),
and ``tm_valid`` is high in cycle *r* + 2 with

   ``tm_time`` = {*S* >> 3, *S* [2:0], 29 zero bits},

a 64.32 sample time whose fraction is a multiple of 1/8. ``tm_time`` holds
until the next mark. The layout constraints hold the delay *d* from the pin
to the wrapper's first flop between 0 and 0.25 ns at both corners, setup and
hold included (``make pnr``). Clock edges are counted as they reach the
flops, where the front-end samples are also captured, so the latency of the
clock tree is common to both and is not part of *d*. A pin edge at time *t*
is taken by the first flop at the first clock edge *e* at or after *t* + *d*,
the wrapper output rises in cycle *e* + 1 = *r*, and *Q(r* + 1) is edge *e*.
Taking the stamp from cycle *r* + 1 removes the synchronizer latency, so the
stamp meets 0 <= *S* - *t* < 1/8 sample + 0.25 ns. A pin edge inside the
flop's setup window can be stamped one edge later. The pin must stay high for
at least two cycles and low for at least two cycles between marks to be seen.

A rise less than 16 cycles after the rise of the previous stored mark is not
stored. It gives no ``tm_valid`` and no record, and ``tm_missed`` shows the
new count from cycle *r* + 1, saturating at 255. With an aligned bus the
rise spacing equals the stamp spacing. After reset there is no previous stored mark. Rises
outside mode 3 are ignored and are not stored marks.

Event records
-------------

PPS edges, time marks and dropped epochs leave on the event port as one-unit
event records (type 4). Beat *w* carries word *w*. Word 0 holds 4 in [3:0],
LOST in [9] and the event code in [23:16], and its other bits are 0, because
``dm_dma`` fills in DROP and the sequence number. Words 5 and 6 are 0.

.. list-table::
   :header-rows: 1

   * - Word
     - PPS fired (0x20)
     - PPS skipped (0x21)
     - Time mark (0x22)
     - Epoch dropped (0x23)
   * - 1
     - *X* >> 3
     - ``sample_index`` in the cycle of ``pps_skipped``
     - *S* >> 3
     - *E(k)*
   * - 2
     - *T'* [95:32]
     - *T'* [95:32]
     - *S* >> 3
     - [31:0] *k*
   * - 3
     - [31:0] *T'* [31:0], [63:32] *q*
     - [31:0] *T'* [31:0]
     - [31:0] {*S* [2:0], 29 zero bits}
     - 0
   * - 4
     - [2:0] *X* [2:0]
     - [63:0] number of skipped edges
     - 0
     - 0
   * - 7
     - [15:0] lost count
     - [15:0] lost count
     - [15:0] lost count
     - [15:0] lost count

For a series, *T'* is the edge's own time *T'(k)*. For a dropped epoch, *E(k)*
and *k* are the sample index and number of the epoch.

The writer has three sources, each with a queue of two records: PPS (fired
and skipped), time marks and dropped epochs. A record enters its queue at the
end of the cycle in which its pulse (``pps_fired`` or ``pps_skipped``,
``tm_valid``, ``meas_dropped``) is high, if the queue holds fewer than two
records in that cycle. It leaves the queue at the start of the cycle in which
its beat 7 is shown, so a pulse in that cycle finds room.

Beat 0 of a record is shown in cycle *t* + 1 when, in cycle *t*, a queue holds
a record, no record is in progress, and no beat is shown or the shown beat is
accepted. The writer then takes the oldest record of the first non-empty
queue after the one it served last, in the order PPS, time mark, dropped
epoch. After reset it looks at the PPS queue first. Each further beat is shown
in the cycle after the previous one is accepted, so records leave back to
back, eight cycles each, while ``m_evt_ready`` is high.

A pulse that finds its queue full loses its record, although the pulse and
the status it sets are given. Each source counts its lost records in 16 bits,
saturating at 65,535, from reset. A record takes the count of its source into
word 7 when it enters its queue, and sets LOST if a record of the same source
was lost since the previous one entered. While
``m_evt_ready`` is high, as ``dm_dma`` keeps it, a PPS record is lost only
when arming writes of PPS_TIME_HI come less than eight cycles apart, and no time-mark or
dropped-epoch record is lost. A skip report waits for an empty queue
instead (see Skip reports), fired edges of a series are at least 128
cycles apart, stored time marks are at least 16 cycles apart, and epochs are
at least 562,500 samples apart. With ``m_evt_ready`` held low, a series loses
the record of an edge that fires while its queue is full, and loses a skip
report only when it belongs to a replaced series and is given at a late
decision of the new one (see Skip reports).

Reset
-----

While ``rst_n`` is low, epochs stop, both banks become free, the writer
returns to idle with ``m_rec_valid`` low from the first edge of reset, the
counts, the drop flag and the pulses clear, and the period in force returns
to 56,250,000. A record in mid-transfer is cut off, which is safe only
because ``dm_dma`` is reset with the block. The bank contents are not reset
and are always written before they are read.

``pps`` is low from the first edge of reset. Every command, series, check,
search and skip report is dropped, the PPS and time-mark pulses, ``pps_armed``, ``pps_qerr``,
``tm_time`` and ``tm_missed`` clear, the three event queues empty and their
lost counts clear, the event writer idles with ``m_evt_valid`` low, a record
in mid-transfer is cut off, and no stored mark is remembered. A ``pps_arm``
in the first cycle after reset starts a command.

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
   * - ``sample_valid``, ``sample_index``, ``slot``
     - in
     - 1, 64, 3
     - sample bus from ``dm_ifm``
   * - ``fe_sample_index``, ``fe_slot``
     - in
     - 64, 3
     - capture bus from ``dm_fe``, for the PPS and the time marks
   * - ``meas_start``, ``meas_origin``, ``meas_index``
     - in
     - 1, 64, 64
     - start pulse, origin *O*, sample index *c* of the write
   * - ``meas_stop``
     - in
     - 1
     - stop pulse
   * - ``global_pending``, ``global_period``
     - in
     - 1, 32
     - a global apply waits, with its period in samples
   * - ``global_applied``
     - out
     - 1
     - pulse: the pending period was taken
   * - ``latch_now``
     - out
     - 1
     - latch strobe to the engines, the eight cycles of an accepted epoch
       sample
   * - ``latch_epoch``
     - out
     - 1
     - pulse to ``dm_ifm`` in slot 0 of every epoch sample
   * - ``epoch_index``, ``epoch_armed``
     - out
     - 64, 1
     - the next epoch's sample index and whether epochs run, to ``dm_ifm``
   * - ``ifm_record``
     - in
     - 1
     - RECORD in force for the sample on the bus (IFM_STATUS.RECORD)
   * - ``ifm_rec_flags``, ``ifm_rec_words``
     - in
     - 7, 384
     - header flags and words 2 to 7 of the front-end record, from
       ``dm_ifm``
   * - ``latch_valid``
     - in
     - ``ENGINES``
     - latch record of engine *e* at bit *e*
   * - ``latch_channel``, ``latch_sample_index``, ``latch_data``
     - in
     - 5, 64, 256 per engine
     - field *e* for engine *e*
   * - ``trk_status``
     - in
     - 128 ``ENGINES``
     - 16-bit tracking status of channel *c* at [16 *c* + 15 : 16 *c*]
   * - ``m_rec_valid``, ``m_rec_ready``, ``m_rec_data``, ``m_rec_last``
     - out, in, out, out
     - 1, 1, 64, 1
     - measurement records to ``dm_dma``
   * - ``m_evt_valid``, ``m_evt_ready``, ``m_evt_data``, ``m_evt_last``
     - out, in, out, out
     - 1, 1, 64, 1
     - PPS, time-mark and dropped-epoch event records to ``dm_dma``
   * - ``pps_mode``
     - in
     - 2
     - active PPS mode: 0 off, 1 free-running, 2 steered, 3 time-mark capture
   * - ``pps_time``, ``pps_arm``
     - in
     - 96, 1
     - commanded time {HI, LO, FRAC} and its arming pulse
   * - ``pps_period``, ``pps_period_frac``, ``pps_width``
     - in
     - 32 each
     - free-running period in samples and in 2^-32 sample, pulse width in
       samples
   * - ``time_mark_sync``
     - in
     - 1
     - time-mark level from the ``dm_sync2`` wrapper
   * - ``pps``
     - out
     - 1
     - PPS output, registered
   * - ``pps_armed``
     - out
     - 1
     - a steered command is armed or in its check
   * - ``pps_fired``, ``pps_skipped``, ``pps_qerr``
     - out
     - 1, 1, 32
     - pulses, and the quantization error of the last fired edge
   * - ``tm_valid``, ``tm_time``, ``tm_missed``
     - out
     - 1, 96, 8
     - pulse, the last stored stamp, the missed-mark count
   * - ``meas_epoch``, ``meas_dropped``, ``meas_late``
     - out
     - 1 each
     - pulses: epoch, epoch dropped, start refused as late
   * - ``meas_epoch_number``, ``meas_dropped_count``
     - out
     - 32, 16
     - number of the last epoch, dropped count
   * - ``meas_running``, ``meas_busy``
     - out
     - 1 each
     - levels as above

Verification
------------

``dv/unit/fe/tb_time.sv`` drives a sample bus that skips ahead between
epochs, engine stubs that send the 32 latch records with random delays and
gaps, random tracking status in every cycle, and backpressure on the record
port. A reference model in the testbench predicts every epoch, the periods
taken, the drops and the EPOCH_DROPPED flag from the rules above, and every
record word is compared. The run covers a global apply while stopped with a
period below the range and one above it, a start one sample short of the
lead and one exactly at it, held ready over several epochs so that both banks
fill and epochs drop, a dropped count preset near its limit, epochs whose
index crosses 2^32, a global apply, a restart and a stop in a decision cycle,
a stop in the cycle after one, and a reset in mid-record followed by a start.
Every dropped epoch's event record is compared whole, and each drop must have
one. A stand-in for ``dm_ifm`` sets ``ifm_record`` at random in every cycle
and gives new random record fields in the cycle after each ``latch_epoch``,
and the model expects a front-end record after the channels of every bank
whose epoch had RECORD set. The run fails unless at least three banks are
written with a front-end record and three without. The bench also checks
``latch_epoch`` against ``meas_epoch``, ``epoch_armed`` against
``meas_running`` and ``epoch_index`` against the model's next epoch from the
fourth cycle after each decision, and it drives a capture bus that runs
independently of the sample bus. A build with ``+define+TB_ENGINES=1`` runs
the same test on the one-engine layout configuration.

``dv/unit/pps/tb_pps.sv`` (test ``pps_unit``) drives one bus on both the
sample and the capture inputs, starting 512 samples below the 2^32 carry of
the sample index, the ``dm_sync2``
wrapper in front of ``time_mark_sync``, and a reference model of the PPS,
time-mark and event-writer rules that predicts every pulse, level and status
value, and the event port beat by beat. The model rounds with its own 128-bit
arithmetic and places each edge by its position, not by the pipeline. It keeps
the three queues, the round robin, the lost counts, the check schedule of a
series, its steps and searches, which it computes with a 96-bit division,
and its skip report. The run covers an arm in the first
cycle after reset, leads of 15, 16 and 17 cycles, random steered commands on
both sides of the carry with a quarter of them exactly between two cycles,
commands written after their time, replacements during the check, one cycle
before the due cycle and in it, 300 random commands in both PPS modes with
mode changes, free-running series with fractional periods over more than 150
edges, pulses longer than the period, a late first edge of a series, a period
below the minimum, a mode change in mid-pulse and one that drops an armed
command, time marks at random offsets with their stamps in each of the eight
slots and each checked against the mark's true time, pairs of marks 8 to 17
cycles apart, marks outside time-mark mode, random backpressure on the event
port, and a reset during a pulse followed by an arm in the first cycle after
it.

Further cases load the event writer. Two past commands with handshakes five
cycles apart must both be written, and so must a fired pulse followed by a
past command 0 to 6 cycles later. Six past commands five cycles apart overflow
the PPS queue, and a fourth skip is placed 3 to 9 cycles after a third so that
one meets the cycle in which the queue head leaves. For the dropped epochs the
bench starts epochs at the shortest period with the record port held, so every
epoch from the third on is dropped, and skips the sample bus ahead between
epochs. Twelve series start 2 to 13 periods in the past, with the event port
held, or randomly ready, until their first fired edge. Each must skip at
least as many edges as it started periods behind, give its one skip report
ahead of its first fired edge, which fires in its cycle, and lose no record.
A new command and a mode change then close a search with its open report,
which must be written once with the time of its first skipped edge, and
leave a closed report that waits behind a held port waiting until the port
is ready. No record may be lost in these rounds. In two more rounds a series
far behind replaces one whose closed report waits behind the held port, with
one record in the PPS queue and then with the queue full. The first late
decision of the new series must give the waiting report at once, into the
queue in the first round, and lost, counted and flagged by the next PPS
record in the second. A
free-running series about 16 million samples in the past catches up while
epochs are dropped, and falls behind again at each jump of the bus towards
the next epoch, which the bench makes only while no edge is in its check or
armed. With the event port ready no record of any source may be lost, and
with the port held dropped-epoch and fired records are lost, counted and
flagged while the series loses no skip report. Near the end, the bus is
moved to 1 to 21 positions below the 2^67 wrap of the position, and steered
commands 3, 15, 16, 17 and 40 positions ahead must be skipped below 16 and
fired from 16 on, once each, before a series runs across the wrap. Time marks 16 cycles apart follow such a flood with
no loss, and marks 20 cycles apart with the port held lose records that the
next mark flags. A reset in the middle of a record closes the directed cases.

The tests ``pps_skip_unit_*`` run the same bench and model with a ``mode``
plusarg. Besides the model's beat-by-beat checks, each series is accounted
from the records that the event port wrote: every edge from edge 0 must lie
in exactly one fired record or in the run of one skipped record, and every
fired record must have fired in the cycle whose position is its edge minus
two.

.. list-table::
   :header-rows: 1

   * - Mode
     - Cases
   * - ``behind``
     - series 1, 2 and 15 edges behind, which only step, 16 and 17, whose
       16th late edge searches, 1,000, 2^32 and 2^40, and six at random,
       with the port ready or randomly held; each must give one skipped
       record with the time of edge 0 and exactly that count
   * - ``jump``
     - series that fire and then fall behind when the bus jumps 1, 2, 1,000
       or 2^32 periods ahead between a fired edge and the next start, and
       twice where the bus jumps again during the steps or the search, so
       that a later edge is late and adds to the open report
   * - ``rearm``, ``mode``
     - a new command or a mode change 3, 4, 5, 6, 8, 12, 13, 100, 123, 124,
       125, 200, 310, 311, 312, 375, 376, 377, 379, 380, 381, 382 and 420
       cycles after the arm of a series at least 32 edges behind, and at
       eight random offsets. The series must write one skipped record with
       edge 0 and the edges decided late before the drop (none when the drop
       is in the first late decision's cycle), where the search counts all
       its edges from cycle 311 on and only its late edge before. No edge of
       the series may fire, except the resumed edge after its decision in
       cycle 380, and a report given in the command's cycle is written
   * - ``held``
     - the ``jump`` cases with the event port held, so that the closed
       report waits while fired records are lost, a late edge that joins a
       closed report waiting behind the held port, and series behind with
       the port randomly held

``dv/checkers/dm_time_checker.sv`` asserts the strobe timing, the latch
records and the record stream rules, including that a front-end record comes
only after the last channel record of a bank, carries the bank's epoch index
and has its header zeros in place, and that ``epoch_index`` is the epoch's
sample index in every ``meas_epoch`` cycle. Two cover points require a
front-end record and a later accepted epoch with RECORD off. For the PPS,
whose positions it takes from the capture bus, it asserts that ``pps`` rises
only with ``pps_fired``, that a pulse comes only from a live command, that a
steered command is decided once, that fired and skipped are exclusive, that an
edge fires two cycles before the bus shows its position, that a series gives a
skip report only into an empty PPS queue, unless it belongs to a replaced
series and the new series decides an edge late, and only once its run of
skipped edges has closed, that a report that closes with room and no edge
due is given in the next cycle, that a report leaves its register only as a
skipped record, also at a new command or mode change, that a report carries
a count of at least 1, that a late edge joins a waiting report only after a
jump of the bus, that a series
resumes exactly 256 cycles after the start of a late edge that starts a
search, with an edge that is not late against its own reference, that a
report's count reaches exactly the edge that closes it unless an edge joined
it after a jump, that no edge of a series is late after a fired edge of the
series while the bus advances one position a cycle, and that ``pps`` stays low in time-mark mode. It also asserts the spacing and fraction of time
marks, the missed count, the framing and hold rules of event records, the
zero words, and that a record with LOST carries a non-zero lost count.
