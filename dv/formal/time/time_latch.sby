# the epoch latch and drop rule of dm_time as built at ENGINES=1, on a sample
# bus that starts at any index, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . dm_ram_model.v dm_ram_sp.v dm_time_pps.v dm_time_mark.v dm_time_evt.v dm_time_rec.v dm_time.v dm_time_latch_formal.sv --top dm_time_latch_formal
prep -top dm_time_latch_formal

[files]
rtl/dm_defs.vh
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_time_pps.v
rtl/dm_time_mark.v
rtl/dm_time_evt.v
rtl/dm_time_rec.v
rtl/dm_time.v
dv/formal/time/dm_time_latch_formal.sv
