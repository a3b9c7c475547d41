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

A proof by k-induction also asserts helper invariants in the wrapper, which
tie the wrapper's reference state to the unit's registers: FIFO entries and
credits against the counts of pushed and taken beats, the units in flight
against the ring pointers, the slot occupancy against the dumps waiting per
channel, the PPS check pipeline against the command and the distance to its
fire cycle. They are proved along with the rules. They are not rules of the
unit, so the bound checkers do not repeat them.

Running
-------

``dv/formal/run.sh`` runs every task of every ``.sby`` file under
``dv/formal`` as its own proof, four at a time (``FORMAL_JOBS``), each with a
wall-clock limit of 600 s (``FORMAL_TIMEOUT``). Every proof runs in a session
of its own. When it ends or times out, whatever is left of that session is
killed, because SymbiYosys starts each prover in a process group of its own.
A proof passes only when SymbiYosys ends with PASS, and a failed, undecided
or timed-out proof fails the target. Logs and counterexample traces are left in
``build/formal/<proof>/``.

Proofs
------

"Unbounded" means proved for every reachable state, by abc pdr or by
k-induction (SymbiYosys with yices), whose depth is given. A bounded proof
gives its depth in cycles from the first cycle.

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
     - unbounded: ``pointers`` by k-induction of depth 12, ``alloc`` by
       k-induction of depth 6, ``losses`` by abc pdr
     - pointers: A - C never exceeds the ring size, P stays between C and A
       and advances by one on each publishing response and on nothing else,
       slot = A mod ring size; alloc: the allocation rule on A, C and the
       size of two cycles before; losses: every loss (full queue, full,
       halted or disabled ring, error) counted in ``ring_drops`` two cycles
       later and flagged on the ring's next record
   * - ``dma_axi_protocol``, ``dma_axi_order``
     - ``dm_dma_axi``, FIFOs as built
     - k-induction of depth 12, unbounded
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
     - k-induction of depth 8, unbounded
     - a late command (bit 66 of X - (R + 16) mod 2^67 set) skipped exactly
       5 cycles after it; a command in time fired exactly in the cycle with
       position X - 2, and never otherwise; never both; ``pps_armed`` from the cycle after the
       command to the cycle before its event
   * - ``time_pps_search``
     - ``dm_time_pps``, free-running mode
     - k-induction of depth 4 (bitwuzla), unbounded
     - after a search, the resumed time T minus H mod 2^96 is below the
       period (T is the first edge time at or after H, and the one before it
       lies before H); T equals the late edge's time plus the period plus
       the sum of the shifted periods that the division took; the series
       restarts exactly 256 cycles after the start of the edge that started
       the search, with no other edge started meanwhile; a skip report is
       given only from a closed report and only into an empty PPS queue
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
     - unbounded: ``order`` by k-induction of depth 12, ``idle`` by
       k-induction of depth 30
     - order: at most two dumps waiting per channel, only a channel with a
       waiting dump is dispatched, and while a channel waits every other
       channel is dispatched at most once before it; idle: an idle sequencer
       gets a waiting dump within 16 + 8 + 3 = 27 cycles

   * - ``ifm_latency``, ``ifm_blanked``
     - ``dm_ifm``, LINE_STAGES = 4 (latency 12 samples), both notch
       sections replaced by a model of their port contract
     - unbounded: ``latency`` by k-induction of depth 20, ``blanked`` by abc
       pdr
     - latency: while samples flow, every input sample is matched by a bus
       sample exactly 12 samples later in the same cycle, with the input's
       index less 12, and no bus sample is shown otherwise, across realigns
       and settings changes; blanked: a bus sample whose blanked flag is set
       is 0 in both components, in every source and gain mode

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
  index, which also drives the capture inputs; the front-end record off and
  its fields 0; every other input free. The front-end record is checked by
  the unit testbench only.
* ``time_pps``: the position advances by one every cycle from any value;
  ``pps_mode`` is 2; a new command only after the last one fired or was
  skipped, and no reset after the first cycle. The ``nowrap`` task also keeps
  commands more than 1,024 positions from the 2^67 wrap, so it proves a
  subset of the cases of ``any``, which includes commands whose R + 16 wraps
  past 2^67.
* ``time_pps_search``: the position advances by one every cycle from any
  value; ``pps_mode`` is 1; commands, periods, widths and the PPS queue
  state are free, and reset only in the first cycle.
* ``ifm``: a ``dm_fe`` sample bus that shows nothing until an alignment,
  then one sample every eight cycles from any index, and restarts on a free
  realign; settings, epochs, restarts, latches and the event port free. The
  section model registers its outputs at steps, two periods after its input,
  gives 0 for a blanked sample and free values otherwise (``ifm_notch.rst``),
  so the proofs cover ``dm_ifm`` around the sections and not the sections.
  The blanked rule takes the unit's own blanked flag of the bus sample, so
  whether the right samples are blanked is left to simulation.
