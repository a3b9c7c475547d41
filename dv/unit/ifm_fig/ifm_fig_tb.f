+incdir+rtl
-f rtl/fe.f
rtl/dm_ifm_line.v
rtl/dm_ifm_blank.v
rtl/dm_ifm_gain.v
rtl/dm_ifm_evt.v
rtl/dm_ifm_rec.v
rtl/dm_ifm_cfg.v
rtl/dm_ifm_notch.v
rtl/dm_ifm.v
dv/checkers/dm_fe_checker.sv
dv/checkers/dm_fe_bind.sv
dv/checkers/dm_ifm_checker.sv
dv/checkers/dm_ifm_bind.sv
dv/unit/ifm_fig/ifm_fig_dut.sv
dv/unit/ifm_fig/tb_ifm_fig.sv
