+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_sync2.v
rtl/dm_time_pps.v
rtl/dm_time_mark.v
rtl/dm_time_evt.v
rtl/dm_time_rec.v
rtl/dm_time.v
dv/checkers/dm_time_checker.sv
dv/checkers/dm_time_bind.sv
dv/unit/pps/tb_pps.sv
