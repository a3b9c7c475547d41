Formal proofs
=============

``make formal`` proves the rules that simulation reaches least easily:
ordering and loss of records, exclusive grants, one response or one event per
request, and progress within a stated bound. Each proof runs SymbiYosys on a
small wrapper in ``dv/formal/<unit>/``, which instantiates the unit as built,
drives its inputs within the environment rules of the unit's specification,
keeps its own reference state (counters, tags and windows) and asserts the
rules on it. The synthesis front end reads only immediate assertions and
clocked single-expression ``assert property`` statements, so every rule is
written in that form in the wrapper. The same rules are also written as
concurrent SVA in the unit's bound checker in ``dv/checkers``, in a block
headed "formal rules", which ``make test`` runs in every test that binds the
checker.

Every wrapper holds reset low in the first cycle and leaves it free after
that, so a reset can come in any cycle unless the table says otherwise. Data
registers and RAM words that the design does not reset start from arbitrary
values. Where a rule concerns order or loss, the wrapper drives the data with
tags (record number, beat number, source) and checks them at the output.

Running
-------

``dv/formal/run.sh`` runs every task of every ``.sby`` file under
``dv/formal`` as its own proof, four at a time (``FORMAL_JOBS``), each with a
wall-clock limit of 600 s (``FORMAL_TIMEOUT``). A proof passes only when
SymbiYosys ends with PASS. A failed, undecided or timed-out proof fails the
target unless ``dv/known_issues.list`` names it, in which case it is reported
as a known issue. Logs and counterexample traces are left in
``build/formal/<proof>/``.

Proofs
------

"Unbounded" means proved for every reachable state, by abc pdr or by
k-induction, whose depth is given. A bounded proof gives its depth in cycles
from the first cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 18 12 56

   * - Proof
     - Unit and size
     - Engine, depth
     - Rules
   * - ``rec_mux``
     - ``dm_rec_mux``, SOURCES = 3, records of at most 4 beats
     - abc pdr, unbounded
     - nothing valid or ready in reset; at most one ``s_ready``; output
       records whole, never interleaved, beats in source order with none
       lost or duplicated and ``m_last`` on the source's last beat; output
       held until taken; at most two beats buffered; a waiting beat is taken
       whenever the buffer has room; a source waiting at a record start is
       served before the others pass more than (SOURCES - 1) x 4 = 8 beats
   * - ``dma_queue_hold``, ``dma_queue_drop``
     - ``dm_dma_queue``, DEPTH = 8 beats, RECORD_BEATS = 4, with and without
       source backpressure (HOLD = 1, 0)
     - abc pdr, unbounded
     - a record is dropped exactly when its first beat finds fewer free beats
       than a record, counting stored, held and reserved beats; the queue
       never holds more than DEPTH; only whole records are offered, each
       within 3 cycles of its last beat; records are read in arrival order,
       each pair once, with the right beats; ``s_ready`` low only at a record
       start without room
   * - ``dma_ring_pointers``, ``dma_ring_alloc``, ``dma_ring_losses``
     - ``dm_dma_ring``, rings of 1, 2 and 4 slots, up to 8 units in flight
     - abc pdr, unbounded; ``alloc`` by k-induction of depth 6, also
       unbounded
     - pointers: A - C never exceeds the ring size, P stays between C and A
       and advances by one on each publishing response and on nothing else,
       slot = A mod ring size; alloc: the allocation rule on A, C and the
       size of two cycles before; losses: every loss (full queue, full,
       halted or disabled ring, error) counted in ``ring_drops`` two cycles
       later and flagged on the ring's next record
   * - ``dma_axi_protocol``, ``dma_axi_order``
     - ``dm_dma_axi``, FIFOs as built
     - abc pdr, unbounded
     - protocol: valids and ``m_axi_bready`` low in reset, ``m_axi_bready``
       high after it, at most eight bursts between address handshake and
       response, AWVALID and WVALID held until ready with their payload
       stable, fixed burst fields and strobes, a response passed on for every
       response taken; order: addresses, beats and response tags leave in
       push order, none lost or duplicated, WLAST on every eighth beat
   * - ``regs_axil``
     - ``dm_regs_axil``
     - abc pdr, unbounded
     - ready and valid low in reset and ready low in the first cycle after
       it; responses held with stable payload and a legal code; one response
       per request and one request of each kind at a time; a register read
       answered 3 cycles after its handshake and a register write 2 cycles
       after its pairing or its release from ``reg_wr_wait``; ``reg_wr_valid``
       exactly for a released register write with all strobes; code memory
       requests held until granted and in range
   * - ``regs_time``
     - ``dm_regs_time``, global shadow set
     - abc pdr, unbounded
     - ``global_pending`` follows the reference rule (set by an apply, cleared
       after the take unless an apply came in the take or pulse cycle), so
       every apply is taken exactly once; the pending period and the active
       PPS mode are those of the apply that was taken
   * - ``time_latch``
     - ``dm_time``, ENGINES = 1
     - abc pdr, unbounded
     - ``latch_now`` high for exactly the 8 cycles from each accepted epoch
       and at no other time; a drop only at an epoch, never with a latch; an
       epoch shown only in slot 0 and only while running or being stopped;
       consecutive epoch numbers
   * - ``time_pps_any``, ``time_pps_nowrap``
     - ``dm_time_pps``, steered mode, one command at a time
     - smtbmc bitwuzla, BMC to depth 24
     - a late command (X < R + 16) skipped exactly 5 cycles after it; a
       command in time fired exactly in the cycle with position X - 2, and
       never otherwise; never both; ``pps_armed`` from the cycle after the
       command to the cycle before its event
   * - ``codemem``
     - ``dm_codemem``, ENGINES = 4
     - abc pdr, unbounded
     - one grant per cycle and none in reset; no idle cycle while a request
       waits; every read answered exactly 3 cycles after its grant on its own
       port; an engine request granted within ENGINES - 1 cycles; in a run of
       back-to-back requests at an engine port the n-th is granted within
       4 n cycles, so the last of a 16-request burst is served within 70
   * - ``trk_slots_order``, ``trk_slots_idle``
     - ``dm_trk_slots``, ENGINES = 1 (8 channels)
     - abc pdr, unbounded
     - order: at most two dumps waiting per channel, only a channel with a
       waiting dump is dispatched, and while a channel waits every other
       channel is dispatched at most once before it; idle: an idle sequencer
       gets a waiting dump within 16 + 8 + 3 = 27 cycles

