rtl/jh_pkg.sv
rtl/jh_code_main_pkg.sv
rtl/jh_siso_pkg.sv
rtl/jh_siso_class.sv
rtl/jh_siso_energy.sv
rtl/jh_siso_residual.sv
rtl/jh_siso_event.sv
rtl/jh_siso_llr.sv
rtl/jh_siso.sv
dv/tb/siso/tb_siso.sv
