+incdir+rtl
rtl/dm_fe_dc.v
rtl/dm_fe_agc.v
rtl/dm_fe.v
rtl/dm_codemem.v
rtl/dm_time_pps.v
rtl/dm_time_mark.v
rtl/dm_time_evt.v
rtl/dm_time_rec.v
rtl/dm_time.v
