Interface specification
=======================

Diamantina-GNSS is a 32-channel Galileo E1 Open Service baseband for timing
receivers. It takes 4-bit complex samples from the RF front end, tracks up to
32 satellites with CBOC replica correlators, searches for new satellites with
an FFT acquisition engine, latches every channel at measurement epochs, and
writes measurement, correlator-dump, acquisition and event records into rings
in system memory. A steered PPS output fires on the core cycle nearest its
commanded time and reports its quantization error.

This document specifies what is seen at the ports and registers. The units'
own specifications (``engine.rst``, ``trk.rst``, ``acq.rst``, ``fe.rst``,
``codemem.rst``, ``time.rst``, ``dma.rst``) give the arithmetic that the
reference model reproduces bit for bit. The register map is in
``registers.rst``.

Ports
-----

The top module is ``dm_top``. Its parameters select the build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``ENGINES``
     - 4
     - 1
     - correlator engines of eight channels each
   * - ``FFT_POINTS``
     - 16384
     - 4096
     - acquisition FFT length
   * - ``DWELLS``
     - 4
     - 1
     - acquisition dwells held in the snapshot

Channels 8 x ``ENGINES`` and up do not exist in a smaller build. Their
register pages read as zero and ignore writes, and a command to them has no
effect.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - core clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asynchronous assertion, released through a
       synchronizer; also ARESETn of both AXI interfaces
   * - ``fe_i``, ``fe_q``
     - in
     - 4 each
     - front-end samples, two's complement, 56.25 Msps, changing once every
       eight core cycles
   * - ``fe_agc_gain``
     - out
     - 6
     - gain word to the front end, registered
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr[16:0]``,
       ``s_axil_awprot[2:0]``
     - slave
     -
     - AXI4-Lite write address
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata[31:0]``,
       ``s_axil_wstrb[3:0]``
     - slave
     -
     - AXI4-Lite write data
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp[1:0]``
     - slave
     -
     - AXI4-Lite write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr[16:0]``,
       ``s_axil_arprot[2:0]``
     - slave
     -
     - AXI4-Lite read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata[31:0]``,
       ``s_axil_rresp[1:0]``
     - slave
     -
     - AXI4-Lite read data
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awid[3:0]``,
       ``m_axi_awaddr[39:0]``, ``m_axi_awlen[7:0]``, ``m_axi_awsize[2:0]``,
       ``m_axi_awburst[1:0]``, ``m_axi_awcache[3:0]``, ``m_axi_awprot[2:0]``
     - master
     -
     - AXI4 write address; ID 0, eight-beat INCR bursts of 64 bits
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata[63:0]``,
       ``m_axi_wstrb[7:0]``, ``m_axi_wlast``
     - master
     -
     - AXI4 write data, every strobe set
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid[3:0]``,
       ``m_axi_bresp[1:0]``
     - master
     -
     - AXI4 write response
   * - ``time_mark``
     - in
     - 1
     - asynchronous time-mark input, rising edge
   * - ``pps``
     - out
     - 1
     - pulse per second, registered
   * - ``irq``
     - out
     - 1
     - level interrupt, active high, registered

The master has no read channels, because the block never reads memory.

Clock and reset
---------------

The block has one clock and one reset, so a reset always resets the whole
block. While ``rst_n`` is low, every control register takes its reset value,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``pps`` and ``irq``
are low, and ``m_axi_bready`` is low. RAM contents are not reset, so codes
loaded into the code memory survive a reset. Because ``rst_n`` is the ARESETn
of both AXI interfaces, the interconnect ports attached to the block must be
reset with it, and no transfer survives a reset on either side.

The release of ``rst_n`` reaches the core through a two-flop synchronizer, so
the core leaves reset two or three cycles after the pin rises. Assertion
reaches the core through the same two flops, so the outputs above are low
from the third cycle after the pin falls. An AXI4-Lite request presented in
the first cycle after the core leaves reset is accepted in the following cycle
and answered normally. A register write before the front end has aligned (see
below) is performed, but a command that needs a sample index takes the index
0.

Sample time
-----------

The front-end samples change once every eight core cycles, at a phase the
block does not know. After reset, and after a realign command, ``dm_fe``
counts the input transitions in each of the eight cycle positions over 2,048
cycles, takes the position with the most transitions as the change position,
and captures the input a programmed number of cycles after it. ``fe.rst``
gives the exact cycle at which sample 0 is captured.

