read_verilog -sv -I. dm_ifm_notch.v gate.v
prep
memory_map
setundef -zero -init
async2sync
equiv_make dm_ifm_notch dm_ifm_notch_gate equiv
hierarchy -top equiv
flatten
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
