+incdir+rtl
rtl/dm_sync_beat.v
rtl/dm_sync_corr.v
rtl/dm_sync_queue.v
rtl/dm_sync_rec.v
rtl/dm_sync_fsm.v
rtl/dm_sync.v
