-f rtl/regs.f
dv/checkers/dm_regs_checker.sv
dv/checkers/dm_regs_bind.sv
dv/unit/regs/tb_regs_sync.sv
