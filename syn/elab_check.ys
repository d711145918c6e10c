# Structural checks after elaboration
hierarchy -check -top jh_rdc
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
