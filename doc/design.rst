Design specification
====================

The block runs on one 450 MHz clock. The front end delivers one complex sample
every eight core cycles, so every unit that handles samples works on a
sample strobe and has eight cycles per sample. Four correlator engines each
serve eight channels, one channel per cycle, and share the held sample. The
loop processor, the measurement latch, the acquisition engine and the record
DMA are shared by all channels. The interference mitigation unit sits between
the front end and the engines and delays every sample by *L* = 1,032
samples, so the block works on the two timelines of ``interface.rst``.

::

   fe_i/q -> dm_fe -- capture bus --> dm_ifm -- sample bus --+--> 4 x (dm_nco -> dm_corr) -- dumps --> dm_trk -- records --+
               |                        |                    |        ^  ^  |                          |  ^                 |
               +-- PPS, time mark --+   +-- front-end        |  chips |  |  +-- latch --> dm_time      |  | (bj, sync, ifm) |
                                    |       record, events   |        |  +------ updates --------------+                    |
                                    +--> dm_time             +--> dm_acq <-- code reads -- dm_codemem <-- dm_regs <-- AXI4-Lite
                                                                   |                                                         |
                                                                   +------------- records ----------------> dm_dma --> AXI4 master

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
     - Specification
   * - ``dm_top``
     - instances, engine generate loop, interconnect
     - this document
   * - ``dm_fe``
     - input alignment, sample strobe, DC removal, AGC, sample count, the
       capture bus
     - ``fe.rst``
   * - ``dm_ifm``
     - pulse blanking, two adaptive notch sections, digital gain, the fixed
       delay of *L* = 1,032 samples, the sample bus, front-end record fields
       and mitigation events
     - ``ifm.rst``, ``ifm_notch.rst``
   * - ``dm_codemem``
     - code SRAM, fetch arbiter, firmware window
     - ``codemem.rst``
   * - ``dm_nco``, ``dm_corr``
     - one engine: NCOs, code windows, replicas, wipe-off, accumulators,
       dumps, latch
     - ``engine.rst``
   * - ``dm_trk``
     - loop processor, dump slots, correlator-dump and lock event records,
       dump feed
     - ``trk.rst``
   * - ``dm_bj``
     - bump-jump counters, jump requests, handoff verification
     - ``bj.rst``
   * - ``dm_sync``
     - CS25 sync, half-rate carrier step, data-pilot polarity, E1-B soft
       symbols
     - ``sync.rst``
   * - ``dm_time``
     - measurement epochs, latch banks, measurement and front-end records,
       next epoch for the mitigation settings, PPS and time marks
     - ``time.rst``
   * - ``dm_acq``
     - resampler, snapshot, FFT search, acquisition records
     - ``acq.rst``
   * - ``dm_dma``
     - record queues, rings, AXI4 write master, coalescing
     - ``dma.rst``
   * - ``dm_regs``
     - AXI4-Lite slave, register file, shadow sets, interrupt
     - ``registers.rst``
   * - ``dm_rec_mux``
     - whole-record merge of the ``dm_bj``, ``dm_sync`` and ``dm_ifm`` record
       streams
     - ``dma.rst``
   * - ``dm_ram_sp``, ``dm_sync2``, ``dm_rst_sync``
     - single-port RAM, synchronizer and reset synchronizer wrappers
     - this document

Interfaces between units
------------------------

