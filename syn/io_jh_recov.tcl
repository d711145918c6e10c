# Pin plan of jh_recov

# Place the four parameter sets in field order on the top and bottom edges, the
# four copies of each field bit side by side. Left to the pin placer, their 1,732
# pins crowd one corner of the die, and global routing overflows there.
# Take the width of one set from the netlist, since the set grows with its fields
set jh_psets 4
set jh_pset_pins [llength [get_ports -quiet {psets_i[*]}]]
if {$jh_pset_pins == 0 || $jh_pset_pins % $jh_psets != 0} {
  error "io_jh_recov: $jh_pset_pins psets_i pins do not make $jh_psets sets"
}
set jh_pset_bits [expr {$jh_pset_pins / $jh_psets}]
set jh_top_pins {}
set jh_bottom_pins {}
for {set field 0} {$field < $jh_pset_bits} {incr field} {
  for {set set_index 0} {$set_index < 4} {incr set_index} {
    set name "psets_i\[[expr {$set_index * $jh_pset_bits + $field}]\]"
    if {$field < $jh_pset_bits / 2} {
      lappend jh_top_pins $name
    } else {
      lappend jh_bottom_pins $name
    }
  }
}
set_io_pin_constraint -pin_names $jh_top_pins -region top:* -group -order
set_io_pin_constraint -pin_names $jh_bottom_pins -region bottom:* -group -order
