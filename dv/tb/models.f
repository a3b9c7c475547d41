dv/tb/dm_tb_pkg.sv
dv/tb/fe_driver.sv
dv/tb/tb_models.sv
