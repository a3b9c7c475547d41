+incdir+rtl
rtl/dm_fe_dc.v
rtl/dm_fe_agc.v
rtl/dm_fe.v
rtl/dm_codemem.v
rtl/dm_time.v
