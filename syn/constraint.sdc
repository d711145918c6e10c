# Jinghu-RDC timing constraints (ASAP7, picoseconds)

set clk_period 3125
set clk_port_name clk_i
set rst_port_name rst_ni

# Neighbouring logic launches and captures on the same clock through its own
# registers, so 30% of the cycle is left outside the block for clock-to-Q,
# wiring and setup on either side.
set io_max_delay [expr {0.30 * $clk_period}]

# The fastest neighbouring flop gives about 40 ps of clock-to-Q and wire at the
# fast corner, which is what hold fixing must cover on inputs.
set input_min_delay 40

# Outputs must stay stable for the 20 ps hold time of a receiving flop with no
# logic in front of it.
set output_min_delay -20

# Clock
create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# Setup uncertainty covers 2% of the period for the cycle-to-cycle jitter of the
# sample clock, which the divider passes through unchanged. Hold uncertainty
# covers skew between this tree and the neighbour's, which the flow cannot see.
set_clock_uncertainty -setup 62 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays
set data_inputs [all_inputs -no_clocks]

# Ports see a neighbour's weakest placed buffer (BUFx2, about 0.5 fF an input)
# and drive a wire plus a few such inputs, taken as 4 fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# The parameter sets leave the register unit straight from its active-set
# flops and reach every unit with no logic between. A unit's psets_i is given
# 15% of the cycle outside, for the register unit's clock tree, clock-to-Q and
# the wire across the block, and the register unit's psets_o leaves the other
# 85% to the unit that takes them.
set pset_share 0.15
set pset_inputs {}
foreach port $data_inputs {
  if {[string match {psets_i\[*} [get_name $port]]} {
    lappend pset_inputs $port
  }
}
if {[llength $pset_inputs] > 0} {
  set_input_delay -max [expr {$pset_share * $clk_period}] -clock clk $pset_inputs
}
set pset_outputs {}
foreach port [all_outputs] {
  if {[string match {psets_o\[*} [get_name $port]]} {
    lappend pset_outputs $port
  }
}
if {[llength $pset_outputs] > 0} {
  set_output_delay -max [expr {(1.0 - $pset_share) * $clk_period}] -clock clk $pset_outputs
}

# The decoder slice is driven by the core's pipeline flops and its outputs leave
# from the check-node flops. Give its inputs 10% outside, for clock-to-Q and the
# wire across the decoder, and its outputs 70%, for the layer update and record
# write that follow in the core. The flush input comes from outside the core and
# the reset through its synchronizer, so both keep the common budget.
if {[current_design] eq "jh_ldpc_slice"} {
  set pipeline_inputs {}
  foreach port $data_inputs {
    if {[get_name $port] ni [list flush_i $rst_port_name]} {
      lappend pipeline_inputs $port
    }
  }
  set_input_delay -max [expr {0.10 * $clk_period}] -clock clk $pipeline_inputs
  set_output_delay -max [expr {0.70 * $clk_period}] -clock clk [all_outputs]
}

# A leaf is driven by flops of its unit that sit behind a clock tree like its
# own, so their earliest arrival includes that tree's insertion delay. Count
# 160 ps of it, four buffer levels, on top of the common minimum, because the
# leaves register their inputs a few gates inside and hold repair otherwise
# runs out of buffers.
set leaf_clock_insertion 160
if {[current_design] in {jh_ldpc_slice jh_vit_engine}} {
  set_input_delay -min [expr {$input_min_delay + $leaf_clock_insertion}] -clock clk $data_inputs
}

# The top-level reset pin is asserted asynchronously and released only through
# the reset synchronizer, so it has no timing relation to the clock. Inside a
# unit the same pin is a synchronized net and stays timed.
if {[current_design] eq "jh_rdc"} {
  set_false_path -from [get_ports $rst_port_name]
}