* ``codemem``: every client holds its valid (and the firmware its write
  flag) until granted; addresses are free, as the grants do not depend on
  them.
* ``trk_slots``: the engine dumps at most every other cycle; the sequencer
  is busy for 1 to 24 cycles after each dispatch. ``feed_hold`` is free, and
  the idle bound counts only cycles in which it is low.

Results
-------

One run of ``make formal FORMAL_JOBS=4`` on a machine of 8 cores, which other
runs kept at a load average of 37 when it started and 25 when it ended, took
83 s of wall time and 194 s of user CPU time. Every proof passed and is
unbounded. The formal step of the release's CI run (``bash .ci/run``)
proved all 16 again, the longest in 23 s. Wall times are those of that run. CPU times are those that
SymbiYosys reported for the proof and are the better guide to an unshared
machine.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Engine, depth
     - Wall time (s)
     - CPU time (s)
   * - ``rec_mux``
     - pass
     - abc pdr
     - 10
     - 5
   * - ``dma_queue_hold``
     - pass
     - abc pdr
     - 21
     - 12
   * - ``dma_queue_drop``
     - pass
     - abc pdr
     - 32
     - 20
   * - ``dma_ring_pointers``
     - pass
     - k-induction, depth 12
     - 9
     - 5
   * - ``dma_ring_alloc``
     - pass
     - k-induction, depth 6
     - 3
     - 0
   * - ``dma_ring_losses``
     - pass
     - abc pdr
     - 8
     - 5
   * - ``dma_axi_protocol``
     - pass
     - k-induction, depth 12
     - 9
     - 5
   * - ``dma_axi_order``
     - pass
     - k-induction, depth 12
     - 7
     - 3
   * - ``regs_axil``
     - pass
     - abc pdr
     - 7
     - 4
   * - ``regs_time``
     - pass
     - abc pdr
     - 2
     - 0
   * - ``time_latch``
     - pass
     - abc pdr
     - 5
     - 3
   * - ``time_pps_any``
     - pass
     - k-induction, depth 8
     - 42
     - 36
   * - ``time_pps_nowrap``
     - pass
     - k-induction, depth 8
     - 44
     - 39
   * - ``codemem``
     - pass
     - abc pdr
     - 43
     - 25
   * - ``trk_slots_order``
     - pass
     - k-induction, depth 12
     - 7
     - 4
   * - ``trk_slots_idle``
     - pass
     - k-induction, depth 30
     - 24
     - 19

``time_pps_search`` was added after that run and is not in the table. In
the ``make formal`` step of the last CI run (four proofs at a time,
``tools/README.rst``, CI run) it passed in 103 s of wall time, against the
script's limit of 600 s per proof, and ``ifm_latency`` and ``ifm_blanked``
in 4 s and 18 s. Run on its own on the shared machine at a load average of
about 26, ``time_pps_search`` had taken 230 s.

The proofs of ``dma_ring_pointers``, ``dma_axi_order`` and the two
``trk_slots`` tasks did not close by abc pdr within 2,400 s. They close by
k-induction once the wrapper's helper invariants are added.
``dma_axi_protocol`` passed by abc pdr as well, in about 170 s of CPU time,
and moved to k-induction with the same helpers.

The two ``ifm`` proofs came after that run and are not in the table above.
Each was run on its own by ``dv/formal/run.sh --one``, the step that ``make
formal`` runs for every proof, on the shared machine: ``ifm_latency``
passed in 6 s and ``ifm_blanked`` in 20 s of wall time. Without helper
invariants, both rules together took 430 s by abc pdr, close to the 600 s
limit, so the latency rule has helpers on the stage valid bits and the bus
index and is proved by k-induction.

Not proved
----------

* The notch sections inside ``dm_ifm`` are replaced by a model of their
  ports in the ``ifm`` proofs, and no proof covers their arithmetic.
* The glue of ``dm_dma`` between the queues, the rings and the write master
  (the round-robin pick, the slot address, the sequence number and DROP
  written into word 0) is not proved; the unit testbench checks it against
  its ring model.
* The count of a skip report (that the sum of shifted periods is the count
  times the period) needs a product and is not proved. The time checker
  asserts it in simulation (``a_pps_report_count``), together with the
  steps of a series, the fired edges of a series and the rule that no edge
  of a series is late after one has fired.
* The replacement of a steered command by a new one and PPS mode changes
  are not in the proof.
* ``time_latch`` does not prove which epochs find a bank free, nor the epoch
  schedule itself; the first epoch lies at least 512 cycles after a start.
* ``trk_slots`` proves the scheduler at 8 channels with runs of up to 24
  cycles. The 13,248-cycle budget of 32 full runs is a bound computed in
  ``trk.rst``, and ``trk_worst`` (make test) checks the design against it
  with 32 channels dumping in one sample, where it measures 8,515 cycles
  (8,703 with a partial dump per channel).
* The channel shadow set of ``dm_regs_chan`` is not in the proof.
