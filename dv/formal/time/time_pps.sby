# steered PPS edges of dm_time_pps as built, one command at a time on a sample
# bus that starts at any position, bounded: BMC to depth 24 cycles, which
# covers every edge up to 20 positions after its command, the late limit of
# 16 included; the nowrap task leaves out commands within 1,024 positions of
# the 2^67 wrap
[tasks]
any
nowrap

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
any: read_slang dm_time_pps.v dm_time_pps_formal.sv --top dm_time_pps_formal -G NO_WRAP=0
nowrap: read_slang dm_time_pps.v dm_time_pps_formal.sv --top dm_time_pps_formal -G NO_WRAP=1
prep -top dm_time_pps_formal

[files]
rtl/dm_time_pps.v
dv/formal/time/dm_time_pps_formal.sv
