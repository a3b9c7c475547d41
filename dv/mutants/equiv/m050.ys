read_verilog -sv -I. dm_ifm_line.v gate.v
prep
memory_map
setundef -zero -init
async2sync
equiv_make dm_ifm_line dm_ifm_line_gate equiv
hierarchy -top equiv
flatten
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
