[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang gate.v dm_time_pps.v m028_miter.sv --top m028_miter
prep -top m028_miter
flatten
memory_map
setundef -zero -init
opt_clean

[files]
dm_defs.vh
dm_time_pps.v
gate.v
m028_miter.sv
