+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
-f rtl/sync.f
dv/checkers/dm_sync_checker.sv
dv/checkers/dm_sync_bind.sv
dv/unit/sync/tb_sync.sv
