[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang dm_ram_model.v dm_ram_sp.v dm_acq_pulse_delay.v dm_acq_sine_rom.v dm_acq_rotate.v dm_acq_code.v gate.v m027_miter.sv --top m027_miter
prep -top m027_miter
flatten
memory_map
setundef -zero -init
opt_clean

[files]
dm_defs.vh
dm_ram_model.v
dm_ram_sp.v
dm_acq_pulse_delay.v
dm_acq_sine_rom.v
dm_acq_rotate.v
dm_acq_code.v
gate.v
m027_miter.sv
