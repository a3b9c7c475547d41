+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
-f rtl/acq.f
dv/checkers/dm_acq_checker.sv
dv/checkers/dm_acq_bind.sv
dv/unit/acq/tb_acq.sv