Time is the 64-bit sample count. The time *n* is the clock edge at which
sample *n* is captured from the pins, and a point in time is a 64.32
fixed-point sample time, so *n* + *s*/8 is the edge *s* cycles after that
capture.

Between ``dm_fe`` and the units that use samples sits the interference
mitigation unit ``dm_ifm`` (``ifm.rst``). It delays every sample by exactly
``IFM_LATENCY`` = *L* = 1,032 samples in every mode, bypass included, so the
block runs on two timelines:

* The capture timeline is ``dm_fe``'s own. Its sample *n* is shown two cycles
  after its capture edge (``fe.rst``). Only the PPS compare, its minimum lead
  and the time-mark stamp use it, so a PPS edge and a time-mark stamp fall on
  the same clock edges as they would without the unit.
* The bus timeline is the sample bus that ``dm_ifm`` drives. It shows sample
  *n* 8 *L* + 2 cycles after the capture edge of sample *n*, and its slot 0
  of sample *n* is the capture timeline's slot 0 of sample *n* + *L*.
  Everything that exchanges commands or reports with the engines uses it:
  TIME_NOW, the sample index of a register write, command windows and leads,
  run reports, the epoch generator, the latch, the acquisition capture and
  every record's sample index.

The bus shows no sample for the first *L* samples after an alignment, so bus
sample 0 is shown *L* samples after capture sample 0, and TIME_NOW reads 0
until then. The sample index of a register write is the value of the bus index
in the cycle in which the write's address and data handshakes have both
completed. Every command lead below is counted from that index. The PPS lead
measured from the bus is therefore ``K`` + 8 *L* cycles (see PPS and time
mark).

.. list-table::
   :header-rows: 1

   * - Lead
     - Samples
     - Rule
   * - ``CMD_LEAD``
     - 4
     - a mode apply or stop takes effect at the channel's first integration
       boundary at least this far after the write; a mode apply that changes
       a code slot waits for ``SLEW_LEAD`` instead and applies only where a
       move may apply, because the new code's window must be fetched first
   * - ``START_LEAD``
     - 64
     - a channel start whose start index is closer than this is refused as
       late
   * - ``SLEW_LEAD``
     - 64
     - a slew applies at the first boundary that ends a full integration at
       least this far after the write
   * - ``MEAS_LEAD``
     - 64
     - a measurement start whose origin is closer than this is refused as late
   * - ``ACQ_LEAD``
     - 64
     - a capture whose start index is closer than this is refused as late
   * - ``UPDATE_LEAD``
     - 16,384
     - a loop update computed from a dump applies at the channel's first
       boundary at least this far after the dump's end

Channel operation
-----------------

Each channel keeps its code phase as a 32-bit chip fraction, a chip count, a
code count (the position in the secondary-code period) and a 16-bit secondary
count, and its carrier phase as a 32-bit cycle fraction and a 32-bit signed
cycle count. Phase changes only by the NCO rates, by a commanded slew and by a
bump jump, and every slew and jump is counted. ``engine.rst`` gives the exact
arithmetic.

A channel starts at a commanded sample index with a commanded code phase,
carrier fraction and rates, and with the mode in its shadow registers. Its
first integration ends at the first code-epoch boundary after the start phase,
so the first dump is partial and flagged START. A sample belongs to the
integration whose code epoch contains the prompt phase at that sample. Each
integration ends, and its dump is taken, on the first sample whose prompt
phase reaches the next code-epoch boundary. That sample is the first of the
next integration, so every dump spans exactly the samples of its code epoch.

Rate updates, slews, jumps and mode changes wait in pending registers and
apply together on the first sample of an integration, in the order mode, loop
update, moves. A move is applied only at a boundary that ends a full
integration. The end boundary of an integration is the first code-epoch
boundary after its phase once any move has applied, so a +0.5 chip jump gives
a partial dump half a chip short and a -0.5 chip jump gives a partial dump of
half a chip. A dump that covers less than a whole code epoch is flagged
PARTIAL and is passed to the record ring without a loop run.

Loop updates are computed by the loop processor from each full dump and carry
the earliest sample index at which they may apply (the dump's end plus
``UPDATE_LEAD``). An update that is not at the channel when that boundary
comes applies at the following boundary, and the dump that starts there is
flagged LATE_UPDATE. With the loop processor's bound of 100,000 cycles for 32
channels, this does not happen in normal operation.

At a measurement epoch every running channel copies, in its own slot of the
epoch sample, the state used for that sample. All channels are therefore
latched at the same sample index. When a code epoch, a measurement latch and a
mode apply fall in the same sample, the latch holds the state of that sample
with the new mode and with any move applied there.

