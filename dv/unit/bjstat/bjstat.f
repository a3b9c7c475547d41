+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
-f rtl/trk.f
-f rtl/bj.f
dv/checkers/dm_trk_checker.sv
dv/checkers/dm_bj_checker.sv
dv/checkers/dm_bj_bind.sv
dv/unit/bjstat/bjstat_pair.sv
dv/unit/bjstat/tb_bjstat.sv
