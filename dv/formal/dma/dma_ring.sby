# dm_dma_ring as built, at ring sizes of 1, 2 and 4 slots, with allocations at
# least eight cycles apart, up to eight units in flight and a firmware that
# consumes only published records, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang dm_dma_ring.v dm_dma_ring_formal.sv --top dm_dma_ring_formal
prep -top dm_dma_ring_formal

[files]
rtl/dm_dma_ring.v
dv/formal/dma/dm_dma_ring_formal.sv
