+define+TB_SOURCES=5
+incdir+rtl
rtl/dm_dma_fifo.v
rtl/dm_rec_mux.v
dv/checkers/dm_rec_mux_checker.sv
dv/checkers/dm_rec_mux_bind.sv
dv/unit/recmux/tb_rec_mux.sv
