dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_64x28.v
dv/gate/tb_gate_reset.sv
