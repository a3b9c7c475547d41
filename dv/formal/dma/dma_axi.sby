# dm_dma_axi as built, with a reader that follows the dm_dma read pipeline and
# a memory that answers only finished bursts, unbounded by k-induction of depth
# 12; the protocol rules and the order rules are proved in tasks of their own
[tasks]
protocol
order

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
protocol: read_slang dm_dma_fifo.v dm_dma_axi.v dm_dma_axi_formal.sv --top dm_dma_axi_formal -G GROUP=1
order: read_slang dm_dma_fifo.v dm_dma_axi.v dm_dma_axi_formal.sv --top dm_dma_axi_formal -G GROUP=2
prep -top dm_dma_axi_formal

[files]
rtl/dm_dma_fifo.v
rtl/dm_dma_axi.v
dv/formal/dma/dm_dma_axi_formal.sv
