# Structural checks after elaboration
hierarchy -check -top jh_rdc

# Lower the processes of every module once
# The explicit proc steps leave out proc_prune, which takes minutes on the RS decoder and
# changes nothing that the checks below look at
proc_clean
proc_rmdead
proc_init
proc_arst
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean

# Merge identical cells before the checks
# A variable index inside a loop lowers to one full-width select for each iteration, which check
# would otherwise walk bit by bit. Merged cells read the same
# inputs and drive the same loads, so drivers and loops are unchanged.
opt_merge
opt_clean

# Check each module on its own
# Module cells keep their port directions, so a net that two instances drive, or an instance
# input that nothing drives, is found in the parent.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

# Cut every flop and memory write, so only combinational logic is left
delete t:$*dff* t:$*dlatch* t:$sr t:$ff t:$anyinit t:$mem_v2 t:$memwr* t:$meminit* t:$memrd* r:CLK_ENABLE=1 %i

# Keep only the logic that reaches an output
# Cone selections cost minutes on the whole design, and the logic fed by cut flops that
# opt_clean leaves is small, so it stays in the remainder.
opt_clean

# Find loops that cross instance boundaries in the flattened remainder
# The cut flop outputs are left undriven, so tie them to free values before the check.
hierarchy -top jh_rdc
flatten
setundef -undriven -anyseq
check -assert
