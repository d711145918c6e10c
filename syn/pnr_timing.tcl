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

# Count logic cells and macros and their areas, leaving out fillers and tap cells
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -- [$master getType] {
    CORE {
      incr logic_cells
      set cell_area [expr {$cell_area + $area}]
    }
    BLOCK {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
  }
}

# Measure die and core, and the share of the core that cells and macros fill
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
if {$core_area <= 0} {
  error "pnr_timing: empty core area"
}
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# Summarize DRC, routing and slack per corner
set out [open $report w]
puts $out "design $::env(DESIGN_NAME), clock period [get_property [get_clocks clk] period] ps"
set lines [list \
  [format "route drc violations %d" $drc_errors] \
  [format "route nets %d, open %d" $signal_nets $open_nets] \
  [format "cells %d, cell area %.1f um2, macros %d, macro area %.1f um2" \
    $logic_cells $cell_area $macros $macro_area] \
  [format "die %.1f um2, core %.1f um2, utilization %.1f%%" $die_area $core_area $utilization]]
set failures {}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  if {$setup < 0} {
    lappend failures [format "setup slack %.1f ps at corner %s" $setup $corner]
  }
  if {$hold < 0} {
    lappend failures [format "hold slack %.1f ps at corner %s" $hold $corner]
  }
  lappend lines [format "corner %s worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
  set power_file $::env(REPORTS_DIR)/pnr_power_$corner.rpt
  report_power -corner $corner > $power_file
  set power_channel [open $power_file r]
  set power_text [read $power_channel]
  close $power_channel
  if {![regexp -line {^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $power_text -> \
      internal switching leakage total]} {
    error "pnr_timing: no total in the power report of corner $corner"
  }
  lappend lines [format "power %s total %.3f mW, internal %.3f, switching %.3f, leakage %.3f" \
    $corner [expr {1e3 * $total}] [expr {1e3 * $internal}] [expr {1e3 * $switching}] \
    [expr {1e3 * $leakage}]]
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

# Fail on any open net, router DRC violation or negative slack
if {$open_nets > 0} {
  lappend failures "$open_nets nets are not routed"
}
if {$drc_errors > 0} {
  lappend failures "$drc_errors router DRC violations"
}
if {[llength $failures] > 0} {
  foreach failure $failures {
    puts "pnr_timing: failed, $failure"
  }
  error "pnr_timing: [llength $failures] sign-off checks failed"
}
puts "pnr_timing: done"
