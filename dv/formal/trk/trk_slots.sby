# the dump slots and scheduler of dm_trk as built at ENGINES=1 (eight
# channels), with at most one dump every other cycle and runs of 1 to 24
# cycles, unbounded by k-induction; the round robin (depth 12) and the idle
# bound (depth 30, past the 27-cycle bound) are proved in tasks of their own
[tasks]
order
idle

[options]
mode prove
order: depth 12
idle: depth 30

[engines]
smtbmc yices

[script]
order: read_slang -I . dm_ram_model.v dm_ram_sp.v dm_trk_slots.v dm_trk_slots_formal.sv --top dm_trk_slots_formal -G GROUP=1
idle: read_slang -I . dm_ram_model.v dm_ram_sp.v dm_trk_slots.v dm_trk_slots_formal.sv --top dm_trk_slots_formal -G GROUP=2
prep -top dm_trk_slots_formal

[files]
rtl/dm_defs.vh
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_trk_slots.v
dv/formal/trk/dm_trk_slots_formal.sv