Units exchange data on valid/ready streams, except the sample bus, the
engine dump and update ports, and the latch strobe, which are broadcast or
always accepted. Every unit registers its outputs.

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Signals
   * - capture bus
     - ``dm_fe`` to ``dm_ifm``, and ``fe_sample_index``, ``fe_slot`` to the
       PPS and time marks of ``dm_time``
     - ``fe_sample_valid``, ``fe_sample_i``, ``fe_sample_q``,
       ``fe_sample_index``, ``fe_slot``, as the sample bus
   * - sample bus
     - ``dm_ifm`` to engines, ``dm_acq``, ``dm_time``, ``dm_regs``,
       ``dm_dma``
     - ``sample_valid`` (slot 0), ``sample_i[5:0]``, ``sample_q[5:0]``
       (signed, one fractional bit), ``sample_index[63:0]``, ``slot[2:0]``;
       *L* samples after the capture bus
   * - exclusion, front-end state
     - ``dm_ifm`` to ``dm_fe``, ``dm_fe`` to ``dm_ifm``
     - ``fe_exclude``; ``fe_agc_window_event``, ``fe_agc_window``,
       ``fe_agc_gain``, ``fe_agc_count``, ``fe_dc_i``, ``fe_dc_q``
   * - mitigation settings
     - ``dm_regs`` to ``dm_ifm``, and back
     - ``cfg_pending``, ``cfg_pending_valid``, ``notch_restart``;
       ``cfg_taken``, ``status``, ``irq_event``
   * - epochs for mitigation
     - ``dm_time`` to ``dm_ifm``, and back
     - ``epoch_index``, ``epoch_armed``, ``latch_epoch``; ``rec_flags``,
       ``rec_words`` and the RECORD bit of ``status``
   * - code read
     - engines and ``dm_acq`` to ``dm_codemem``
     - ``m_code_valid``, ``m_code_ready``, ``m_code_addr[13:0]``,
       ``m_code_rvalid``, ``m_code_rdata[31:0]``, in order
   * - engine command
     - ``dm_regs`` to engines
     - ``cmd_valid``, ``cmd_channel``, ``cmd_op``, ``cmd_index`` and operands
   * - dump
     - engine to ``dm_trk``
     - ``dump_valid`` and the dump fields with the run tag ``dump_run``, no
       ready
   * - run start
     - engine to ``dm_trk`` and ``dm_sync``
     - ``run_valid``, ``run_channel[4:0]``, ``run_tag[3:0]``, one pulse per
       accepted START or STOP
   * - update
     - ``dm_trk`` to engine
     - ``upd_valid``, channel, rates, jump, ``upd_not_before``
   * - latch
     - ``dm_time`` to engines (``latch_now``), engines to ``dm_time``
     - ``latch_valid``, ``latch_channel``, ``latch_sample_index``,
       ``latch_data[255:0]``
   * - record
     - ``dm_time``, ``dm_trk``, ``dm_acq``, ``dm_rec_mux`` to ``dm_dma``;
       ``dm_bj``, ``dm_sync``, ``dm_ifm`` to ``dm_rec_mux``
     - 64-bit beats, ``valid``, ``ready``, ``last``
   * - dump feed
     - ``dm_trk`` to ``dm_bj`` and ``dm_sync``
     - ``feed_*``, no ready, below, and ``feed_hold`` from ``dm_sync``, which
       stops the reads of ``dm_trk``
   * - jump request, verification
     - ``dm_bj`` to ``dm_trk``
     - ``bj_valid``, ``bj_channel[4:0]``, ``bj_dir[1:0]``,
       ``bj_verified[31:0]``
   * - sync
     - ``dm_sync`` to ``dm_trk``
     - ``sync_done[31:0]``, ``sync_polarity[31:0]``, ``sync_step_valid``,
       ``sync_step_channel[4:0]``, ``sync_step_dir``
   * - sync slew
     - ``dm_sync`` to ``dm_regs``
     - ``sync_slew_valid``, ``sync_slew_ready``, ``sync_slew_channel[4:0]``,
       ``sync_slew_chips[31:0]``
   * - unit status
     - ``dm_bj``, ``dm_sync`` to ``dm_regs``
     - ``bj_status[511:0]``, ``sync_status[511:0]``, ``bj_irq_jump``,
       ``bj_irq_fail``, ``sync_irq``; configuration ``ch_bj_cfg``,
       ``ch_bj_enable``, ``ch_pilot_replica``, ``sync_cfg`` back

Dump feed
~~~~~~~~~

