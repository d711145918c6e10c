# Post-route timing and DRC summary

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report $::env(REPORTS_DIR)/pnr_timing.rpt
puts "pnr_timing: $::env(DESIGN_NAME) into $report"

# Use the extracted parasitics of the final report
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  puts "pnr_timing: no $spef, using global route estimates"
  estimate_parasitics -global_routing
}

# Read the router's final violation count from its metrics
set metrics_file $::env(LOG_DIR)/5_2_route.json
if {![file exists $metrics_file]} {
  error "pnr_timing: missing $metrics_file"
}
set metrics_channel [open $metrics_file r]
set metrics [read $metrics_channel]
close $metrics_channel
if {![regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $metrics -> drc_errors]} {
  error "pnr_timing: no DRC count in $metrics_file"
}

# Count nets the router left open
set block [ord::get_db_block]
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {[$net getSigType] ni {SIGNAL CLOCK} || $terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

# Count logic cells and macros, leaving out fillers and tap cells
set logic_cells 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] in {CORE BLOCK}} {
    incr logic_cells
  }
}

# Summarize DRC, routing and slack per corner
set out [open $report w]
puts $out "design $::env(DESIGN_NAME), clock period [get_property [get_clocks clk] period] ps"
set lines [list \
  [format "route drc violations %d" $drc_errors] \
  [format "route nets %d, open %d" $signal_nets $open_nets] \
  [format "cells %d, core utilization %s%%" $logic_cells $::env(CORE_UTILIZATION)]]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  lappend lines [format "corner %s worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
}
foreach line $lines {
  puts $out $line
  puts "pnr_timing: $line"
}
close $out

# Show the worst setup paths at the slow corner and hold paths at the fast one
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report
report_checks -path_delay min -corner BC -group_path_count 3 -endpoint_path_count 1 \
  -digits 1 >> $report

if {$open_nets > 0} {
  error "pnr_timing: $open_nets nets are not routed"
}
puts "pnr_timing: done"
