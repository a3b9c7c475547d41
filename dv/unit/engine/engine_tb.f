-f rtl/engine.f
dv/checkers/dm_engine_checker.sv
dv/checkers/dm_engine_bind.sv
dv/unit/engine/tb_engine.sv
