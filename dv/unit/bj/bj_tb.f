-f rtl/bj.f
dv/checkers/dm_bj_checker.sv
dv/checkers/dm_bj_bind.sv
dv/unit/bj/tb_bj.sv
