+define+TB_ENGINES=1
+define+TB_FFT_POINTS=4096
+define+TB_DWELLS=1
-f rtl/layout.f
-f dv/tb/checkers.f
+incdir+dv/tb
dv/tb/dm_tb_pkg.sv
dv/tb/fe_driver.sv
dv/tb/axil_host.sv
dv/tb/axi_mem.sv
dv/tb/time_mark_source.sv
dv/tb/tb_top.sv
