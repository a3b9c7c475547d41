+incdir+rtl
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
