[tasks]
full
layout

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
full: read_slang dm_ram_model.v dm_ram_sp.v dm_acq_pulse_delay.v dm_acq_sine_rom.v dm_acq_rotate.v dm_acq_code.v m027_phase.sv --top dm_acq_code -G POINTS=16384 -G DELAY=0
layout: read_slang dm_ram_model.v dm_ram_sp.v dm_acq_pulse_delay.v dm_acq_sine_rom.v dm_acq_rotate.v dm_acq_code.v m027_phase.sv --top dm_acq_code -G POINTS=4096 -G DELAY=0
prep -top dm_acq_code

[files]
../../../rtl/dm_defs.vh
../../../rtl/dm_ram_model.v
../../../rtl/dm_ram_sp.v
../../../rtl/dm_acq_pulse_delay.v
../../../rtl/dm_acq_sine_rom.v
../../../rtl/dm_acq_rotate.v
../../../rtl/dm_acq_code.v
m027_phase.sv
