dm_dma record DMA
=================

dm_dma takes the record streams of dm_time, dm_trk, dm_acq and dm_rec_mux
into six record queues, gives each record a slot and a sequence number in
one of four rings in system memory, and writes it there through a 64-bit
AXI4 write master. It keeps each ring's allocation, producer and drop
accounting, halts a ring on an error response, and raises each ring's
interrupt by count and by timeout.

A record reaches memory in four steps. Its beats are stored in the queue of
its port. When it is whole and at the head of its queue, the allocator picks
it, checks its ring and either allocates a slot or drops it. An allocated
record is read out of the queue, its word 0 gets the DROP flag and the
sequence number, and it leaves as one eight-beat burst per 64-byte unit. When
the write response of its last burst returns, the record is published by
advancing the ring's producer index.

Record queues
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Source
     - Ring
     - Record
     - Queue
     - When full
   * - ``s_meas``
     - dm_time, measurement records
     - 0
     - 8 beats
     - 64 beats (8 records)
     - ready low
   * - ``s_dump``
     - dm_trk, correlator dumps
     - 1
     - 16 beats
     - 512 beats (32 records)
     - record dropped
   * - ``s_acq``
     - dm_acq, acquisition records
     - 2
     - 8 beats
     - 32 beats (4 records)
     - record dropped
   * - ``s_trk_evt``
     - dm_trk, events
     - 3
     - 8 beats
     - 512 beats (64 records)
     - record dropped
   * - ``s_time_evt``
     - dm_time, events
     - 3
     - 8 beats
     - 64 beats (8 records)
     - record dropped
   * - ``s_chan_evt``
     - ``dm_rec_mux`` (dm_bj events, dm_sync events and symbol records,
       dm_ifm events)
     - 3
     - 8 beats
     - 512 beats (64 records)
     - record dropped

Each queue is a ``dm_ram_sp`` two beats wide. Write and read cycles alternate
(writes in even cycles of a free-running phase, reads in odd ones), and a
beat pair waits in a holding register for its write cycle, so a queue takes
one beat per cycle and gives one beat per cycle at the same time. A record
becomes visible to the allocator in the cycle after its last beat pair is
written.

The first beat of a record is accepted only if the queue has room for the
whole record, counting every beat that is stored, held or reserved by the
record in progress. The measurement port holds ``s_meas_ready`` low at the
start of a record while that room is missing, so measurement records wait in
dm_time's latch banks. The other ports hold ready high after reset. A record
whose first beat finds no room is discarded whole, counted in its ring's drop
counter and flagged on the ring's next record. ``last`` ends a record, and
the source must send exactly the record length of its port.

The queues are sized so that neither of the bursty sources drops under the
memory's normal latency, taken here as a write response within 1,000 cycles
of the last beat of its burst. At that latency the eight outstanding bursts
move at least 64 beats per 1,000 cycles, which is more than ten times the
4.3 MB/s record budget.

* The correlator-dump queue holds 32 records, which is every dump of one
  sample. The loop processor forwards them over about 100,000 cycles, and even
  if it sent them back to back while the memory accepted nothing, none would
  drop. The next group comes a millisecond later, by which time the queue has
  long drained.
* The measurement source waits instead of dropping. The 32 records of an
  epoch are 256 beats, which leave in about 4,000 cycles at the normal
  latency, far inside the shortest epoch period of 10 ms, so dm_time's second
  latch bank is always free at the next epoch.
* The dm_trk event queue holds 64 records, more than the 36 that dm_trk's
  event FIFOs can hold in the full build, so a burst that empties all of them
  at once does not drop.
* The channel-event queue holds 64 records, two for each of the 32 channels,
  so an event record and a symbol record of every channel, sent back to back
  by dm_bj and dm_sync through dm_rec_mux, do not drop. dm_rec_mux also
  carries the events of dm_ifm, at most six per measurement epoch while
  epochs run. They wait in dm_ifm's own queue of four records while the port
  is busy, and a record that finds that queue full is counted there
  (``ifm.rst``), so this port loses none of them uncounted.
* dm_time's events (PPS, time marks, dropped epochs) and acquisition records
  are firmware or second-scale events, and 8 and 4 records give ample margin.

