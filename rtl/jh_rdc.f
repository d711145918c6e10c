rtl/jh_pkg.sv
rtl/jh_code_main_pkg.sv
rtl/jh_code_proof_pkg.sv
rtl/jh_ram_sp.sv
rtl/jh_sync.sv
rtl/jh_rst_sync.sv
rtl/jh_regs_pset.sv
rtl/jh_regs.sv
rtl/jh_recov.sv
rtl/jh_wenc.sv
rtl/jh_fe.sv
rtl/jh_tr.sv
rtl/jh_vit.sv
rtl/jh_isched.sv
rtl/jh_sbuf.sv
rtl/jh_siso.sv
rtl/jh_ldpc.sv
rtl/jh_rsdec.sv
rtl/jh_rdc.sv
