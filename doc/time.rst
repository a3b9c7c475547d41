Measurement epochs (dm_time)
============================

``dm_time`` schedules the measurement epochs, strobes the engines to latch
every channel on the epoch sample, collects the 32 latch records in one of two
latch banks, and writes one measurement record per channel from the bank to
``dm_dma``. A bank is filled at an epoch and freed when its last record has
been accepted, so the writer drains one bank while the other can take the
next epoch. An epoch that finds both banks in use is dropped, counted, and
flagged in the next record written. PPS steering and time-mark capture will
join this unit later. Their event records will use the event port, which is
idle now.

Conventions
-----------

Cycle *t* is a clock period. A command or level seen "in cycle *t*" is
sampled at the edge that ends cycle *t*, and an output "in cycle *t*" was
registered at the edge that starts it. Sample *n* is the sample that the
sample bus shows with ``sample_valid`` in cycle *t0(n)*, so slot *s* of
sample *n* is cycle *t0(n)* + *s*. Indices and sums are unsigned 64-bit.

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
   cycle *D* + 1 and the dropped count rises by one, saturating at 65,535.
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
decided in cycle *t* or later under the old start. The check takes four
cycles:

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

Record writer
-------------

The writer drains full banks in the order they were filled and writes the
channels of a bank in order 0 to 8 ``ENGINES`` - 1, one 64-byte record of
eight beats each, on ``m_rec_valid``, ``m_rec_ready``, ``m_rec_data`` and
``m_rec_last``. A beat is held until ready. ``m_rec_last`` marks beat 7 of
every record.

The writer timing decides which epochs find a bank free. If the last latch
record of a bank comes in cycle *L* and the writer is idle, beat 0 of channel
0 is shown in cycle *L* + 6. Within a record each beat follows in the cycle
after the previous one is accepted. Beat 0 of the next record is shown three
cycles after beat 7 of the record before it was shown, or in the cycle after
beat 7 is accepted, whichever is later. With ready always high a record
takes ten cycles and a bank of 32 channels 320 cycles. A bank becomes free at
the end of the cycle in which beat 7 of its last channel is accepted, so an
epoch whose decision cycle is that cycle still finds it in use.

EPOCH_DROPPED goes into the first record whose beat 0 is shown after the
cycle in which ``meas_dropped`` is high. A record whose beat 0 is shown in
that same cycle or before does not carry it.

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

Reset
-----

While ``rst_n`` is low, epochs stop, both banks become free, the writer
returns to idle with ``m_rec_valid`` low from the first edge of reset, the
counts, the drop flag and the pulses clear, and the period in force returns
to 56,250,000. A record in mid-transfer is cut off, which is safe only
because ``dm_dma`` is reset with the block. The bank contents are not reset
and are always written before they are read.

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
     - sample bus from ``dm_fe``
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
     - event records, held idle (valid, data and last 0)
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
A build with ``+define+TB_ENGINES=1`` runs the same test on the one-engine
layout configuration.
``dv/checkers/dm_time_checker.sv`` asserts the strobe timing, the latch
records, the record stream rules and the idle event port.
