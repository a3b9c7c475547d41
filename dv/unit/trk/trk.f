+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
-f rtl/trk.f
dv/checkers/dm_trk_checker.sv
dv/unit/trk/tb_trk.sv
