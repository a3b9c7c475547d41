# dm_dma_queue at DEPTH=8 beats and RECORD_BEATS=4, with (hold) and without
# (drop) source backpressure, unbounded by abc pdr
[tasks]
hold
drop

[options]
mode prove

[engines]
abc pdr

[script]
hold: read_slang dm_ram_model.v dm_ram_sp.v dm_dma_queue.v dm_dma_queue_formal.sv --top dm_dma_queue_formal -G HOLD=1
drop: read_slang dm_ram_model.v dm_ram_sp.v dm_dma_queue.v dm_dma_queue_formal.sv --top dm_dma_queue_formal -G HOLD=0
prep -top dm_dma_queue_formal

[files]
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_dma_queue.v
dv/formal/dma/dm_dma_queue_formal.sv
