+incdir+rtl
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
