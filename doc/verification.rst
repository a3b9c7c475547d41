Verification
============

The block is tested against one transaction-level reference model in C,
called over DPI-C from the SystemVerilog testbenches. The top-level testbench
``tb_top`` drives ``dm_top`` with a front end of up to 12 satellites, a host
that plays firmware over AXI4-Lite, an AXI4 memory with random backpressure
and a time-mark source. Expected values come from the model, never from the
design. The hardest units also have testbenches of their own, with models of
their neighbours. Every testbench starts the design from a random state, and
the checkers of ``dv/checkers`` are bound into the units with their
assertions on.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Design under test
     - Stimulus and expected values
   * - ``tb_top`` (``dv/tb``)
     - ``dm_top``, full build
     - front end, host, memory and time-mark models; the reference model
       checks every record, register, PPS edge and gain word
   * - ``tb_engine``
     - ``dm_nco`` and ``dm_corr``, one engine
     - command bus, code memory and loop processor stand-ins; an NCO replay
       model in C
   * - ``tb_trk``
     - ``dm_trk``
     - model correlator dumps; the loop model of ``dv/model/trk_loop.c``
   * - ``tb_bj``, ``tb_bjstat``
     - ``dm_bj``, and ``dm_bj`` with ``dm_trk`` in closed loop
     - model dumps and a bump-jump model in C
   * - ``tb_sync``, ``tb_sync_loop``
     - ``dm_sync``, and ``dm_sync`` with ``dm_trk`` in closed loop
     - model dumps and a sync model in C
   * - ``tb_acq``
     - ``dm_acq``, full and layout builds
     - signal generator and a floating-point search in C
   * - ``tb_fe``, ``tb_codemem``, ``tb_time``, ``tb_pps``
     - ``dm_fe``, ``dm_codemem``, ``dm_time``
     - models in the testbench
   * - ``tb_dm_dma``, ``tb_rec_mux``, ``tb_regs_sync``
     - ``dm_dma``, ``dm_rec_mux``, the sync-slew and acquisition-hold paths
       of ``dm_regs``
     - models in the testbench
   * - ``tb_ram_tiles``
     - ``dm_ram_tiles``
     - a behavioral RAM
   * - ``tb_ifm_fig`` (``dv/unit/ifm_fig``)
     - ``dm_fe`` followed by ``dm_ifm``
     - the top-level front-end generator with tones and pulses; the figures
       of ``dv/scripts/ifm_float.py`` (Mitigation figures, below)
   * - ``tb_ifm``
     - ``dm_ifm``
     - stand-ins of ``dm_fe``, ``dm_regs`` and ``dm_time``, tones and pulses
       from ``dv/unit/ifm/ifm_stim.c``; the model of ``dv/model/model_ifm.c``

``make test`` runs every line of ``dv/tests.list`` in the simulator, and
``make stats`` the long statistical runs of ``dv/stats.list``. A test passes
only if it prints ``TEST PASSED`` and no error.

Interference mitigation unit
----------------------------

``tb_ifm`` compares ``dm_ifm`` with its C model in every cycle: every bus
sample with its index and slot, ``fe_exclude`` in the eight cycles that show
each value, ``cfg_taken``, the status vector in slot 0 of every period, the
front-end record at every latch and between latches, every beat of every
event record and the count of ``irq_event`` pulses. The event port is held
back at random or for long stalls, and beat 7 of a record may first show only
in slot 0, because the unit queues the events of a bus sample in slots 1 to
6 of its bus period and the queue's fill decides which record is lost. The
checker of ``dv/checkers/dm_ifm_checker.sv`` is bound, and a cycle limit
ends a run that hangs.

The model is written from ``ifm.rst`` and ``ifm_notch.rst``. Where they
leave a choice, it takes these readings:

.. list-table::
   :header-rows: 1

   * - Case
     - Reading of the model
   * - blank stage with no valid sample in stage 1,025
     - the window counter still runs, so a hot sample *j* < PRE after an
       alignment blanks samples 0 to *j* + POST
   * - restart of section 2
     - the section restarts with the sample that enters its own input stage
       (1,028) at the step
   * - notch settings of section 2
     - the settings that came with the sample in the section, as for section
       1, so every bus sample of an interval is made with one setting
   * - window of the automatic gain
     - counted in every GAIN_MODE, stepping *Ga* only in mode 2
   * - bus sample shown when a realign comes
     - not counted, because no step replaces it
   * - realign in slot 7
     - the step of the period comes first, taking a pending set and counting
       the bus sample, and the realign then completes the set

