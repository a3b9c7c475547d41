# dm_regs_axil as built, with a host that holds its requests and a code memory
# that answers a read three cycles after its grant, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . dm_regs_axil.v dm_regs_axil_formal.sv --top dm_regs_axil_formal
prep -top dm_regs_axil_formal

[files]
rtl/dm_defs.vh
rtl/dm_regs_axil.v
dv/formal/regs/dm_regs_axil_formal.sv
