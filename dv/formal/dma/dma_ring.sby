# dm_dma_ring as built, at ring sizes of 1, 2 and 4 slots, with allocations at
# least eight cycles apart, up to eight units in flight and a firmware that
# consumes only published records, unbounded; the pointer rules, the
# allocation rule and the loss accounting are proved in tasks of their own,
# the pointer rules by k-induction of depth 12, the allocation rule by
# k-induction of depth 6 and the losses by abc pdr
[tasks]
pointers
alloc
losses

[options]
mode prove
pointers: depth 12
alloc: depth 6

[engines]
pointers: smtbmc yices
alloc: smtbmc yices
losses: abc pdr

[script]
pointers: read_slang dm_dma_ring.v dm_dma_ring_formal.sv --top dm_dma_ring_formal -G GROUP=1
alloc: read_slang dm_dma_ring.v dm_dma_ring_formal.sv --top dm_dma_ring_formal -G GROUP=2
losses: read_slang dm_dma_ring.v dm_dma_ring_formal.sv --top dm_dma_ring_formal -G GROUP=3
prep -top dm_dma_ring_formal

[files]
rtl/dm_dma_ring.v
dv/formal/dma/dm_dma_ring_formal.sv
