rtl/jh_pkg.sv
rtl/jh_fe.sv
dv/tb/fe/tb_fe.sv
