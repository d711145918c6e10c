`verilator_config
// The package holds constants for every unit, and each unit uses only its own
lint_off -rule UNUSEDPARAM -file "*/jh_pkg.sv"
// The front end and the timing loop take only their own fields of the parameter set
lint_off -rule UNUSEDSIGNAL -file "*/jh_fe.sv" -match "*'pset_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/jh_tr.sv" -match "*'pset_i'*"
// The timing loop takes only the split fields of the sector
lint_off -rule UNUSEDSIGNAL -file "*/jh_tr.sv" -match "*'rd_sector_i'*"
// APB4 protection is ignored
lint_off -rule UNUSEDSIGNAL -file "*/jh_regs.sv" -match "*'pprot_i'*"
// Events and counters take only the code, flags and counts of a record or write result
lint_off -rule UNUSEDSIGNAL -file "*/jh_regs.sv" -match "*'status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/jh_regs.sv" -match "*'fmt_status_i'*"
// Each unit takes only its own fields of the control word
lint_off -rule UNUSEDSIGNAL -file "*/jh_recov.sv" -match "*ctrl_i*"
// The reset synchronizer output is itself a flop with an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/jh_sync.sv"
// The fault-injection hook takes plain integer arguments
lint_off -rule UNUSEDSIGNAL -file "*/jh_ram_sp.sv" -match "*flip_bit*"
// Assertions disable on the same asynchronous reset that clears the flops
lint_off -rule SYNCASYNCNET
