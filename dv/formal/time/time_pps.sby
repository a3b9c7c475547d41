# steered PPS edges of dm_time_pps as built, one command at a time on a sample
# bus that starts at any position, unbounded by k-induction of depth 8; the
# nowrap task leaves out commands within 1,024 positions of the 2^67 wrap
[tasks]
any
nowrap

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
any: read_slang dm_time_pps.v dm_time_pps_formal.sv --top dm_time_pps_formal -G NO_WRAP=0
nowrap: read_slang dm_time_pps.v dm_time_pps_formal.sv --top dm_time_pps_formal -G NO_WRAP=1
prep -top dm_time_pps_formal

[files]
rtl/dm_time_pps.v
dv/formal/time/dm_time_pps_formal.sv
