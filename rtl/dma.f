+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_dma_fifo.v
rtl/dm_dma_queue.v
rtl/dm_dma_ring.v
rtl/dm_dma_axi.v
rtl/dm_dma.v
