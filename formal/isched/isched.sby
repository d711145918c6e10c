[tasks]
bmc
ownership
prove

[options]
bmc: mode bmc
bmc: depth 12
ownership: mode prove
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
ownership: abc pdr
prove: abc pdr

[script]
ownership: read_slang -D SYNTHESIS -D FORMAL -D OWNERSHIP_ONLY -I. jh_pkg.sv jh_isched_pkg.sv jh_isched_loop.sv jh_isched_check.sv jh_isched.sv jh_isched_formal.sv --top jh_isched_formal
bmc: read_slang -D SYNTHESIS -D FORMAL -I. jh_pkg.sv jh_isched_pkg.sv jh_isched_loop.sv jh_isched_check.sv jh_isched.sv jh_isched_formal.sv --top jh_isched_formal
prove: read_slang -D SYNTHESIS -D FORMAL -I. jh_pkg.sv jh_isched_pkg.sv jh_isched_loop.sv jh_isched_check.sv jh_isched.sv jh_isched_formal.sv --top jh_isched_formal
prep -top jh_isched_formal
async2sync
dffunmap

[files]
../../rtl/jh_pkg.sv
../../rtl/jh_isched_pkg.sv
../../rtl/jh_isched_loop.sv
../../rtl/jh_isched_check.sv
../../rtl/jh_isched.sv
../../rtl/jh_assert.svh
jh_isched_formal.sv