The correlator-dump, dm_trk event and channel-event queues exceed 4,096 bits
and use RAM macros. The others fit in 4,096 bits, which ``dm_ram_sp`` maps to
flops.

Allocation
----------

The allocator serves the six queues round-robin in port order (``s_meas``,
``s_dump``, ``s_acq``, ``s_trk_evt``, ``s_time_evt``, ``s_chan_evt``), one
whole committed record at a time, starting after the queue it served last.
It decides in a cycle in which no record is being read, so the decision for
the next record falls in the gap between two read cycles and records leave
back to back. The three event ports share ring 3 and are therefore merged by
whole records in the same round-robin order. Up to three of them can drop a
record in one cycle, and each drop counts.

A record at the head of its queue is allocated on ring *r* when the ring is
enabled, not halted, and A - C < 2^k, with A the allocation index, C the
consumer index and 2^k the ring size. The record then takes slot A mod 2^k and
the ring's next sequence number, and A increments. If the ring is disabled,
halted or full, the record is dropped whole. It is skipped in its queue
without being read, counted in the ring's drop counter, and the ring's next
allocated record carries DROP.

The fullness test in cycle *t* uses A and ``ring_cons`` as they were in cycle
*t* - 2. A consumer-index write that reaches ``ring_cons`` in the same cycle as
an allocation is therefore not seen by it, and the allocation uses the
consumer index before the write. Allocations on any ring are at least eight
cycles apart, so the delayed A is always current. Firmware only moves C
forward, so the delay can make a record wait or drop a cycle early, but can
never let it overwrite an unread slot.

A ring's slot *s* is at byte address base + *s* x 64 on rings 0, 2 and 3 and
base + *s* x 128 on ring 1, modulo 2^40. Unit *u* of a record is 64 *u*
bytes after its slot address.

AXI write master
----------------

Every burst has ID 0, eight beats (``m_axi_awlen`` 7), 64-bit beats
(``m_axi_awsize`` 3), INCR, all strobes set, ``m_axi_awcache`` 0011 and
``m_axi_awprot`` 010 (``AXI_CACHE`` and ``AXI_PROT`` parameters). Bursts are
64-byte aligned and never cross 4 KB. Records are written in allocation order,
each record's units in order, and word 0 of every record has DROP in bit 8 and
the sequence number in [63:32], overwriting the source's zeros there.

An address enters a four-entry address FIFO in the cycle after the first beat
pair of its unit is read, and beats enter an eight-beat data FIFO one and two
cycles later, so the address of a burst normally leads its data. Write data does not wait for the address handshake,
as the AXI protocol requires. An address is presented only while fewer than
eight bursts are outstanding (address accepted, response not yet received).
Each accepted address leaves a tag (ring, generation bit, last unit of the
record) in an eight-entry response FIFO, and ``m_axi_bready`` is high after
reset. With a memory that does not push back and answers within the
outstanding window, one beat leaves per cycle. Address and data payloads come
straight from the FIFO head registers. ``m_axi_bid`` is not checked.

Ring rules
----------

Each ring keeps a 32-bit allocation index A, a 32-bit producer index P, a
32-bit sequence counter and a 32-bit drop counter, all free-running, wrapping
and cleared only by reset. Firmware must set C to 0 after a reset, as A and P
are. Base and size may be changed only while the ring is disabled and
reports stopped. A size field k above 16 is taken as 16, and k = 0 gives a
ring of one slot.

Publication
   Write responses return in order. When the response of a record's last
   burst is OKAY or EXOKAY and the record belongs to the ring's current
   generation, P increments in the next cycle. P therefore advances in
   allocation order, only after the last response of a record, and never
   past A.

Drops and the DROP flag
   The drop counter counts every record of the ring that is lost: a record
   discarded by a full queue, a record dropped at allocation because the ring
   was full, halted or disabled, and a record lost to an error (below). A
   loss to a full queue or at allocation also sets the ring's pending DROP
   flag, which the next allocated record carries and clears. A drop in the
   same cycle as an allocation on the same ring flags the following record.
   ``ring_drops`` shows an event two cycles after it.

Sequence numbers
   The sequence counter increments at every allocation. It is not rewound by
   an error, so records written but never published keep numbers that no
   later record reuses, and a stale slot is never mistaken for a new record.