Environment rules of the wrappers:

* ``rec_mux``: sources hold ``s_valid`` and ``s_last`` until ready.
* ``dma_queue``: records of exactly 4 beats; the allocator takes a whole
  record only while it is not reading one and reads its pairs in read
  cycles, as ``dm_dma`` does.
* ``dma_ring``: ring size fixed for the run; allocations at least eight
  cycles apart (the ``dm_dma`` read of a record takes longer); responses in
  order for allocated units only; firmware advances C by one at a time and
  only up to P.
* ``dma_axi``: the reader follows the ``dm_dma`` read pipeline (four beat
  pairs per unit, address one cycle and beats two and three cycles after a
  read in an odd cycle, credits respected); the memory answers only bursts
  whose address and data are both done. Payloads are checked on their tag
  bits, the other bits being written as zero.
* ``regs_axil``: the host holds every request until ready; the code memory
  answers a read 3 cycles after its grant.
* ``regs_time``: ``dm_time`` takes the pending set in any cycle in which it
  is pending and not just taken, and pulses ``global_applied`` one cycle
  later.
* ``time_latch``: a sample bus with one sample every eight cycles from any
  index; every other input free.
* ``time_pps``: the position advances by one every cycle from any value;
  ``pps_mode`` is 2; a new command only after the last one fired or was
  skipped, and no reset after the first cycle. The ``nowrap`` task also keeps
  commands more than 1,024 positions from the 2^67 wrap.
* ``codemem``: every client holds its valid (and the firmware its write
  flag) until granted; addresses are free, as the grants do not depend on
  them.
* ``trk_slots``: the engine dumps at most every other cycle; the sequencer
  is busy for 1 to 24 cycles after each dispatch.

Results
-------

One run of ``make formal FORMAL_TIMEOUT=2400`` on a machine of 8 cores that
other runs kept at a load of 30 to 50 gave the following. Wall times are those
of that run. CPU times are those that SymbiYosys reported for the proof and
are the better guide to an unshared machine.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Wall time (s)
     - CPU time (s)
   * - ``rec_mux``
     - pass
     - 30
     - 5
   * - ``dma_queue_hold``, ``dma_queue_drop``
     - pass
     - 104, 112
     - 13, 17
   * - ``dma_ring_alloc``, ``dma_ring_losses``
     - pass
     - 5, 33
     - 0, 5
   * - ``dma_ring_pointers``
     - time-out: slot and publish rules proved, ring bound and P between C
       and A undecided
     - 2,400
     - n/a
   * - ``dma_axi_protocol``
     - pass
     - 1,102
     - 167
   * - ``dma_axi_order``
     - time-out: beat order proved, address and response order undecided
     - 2,400
     - n/a
   * - ``regs_axil``, ``regs_time``
     - pass
     - 23, 4
     - 5, 0
   * - ``time_latch``
     - pass
     - 15
     - 2
   * - ``time_pps_any``
     - fails at step 5 (known issue)
     - 4
     - 0
   * - ``time_pps_nowrap``
     - pass (BMC to depth 24)
     - 2,170
     - 322
   * - ``codemem``
     - pass
     - 160
     - 22
   * - ``trk_slots_order``, ``trk_slots_idle``
     - not closed when the run was read, after about 1,400 and 300 s
     - 
     - 

``time_pps_any`` fails at step 5. A command whose R + 16 wraps past 2^67
while X lies just below the wrap is judged not late by the unsigned compare
of ``time.rst``, but its edge comes before the five-cycle check ends, so it is
neither fired nor skipped. The position reaches 2^67 only after 2^64 samples.

The undecided proofs fail ``make formal``. Their rules held in bounded runs
made outside the target: BMC to 10 cycles for ``dma_axi_order``,
``trk_slots_order`` and ``trk_slots_idle``, to 23 cycles for
``dma_axi_order`` and to 34 cycles for ``dma_ring_pointers``.

Not proved
----------

* The glue of ``dm_dma`` between the queues, the rings and the write master
  (the round-robin pick, the slot address, the sequence number and DROP
  written into word 0) is not proved; the unit testbench checks it against
  its ring model.
* PPS free-running series, the replacement of a steered command by a new
  one and PPS mode changes are not in the proof. ``time_pps`` is bounded, so
  an edge more than 23 positions after its command is covered only by the
  ``a_pps_fire_due`` assertion in simulation.
* ``time_latch`` does not prove which epochs find a bank free, nor the epoch
  schedule itself; the first epoch lies at least 512 cycles after a start.
* ``trk_slots`` proves the scheduler at 8 channels with runs of up to 24
  cycles; the 13,248-cycle budget of 32 full runs is measured by
  ``trk_worst`` (make test).
* The channel shadow set of ``dm_regs_chan`` is not in the proof.