Records
-------

Every record is a whole number of 64-byte units, written as eight-beat bursts
of 64-bit words. Word *w* of a record is at byte offset 8 *w* of its slot, in
little-endian order. Word 0 of every record has the same header.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [3:0]
     - record type: 1 measurement, 2 correlator dump, 3 acquisition, 4 event,
       5 symbol, 6 front end
   * - [7:4]
     - zero
   * - [8]
     - DROP: one or more records of this ring were dropped since the previous
       record written on it
   * - [15:9]
     - type-specific flags
   * - [31:16]
     - type-specific fields
   * - [63:32]
     - sequence number of this record on its ring

Measurement record (ring 0, one unit, per channel per epoch, channels in
ascending order):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [9]
     - EPOCH_DROPPED: epochs were dropped since the previous record
   * - 0
     - [10], [11]
     - RUNNING, GPS (1,023-chip code)
   * - 0
     - [23:16]
     - channel
   * - 1
     - [63:0]
     - epoch sample index
   * - 2
     - [31:0], [43:32], [48:44], [63:49]
     - chip fraction (2^-32 chip), chip, code count, secondary count [14:0]
   * - 3
     - [47:0]
     - carrier phase, 2^-16 cycle, accumulated since the start
   * - 3
     - [55:48], [63:56]
     - slew count, jump count
   * - 4
     - [31:0], [63:32]
     - code rate (2^-32 chip per sample), carrier rate (2^-32 cycle per
       sample, signed)
   * - 5
     - [31:0]
     - epoch number since the measurement start, dropped epochs included
   * - 5
     - [47:32], [63:48]
     - dropped-epoch count (cumulative, saturating), tracking status
   * - 6
     - [31:0]
     - measurement period in force, in samples
   * - 7
     - all
     - zero

Front-end record (ring 0, one unit, type 6): when IFM_MODE.RECORD is set, one
front-end record follows the channel records of every measurement epoch. It is
latched at the same epoch sample and counts over the bus samples of the
interval that ends there, from the previous epoch sample (or the measurement
start) up to the sample before the epoch. It shares the channel records'
latch bank, so it waits with them and is never dropped on its own.
``ifm.rst`` gives the fields of words 2 to 7.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [9]
     - EPOCH_DROPPED, as in the measurement records of the same epoch
   * - 0
     - [10], [11], [12], [13], [14]
     - OVERLOAD, section 1 DETECT, section 1 INSERT, section 2 DETECT,
       section 2 INSERT, each at the epoch sample
   * - 0
     - [17:16]
     - bus source at the epoch sample: 0 blanker, 1 section 1, 2 section 2
   * - 1
     - [63:0]
     - epoch sample index
   * - 2 to 7
     - all
     - front-end, blanker, notch and gain fields (``ifm.rst``)

Correlator-dump record (ring 1, two units, one per dump):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [9]..[15]
     - PARTIAL, START, MODE_APPLIED, LATE_UPDATE, JUMPED, SLEWED, OVERRIDE
   * - 0
     - [23:16], [30]
     - channel, GPS
   * - 1
     - [63:0]
     - first sample index of the integration
   * - 2
     - [17:0]
     - length in samples
   * - 2
     - [31:24], [39:32]
     - jump count and slew count at the first sample
   * - 2
     - [44:40], [63:48]
     - code count and secondary count at the first sample
   * - 3
     - [31:0], [63:32]
     - code rate and carrier rate in force for the integration
   * - 4
     - [31:0], [43:32]
     - chip fraction and chip at the first sample
   * - 5 to 10
     - [31:0] I, [63:32] Q
     - sums of pilot VE, E, P, L, VL and data P
   * - 11 to 15
     -
     - loop outputs, defined in ``trk.rst``; zero in a partial dump

The rates, first sample index and length let the NCO be replayed from the
record stream alone.

Acquisition record (ring 2, one unit): the fields are given in ``acq.rst``.
Word 0 carries REFUSED in bit 9, LATE in bit 10, TWO_CODES in bit 11, BPSK in
bit 12, CAPTURE (the refused command was a capture) in bit 13, FLIP (the
command requested the sign-change hypothesis) in bit 14 and the code slots in
[23:16] and [31:24]. Word 1 is the capture start
index. Words 2 to 5 carry the peak and the second peak (value, delay and
Doppler), the mean cell power, the search cycle count and the search
settings.

