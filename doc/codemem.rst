Code memory (dm_codemem)
========================

``dm_codemem`` holds the primary codes in one single-port RAM of 13,824
32-bit words (``dm_ram_sp``) and serves three kinds of client: the fetch
ports of the ``ENGINES`` correlator engines, the code read port of
``dm_acq``, and the firmware port of ``dm_regs``. One access is made per
cycle. A read is answered a fixed three cycles after it is accepted, and
every response comes back on the port that made the request, in order.

Address map
-----------

Each word holds 32 chips. Chip *c* of a code is bit *c* mod 32 of word base +
floor(*c* / 32), and a bit of 0 is the chip value +1, as in the Galileo OS
SIS ICD, section 2.

.. list-table::
   :header-rows: 1

   * - Code slots
     - Chips
     - Words per code
     - Word base of slot *s*
     - Words
   * - 0 to 99
     - 4,092
     - 128
     - 128 *s*
     - 0 to 12,799
   * - 100 to 131
     - 1,023
     - 32
     - 12,800 + 32 (*s* - 100)
     - 12,800 to 13,823

The last word of a 4,092-chip code uses bits 0 to 27 and the last word of a
1,023-chip code bits 0 to 30. The unused bits are stored as written and never
read as chips. Addresses 13,824 to 16,383 hold no memory: a read there
returns 0 with the usual latency and a write there is dropped. ``dm_regs``
answers such firmware accesses with SLVERR without passing them on, so only
a faulty engine or acquisition address reaches this case.

Arbitration
-----------

Every port is a valid/ready request with a 14-bit word address, and the
firmware port adds a write flag and write data. A request must hold its
valid and operands until ready is high. Ready is the grant of the cycle and
depends on the valids of all ports in that cycle (a few gates), so a client
must not make its valid depend on its ready.

* If any engine requests, exactly one engine is granted. The engines are
  served round-robin, starting after the engine granted last (engine 0 first
  after reset).
* Otherwise, if the acquisition port and the firmware port both request, the
  one not granted last among the two is granted (firmware first after
  reset). If only one of them requests, it is granted.
* A cycle in which any port requests always grants one port, so the memory
  is never idle while a request waits.

An engine request is therefore accepted within ``ENGINES`` - 1 cycles of
being presented. The acquisition and firmware ports use only the cycles that
the engines leave. The engines fetch in about 15% of the cycles, and even a
burst of 64 fetches occupies the memory for only 64 cycles, so both ports
are served soon after it, alternating when both wait.

Timing
------

A read accepted in cycle *a* drives the RAM in cycle *a* + 1, and its data is
registered and shown with its port's ``rvalid`` in cycle *a* + 3. Every read
has this latency, whatever its port. A firmware write accepted in cycle *a*
writes the RAM in cycle *a* + 1 and has no response, and any read accepted in
a later cycle returns the new word.

When four engines each present 16 requests back to back from cycle 0, 64 in
all, the round-robin grants each engine every fourth cycle, so the last
request is accepted in cycle 63 and answered in cycle 66. The last of the 64
fetches is served within 67 cycles, against the bound of 70 that the
engines' window scheme allows for. The bound checker asserts both the wait of
each engine request and this burst bound, and the codemem unit test of
``make test`` measures the burst at 67 cycles.

A firmware write to a word that a running channel or a search fetches in the
same period gives that reader the old or the new word, and the order is
free. It depends only on which request is granted first.

Array reads
-----------

Every array index is in range by construction, so no read can pass the end
of its array in simulation or in synthesis. The round-robin pointer has
``$clog2(ENGINES)`` bits, at least one, so with one engine it can name an
engine that does not exist. The engine request and address buses are
therefore widened to every pointer value, and the missing engines never
request. An address at or above 13,824 never reaches the RAM (see Address
map).

``dm_ram_model``, which the wrapper uses in simulation and, in synthesis,
for arrays of up to 4,096 bits, holds a depth that is not a power of two as
rows of 2^*b* words, where 2^*b* is the largest power of two that divides the
depth. The upper address bits select the row, and a row number past the last
row reads as zero. The code memory model is 27 rows of 512 words, and the
``dm_sync`` state (192 words, or 48 with one engine) is 3 rows of 64 or 16.

Reset
-----

While ``rst_n`` is low every ready is low, so no port accepts a request, and
the arbitration pointers return to engine 0 and firmware first. The response
pipeline is cleared at the first edge with ``rst_n`` low, so a response can
still be seen in that first cycle of reset, when its client is in reset too,
and no response is given after it for a request accepted before the reset. A
request presented in the first cycle after reset is granted in that cycle.
The RAM contents are not reset, so loaded codes survive a reset.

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
   * - ``s_eng_valid``, ``s_eng_ready``
     - in, out
     - ``ENGINES``
     - engine fetch requests and grants, bit *e* for engine *e*
   * - ``s_eng_addr``
     - in
     - 14 ``ENGINES``
     - word address of engine *e* at [14 *e* + 13 : 14 *e*]
   * - ``s_eng_rvalid``
     - out
     - ``ENGINES``
     - fetch response of engine *e*, three cycles after its grant
   * - ``s_eng_rdata``
     - out
     - 32 ``ENGINES``
     - response word of engine *e* at [32 *e* + 31 : 32 *e*]
   * - ``s_acq_valid``, ``s_acq_ready``, ``s_acq_addr``
     - in, out, in
     - 1, 1, 14
     - acquisition read request
   * - ``s_acq_rvalid``, ``s_acq_rdata``
     - out
     - 1, 32
     - acquisition read response
   * - ``cm_valid``, ``cm_ready``, ``cm_write``, ``cm_addr``, ``cm_wdata``
     - in, out, in, in, in
     - 1, 1, 1, 14, 32
     - firmware request from ``dm_regs``
   * - ``cm_rvalid``, ``cm_rdata``
     - out
     - 1, 32
     - firmware read response

The engines and ``dm_acq`` name their ports ``m_code_valid``,
``m_code_ready``, ``m_code_addr``, ``m_code_rvalid`` and ``m_code_rdata``,
and ``dm_top`` connects engine *e* to field *e* of the ``s_eng_*`` buses.

Verification
------------

``dv/unit/fe/tb_codemem.sv`` loads every word through the firmware port and
runs random traffic on all six ports at several loads, including addresses
past the memory, a reset in mid-traffic with requests held through it, and a
burst of 16 requests on each engine port. It compares every response, its
cycle and its data with a reference memory updated at each write grant, and
checks the grant rules above, the round-robin order included, in every
cycle. A build with ``+define+TB_ENGINES=1`` runs it with one engine. ``dv/checkers/dm_codemem_checker.sv``
asserts one grant per cycle, engine priority, the work-conserving rule, the
acquisition and firmware alternation, held requests, the three-cycle latency
of every port, the engine wait bound and the 70-cycle burst bound.

``dv/macros/tb_ram_tiles.sv`` (test ``ram_tiles``) writes and reads back every
word of ``dm_ram_sp`` in each array shape of the full build, with the
synthesis mapping on, and then runs random reads, writes and idle cycles
against a reference array. Flop arrays of 48, 192 and 45 words are among the
shapes, so rows of 16 and 64 words and rows of single words are all read.