Error response
   A SLVERR or DECERR on any burst of a record of the current generation
   halts the ring in the next cycle. At that point P equals the index F of
   the failing record, because every earlier record has been published. The
   ring latches F in ``ring_fail`` and the response in ``ring_resp``, pulses
   ``irq_halt_set``, sets A back to F, sets its pending DROP flag and flips
   its generation bit. Every record allocated from F on (including one
   allocated in the cycle of the error) now belongs to the old generation.
   Its remaining beats are still sent and its responses collected, but it is
   not published, and it is counted as dropped when the response of its last
   burst is collected. Responses of old-generation records, errors included,
   change nothing else. One generation bit is enough, because every
   old-generation response returns before the response of any record
   allocated after a restart.

Halt and restart
   A halted ring allocates nothing, and records that reach it are dropped and
   counted. A ``ring_restart`` pulse clears the halt in the next cycle and has
   no effect on a ring that is not halted. The pending DROP flag set by the
   halt is still set, so the first record after the restart carries DROP. An
   error and a restart in the same cycle leave the ring halted.

Disable
   While ``ring_enable`` is low the ring allocates nothing, and records that
   reach it are dropped and counted. Records already allocated are written
   and their responses collected as usual. ``ring_stopped`` is high while
   ``ring_enable`` is low and no allocated record of the ring waits for its
   last response. It follows ``ring_enable`` in the same cycle and rises the
   cycle after the last such response.

Reset
   ``rst_n`` resets every control register: indices, counters, halts,
   generations, pending flags, queue pointers, FIFO counts and the
   coalescing state. RAM and FIFO data are not reset. While ``rst_n`` is low
   ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and every source
   ready are low. The memory and its interconnect port are reset with the
   block, so no burst survives a reset on either side.

Interrupt coalescing
--------------------

Each ring counts the records published since its interrupt was last cleared
(``coal_clear`` pulse), saturating at 65,535, and times in samples how long
the oldest of them has waited. The timer is 0 while the count is 0. It counts
every ``sample_valid`` strobe from the cycle after the response that took the
count from 0 to 1, and it saturates.
``irq_coal_set`` pulses when the count reaches ``coal_count`` or the timer
reaches ``coal_time``. A threshold of 0 disables the count rule and a timeout
of 0 disables the timer rule.

The pulse is asserted two cycles after the write response that makes the
count reach the threshold, or two cycles after the strobe that makes the
timer reach the timeout. It is asserted once, and not again until the next
clear. A clear in cycle *c* zeroes the count and the timer, suppresses a set
in cycle *c* + 1, and a record published in cycle *c* counts after the
clear.

Ports
-----

Ring *r* uses bits [*w* *r* + *w* - 1 : *w* *r*] of a per-ring bus of width
4 *w*. Levels come from registers in dm_regs; pulses last one cycle.

