[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. jh_pkg.sv jh_isched_pkg.sv jh_isched_loop.sv jh_isched_check.sv jh_isched_pool.sv jh_isched_held.sv jh_isched_arrive.sv jh_isched.sv jh_isched_formal.sv --top jh_isched_formal
prep -top jh_isched_formal
async2sync
dffunmap

[files]
../../rtl/jh_pkg.sv
../../rtl/jh_isched_pkg.sv
../../rtl/jh_isched_loop.sv
../../rtl/jh_isched_check.sv
../../rtl/jh_isched_pool.sv
../../rtl/jh_isched_held.sv
../../rtl/jh_isched_arrive.sv
../../rtl/jh_isched.sv
../../rtl/jh_assert.svh
jh_isched_formal.sv
