+incdir+rtl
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
