# The prove task is unbounded (abc pdr). The corrupt task lets a parity bit flip and must
# find a failure within 12 steps, which shows that the checked words are reachable.

[tasks]
prove
corrupt

[options]
prove: mode prove
corrupt: mode bmc
corrupt: depth 12

[engines]
prove: abc pdr
corrupt: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -I . jh_code_main_pkg.sv jh_code_proof_pkg.sv jh_ldpc_enc.sv jh_ldpc_enc_proof.sv --top jh_ldpc_enc_proof
corrupt: read_slang -D FORMAL -D CORRUPT -D SYNTHESIS -I . jh_code_main_pkg.sv jh_code_proof_pkg.sv jh_ldpc_enc.sv jh_ldpc_enc_proof.sv --top jh_ldpc_enc_proof
prep -top jh_ldpc_enc_proof
setundef -undriven -anyseq

[files]
../../rtl/jh_assert.svh
../../rtl/jh_code_main_pkg.sv
../../rtl/jh_code_proof_pkg.sv
../../rtl/jh_ldpc_enc.sv
jh_ldpc_enc_proof.sv
