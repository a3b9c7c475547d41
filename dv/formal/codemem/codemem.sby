# dm_codemem as built at ENGINES=4, with clients that hold their requests,
# unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . dm_ram_model.v dm_ram_sp.v dm_codemem.v dm_codemem_formal.sv --top dm_codemem_formal
prep -top dm_codemem_formal

[files]
rtl/dm_defs.vh
rtl/dm_ram_model.v
rtl/dm_ram_sp.v
rtl/dm_codemem.v
dv/formal/codemem/dm_codemem_formal.sv