======================= ===== ======== ==========================================
Port                    Dir   Width    Description
======================= ===== ======== ==========================================
clk                     in    1        core clock
rst_n                   in    1        synchronous reset, active low
sample_valid            in    1        sample strobe, for the coalescing timer
s_meas_valid            in    1        measurement record beat (port 0)
s_meas_ready            out   1        low at a record start without room
s_meas_data             in    64
s_meas_last             in    1
s_dump_valid            in    1        correlator-dump record beat (port 1)
s_dump_ready            out   1        high after reset
s_dump_data             in    64
s_dump_last             in    1
s_acq_valid             in    1        acquisition record beat (port 2)
s_acq_ready             out   1        high after reset
s_acq_data              in    64
s_acq_last              in    1
s_trk_evt_valid         in    1        dm_trk event record beat (port 3)
s_trk_evt_ready         out   1        high after reset
s_trk_evt_data          in    64
s_trk_evt_last          in    1
s_time_evt_valid        in    1        dm_time event record beat (port 4)
s_time_evt_ready        out   1        high after reset
s_time_evt_data         in    64
s_time_evt_last         in    1
s_chan_evt_valid        in    1        dm_rec_mux record beat (port 5)
s_chan_evt_ready        out   1        high after reset
s_chan_evt_data         in    64
s_chan_evt_last         in    1
ring_base               in    4 x 28   base address bits [39:12] (level)
ring_size               in    4 x 5    k, ring of 2^k slots (level)
ring_enable             in    4        enable (level)
ring_restart            in    4        clear a halt (pulse)
ring_cons               in    4 x 32   consumer index C (level)
coal_count              in    4 x 16   count threshold, 0 disables (level)
coal_time               in    4 x 32   timeout in samples, 0 disables (level)
coal_clear              in    4        interrupt cleared by firmware (pulse)
ring_prod               out   4 x 32   producer index P
ring_alloc              out   4 x 32   allocation index A
ring_drops              out   4 x 32   records dropped, wrapping
ring_halted             out   4        halted by an error response
ring_stopped            out   4        disabled and no response outstanding
ring_fail               out   4 x 32   index of the failing record
ring_resp               out   4 x 2    response that halted the ring
irq_coal_set            out   4        count or timeout reached (pulse)
irq_halt_set            out   4        ring halted (pulse)
m_axi_awvalid           out   1        write address
m_axi_awready           in    1
m_axi_awid              out   4        0
m_axi_awaddr            out   40
m_axi_awlen             out   8        7
m_axi_awsize            out   3        3
m_axi_awburst           out   2        INCR
m_axi_awcache           out   4        ``AXI_CACHE``
m_axi_awprot            out   3        ``AXI_PROT``
m_axi_wvalid            out   1        write data
m_axi_wready            in    1
m_axi_wdata             out   64
m_axi_wstrb             out   8        all ones
m_axi_wlast             out   1        beat 8 of every burst
m_axi_bvalid            in    1        write response
m_axi_bready            out   1        high after reset
m_axi_bid               in    4        not checked
m_axi_bresp             in    2
======================= ===== ======== ==========================================

Every status output except ``ring_stopped`` comes straight from a register.
``ring_alloc`` changes the cycle after an allocation, ``ring_prod`` the cycle
after the response that publishes, and ``ring_halted``, ``ring_fail``,
``ring_resp``, ``irq_halt_set`` and the restored ``ring_alloc`` the cycle after
an error response.

Record merge
------------

``dm_rec_mux`` merges the record streams of ``dm_bj``, ``dm_sync`` and
``dm_ifm`` into the ``s_chan_evt`` port. Its parameter ``SOURCES`` (3 in
``dm_top``) sets the number of input streams, which use the same 64-bit beats
and ``valid``, ``ready`` and ``last`` as every record port. In ``dm_top``
source 0 is ``dm_bj``, 1 ``dm_sync`` and 2 ``dm_ifm``.

The merge works on whole records. While no record is open, the mux grants
the first source after the one it granted last, in index order and cyclically,
that presents a beat, and takes that beat in the same cycle. After a reset
source 0 counts as granted last, so source 1 has the first turn. The grant
then stays with that source until its beat with ``last`` is taken, and only the
granted source sees ``ready``. A source that drops ``valid`` inside its
record keeps the grant, so records are never interleaved. The first beat of
the next record can be taken in the cycle after the last beat of the one
before, so records from waiting sources pass at one beat per cycle without a
gap.

Accepted beats go through a two-beat buffer whose head drives the output, so
``m_valid``, ``m_data`` and ``m_last`` come from registers and a beat appears
on the output one cycle after it is taken at the earliest. The buffer takes a
beat whenever it holds fewer than two, so ``s_ready`` does not depend on
``m_ready`` in the same cycle, and one beat per cycle passes while
``m_ready`` stays high. At a record start ``s_ready`` of the chosen source
follows the sources' ``s_valid`` in the same cycle, which is what lets the
first beat pass without a gap. ``rst_n`` clears the grant and the buffer, and
``m_valid`` and every ``s_ready`` are low while it is low.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock, synchronous reset, active low
   * - ``s_valid``, ``s_ready``, ``s_last``
     - in, out, in
     - ``SOURCES``
     - one bit per source stream
   * - ``s_data``
     - in
     - 64 ``SOURCES``
     - beat of source *i* in bits [64 *i* + 63 : 64 *i*]
   * - ``m_valid``, ``m_ready``, ``m_last``
     - out, in, out
     - 1
     - merged stream
   * - ``m_data``
     - out
     - 64
     - merged beat

Verification
------------

