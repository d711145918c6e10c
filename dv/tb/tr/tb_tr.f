rtl/jh_pkg.sv
rtl/jh_tr_sync.sv
rtl/jh_tr.sv
dv/tb/tr/tb_tr.sv
