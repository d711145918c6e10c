[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 48
cover: mode cover
cover: depth 46

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . jh_pkg.sv jh_code_main_pkg.sv jh_code_proof_pkg.sv jh_ldpc_table_pkg.sv jh_ram_sp.sv jh_ram_1r1w.sv jh_ldpc_rotate.sv jh_ldpc_cnu.sv jh_ldpc_msg.sv jh_ldpc_form.sv jh_ldpc_layer.sv jh_ldpc_check.sv jh_ldpc_finish.sv jh_ldpc_synd.sv jh_ldpc_stall.sv jh_ldpc_erase.sv jh_ldpc_pass.sv jh_ldpc_entry.sv jh_ldpc_result.sv jh_ldpc_core.sv jh_ldpc_dec_proof.sv --top jh_ldpc_dec_proof
prep -top jh_ldpc_dec_proof
prove: flatten
prove: cutpoint w:u_core.decision_q
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/jh_assert.svh
../../rtl/jh_pkg.sv
../../rtl/jh_code_main_pkg.sv
../../rtl/jh_code_proof_pkg.sv
../../rtl/jh_ldpc_table_pkg.sv
../../rtl/jh_ram_sp.sv
../../rtl/jh_ram_1r1w.sv
../../rtl/jh_ldpc_rotate.sv
../../rtl/jh_ldpc_cnu.sv
../../rtl/jh_ldpc_msg.sv
../../rtl/jh_ldpc_form.sv
../../rtl/jh_ldpc_layer.sv
../../rtl/jh_ldpc_check.sv
../../rtl/jh_ldpc_finish.sv
../../rtl/jh_ldpc_synd.sv
../../rtl/jh_ldpc_stall.sv
../../rtl/jh_ldpc_erase.sv
../../rtl/jh_ldpc_pass.sv
../../rtl/jh_ldpc_entry.sv
../../rtl/jh_ldpc_result.sv
../../rtl/jh_ldpc_core.sv
jh_ldpc_dec_proof.sv