The unit follows every reading, and ``ifm.rst`` states the first three.
For the last one, ``ifm_realign_take`` saw the unit count a blanked bus
sample at a realign in slot 7 in BLANKED as the model does, one to three
times a seed. The
model also follows the later rules of the two documents: the automatic
source (section 2 whenever it detects), the recommended settings as reset
values, and the detection warm-up of the notch sections. The front-end
models of ``tb_fe`` and of the top-level bench let an excluded sample fill
its AGC window without adding to the count.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``ifm_bypass``
     - reset settings with tones, pulses and the full input range; the bus
       equals the input *L* samples later, both by the model and by the
       bench's own delay line, ``fe_exclude`` stays low, and no event is
       written
   * - ``ifm_random``
     - random settings taken at epochs and at once, restarts, realigns,
       epochs started and stopped, random and stalled event port
   * - ``ifm_modes``
     - every combination of BLANK_MODE, NOTCH_MODE and GAIN_MODE, and every
       ordered change of each field, at epochs and at once
   * - ``ifm_gaps``
     - blanked pulses under a tone in both blanker modes, sections inserted
   * - ``ifm_tones``
     - two tones starting together, then apart with the second drifting;
       both sections must detect in each phase
   * - ``ifm_thresholds``
     - DETECT rising on a ratio exactly at SET, and no overload with a
       window exactly at SET against overload one blanked sample above it,
       the thresholds found by a run of the model alone
   * - ``ifm_restart``
     - 40 restarts of one or both sections at random samples and slots
   * - ``ifm_realign``
     - realigns and resets in mid-traffic, with a set, a restart and a sample
       in the first cycle after them, then 20,000 samples, so a notch warm-up
       ends and a tone is detected after the last alignment
   * - ``ifm_full``
     - the four-record queue full under stalls, lost records and the rate
       limit with and without epochs, and the count of overload starts
       saturated at 255 in one interval
   * - ``ifm_blank_start``
     - a hot sample 10 to 46 samples after an alignment with PRE = 50
   * - ``ifm_section2_cfg``
     - notch settings changed at epochs with section 2 on the bus
   * - ``ifm_registers``
     - the model's register map, reset values and APPLY against the settings
       encoding of the bench, and the mitigation part of ``sw/dm_regs.h``
       (addresses, field masks and shifts, mode values and IRQ bit 21)
       against the bench's register table (model only)
   * - ``ifm_pre_raise``
     - PRE raised from 0 to 100 at an apply with the blanker on, so a hot
       sample 40 samples after the epoch reaches the bus unblanked (I12),
       and raised with the blanker off before the blanker is turned on, so
       the same sample is blanked
   * - ``ifm_gain_bounds``
     - automatic gain with TARGET + HYST of 2^22 or more and TARGET - HYST
       below 0, both register maxima included, with and without epochs;
       fails unless 300 windows with such bounds kept the gain and 40 stepped
       it up while a step down could still show
   * - ``ifm_realign_take``
     - a set that changes PRE, NOTCH_MODE, EVENTS, GAIN_MODE and the manual
       gain, taken at a step, with a realign in the cycle of the take and in
       each of the eight cycles after it, four times each, with and without
       epochs; EVENTS and SOURCE of every bus sample after the realign are
       those of the new set. In every third round a set taken without a
       realign first runs its flight to the end, and the test fails unless
       the model's flight ended in all 12 of them
   * - ``ifm_hold_lowered``
     - a tone detected with HOLD = 255, then a clear run past 1,024 samples
       and a set that lowers HOLD to 1; DETECT must fall on the first sample
       below CLEAR made with the new set, in each of three rounds

Mitigation figures
------------------

The figures of interference mitigation are measured on the RTL in
``tb_ifm_fig``. It joins ``dm_fe`` and ``dm_ifm`` as ``dm_top`` does, with
``fe_exclude`` fed back into ``dm_fe``, and drives them from the front-end
generator of the top-level testbench, so the AGC loop is closed through
``dm_fe``'s gain word. The front end keeps its reset settings. Each test
runs one or more scenes from reset with the same seed, so the noise and the
E1 signal are the same in every scene. Each scene writes the 4-bit input,
the DC-removed samples, the bus samples with their status flags and the
generator's truth (pulse samples, tone phasors, replica parts and carrier)
into the run folder. The test then calls ``dv/scripts/ifm_float.py
measure``, which prints every figure with its target and passes only when
all of them are met. A missing file, a short run or a crash of the script
fails the test.

Interferers
~~~~~~~~~~~

``fe_tone_config`` adds a CW tone whose frequency is the given one at its
onset sample and changes by the given drift. ``fe_pulse_config`` adds
rectangular pulses of the given width, with a period of width over duty.
Pulse *k* starts a fraction jitter x *u(k)* of a period after its nominal
start, with *u(k)* uniform in [0, 1), and is a carrier burst with its own
frequency within +/-10 MHz and its own phase. Both are added before the AGC
gain and the quantizer. Their power is given over the total noise power of
both components, and the AGC gain scales both alike, so J/N is the ratio at
the 4-bit input before quantization. The quantization error lowers the
ratio seen in the 4-bit samples, by about 0.4 dB at +10 dB and 1.9 dB at
+20 dB, and every tone test prints that measured ratio. Interferers take
their phases from hashes of the seed and draw nothing from the noise
generator, so a scene without them gives exactly the samples of release 1.0
(``fe_check`` compares a recorded hash).

Settings
~~~~~~~~

Every figure uses the recommended settings of the specification, which are
the reset values of the registers (``ifm.rst``, Recommended blanker settings,
and ``ifm_notch.rst``, Recommended settings). The bench only turns the stages
on: BLANK_MODE 1 (direct), NOTCH_MODE 3 (automatic) and GAIN_MODE 2
(automatic, with the reset gain settings). Only the forced-section figure
names its own setting, NOTCH_MODE 0 in its reference scene and 1 in its
measured scene. No setting is chosen for a single case.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Measurement
     - Tests
   * - detection
     - samples from the tone's onset to the first bus sample at which a
       section has DETECT set with its frequency within 1.1 MHz of the tone
       (half the width of the acquisition notch) and nearer to it than to
       the other tone
     - ``ifm_fig_tone_*``, ``ifm_fig_two_tones_*``, ``ifm_fig_drift_*``
       (make test)
   * - suppression
     - the tone-to-noise ratio of the DC-removed input over that of the bus,
       from 4 ms after the onset to the end of the run; the tone power is the
       power of the component that follows the tone's phasor in blocks of
       16,384 samples, with the noise's share removed, and the noise is the
       rest; a window in which more than half the bus samples are 0 fails
     - the same
   * - post-correlation SNR
     - one coherent correlation of the window with the true replica (E1-B
       and E1-C with their symbols, true code phase and carrier); the noise
       variance is the exact mean of the correlation power over random data
       and pilot chips on the same chip boundaries, subcarriers and
       carrier, taken from the chip sums of the residual left after the
       signal is removed
     - ``ifm_fig_snr`` (make stats), against the scene without the tone and
       the floating-point model
   * - forced section
     - SNR of the bus with NOTCH_MODE 1 against that of a scene with
       NOTCH_MODE 0 and otherwise the same settings and samples
     - ``ifm_fig_forced`` (make stats)
   * - pulses
     - SNR of the bus against the same run's DC-removed samples with exactly
       the pulse samples set to 0; and the mean AGC gain word from 2 ms on
       against that of a scene without pulses
     - ``ifm_fig_pulse_*`` (make test)
   * - tone and pulses
     - the loss of the scene with both against the clean scene, compared
       with the sum of the losses of the tone and the pulses alone
     - ``ifm_fig_combined`` (make stats)

