-f rtl/dma.f
dv/checkers/dm_dma_checker.sv
dv/checkers/dm_dma_bind.sv
dv/unit/dma/tb_dm_dma.sv
