rtl/jh_pkg.sv
rtl/jh_code_main_pkg.sv
rtl/jh_vit_pkg.sv
rtl/jh_vit_mf.sv
rtl/jh_vit_acs.sv
rtl/jh_vit_best.sv
rtl/jh_vit_engine.sv
rtl/jh_vit_early.sv
rtl/jh_vit_gather.sv
rtl/jh_sbuf_place.sv
rtl/jh_vit_frame.sv
rtl/jh_vit_syndrome.sv
rtl/jh_vit_release.sv
rtl/jh_vit_serial.sv
rtl/jh_vit.sv
dv/tb/vit/tb_vit.sv