The measured values are in the results table of ``README.rst``. The SNR
estimator was run on 24 synthetic, unquantized 100 ms records at 45
dB-Hz (``ifm_float.py selftest --trials 24 --codes 4096``). Their mean was
0.04 dB below the true 35.0 dB and their standard deviation 0.12 dB. The
spread comes from the noise in the signal's own correlation. The noise
estimate has the 102,300 chips of the window as degrees of freedom (about
0.014 dB), and it agreed with 4,096 random codes within 1.1%. Two scenes
on the same noise share most of the signal term, so their difference
resolves better than 0.12 dB.

Floating-point model
~~~~~~~~~~~~~~~~~~~~

``ifm_float.py`` models the same method in floating point on the
DC-removed samples of a run: the same hot rule, running mean, windows,
exclusion and overload; both sections with their output and acquisition
filters sharing a zero of exactly unit magnitude at the adapted angle, the
same choice of filter for the gradient, the same three-sample delay of the
update, the leading-one power of two of the input power in the step, the
exact power ratio in dB and the detection warm-up; the same source
selection; and a gain that steps by 1/16 with the same window rule. Its output is not rounded
or saturated. ``ifm_float.py selftest --model`` checks that it removes a
+10 dB tone by more than 30 dB at the recommended settings, and
``ifm_fig_selftest`` runs that check with four SNR trials in ``make test``.
The check's scene has no AGC and holds the tone at a fixed level, where the
mean of *p* is about 260. With BLANK_MODE 1 about 11% of its samples are
hot there, and the model removes the tone by 29.7 dB (52.3 dB with
BLANK_MODE 2), so ``ifm_fig_selftest`` fails on that figure
(``model_suppression``) alone, which is listed in ``dv/known_issues.list``.

Coverage
--------

``make coverage`` builds the testbenches of the tests listed in
``dv/coverage/tests.list`` in Verilator with line, branch and user coverage,
runs them, merges their data with ``verilator_coverage`` and checks three
targets:

* at least 90% of the lines of ``rtl/full.f``,
* at least 90% of its branches,
* every cover point of the checkers hit at least once.

