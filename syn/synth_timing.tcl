# Post-synthesis timing and cell report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt
puts "synth_timing: $::env(DESIGN_NAME) into $report"

# Skip recovery and removal checks, because the reset nets are not buffered
# before placement and would hide the data paths.
set sta_recovery_removal_checks_enabled 0

# Summarize slack per corner
set out [open $report w]
puts $out "design $::env(DESIGN_NAME), clock period [get_property [get_clocks clk] period] ps"
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  set line [format "corner %s worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
  puts $out $line
  puts "synth_timing: $line"
}
close $out

# List cells and macros
report_cell_usage -verbose -file $::env(REPORTS_DIR)/synth_cells.rpt
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set macro_out [open $report a]
puts $macro_out "\nmacros [llength $macros]"
foreach macro $macros {
  puts $macro_out "  [get_full_name $macro] [get_property $macro ref_name]"
}

# Sum the macros by shape, with the placement halo of the floorplan
set block [ord::get_db_block]
set microns [expr {double([$block getDbUnitsPerMicron])}]
set halo [lindex $::env(MACRO_PLACE_HALO) 0]
set shapes [dict create]
foreach macro $macros {
  dict incr shapes [get_property $macro ref_name]
}
set total_bits 0
set total_area 0.0
set total_halo_area 0.0
foreach shape [lsort [dict keys $shapes]] {
  set count [dict get $shapes $shape]
  regexp {_([0-9]+)x([0-9]+)$} $shape -> words width
  set master [[ord::get_db] findMaster $shape]
  set macro_width [expr {[$master getWidth] / $microns}]
  set macro_height [expr {[$master getHeight] / $microns}]
  set bits [expr {$count * $words * $width}]
  set area [expr {$count * $macro_width * $macro_height}]
  set halo_area [expr {$count * ($macro_width + 2 * $halo) * ($macro_height + 2 * $halo)}]
  puts $macro_out [format "shape %s count %d bits %d area %.0f um2 with halo %.0f um2" \
    $shape $count $bits $area $halo_area]
  incr total_bits $bits
  set total_area [expr {$total_area + $area}]
  set total_halo_area [expr {$total_halo_area + $halo_area}]
}
set line [format "macro total %d macros, %d bits, area %.0f um2, with halo %.0f um2" \
  [llength $macros] $total_bits $total_area $total_halo_area]
puts $macro_out $line
close $macro_out
puts "synth_timing: $line"

# Show the worst setup paths at the slow corner
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report

# Show the worst register-to-register paths, which port budgets do not cover
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report

# Show the worst hold paths at the fast corner
report_checks -path_delay min -corner BC -group_path_count 3 -endpoint_path_count 1 \
  -digits 1 >> $report

puts "synth_timing: done"
