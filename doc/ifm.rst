Interference mitigation (dm_ifm)
================================

``dm_ifm`` sits between the DC removal of ``dm_fe`` and the sample bus. It
blanks pulses, removes up to two continuous-wave tones with adaptive notch
sections and restores the working level with a digital gain. It takes one
sample and gives one sample every eight cycles in every mode, and delays
every sample by exactly ``IFM_LATENCY`` = *L* = 1,032 samples, bypass
included. With every stage off, the bus carries the DC-removed samples of
``dm_fe`` unchanged, *L* samples later. ``interface.rst`` gives the two
timelines that follow from the delay.

The unit is made of ``dm_ifm`` (input stage, delay line, bus, settings,
record fields and events), ``dm_ifm_blank`` (hot-sample detection, running
mean, blanking windows and overload), two ``dm_ifm_notch`` sections and
``dm_ifm_gain``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_sample_valid``, ``fe_sample_i``, ``fe_sample_q``,
       ``fe_sample_index``, ``fe_slot``
     - in
     - 1, 6, 6, 64, 3
     - ``dm_fe``'s sample bus on the capture timeline (``fe.rst``)
   * - ``fe_realign``
     - in
     - 1
     - the realign pulse that ``dm_fe`` also takes; it clears the blanker
       windows, the delay line and the notch state
   * - ``fe_exclude``
     - out
     - 1
     - level that ``dm_fe`` samples with each sample; high leaves the sample
       out of the AGC count and the DC update
   * - ``fe_agc_window_event``, ``fe_agc_window``
     - in
     - 1, 5
     - AGC window closed (pulse) and the window setting, for overload
   * - ``fe_agc_gain``, ``fe_agc_count``, ``fe_dc_i``, ``fe_dc_q``
     - in
     - 6, 22, 6, 6
     - front-end state for the front-end record
   * - ``cfg_pending``, ``cfg_pending_valid``
     - in
     - ``IFM_CFG_W``, 1
     - the pending mitigation settings held by ``dm_regs`` and their valid
       level
   * - ``cfg_taken``
     - out
     - 1
     - pulse: the pending settings became active
   * - ``epoch_index``, ``epoch_armed``
     - in
     - 64, 1
     - the next measurement epoch's sample index from ``dm_time`` and
       whether epochs run
   * - ``notch_restart``
     - in
     - 2
     - pulse per section: restart its adaptation
   * - ``sample_valid``, ``sample_i``, ``sample_q``, ``sample_index``,
       ``slot``
     - out
     - 1, 6, 6, 64, 3
     - the sample bus on the bus timeline, same format as ``dm_fe``'s
   * - ``latch_epoch``
     - in
     - 1
     - pulse from ``dm_time`` in the epoch sample on the bus timeline
   * - ``rec_flags``, ``rec_words``
     - out
     - 7, 384
     - header flags {source [1:0], section 2 INSERT, section 2 DETECT,
       section 1 INSERT, section 1 DETECT, OVERLOAD} and words 2 to 7 of the
       front-end record, latched at ``latch_epoch``
   * - ``m_evt_valid``, ``m_evt_ready``, ``m_evt_data``, ``m_evt_last``
     - out, in, out, out
     - 1, 1, 64, 1
     - one-unit event records, eight beats each
   * - ``irq_event``
     - out
     - 1
     - pulse per event record queued
   * - ``status``
     - out
     - ``IFM_STATUS_W``
     - live state for the registers