Only the RTL is counted (``dv/coverage/coverage.vlt`` turns coverage off in
``dv/``, apart from the checkers' cover properties). A line is counted once
however many instances or parameter sets contain it, and it is covered when
any of them runs it. A branch is an arm of an ``if``, ``case`` or ``?:``,
including an ``if`` without an ``else``. Lines of generate blocks that no
testbench elaborates have no coverage points and are not counted, but a file
of ``rtl/full.f`` without any coverage point fails the target unless it is
excluded. The exclusions are listed with their reasons in
``dv/coverage/exclusions``. They are the four files that hold only instances
and wiring, and no line or branch is excluded. A test that
``dv/coverage/tests.list`` gives ``-`` in place of its seeds is left out of
the run, and the target prints it with the reason given on its line.

The coverage build of ``tb_top`` is made with ``TB_COVERAGE_SUBSET``
defined, which leaves out the top-level tests that the selection never runs
(the channel and model tests, ``ifm_lock_tone`` and ``ifm_top_slew_sync``),
so that the compile of its test sequence stays well inside the build limit of
1,800 s. A test of the selection that the build leaves out fails as an
unknown test. The only top-level mitigation test that the coverage run
runs is ``ifm_top_reset``. The selection leaves out ``ifm_top_record``,
because its run of about 14 million cycles takes about 3,200 s of CPU in the
coverage build, at about 4,300 cycles per second, against the 900 s limit of
a coverage run.

The target fails on a build or run that does not pass, a missing or unparsed
coverage file, a stale exclusion, an unhit cover point or a figure under 90%.
It writes the merged data, an lcov file, annotated sources and the list of
misses into ``build/coverage``.

The figures below come from the ``make coverage`` step of one CI run
(``bash .ci/run``, JOBS=8), which passed with every cover point hit
(``tools/README.rst``, CI run). The 46 lines and 30 branches not
covered are listed in ``build/coverage/misses.txt``. They are arms of the
generated twiddle and sine tables, constant functions that are evaluated at
elaboration, default arms of state machines, and paths that no test of the
run reaches, such as the sync unit's slew timeout and the loss of phase lock
in the loop processor.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured (make coverage)
   * - lines of ``rtl/full.f``
     - 90%
     - 99.4% (7,822 of 7,868)
   * - branches of ``rtl/full.f``
     - 90%
     - 99.2% (3,816 of 3,846)
   * - cover points
     - all hit
     - 106 of 106 hit

Test plan
---------

Each row names the tests that cover a feature or a rule and the cover points
that show that its case happened. A cover point is named by its checker
module. Tests marked (unit) run in a unit testbench only. Tests in
``code`` run in ``make coverage`` as well as in ``make test``. Tests in
*italics* run in ``make test`` or ``make stats`` only, so their lines and
cover points do not count in the coverage figures. Most of them are too long
for the coverage run in Verilator. A test with a figure listed in
``dv/known_issues.list`` is marked (known issue). A phrase in parentheses
after a test says what it checks.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Feature or rule
     - Tests
     - Cover points
   * - **Invariants**
     -
     -
   * - Every measurement epoch latches all 32 channels at the same sample index (``a_all_latched``, ``a_beat_index``)
     - *meas_epochs*, ``ring_full``, *ring_full_32*, ``r2_top``, *pps_mode_epoch* and ``time_unit`` (unit)
     - ``dm_time_checker.c_latch``, ``dm_engine_checker.c_epoch_latch_apply``
   * - Code and carrier phase change only by rate, slew or jump, and every slew and jump is counted
     - *meas_epochs*, *track_e1*, ``r2_top``, *slew_replaced*, *chan_stop* and ``engine_unit``, ``engine_r2_late``, *engine_r2_early*, *engine_slew_wrap*, *engine_carry* (unit)
     - ``dm_engine_checker.c_slew_at_latch``, ``dm_engine_checker.c_jump_at_code_wrap``
   * - Each integrate-and-dump spans exactly the samples of its code epochs (``a_dump_first``, ``a_dump_length``, ``a_crossing_dumps``)
     - *meas_epochs*, *track_e1* and ``engine_unit``, ``engine_cap``, ``engine_cluster``, *engine_slew_wrap* (unit)
     - ``dm_engine_checker.c_epoch_latch_apply``
   * - No record is lost or duplicated, and a full ring is counted and flagged
     - ``ring_full``, *ring_full_32*, ``ring_error``, ``ring_disable``, ``reset_burst`` and ``dma_random``, ``dma_stall``, ``dma_overflow``, ``recmux_random``, ``recmux_full``, *recmux_all* (every source waiting behind a stalling output), *recmux5_random*, *recmux5_full*, *recmux5_all* (the same with five sources) (unit)
     - ``dm_dma_checker.c_ring_full``, ``dm_dma_checker.c_meas_ring_full``, ``dm_dma_checker.c_queue_drop``, ``dm_rec_mux_checker.c_back_to_back``, ``dm_bj_evt_checker.c_full``
   * - PPS fires on the core cycle nearest its commanded time, and a late command is skipped and flagged
     - ``pps_steered``, ``pps_free``, *pps_mode_epoch*, *pps_skip_behind* (series 1, 2, 15, 16, 17, 1,000, 2^32 and 2^40 edges behind, each with one skipped record) and ``pps_unit``, *pps_skip_unit_behind*, *pps_skip_unit_jump* (a series that falls behind when the bus jumps) (unit)
     - ``dm_time_checker.c_pps_steered``, ``dm_time_checker.c_pps_free``, ``dm_time_checker.c_pps_late``
   * - **Corner cases of the requirements**
     -
     -
   * - A code epoch, a measurement latch and a shadow update in one sample
     - *meas_epochs*, *sync_coh* and ``engine_r2_e1``, *engine_r2_apply* (unit)
     - ``dm_engine_checker.c_epoch_latch_apply``
   * - An APPLY written in the sample of the boundary at which the MODE of the previous APPLY applies
     - *chan_apply_meet* (the second handshake in cycle *t0(nb)*, *t0(nb)* + 1 or *t0(nb)* + 2 on a channel in slot 7, with OVERRIDE set and cleared: the dump that ends at *nb* carries the first set's OVERRIDE, APPLY_PENDING stays set and the second set is active from the next boundary), ``regs_apply_replaced`` (unit, pulses 1 to 18 cycles after the handshake, a third APPLY, an untaken window and a START in it)
     - ``dm_regs_checker.c_held_taken``
   * - A bump jump across the 4,092-chip wrap and the secondary-code boundary
     - *bj_top_early*, *bj_top_late*, *bj_top_queue* and ``engine_r2_late``, ``engine_r2_e1``, *engine_r2_early* (unit)
     - ``dm_engine_checker.c_jump_at_code_wrap``, ``dm_engine_checker.c_jump_at_secondary_wrap``
   * - A PPS command written after its time
     - ``pps_steered`` and ``pps_unit`` (unit)
     - ``dm_time_checker.c_pps_late``
   * - An acquisition peak at the code wrap and at the edge of the Doppler span
     - ``acq_map`` (unit)
     - ``dm_acq_checker.c_peak_wrap_low``, ``dm_acq_checker.c_peak_wrap_high``, ``dm_acq_checker.c_peak_span_low``, ``dm_acq_checker.c_peak_span_high``
   * - A full ring during a 32-channel epoch
     - ``ring_full``, *ring_full_32*
     - ``dm_dma_checker.c_meas_ring_full``
   * - Reset of the block, which has one clock domain, from a random state
     - ``reg_reset`` and ``dma_reset``, *engine_reset*, ``sync_reset``, ``bj_reset`` (unit)
     - ``dm_regs_checker.c_first_cycle_read``
   * - Reset in mid-traffic: register accesses, bursts and a PPS pulse
     - ``reg_reset_traffic``, ``reset_burst``, ``pps_reset`` and ``dma_reset``, *engine_reset*, ``sync_reset``, ``bj_reset``, ``acq_refuse`` (unit)
     - ``dm_regs_checker.c_reset_mid_write``, ``dm_regs_checker.c_reset_mid_read``, ``dm_dma_checker.c_reset_mid_burst``, ``dm_time_checker.c_pps_reset``
   * - An access in the first cycle after the reset ends
     - ``reg_reset_traffic``, ``reset_burst``, ``pps_reset``, ``acq_irq`` and ``acq_refuse``, ``dma_reset`` (unit)
     - ``dm_regs_checker.c_first_cycle_write``, ``dm_regs_checker.c_first_cycle_read``
   * - A low pulse on ``rst_n`` at exactly one clock edge, and one between two edges
     - *reset_pulse* (the handshake outputs in every cycle around the pulse, the registers and a code word after it, an access in the first cycle after the reset ends)
     - none
   * - **Targets**
     -
     -
   * - PPS edges and measurement records bit-exact against the model
     - ``pps_steered``, ``pps_free``, *meas_epochs*, ``r2_top``, *model_twelve* (twelve satellites on the four engines, every dump and measurement record) and ``pps_unit`` (unit)
     - none
   * - Bump-jump pull-out of at least 98% and at most one false jump in 400 trials
     - *bjstat_pullout*, *bjstat_falsejump*, *bjstat_model* (the statistical dump model's own checks of correlation, noise, level, NCO and side-tap wins) (unit)
     - none
   * - DLL code jitter within 1.5 dB of theory
     - *trk_jitter*, *trk_coh*, *trk_coh_gps* (unit)
     - none
   * - A +/-6 kHz four-dwell search within 7.2 million cycles, and the acquisition accuracy
     - *acq_cycles*, *acq_accuracy* (known issue), *acq_accuracy_flip* (the accuracy with FLIP on the same snapshots) (unit)
     - none
   * - **Features**
     -
     -
   * - Front end: alignment to the data transitions, DC removal, AGC and the sample count
     - *agc_dc*, ``reg_reset`` and ``fe_unit``, *fe_carry*, ``fe_agc_bounds`` (TARGET + HYSTERESIS of 2^22 or more) (unit)
     - ``dm_fe_checker.c_realign``, ``dm_fe_checker.c_gain_step``
   * - Code memory: firmware loads, four engines and the acquisition engine on one port, fetches within 70 cycles
     - ``reg_access``, ``acq_irq`` and ``codemem_unit``, ``codemem_layout``, *engine_fetch_slow* (every engine fetch answered at the 70-cycle bound) (unit)
     - ``dm_codemem_checker.c_engines_together``, ``dm_codemem_checker.c_acq_behind_engines``, ``dm_codemem_checker.c_firmware_behind_engines``, ``dm_regs_checker.c_code_write``, ``dm_engine_checker.c_fetch_stall``
   * - Replicas, tap spacing and mode changes at the next code epoch
     - *meas_epochs*, *chan_replicas*, *chan_mode_regs*, *chan_gps_track* and ``engine_unit``, ``engine_cluster`` (unit)
     - ``dm_engine_checker.c_epoch_latch_apply``
   * - Loop processor: DLL, FLL-assisted PLL, C/N0 and lock, coherent integration and restarts
     - *track_e1*, *chan_closed_loop* and ``trk_exact``, ``trk_restart``, *trk_worst*, *trk_pullin*, *trk_cn0*, *trk_cn0_gps* (the C/N0 estimate on GPS BPSK), *trk_s4* (unit)
     - ``dm_trk_checker.c_rec_stall``, ``dm_trk_checker.c_lock_event``, ``dm_trk_checker.c_feed_gap``, ``dm_trk_checker.c_stale_dump``
   * - Bump-jumping and the handoff verification
     - *bj_top_early*, *bj_top_late*, *bj_top_fail*, *bj_top_meet*, *model_status* (status words and IRQ_STATUS read right after the boundaries of bump-jump channels) and ``bj_random``, ``bj_r3``, ``bj_meet``, ``bj_bpsk``, ``bj_restart``, ``bj_verify``, ``bj_timeout``, ``bj_reset``, ``bj_stall``, *bj_layout* (unit)
     - ``dm_bj_checker.c_request``, ``dm_bj_checker.c_fail``, ``dm_bj_checker.c_evt_stall``, ``dm_bj_evt_checker.c_full``
   * - Secondary-code sync, the 125 Hz carrier step, polarity and E1-B symbols
     - *sync_coh*, *model_sync_stall* (bump-jump and sync records of one beat with the memory stalled) and ``sync_phases``, ``sync_symbols``, ``sync_half``, ``sync_reset``, ``sync_stall``, *sync_cn0*, *sync_noise*, *sync_loop_plus*, *sync_loop_minus*, *sync_jump_slew* (a +/-0.5 chip jump at the sync slew's boundary), *sync_restart_loss* (LOSS and LOST across a restart) (unit)
     - ``dm_sync_checker.c_sync_done``, ``dm_sync_checker.c_carrier_step``, ``dm_sync_checker.c_slew_held``, ``dm_sync_checker.c_record_stall``, ``dm_regs_checker.c_sync_slew``, ``dm_regs_checker.c_sync_slew_void``
   * - The open symbol record closed by an accepted START or STOP, and the feed hold of ``dm_trk`` (``a_close_gap``, ``a_close_wait``, ``a_feed_hold``)
     - *sync_stop_close* (a STOP and a START close the open records at their pulses, make stats) and ``sync_stop``, ``sync_stop_full`` (closes dropped at a full queue), ``sync_stop_reset`` (resets after the pulses), ``sync_stop_burst`` (16 pulses in consecutive cycles) (unit)
     - none
   * - Acquisition: resampler, snapshot, FFT search and refused commands
     - ``acq_irq``, *acq_e1*, *acq_e1_flip* (a FLIP search over a pilot sign change at mid-dwell), *chan_acq_gps* and ``acq_refuse``, ``acq_map``, *acq_layout*, *acq_cycles*, *acq_spectrum*, *acq_spectrum_layout* (the same in the layout build), *acq_flip*, *acq_flip_layout* (FLIP searches against the map), *acq_refused_dwells* (a FLIP search refused after a complete snapshot) (unit)
     - ``dm_acq_checker.c_search_refused``, ``dm_acq_checker.c_capture_refused``, ``dm_acq_checker.c_command_hold``, ``dm_regs_checker.c_acq_cmd_held``
   * - Time marks: capture to one-eighth of a sample and the missed count
     - ``pps_time_mark`` and ``time_unit``, ``pps_unit`` (unit)
     - ``dm_time_checker.c_time_mark``, ``dm_time_checker.c_mark_missed``
   * - Event queues of ``dm_time``: the loss count, the LOST flag and dropped epochs
     - *epoch_dropped* (an epoch dropped under a declared hold of the record port, and PPS records lost before it), *epoch_dropped_record* (the same with the mitigation active and RECORD set: the dropped epoch's front-end record lost with its channel records, and the next front-end record counting from the dropped epoch), *epoch_restart_record* (twelve starts with RECORD and EVENTS set, eleven while epochs run, with the handshake in every slot and one start replacing another before its epoch 0: every front-end record and mitigation event against the model), *pps_past* (series far in the past, their reports closed by a new command and a mode change during the search and written), *pps_skip_rearm*, *pps_skip_mode* (a new command or mode change from 5 or 7 to 420 cycles after the arm of a series behind, whose closed report must be written with its count and set SKIPPED and PPS_SKIPPED) and ``time_unit``, ``time_layout`` (the one-engine build), ``pps_unit``, *pps_skip_unit_rearm*, *pps_skip_unit_mode* (the same from 3 cycles on), *pps_skip_unit_held* (a skip report behind a held event port) (unit)
     - ``dm_time_checker.c_event_lost``, ``dm_time_checker.c_epoch_dropped``
   * - DMA: eight bursts outstanding, backpressure, error responses and halted rings
     - ``ring_error``, ``reset_burst``, ``ring_disable`` and ``dma_random``, ``dma_throughput``, ``dma_stall``, ``dma_smooth`` (no record dropped under moderate backpressure) (unit)
     - ``dm_dma_checker.c_outstanding_full``, ``dm_dma_checker.c_aw_stall``, ``dm_dma_checker.c_w_stall``, ``dm_dma_checker.c_slverr``, ``dm_dma_checker.c_ring_halted``
   * - Registers: reset values, access types, SLVERR on unmapped addresses and interrupts
     - ``reg_reset``, ``reg_access`` (every word of the mitigation block, less the sections' DETECT, FREQ and RATIO, with APPLY left clear), *reg_access_layout* (the same in the layout build), ``reg_reset_traffic``, ``acq_irq``, ``pps_steered`` and ``regs_sync_random``, ``regs_sync_busy``, ``regs_sync_restart``, ``regs_acq_hold``, ``regs_ifm`` (the mitigation registers and IRQ bit 21) (unit)
     - ``dm_regs_checker.c_write_slverr``, ``dm_regs_checker.c_read_slverr``, ``dm_regs_checker.c_irq``, ``dm_regs_checker.c_same_cycle``
   * - Run tags, refused STARTs, restarts and the order of a channel's commands
     - *chan_late_start* (a locked channel tracks on through a refused START), *chan_run_tags* (two storms of 22 START and STOP commands on one channel, each in one integration, with 32 channels dumping and the memory stalling: 15 taken, the rest refused for the run tag or as late, then restarts with carrier rates of their own, and a SLEW pending at the end of each stormed run), *chan_restarts* (a STOP and a second START just before the first START's boundary, with 32 channels dumping and the memory held), *chan_stop_mode* (a MODE or SLEW after a START survives a late STOP) and ``engine_unit``, ``trk_restart``, *regs_start_refused* (refused and accepted STARTs around a pending set), *engine_late_stop* (a late STOP after a START), *engine_cmd_order* (commands of one channel in one sample), ``engine_tag_entry`` (a START and a STOP refused only for the tag of a dump that waits in a ``dm_trk`` entry, the entry read one and two cycles before the arrival, the same tag taken by another channel, and a late START whose tag is live), ``engine_tag_start`` (a START and a STOP refused only for the tag of a START that is pending or waits for its *S0*, and the tag taken once that START is cancelled), ``engine_tag_tail`` (a START and a STOP taking the tag of a run that has just stopped, 1 to 40 cycles after the last cycle in which ``ch_state`` shows it running, refused through 32 cycles and taken from 33) (unit)
     - none
   * - RAM wrapper tiles of the macro build
     - ``ram_tiles`` (unit)
     - none
   * - Interference mitigation: blanking, overload, notch sections, source selection, gain, settings apply, front-end record, events, realign and reset
     - ``ifm_bypass``, ``ifm_random``, ``ifm_modes``, ``ifm_gaps``, ``ifm_tones``, ``ifm_thresholds``, ``ifm_restart``, ``ifm_realign``, ``ifm_full``, ``ifm_blank_start``, ``ifm_section2_cfg``, ``ifm_registers``, ``ifm_gain_bounds`` (TARGET + HYST of 2^22 or more, TARGET - HYST below 0), ``ifm_realign_take`` (a realign in the cycle of a take and in each cycle of the set's first period, and a flight run to its end between them), ``ifm_hold_lowered`` (HOLD lowered below a clear run) and ``ifm_pre_raise`` (PRE raised at an apply) (unit)
     - none
   * - The front-end driver and the C models' own checks
     - *models* (``tb_models``)
     - none
   * - **Interference mitigation at the top level**
     -
     -
   * - The bus runs *L* = 1,032 samples behind the capture, and commands, epochs, latches and records use the bus timeline
     - every top-level test above, with the model's bus delayed by *L*, and *ifm_top_apply* (APPLY writes around the first epoch of a start)
     - none
   * - PPS edges, their minimum lead and time-mark stamps use the capture timeline
     - *ifm_top_pps_leads* (leads of K - 1, K and K + 1 cycles, their times formed from the bus index plus *L*, and marks in every slot, with the mitigation on), *pps_steered*, *pps_time_mark*
     - none
   * - Bypass gives the DC-removed samples *L* samples later
     - *ifm_top_bypass* (every stage off with random thresholds, against a delay line of the model's own that does not use the mitigation model) and every top-level test above
     - none
   * - Blanking, notch sections and gain on the top-level bus, front-end records and mitigation events
     - *ifm_top_active* (tone, drifting tone and pulses on four tracking channels, every record against the model), *ifm_top_record* (a flapping DETECT, an overload and its end, at most one event of a kind and section per epoch, IRQ_STATUS.IFM)
     - none
   * - The front-end record follows its epoch's channel records and is dropped, counted and flagged on a full ring
     - *ifm_top_ring_full*
     - none
   * - Reset with the mitigation running
     - ``ifm_top_reset`` (a reset in register traffic, an access in the first cycle after it, the block's reset values, an epoch after it)
     - none
   * - A tracking channel keeps lock through a tone's onset with the notch automatic and loses it with the notch off
     - *ifm_lock_tone* (``make stats``)
     - none
   * - A firmware SLEW and a sync slew of one channel in adjacent samples, with the bus *L* behind the capture
     - *ifm_top_slew_sync* (``make stats``): three channels get a zero SLEW in the sample before the one in which their sync request is first examined, in that sample, and in the sample after it. Each SLEW is placed from the feed beat that loads the request, and the test fails unless the request arrives in the planned sample. The sample of each handshake and the slewed dumps are checked against the sync slew rules of ``registers.rst``, and every dump, record and CH_SYNC_STATUS against the model
     - none

Design review cases
-------------------

The rows of ``doc/design_review.rst`` and the tests and cover points that
cover them.

.. list-table::
   :header-rows: 1
   :widths: 8 30 36 26

   * - Id
     - Case
     - Tests
     - Cover points
   * - R1
     - a move at a boundary
     - *meas_epochs* and *engine_slew_wrap* (unit)
     - ``dm_engine_checker.c_slew_at_latch``
   * - R2
     - a +0.5 chip jump at a chip boundary
     - ``r2_top`` and ``engine_r2_late``, *engine_r2_early*, *engine_r2_slow* (unit)
     - ``dm_engine_checker.c_jump_at_code_wrap``
   * - R3
     - no second jump before the first shows
     - *bj_top_early*, *bj_top_late* and ``bj_r3``, *bjstat_pullout* (unit)
     - ``dm_bj_checker.c_request``
   * - R4
     - staggered dwells
     - ``acq_map``, *acq_accuracy* (unit)
     - none
   * - R5
     - records in flight and error responses
     - ``ring_error`` and ``dma_random``, ``dma_stall`` (unit)
     - ``dm_dma_checker.c_slverr``, ``dm_dma_checker.c_ring_halted``
   * - R6
     - reset in mid-burst
     - ``reset_burst``, ``ring_disable`` and ``dma_reset`` (unit)
     - ``dm_dma_checker.c_reset_mid_burst``
   * - R7
     - a PPS command inside the compare latency
     - ``pps_steered`` and ``pps_unit`` (unit)
     - ``dm_time_checker.c_pps_late``
   * - R8
     - twiddle RAMs filled after reset
     - ``acq_irq`` and ``acq_refuse`` (unit)
     - ``dm_acq_checker.c_search_refused``
   * - S1
     - alignment after every reset
     - ``reg_reset`` and ``fe_unit`` (unit)
     - ``dm_fe_checker.c_realign``
   * - S2
     - a partial dump behind a full one
     - *bj_top_queue* and *engine_r2_early* (unit)
     - none
   * - S3
     - half-rate false lock
     - ``sync_half``, *sync_loop_plus*, *sync_loop_minus* (unit)
     - ``dm_sync_checker.c_carrier_step``
   * - S4
     - code-rate rounding bias
     - *trk_s4* (unit)
     - none
   * - S5
     - commands for a sample already past
     - ``start_lead`` and ``acq_refuse`` (unit)
     - ``dm_acq_checker.c_capture_refused``
   * - S6
     - a capture during a search
     - ``acq_refuse`` (unit)
     - ``dm_acq_checker.c_capture_refused``, ``dm_acq_checker.c_search_refused``
   * - N1
     - a held sync slew after a restart
     - ``regs_sync_restart`` (unit)
     - ``dm_regs_checker.c_sync_slew_void``
   * - N2
     - an old-run update after a START
     - ``trk_restart`` (unit)
     - ``dm_trk_checker.c_stale_dump``
   * - N3
     - a held carrier step or jump after a restart
     - ``trk_restart`` (unit)
     - ``dm_trk_checker.c_stale_dump``
   * - N4
     - a jump at the sync slew's boundary
     - *sync_jump_slew* (unit)
     - none
   * - N5
     - a sync slew behind a firmware slew
     - ``regs_sync_restart`` (unit)
     - ``dm_sync_checker.c_slew_held``
   * - N6
     - two PPS or mark events at once
     - ``pps_unit`` (unit)
     - ``dm_time_checker.c_event_lost``
   * - N7
     - a START dump with both dump entries taken
     - ``trk_restart`` (unit)
     - none
   * - N8
     - an armed PPS across a realign (a firmware rule)
     - none
     - none
   * - N9
     - the command window stated from the bus index (text)
     - ``engine_cluster`` (unit), engine checker assertion ``a_command_window``
     - none
   * - N10
     - the bump-jump gate on a locked channel
     - ``trk_exact`` (unit)
     - none
   * - N11
     - word 1 of the bump-jump and sync events
     - ``bj_random``, ``sync_symbols`` (unit)
     - none
   * - N12
     - stale text and the sync loss flag at a restart
     - *sync_restart_loss* (unit)
     - none
   * - N13
     - a START refused as late marks its channel stale
     - *chan_late_start* and ``engine_unit``, ``regs_sync_restart`` (unit)
     - none
   * - N14
     - an old START dump after a later START or STOP
     - *chan_restarts* and ``trk_restart`` (unit)
     - none
   * - F1
     - run tags that wrap within one integration
     - *chan_run_tags* (refusals while the run's own tag is live), checker assertions ``a_start_report``, ``a_stop_report``, ``a_run_refused``
     - none
   * - F2
     - a refused START with a pending MODE
     - *regs_start_refused*, ``regs_sync_random``, ``regs_sync_busy`` (unit), checker assertions ``a_active_source``, ``a_start_report``
     - none
   * - F3
     - symbols held in the open record of a stopped channel
     - ``sync_stop`` (unit)
     - none
   * - F4
     - a late STOP with a MODE or SLEW written after a START
     - *chan_stop_mode* and *engine_late_stop* (unit)
     - none
   * - P1
     - the skip-report backlog full at the shortest period
     - *pps_skip_behind* and *pps_skip_unit_behind* (unit), series 2^32 edges behind at the shortest period
     - none
   * - P2
     - one skipped record per edge of a series far behind
     - *pps_skip_behind*, *pps_past* and *pps_skip_unit_behind*, *pps_skip_unit_jump* (unit)
     - none
   * - P3
     - the late rule given twice
     - ``pps_unit`` (unit), proof ``time_pps_any`` (make formal)
     - none
   * - P4
     - a re-arm or mode change in the cycle of a decision
     - *pps_skip_unit_rearm*, *pps_skip_unit_mode* (unit), and from 5 and 7 cycles after the arm *pps_skip_rearm*, *pps_skip_mode*
     - none
   * - P5
     - a late decision while a closed report waits, or in the cycle in which it is given
     - the first case in *pps_skip_unit_held* (unit); the second is not reached (see below)
     - none
   * - P6
     - a skip report open or waiting at a new command or mode change
     - *pps_skip_rearm*, *pps_skip_mode*, *pps_past* and *pps_skip_unit_rearm*, *pps_skip_unit_mode*, ``pps_unit`` (unit), the last alone with a replaced series' waiting report given at the new series' first late decision
     - none
   * - H1
     - the accuracy target measured with FLIP
     - *acq_accuracy*, *acq_accuracy_flip* (unit, make stats)
     - none
   * - H2
     - the noise power of a cell with FLIP
     - none (a documented property)
     - none
   * - H3
     - FLIP in a refused search record
     - ``acq_refuse`` (unit)
     - ``dm_acq_checker.c_search_refused``
   * - H4
     - the flags of a refused capture record
     - ``acq_refuse`` (unit)
     - ``dm_acq_checker.c_capture_refused``
   * - H5
     - FLIP in the record summary
     - none (text)
     - none
   * - H6
     - one pair of twiddle RAMs for both lanes
     - ``acq_map``, *acq_spectrum* (unit)
     - none
   * - H7
     - the snapshot's release point
     - ``acq_refuse`` (unit), checker ``snapshot_release_point``
     - none
   * - H8
     - the width of the second butterflies' delay lines
     - none (text)
     - none
   * - H9
     - the dwells that a stagger spoils
     - none (text)
     - none
   * - H10
     - the folded profile's word layout
     - ``acq_map`` (unit)
     - none
   * - S7
     - 32 closes in a burst of STOPs
     - ``sync_stop_burst`` (unit)
     - none
   * - S8
     - the run pulse as an input of ``dm_sync``
     - ``sync_stop`` (unit)
     - none
   * - S9
     - a symbol added in the cycle of the pulse
     - ``sync_stop`` (unit)
     - none
   * - S10
     - a close dropped at a full queue before a START
     - ``sync_stop_full`` (unit)
     - none
   * - S11
     - a SLEW after a START that changes the code length
     - *engine_cmd_order* (unit)
     - none
   * - S12
     - stale text on the late STOP and the close
     - none (text)
     - none
   * - S13
     - a close and another channel's record at a full queue
     - ``sync_stop_full`` (unit)
     - none
   * - S14
     - a MODE or SLEW that replaces a marked one, and the order in one sample
     - *engine_cmd_order* (unit)
     - none
   * - S15
     - a START that replaces a waiting START
     - *chan_start_replace* and *engine_cmd_order* (unit)
     - none

Not covered
-----------

These rows are covered in unit testbenches only:

* an epoch dropped other than under a hold of the record port that the test
  declares to the top-level model, because the model predicts a dropped
  epoch only there. The model writes the loss counts, LOST flags and
  dropped-epoch events of ``dm_time``, and ``epoch_dropped`` and ``pps_past``
  check them at the top level, the dropped epoch under such a hold;
* the acquisition peak at the code wrap and at the edges of the Doppler span
  (``acq_map``);
* a jump at the sync slew's boundary (N4), a full sync record queue and a
  full bump-jump event queue, which no top-level test makes. The top-level
  model holds sync, its carrier step, its check dump and its record queue
  (``dv/model/model_sync.c``), and ``model_sync_stall`` compares the sync
  records with it while the memory stalls, with no record dropped;
* the loop processor's restart rules (N2, N3, N7) and the sync-slew paths of
  ``dm_regs`` (N1, N5);
* carries of the low 32 bits of the sample count (``pps_unit``,
  ``engine_carry``, ``fe_carry``), because the time base restarts at
  alignment in the top-level testbench.

An earlier Verilator build of ``tb_regs_sync`` failed seed 1 of
``regs_sync_random``, where a void request for the absent channel 26 was
taken in the cycle in which a firmware MODE of channel 10 was on the command
bus. The specification allows this, because a void request is taken with or
without a firmware command and nothing is sent for it. ``a_sync_slew_void``
then required ``cmd_valid`` low in that cycle and now allows a command
written by firmware in the cycle before, while ``a_sync_slew_absent`` still
requires it low. The failure was not seen in the last coverage run, which
runs that seed and passed, but no run has shown that ``a_sync_slew_absent``
cannot fire in that case. The simulator's random sequence of the same seed
does not reach it.

These rows are not covered at all: N8, which is a firmware rule. A time mark
inside a flop's setup window cannot be simulated.

The top level cannot reach a series that falls behind while it runs, a late
edge that joins a waiting skip report, or a skip report behind a held event
port, because the front end's sample bus never jumps and ``dm_dma`` keeps
the event port ready. These cases run in ``pps_skip_unit_jump`` and
``pps_skip_unit_held`` only, and the waiting report of a replaced series
that the new series' first late decision gives at once runs in ``pps_unit``
only. A late decision in the very cycle in which a
waiting report is given (P5) is reached by no test, and by reasoning it
cannot happen: such a decision comes seven cycles after a fired edge, whose
record is then still in the PPS queue or was lost to a queue too full to
empty by then, or it comes after a step or a search, during which the
report is open.

The top-level model does not time the loop processor's reads of its dump
entries, so it cannot tell whether a dump still holds its entry from its
boundary until 2,500 samples later. ``chan_run_tags`` therefore writes no
START or STOP whose new tag is that of such a dump in that window, and a
refusal that only an occupied ``dm_trk`` entry decides is not tested at the
top level. The model records a fault, which ``chan_run_tags`` checks, when a
command falls in such a window. No channel of ``chan_run_tags`` jumps, so a
jump of an old run reaching a new one is not tested there.

The model does not time the feed beats either. Dumps that end in the same
sample are fed to its sync model at once, while ``dm_trk`` feeds them one
loop run apart, so a sync slew request that finds another channel's request
held waits in the model and is loaded when that request is taken, provided it
was taken in the first sample in which it was examined or before the waiting
request's arrival. Otherwise the waiting channel retries at its next full
dump, which is right only if its beat came while the other request was still
held. No top-level test holds a sync slew request with firmware commands
while another channel's request waits. With arrivals given by the testbench
(``ifm_top_slew_sync``) the waiting channel always retries, so in that
test the model would not match the block for a second request that finds
the register held.

In ``ifm_top_slew_sync`` the SLEW written in the sample before the request's
first examination may already show as SLEW_PENDING in ``ch_state`` there, so
the test does not tell which of the two conditions of ``registers.rst``
(Sync slews) held the request. ``engine.rst`` does not give the cycle in
which SLEW_PENDING falls in the boundary sample for each slot, so the test
accepts a held request taken in that sample or in the next one. The delay
of 11 cycles from the feed beat to the rise of the request is not given in
``sync.rst`` and was read from the block. It only places the SLEW, and the
test fails if a request arrives in another sample than the planned one. The
top-level model examines a held request 32 samples late against the engine
state of that later sample, so it sends a sync slew held by a firmware SLEW
up to 31 samples before the block does. Both are due at the same boundary,
so no record differs, and the sample of the handshake is checked against the
specification only.

The top-level model hears of a register write only after its handshake, by
when it may have decided the cycles up to then, so ``pps_skip_rearm`` and
``pps_skip_mode`` keep the new command or mode change out of the cycles of a
late decision, of the resumed edge's decision and of a report's decision.
Those cycles run in ``pps_skip_unit_rearm`` and ``pps_skip_unit_mode``.
