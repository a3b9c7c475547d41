dv/checkers/dm_fe_checker.sv
dv/checkers/dm_fe_bind.sv
dv/checkers/dm_ifm_checker.sv
dv/checkers/dm_ifm_bind.sv
dv/checkers/dm_codemem_checker.sv
dv/checkers/dm_codemem_bind.sv
dv/checkers/dm_engine_checker.sv
dv/checkers/dm_engine_bind.sv
dv/checkers/dm_bj_checker.sv
dv/checkers/dm_bj_bind.sv
dv/checkers/dm_time_checker.sv
dv/checkers/dm_time_bind.sv
dv/checkers/dm_acq_checker.sv
dv/checkers/dm_acq_bind.sv
dv/checkers/dm_rec_mux_checker.sv
dv/checkers/dm_rec_mux_bind.sv
dv/checkers/dm_dma_checker.sv
dv/checkers/dm_dma_bind.sv
dv/checkers/dm_regs_checker.sv
dv/checkers/dm_regs_bind.sv
dv/checkers/dm_sync_checker.sv
dv/checkers/dm_sync_bind.sv
dv/checkers/dm_trk_checker.sv