The bound checker (``dv/checkers/dm_dma_checker.sv``) asserts on the write
channels: no valid and no ``m_axi_bready`` in reset, address and data held
while not ready, ID 0 with eight-beat INCR bursts of 64 bits, 64-byte aligned
bursts inside one 4 KB page, WLAST exactly on beat 8, every strobe set, at
most eight bursts outstanding, and a response only for a burst whose address
and data are both done. On each queue it asserts that the stored beats never
exceed the queue, that a beat pair is never overwritten before its write,
that reads fall in read cycles, that only committed records are taken, and
that every record has the length of its port. On each ring it asserts that an
allocation is less than a ring size ahead of ``ring_cons`` as it was two
cycles earlier, that P never passes A, and that the in-flight count stays
bounded.

The unit testbench (``dv/unit/dma``) drives the six ports, plays firmware
(consumes and checks records in memory, restarts halted rings, clears
interrupts, toggles enables) and models an AXI memory with random
backpressure, random response latency and injected SLVERR and DECERR. A ring
model written from this document predicts every slot address, sequence
number, DROP flag and payload word, the indices, halts, failing index,
response code, stopped flag, drop counter and both interrupt pulses, cycle by
cycle. The allocation instants are read from the allocator, and the model
checks each one against the enable, halt and fullness rules. Drop events are
read from ``ring_drops``, and each must be matched by a full ring or by a
record start on one of the ring's ports in that cycle.

.. list-table::
   :header-rows: 1

   * - Mode
     - Stimulus
     - Pass condition
   * - ``smooth``
     - normal load, 32-record bursts on the dump and measurement ports every
       12,000 cycles, latency up to 150 cycles
     - all checks, no record dropped
   * - ``throughput``
     - 32 dump records back to back, memory never pushes back
     - at least 0.95 beats per cycle (1.000 measured by ``make test``)
   * - ``stall``
     - every queue filled to its size while the memory accepts nothing for
       3,000 cycles
     - all checks, no record dropped
   * - ``overflow``
     - 12 acquisition and 20 time-event records sent back to back while the
       memory accepts nothing for 3,000 cycles
     - all checks, records discarded at the queues of rings 2 and 3 and a
       later record on each of them carrying DROP, no drop on rings 0 and 1
   * - ``random``
     - rings of 2 to 16 slots, slow consumer, 3% error responses, random
       restarts, disables and coalescing settings
     - all checks, at least one halt
   * - ``reset``
     - as ``random``, with three resets in mid-traffic and a record beat
       presented in the first cycle after each reset
     - all checks

The DMA testbench checks in the ``smooth``, ``random`` and ``reset`` modes
that every port had at least one record written.

``dm_rec_mux`` has its own checker (``dv/checkers/dm_rec_mux_checker.sv``,
bound by ``dv/checkers/dm_rec_mux_bind.sv``). It asserts that ``s_ready`` is
high for at most one source, that a grant is held from the first beat of a
record to its last with no beat of another source taken in between, that a
waiting beat is taken whenever the output buffer has room, that the output
is held while not ready, that the sources hold their beats, and that nothing
is valid or ready in reset. The unit testbench ``dv/unit/recmux`` drives two
sources, or five in the ``recmux5`` tests, with records of 1 to 16 beats. A scoreboard in the testbench checks
every accepted beat against the source, the round-robin choice at every
record start against the sources that were waiting, and every output beat and
``m_last`` against the order of acceptance.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``recmux_random``
     - random gaps inside and between records (20%), ``m_ready`` high 60% of
       cycles, 30,000 cycles
     - all checks
   * - ``recmux_full``, ``recmux5_full``
     - every source always waiting, ``m_ready`` always high
     - all checks, one output beat in every cycle from the first beat to the
       last, record counts of the sources at most one apart
   * - ``recmux_all``, ``recmux5_all``
     - every source always waiting, ``m_ready`` high 60% of cycles
     - all checks, record counts of the sources at most one apart
   * - ``recmux5_random``
     - as ``recmux_random`` with five sources
     - all checks

Not covered by the testbench: changes of base or size between runs, size
fields of 0 or above 16, addresses that wrap at 2^40, a consumer index that
moves backwards, and parameter values other than the default ``AXI_CACHE``
and ``AXI_PROT``. A queue drop is checked against the record start that
caused it and against the final count, but the fill level of the queue at that
moment is checked only in the ``stall`` mode, where no queue may drop. The
``overflow`` mode checks that a queue drops, not how many records it held
when it did.