``dm_trk`` presents every dump that it takes from a slot, full or partial, on
the feed for one cycle, in the cycle after the slot hands it to the
sequencer. Consecutive feed beats are at least 16 cycles apart. A dump that
``dm_trk`` drops on overrun never appears, and neither does a stale dump, one
of a run that an accepted START or STOP has ended (its run tag is not the
channel's) or one that comes before the new run's START dump (``trk.rst``),
so the bump-jump and sync units never act on an old run. The feed is a register output and carries the dump as
it arrived from the engine. ``dm_sync`` holds the feed with ``feed_hold``
after a START or STOP, so that a close beat of its own fits between two feed
beats (``sync.rst``), and ``dm_trk`` starts no read while it is high.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Content
   * - ``feed_valid``
     - 1
     - one dump in this cycle
   * - ``feed_channel``
     - 5
     - global channel
   * - ``feed_flags``
     - 8
     - engine dump flags (``DM_DUMP_PARTIAL`` to ``DM_DUMP_GPS``)
   * - ``feed_sums``
     - 384
     - VE, E, P, L, VL and data P, each I then Q, 32 bits signed, in the
       order of ``dump_sums``
   * - ``feed_first_index``, ``feed_length``
     - 64, 18
     - first sample index and length of the integration
   * - ``feed_epoch``, ``feed_second``
     - 5, 16
     - code count and secondary count at the first sample
   * - ``feed_jumps``, ``feed_slews``
     - 8, 8
     - jump count and slew count at the first sample

Bump-jump and sync connections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bj_valid`` is a one-cycle request that sets the channel's pending jump in
``dm_trk``, which sends it with the channel's next update. ``bj_verified[c]``
is 1 while channel *c* has passed its handoff verification since its last
start, or while its BJ_ENABLE is 0, and ``dm_trk`` gains code lock only while
it is 1. ``sync_done`` and ``sync_polarity`` are levels that ``dm_trk`` samples
when it dispatches a dump, and ``sync_step_valid`` is a one-cycle request
(``trk.rst``).

A sync slew is a request held with its operands until ``sync_slew_ready``.
``dm_regs`` sends it on the engine command bus as a SLEW of
``sync_slew_chips`` whole chips (a signed multiple of the code length) and
zero fraction, in the command window of a sample in which no firmware command
is sent. It then follows every rule of a firmware slew: it waits for
``SLEW_LEAD``, applies at a boundary that ends a full integration, is counted
in the slew count, and is replaced by a later slew of the same channel.

``dm_bj``, ``dm_sync`` and ``dm_ifm`` each send event records, and
``dm_sync`` also symbol records, on a record port. ``dm_rec_mux`` merges the
three by whole records, round-robin, into the ``s_chan_evt`` port of
``dm_dma``, whose queue feeds ring 3. A mitigation event waits in the queue
of ``dm_ifm`` while the merge serves the others, and a record that finds
that queue full is counted there (IFM_EVENTS_LOST). Once a record is in
``dm_dma``, a full or disabled ring drops it whole and counts it in the
ring's drop counter, as for every record, so no mitigation event is lost
without a count.

The code memory holds 100 codes of 4,092 chips at word base 128 *s* (slots 0
to 99) and 32 codes of 1,023 chips at word base 12,800 + 32 (*s* - 100)
(slots 100 to 131), 32 chips per word, chip *c* in bit *c* mod 32 of word
base + *c*/32. A bit of 0 is the chip value +1, as in the Galileo OS SIS ICD,
section 2.

Engine timing
-------------

Channel 8 *e* + *s* of engine *e* is processed in slot *s* of every sample.
Each engine is a pipeline in which a channel's NCO state is read, advanced
and written back within its eight-cycle turn, so no forwarding is needed.
``engine.rst`` gives the stages. The four engines work in lockstep, so up to
four dumps can leave the engines in one cycle, one per engine, and the loop
processor accepts all of them.

Replica weights
---------------

The CBOC(6,1,1/11) replica combines the BOC(1,1) and BOC(6,1) subcarriers at
weights sqrt(10/11) and sqrt(1/11). The engines use the integer weights 3 and
1, so every replica sample is one of -4, -2, 2 and 4 and needs no multiplier.
The correlation of the 3:1 replica with the ideal CBOC signal is
(3 sqrt(10/11) + sqrt(1/11)) / sqrt(10) = 0.99988 of the ideal replica's,
a loss of 0.001 dB in power. BPSK and BOC(1,1) replicas use the level 4.

Accumulator width
-----------------

The wiped-off sample is y = (I + jQ)(cos - j sin) with 6-bit samples and a
carrier table of amplitude 31, so each component is at most
32 x 31 x 2 = 1,984 in magnitude. With replica levels up to 4, one product is
at most 7,936. An integration never exceeds 262,143 samples, because the
engine dumps any integration that reaches that length and flags it partial.
The largest sum is therefore 2,080,366,848, below 2^31, and the 32-bit signed
accumulators cannot overflow. The digital gain of ``dm_ifm`` rounds and
saturates every bus value to -32 to 31 (``ifm.rst``), so the bound holds in
every mitigation mode.

C/N0
----

C/N0 in the targets and in the front-end model is that of the whole E1 signal,
data and pilot together, each carrying half the power. ``trk.rst`` gives the
estimator and how it combines the pilot and data prompt powers.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Budget
     - Figure
     - Limit
   * - code-memory fetches, four engines, 64 at once
     - last served within 70 cycles
     - half a chip, about 220 cycles
   * - loop processor, 32 channels dumping in one sample
     - ``trk.rst``
     - 100,000 cycles
   * - acquisition, one code, +/-6 kHz, four dwells
     - ``acq.rst``
     - 7.2 million cycles
   * - records, 32 channels at 1 kHz dumps and 100 Hz epochs
     - about 4.3 MB/s of AXI writes
     - one beat per cycle, 3.6 GB/s

Build configurations
--------------------

The full build has four engines, a 16,384-point FFT and four dwells
(``rtl/full.f``). The layout build has one engine of eight channels, a
4,096-point FFT and one dwell (``rtl/layout.f`` with the parameters in the
Makefile). Arrays over 4,096 bits go through ``dm_ram_sp``, which maps them
onto the ASAP7 single-port macros in synthesis (``DM_RAM_MACROS``) and onto a
behavioural model in simulation.

Memories
~~~~~~~~

``dm_ram_tiles`` builds each array from one macro shape, in rows of words and
columns of bits. Of the shapes 2048 x 39, 256 x 32, 128 x 64 and 64 x 28 it
takes the one whose macros cover the array with the least placed area, each
macro counted with its LEF outline and a 2 um halo on every side. The full
build maps as follows (``make synth``):

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Macro
     - Macros
   * - ``dm_trk_slots``, one per engine
     - 16 x 619
     - 64 x 28
     - 4 x 23
   * - ``dm_trk_loop`` state
     - 512 x 64
     - 128 x 64
     - 4
   * - ``dm_dma`` dump, tracking-event and channel-event queues
     - 256 x 128
     - 128 x 64
     - 3 x 4
   * - ``dm_sync`` state and record queue
     - 192 x 64, 256 x 64
     - 128 x 64
     - 2, 2
   * - FFT delay lines, two lanes
     - 64 x 1,024, 64 x 256, 68 x 128
     - 128 x 64
     - 2 x (8, 2, 2)
   * - FFT delay lines, two lanes
     - 68 x 512
     - 256 x 32
     - 2 x 6
   * - FFT delay lines, two lanes
     - 64 x 4,096, 68 x 2,048
     - 2048 x 39
     - 2 x (4, 2)
   * - FFT twiddle tables, shared by the lanes
     - 32 x 2,048, 32 x 512
     - 2048 x 39, 256 x 32
     - 1, 2
   * - ``dm_acq_mul`` dwell spectra, two sets
     - 32 x 16,384
     - 2048 x 39
     - 8 x 8
   * - ``dm_acq_mul`` code spectra
     - 64 x 16,384
     - 2048 x 39
     - 2 x 16
   * - ``dm_acq_ncoh`` map and profile
     - 64 x 8,192, 80 x 8,192
     - 2048 x 39
     - 8, 12
   * - ``dm_acq_snap`` snapshot
     - 12 x 65,536
     - 2048 x 39
     - 32
   * - ``dm_codemem``
     - 32 x 13,824
     - 2048 x 39
     - 7

In all, 168 macros of 2048 x 39, 44 of 128 x 64, 14 of 256 x 32 and 92 of
64 x 28, with 590,322 um2 of macro area. The acquisition engine's second transform lane, second set of dwell
spectra and wider code spectra account for 54, 12 and 6 of these, and its two
lanes share one pair of twiddle tables. The eight-entry latch banks of
``dm_time`` and the other arrays up to 4,096 bits are built from flops.

Settled cases
-------------

The sample strobe is placed relative to the front end's own data transitions,
which ``dm_fe`` finds after every reset, so a reset never moves the sampling
point against the data.

Commands that name a sample index in the past are refused, never carried out
late. A channel start, a measurement start and a capture each have a minimum
lead, and a refused command sets a status flag and writes an event or
acquisition record, leaving the channel, the epochs or the snapshot idle.

Each channel has two dump entries in the loop processor, so the partial dump
that follows a -0.5 chip jump never overwrites the full dump that waits for
its loop run. Partial dumps are recorded without a loop run, and moves stay
pending at a boundary that ends a partial dump.

The loop processor keeps the code rate with extra fractional bits and carries
the rounding remainder into the next update, so a narrow DLL is not biased by
the 3.8 m/s step of the NCO's code rate.

A carrier loop that settled half a dump rate (125 Hz) away from the signal
sees pilot signs that are the secondary code times an alternating sequence.
The sync unit tests for that pattern and steps the carrier by 125 Hz through
the loop processor's carrier-step input.

A capture is refused while a search still reads the snapshot, and a search is
refused while a capture runs, so a snapshot never changes between the two
Doppler passes of a search.
