-f rtl/fe.f
dv/unit/fe/tb_fe.sv
