+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_tiles.v
rtl/dm_ram_sp.v
-f rtl/acq.f
