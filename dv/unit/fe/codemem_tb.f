+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
-f rtl/fe.f
dv/checkers/dm_codemem_checker.sv
dv/checkers/dm_codemem_bind.sv
dv/unit/fe/tb_codemem.sv
