-f rtl/fe.f
dv/checkers/dm_fe_checker.sv
dv/checkers/dm_fe_bind.sv
dv/unit/fe/tb_fe.sv
