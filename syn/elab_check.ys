# Structural checks after elaboration
hierarchy -check -top jh_rdc
# The explicit proc steps leave out proc_prune, which takes many minutes on the
# flattened RS decoder and changes nothing that the checks below look at
proc_clean
proc_rmdead
proc_init
proc_arst
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
