+define+TB_NETLIST
+define+TB_ENGINES=1
+define+TB_FFT_POINTS=4096
+define+TB_DWELLS=1
+incdir+dv/tb
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_64x28.v
dv/tb/dm_tb_pkg.sv
dv/tb/fe_driver.sv
dv/tb/axil_host.sv
dv/tb/axi_mem.sv
dv/tb/time_mark_source.sv
dv/tb/tb_top.sv
