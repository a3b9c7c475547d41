+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_tiles.v
rtl/dm_ram_sp.v
rtl/dm_sync2.v
rtl/dm_rst_sync.v
rtl/dm_fe_dc.v
rtl/dm_fe_agc.v
rtl/dm_fe.v
rtl/dm_ifm_line.v
rtl/dm_ifm_blank.v
rtl/dm_ifm_gain.v
rtl/dm_ifm_evt.v
rtl/dm_ifm_rec.v
rtl/dm_ifm_cfg.v
rtl/dm_ifm_notch.v
rtl/dm_ifm.v
rtl/dm_codemem.v
rtl/dm_time_pps.v
rtl/dm_time_mark.v
rtl/dm_time_evt.v
rtl/dm_time_rec.v
rtl/dm_time.v
rtl/dm_nco_slew.v
rtl/dm_nco_stage.v
rtl/dm_nco_events.v
rtl/dm_nco_run.v
rtl/dm_nco_intake.v
rtl/dm_nco_control.v
rtl/dm_nco_window.v
rtl/dm_nco_replica.v
rtl/dm_nco_phase.v
rtl/dm_nco.v
rtl/dm_corr_acc.v
rtl/dm_corr.v
rtl/dm_trk_mul.v
rtl/dm_trk_norm.v
rtl/dm_trk_cordic.v
rtl/dm_trk_slots.v
rtl/dm_trk_seq.v
rtl/dm_trk_alu.v
rtl/dm_trk_loop.v
rtl/dm_trk_lock.v
rtl/dm_trk_chan.v
rtl/dm_trk_rec.v
rtl/dm_trk_evt.v
rtl/dm_trk.v
rtl/dm_bj_chan.v
rtl/dm_bj_evt.v
rtl/dm_bj.v
rtl/dm_sync_beat.v
rtl/dm_sync_corr.v
rtl/dm_sync_queue.v
rtl/dm_sync_rec.v
rtl/dm_sync_fsm.v
rtl/dm_sync.v
rtl/dm_acq_pulse_delay.v
rtl/dm_acq_delay.v
rtl/dm_acq_twiddle_rom.v
rtl/dm_acq_sine_rom.v
rtl/dm_acq_fft_bf.v
rtl/dm_acq_fft_twiddle.v
rtl/dm_acq_fft.v
rtl/dm_acq_twiddle.v
rtl/dm_acq_resamp.v
rtl/dm_acq_rotate.v
rtl/dm_acq_snap.v
rtl/dm_acq_code.v
rtl/dm_acq_mul.v
rtl/dm_acq_ncoh.v
rtl/dm_acq_peak.v
rtl/dm_acq_rec.v
rtl/dm_acq_ctrl.v
rtl/dm_acq.v
rtl/dm_dma_fifo.v
rtl/dm_dma_queue.v
rtl/dm_dma_ring.v
rtl/dm_dma_axi.v
rtl/dm_rec_mux.v
rtl/dm_dma.v
rtl/dm_regs_axil.v
rtl/dm_regs_page.v
rtl/dm_regs_chan.v
rtl/dm_regs_glob.v
rtl/dm_regs_time.v
rtl/dm_regs_acq.v
rtl/dm_regs_fe.v
rtl/dm_regs_ifm.v
rtl/dm_regs_ring.v
rtl/dm_regs_overrun.v
rtl/dm_regs.v
rtl/dm_top.v
