# the global shadow set of dm_regs_time as built, with dm_time taking the
# pending set in any cycle in which it may, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang dm_regs_time.v dm_regs_time_formal.sv --top dm_regs_time_formal
prep -top dm_regs_time_formal

[files]
rtl/dm_regs_time.v
dv/formal/regs/dm_regs_time_formal.sv
