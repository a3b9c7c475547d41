+incdir+rtl
rtl/dm_ifm_line.v
rtl/dm_ifm_blank.v
rtl/dm_ifm_gain.v
rtl/dm_ifm_evt.v
rtl/dm_ifm_rec.v
rtl/dm_ifm_cfg.v
rtl/dm_ifm_notch.v
rtl/dm_ifm.v
dv/checkers/dm_ifm_checker.sv
dv/checkers/dm_ifm_bind.sv
dv/unit/ifm/tb_ifm.sv