Event record (ring 3, one unit): word 0 carries the event code in [23:16] and
the channel in [31:24], and word 1 the sample index of the event. For an
event decided from a dump, that index is the dump's end (its first sample
index plus its length) in the bump-jump events and the dump's first sample
index in the sync events, as ``bj.rst`` and ``sync.rst`` state.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Words 2 to 7
   * - 0x10, 0x11
     - code lock gained, lost
     - ``trk.rst``
   * - 0x12, 0x13
     - phase lock gained, lost
     - ``trk.rst``
   * - 0x14
     - channel start refused as late
     - none; word 1 holds the sample index of the start command
   * - 0x15
     - loop update applied late
     - ``trk.rst``
   * - 0x16
     - START or STOP refused, because its run tag could still be carried by
       a dump of an earlier run
     - ``engine.rst``
   * - 0x20, 0x21
     - PPS fired, skipped as late
     - "PPS and time mark" below
   * - 0x22
     - time mark
     - "PPS and time mark" below
   * - 0x23
     - measurement epoch dropped
     - "PPS and time mark" below
   * - 0x30
     - bump jump requested
     - ``bj.rst``
   * - 0x31, 0x32
     - handoff verification passed, failed
     - ``bj.rst``
   * - 0x40, 0x41
     - secondary-code sync gained, lost
     - ``sync.rst``
   * - 0x42
     - carrier stepped by 125 Hz after a half-rate pattern
     - ``sync.rst``
   * - 0x43
     - data-pilot polarity resolved
     - ``sync.rst``
   * - 0x50, 0x51
     - tone detected, cleared by a notch section (channel field: section 1
       or 2)
     - ``ifm.rst``
   * - 0x52, 0x53
     - blanker overload started, ended (channel field 0)
     - ``ifm.rst``

Symbol record (ring 3, one unit, type 5): E1-B soft symbols of one channel,
one per code epoch of the data prompt, with the sample index of the first
symbol's code epoch in word 1. ``sync.rst`` gives the fields. Symbols of a
channel are numbered, and every symbol is in exactly one record. An accepted
START or STOP closes the channel's open record, so the last symbols of a
channel that is stopped reach the ring without a new START.

Record rings
------------

There are four rings: 0 measurement, 1 correlator dump, 2 acquisition and 3
event. A ring is an array of 2^k slots (k from 1 to 16) at a 4 KB-aligned
base. Its slots are 128 bytes on ring 1 and 64 bytes on the others, so no
burst crosses a 4 KB boundary. Firmware programs the base and size while the
ring is disabled.

Each ring has three free-running 32-bit indices: the allocation index A and
the producer index P, both kept by the block, and the consumer index C,
written by firmware. Record *i* is in slot *i* mod 2^k. A record takes its
slot and its sequence number when it is allocated, and only when the ring is
enabled, not halted, and A - C < 2^k, so a slot that firmware has not consumed
is never overwritten. P advances in order, and only after the write response
of a record's last burst, so every slot below P holds a complete record.

A record is lost only when its ring is full, halted or disabled at
allocation, or when its source queue is full. It is then counted in the
ring's drop counter, and the next record written on that ring carries DROP. A PPS, time-mark or dropped-epoch event that finds its own two-entry queue in
``dm_time`` full is counted there instead, in word 7 of the next record of
the same kind, which also carries LOST (``time.rst``).
Measurement records wait for queue space rather than drop, and a measurement
epoch that finds both latch banks full is dropped, counted and flagged in the
next measurement record instead.

An error response (SLVERR or DECERR) halts the ring. Every record allocated
from the failing one on is counted as dropped, the failing index is latched,
the halt interrupt is raised, and A and P both return to the failing index.
Records that arrive while the ring is halted are dropped and counted. Firmware
restarts the ring through its control register, and the first record written
after the restart carries DROP. Disabling a ring stops allocation. The ring
finishes its accepted bursts and collects every response before its status
reports it stopped.

Up to eight bursts are outstanding across all rings, all with ID 0, so
responses return in order.

Interrupts
----------

``irq`` is the OR of the interrupt status bits that are enabled. The status
bits are set by hardware events and cleared by writing one. Each ring sets
its bit when the count of records published since the bit was last cleared
reaches the ring's threshold, or when the oldest of them has waited the ring's timeout. A
threshold or timeout of 0 disables that rule. ``registers.rst`` lists the
bits.

PPS and time mark
-----------------

