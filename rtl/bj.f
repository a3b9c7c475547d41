+incdir+rtl
rtl/dm_bj_chan.v
rtl/dm_bj_evt.v
rtl/dm_bj.v
