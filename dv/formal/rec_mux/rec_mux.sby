# dm_rec_mux with SOURCES=3 and records of at most 4 beats, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang dm_dma_fifo.v dm_rec_mux.v dm_rec_mux_formal.sv --top dm_rec_mux_formal
prep -top dm_rec_mux_formal

[files]
rtl/dm_dma_fifo.v
rtl/dm_rec_mux.v
dv/formal/rec_mux/dm_rec_mux_formal.sv