The PPS mode is PPS_MODE of the global shadow set: 0 off, 1 free-running, 2
steered and 3 time-mark capture. It takes effect at a measurement epoch, or
at once while epochs are stopped, like the rest of the global set. A change
of mode disarms an armed command without an event and takes ``pps`` low at
once, ending a pulse in progress. An edge that fires in the cycle of the
change is not dropped: ``pps`` is high in that cycle only, and the edge is
reported as any fired edge.

A PPS time is a 64.32 sample time T. The PPS fires at the clock edge nearest
T, that is at the edge *s* cycles after the capture edge of sample *n*, with
*n* + *s*/8 = round(8 T)/8 and ties rounded up, and ``pps`` is high in the
cycle that begins at that edge. It stays high for PPS_WIDTH samples (eight
cycles each, a width of 0 counts as 1) and then falls, unless the next edge
is due first. The quantization error is T - (*n* + *s*/8) in 2^-32 sample,
a signed 32-bit value from -2^28 to 2^28 - 1. It goes into PPS_QERR and the
PPS event record.

In steered mode the write of PPS_TIME_HI arms the command held in
PPS_TIME_HI, PPS_TIME_LO and PPS_TIME_FRAC. The command fires once and is
then disarmed. A command written while another is armed replaces it, and the
replaced command leaves no event, except that an edge already due when the
new command is armed still fires with its record (``time.rst``). A command whose firing edge is less than
K = 16 cycles after the handshake cycle of its arming write is late, and so
is one whose time has already passed. A late command is skipped, never fired:
it sets PPS_STATUS.SKIPPED and IRQ_STATUS.PPS_SKIPPED and writes a PPS
skipped event record.

In free-running mode the write of PPS_TIME_HI arms a series of edges at T,
T + P, T + 2P and so on, where the period P is PPS_PERIOD samples plus
PPS_PERIOD_FRAC in 2^-32 sample, sampled at the arming write. Each edge is
rounded on its own from the exact time, so the fractional period accumulates
without error, and each edge reports its own quantization error. The series
checks its edges in order, the first at the arming write and each later one
three cycles after a fired one. An edge whose firing edge is less than K =
16 cycles after the start of its check is late. After a late edge the next
edge is checked eight cycles later, and after 15 such steps the block finds,
in a fixed 256 cycles and without stepping through the missed edges, the
first edge that can still fire on time, and resumes the series there.
Every edge either fires on its nearest clock edge or is skipped, and the
event port never delays the series. Each run of consecutive skipped edges
sets PPS_STATUS.SKIPPED and IRQ_STATUS.PPS_SKIPPED once and writes one PPS
skipped record, with the time of its first edge and the number of edges it
skipped (64 bits), when the PPS event queue is empty. A series however far
behind therefore writes one skipped record. A new command or a mode change
ends the run of a series that is skipping, and its skipped record is still
written, with the edges that were found late before the command. It waits
for an empty queue as any other, unless the new series skips an edge first,
which gives it at once. A period under 16 samples is taken as 16.

In time-mark capture mode ``pps`` stays low. Each rising edge of
``time_mark`` passes the two-flop synchronizer wrapper, and the unit stamps
it with the time of the clock edge at which the synchronized level rose,
less the latency of the synchronizer and edge detector, as a 64.32 sample
time whose fraction is a multiple of 1/8 sample. For a mark whose edge is at time *t*
and not within a flop's setup window, the stamp S is the first clock edge at
or after *t* + *d*, where *d* is the pin's delay to the wrapper's first flop,
which the layout holds between 0 and 0.25 ns, so
0 <= S - *t* < 1/8 sample + 0.25 ns. Near a clock edge the stamp can be one
edge later. A mark whose stamp is less than 16 cycles after the previous
stored mark's stamp is not stored and counts in TM_STATUS.MISSED. Time marks
are ignored in the other modes.

.. list-table::
   :header-rows: 1

   * - Event
     - Record (code)
     - Status
   * - PPS fired
     - 0x20, word 1 the sample index *n* of the edge, word 2 commanded time
       integer samples, word 3 [31:0] commanded fraction and [63:32] the
       quantization error, word 4 [2:0] the slot *s*
     - PPS_STATUS.FIRED, PPS_QERR, IRQ_STATUS.PPS_FIRED
   * - PPS skipped
     - 0x21, word 1 the sample index of the skip report on the bus
       timeline, words 2 and 3 the time of the first skipped edge as above,
       word 4 the number of edges skipped (1 for a steered command)
     - PPS_STATUS.SKIPPED, IRQ_STATUS.PPS_SKIPPED
   * - time mark
     - 0x22, word 1 the stamp's sample index, word 2 the same, word 3 [31:0]
       the stamp's fraction
     - TM_TIME, TM_STATUS.CAPTURED, IRQ_STATUS.TIME_MARK
   * - measurement epoch dropped
     - 0x23, word 1 the epoch's sample index, word 2 [31:0] its epoch number
     - MEAS_STATUS.EPOCH_DROPPED, MEAS_DROPPED, IRQ_STATUS.EPOCH_DROPPED

