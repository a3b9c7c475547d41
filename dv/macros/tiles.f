+define+DM_RAM_MACROS
+incdir+rtl
rtl/dm_ram_model.v
rtl/dm_ram_tiles.v
rtl/dm_ram_sp.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_64x28.v
dv/macros/tb_ram_tiles.sv
