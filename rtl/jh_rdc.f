rtl/jh_pkg.sv
rtl/jh_code_main_pkg.sv
rtl/jh_code_proof_pkg.sv
rtl/jh_ldpc_table_pkg.sv
rtl/jh_siso_pkg.sv
rtl/jh_vit_pkg.sv
rtl/jh_ram_sp.sv
rtl/jh_ram_1r1w.sv
rtl/jh_sync.sv
rtl/jh_rst_sync.sv
rtl/jh_regs_pset.sv
rtl/jh_regs.sv
rtl/jh_recov_combine.sv
rtl/jh_recov_abort.sv
rtl/jh_recov_flush.sv
rtl/jh_recov.sv
rtl/jh_ldpc_enc.sv
rtl/jh_wenc_mod.sv
rtl/jh_wenc_rs.sv
rtl/jh_wenc_buf.sv
rtl/jh_wenc_enc.sv
rtl/jh_wenc_layout.sv
rtl/jh_wenc_feed.sv
rtl/jh_wenc_frame.sv
rtl/jh_wenc_status.sv
rtl/jh_wenc.sv
rtl/jh_fe.sv
rtl/jh_tr_sync.sv
rtl/jh_tr.sv
rtl/jh_vit_mf.sv
rtl/jh_vit_acs.sv
rtl/jh_vit_best.sv
rtl/jh_vit_engine.sv
rtl/jh_vit_early.sv
rtl/jh_vit_gather.sv
rtl/jh_vit_frame.sv
rtl/jh_vit_syndrome.sv
rtl/jh_vit_release.sv
rtl/jh_vit_serial.sv
rtl/jh_vit.sv
rtl/jh_isched_pkg.sv
rtl/jh_isched_loop.sv
rtl/jh_isched_check.sv
rtl/jh_isched_pool.sv
rtl/jh_isched_held.sv
rtl/jh_isched_arrive.sv
rtl/jh_isched.sv
rtl/jh_sbuf_entry.sv
rtl/jh_sbuf_place.sv
rtl/jh_sbuf_merge.sv
rtl/jh_sbuf_back.sv
rtl/jh_sbuf_lanes.sv
rtl/jh_sbuf_fetch.sv
rtl/jh_sbuf_pair.sv
rtl/jh_sbuf_slot.sv
rtl/jh_sbuf_llr.sv
rtl/jh_sbuf.sv
rtl/jh_siso_class.sv
rtl/jh_siso_energy.sv
rtl/jh_siso_residual.sv
rtl/jh_siso_event.sv
rtl/jh_siso_llr.sv
rtl/jh_siso.sv
rtl/jh_ldpc_rotate.sv
rtl/jh_ldpc_cnu.sv
rtl/jh_ldpc_msg.sv
rtl/jh_ldpc_form.sv
rtl/jh_ldpc_layer.sv
rtl/jh_ldpc_check.sv
rtl/jh_ldpc_finish.sv
rtl/jh_ldpc_synd.sv
rtl/jh_ldpc_stall.sv
rtl/jh_ldpc_erase.sv
rtl/jh_ldpc_pass.sv
rtl/jh_ldpc_entry.sv
rtl/jh_ldpc_result.sv
rtl/jh_ldpc_core.sv
rtl/jh_ldpc.sv
rtl/jh_rsdec_gf_pkg.sv
rtl/jh_rsdec_table_pkg.sv
rtl/jh_rsdec_syndrome.sv
rtl/jh_rsdec_read.sv
rtl/jh_rsdec_bm.sv
rtl/jh_rsdec_gfinv.sv
rtl/jh_rsdec_chien.sv
rtl/jh_rsdec_fixlist.sv
rtl/jh_rsdec_decode.sv
rtl/jh_rsdec_stream.sv
rtl/jh_rsdec.sv
rtl/jh_rdc.sv