In these records, word 0 bit 9 is LOST and word 7 [15:0] the lost count.
Records wait in three queues of two, one for PPS records, one for time marks
and one for dropped epochs, and leave them by whole records in turn. A record
that finds its queue full is lost, although its event still sets the status.
Each queue counts its lost records from reset, saturating at 65,535. The next
record that enters the queue carries the count and sets LOST if a record was
lost since the previous one entered. Such a loss is not counted by the ring.
It needs PPS_TIME_HI writes less than eight cycles apart or an event record
port that is not ready. A series never loses a skip report to a full queue,
because each waits until the queue is empty. The one exception is the
skipped record of a replaced series that still waits when the new series
skips an edge, and finds the queue full.
``time.rst`` gives the cycle rules.

A reset takes ``pps`` low within three cycles of ``rst_n`` falling, disarms
every command and clears every PPS and time-mark status.

Acquisition
-----------

A capture command stores up to ``DWELLS`` dwells of resampled input starting
at a commanded sample index, dwell *j* starting 6 *j* ms later. A search
command names one code slot or two, a replica, a Doppler centre and whether
each dwell is also searched for a sign change at the code epoch, and uses the
global span and dwell settings. A search is refused while the twiddle tables
are being filled after reset, while a capture runs, and while another search
runs. A capture is refused while a search still reads the snapshot.
``acq.rst`` states the rules exactly. A refused command sets a status flag and
writes an acquisition record with REFUSED set. The response to an ACQ_CMD
write can be delayed while the engine's queue of refused records is full, and
the command then takes the sample index of the cycle in which it is performed.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - W1C write and a hardware set of the same status bit in one cycle
     - the bit stays set
   * - firmware write and a hardware update of the same register
     - firmware writes only to fields that hardware does not update, so the
       two never meet on one field
   * - AXI4-Lite read and write of the same register accepted in one cycle
     - the read returns the value before the write
   * - consumer-index write and an allocation on the same ring in one cycle
     - the allocation uses the consumer index before the write
   * - code-memory write and an engine fetch or acquisition read of the same
       word
     - the reader gets the old or the new word; the order is free
   * - code epoch, measurement latch and mode apply in one sample
     - the mode applies first, the latch holds the state of that sample with
       the new mode and any move applied there
   * - loop update arriving at the channel in the boundary sample where it
       becomes eligible
     - it applies if it has reached the channel's pending register before the
       channel's slot in that sample; otherwise it applies at the next
       boundary and is flagged LATE_UPDATE
   * - slew written near a boundary
     - it applies at the first boundary that ends a full integration at least
       ``SLEW_LEAD`` samples after the write
   * - second mode apply or slew before the first has taken effect
     - the second replaces the first
   * - a command written in the sample of a boundary
     - it takes effect from the next sample; in its own sample every channel
       sees the state from before it
   * - a mode apply that replaces a pending slot-change mode while a slew is
       pending
     - the slew waits until ``SLEW_LEAD`` samples after the replacing write
   * - start command to a running channel
     - the channel restarts; the running integration is discarded without a
       dump
   * - start command refused as late on a running channel
     - the run goes on exactly as before, with its loop updates, bump jumps,
       carrier steps and sync slews, its active loop fields and its pending
       mode; only START_LATE, its interrupt and the start-late event record
       show the refusal (``registers.rst``)
   * - second start or stop command before the first start's run has
       dumped
     - no dump, update, jump, carrier step or sync slew of the first run
       reaches the second, in any order of arrival (run tags, ``trk.rst``)
   * - start or stop command whose run tag would equal one that a dump of
       the channel can still carry
     - the command is refused and changes nothing; RUN_REFUSED, its
       interrupt and event record 0x16 show the refusal, and the command
       can be written again once the tag is released (``engine.rst``)
   * - global apply while measurement epochs are stopped
     - the global settings take effect at once

Register map
------------

.. include:: registers.rst
