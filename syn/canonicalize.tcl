# Process lowering for the flow's front end

# Lower the processes that read_slang --no-proc leaves, without proc_prune.
# proc_prune ran for more than 50 minutes on the flattened RS decoder, and
# the synth script's own proc pass finds nothing left to prune afterwards.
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
