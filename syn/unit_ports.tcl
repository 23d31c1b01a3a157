# Port delays of a unit built as its own top, once it has a clock tree.
#
# The budgets time every port against an ideal clock, with each boundary moved later by the
# clock_insertion of the budgets for the unit's own tree. The trees of the units reach from
# 90 ps (small units) to over 300 ps (the DPWM), and the clock distribution of the block
# brings the tree of every unit to the same latency, so a port between two units is timed
# against the clock at the unit's own registers: the clock pin of the register with the
# median latency, less clock_insertion. A port on a net of a controller port keeps its
# budget against i_clk, and an asynchronous input keeps its false path.
proc unit_clock_reference {} {
  set latencies {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {![string match *INF* $arrival]} {
      lappend latencies [list $arrival $pin]
    }
  }
  if {[llength $latencies] == 0} {
    error "no clocked register pin in $::env(DESIGN_NAME)"
  }
  set latencies [lsort -real -index 0 $latencies]
  return [lindex $latencies [expr {[llength $latencies] / 2}] 1]
}

# Applies the budgets with the minimum delays lowered by hold_extra, the extra margin of the
# hold repair on port paths
proc unit_port_delays {reference hold_extra} {
  source $::env(PORT_BUDGETS)
  set design $::env(DESIGN_NAME)
  set shift $unit_clock_insertion
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {![dict exists $unit_input_min $design $name]} {
      continue
    }
    set max [dict get $unit_input_max $design $name]
    set min [expr {[dict get $unit_input_min $design $name] - $hold_extra}]
    if {[dict exists $unit_board_ports $design $name]} {
      set_input_delay -max $max -clock clk $port
      set_input_delay -min $min -clock clk $port
    } else {
      set_input_delay -max [expr {$max - $shift}] -clock clk -reference_pin $reference $port
      set_input_delay -min [expr {$min - $shift}] -clock clk -reference_pin $reference $port
    }
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set max [dict get $unit_output_max $design $name]
    set min [expr {[dict get $unit_output_min $design $name] - $hold_extra}]
    if {[dict exists $unit_board_ports $design $name]} {
      set_output_delay -max $max -clock clk $port
      set_output_delay -min $min -clock clk $port
    } else {
      set_output_delay -max [expr {$max + $shift}] -clock clk -reference_pin $reference $port
      set_output_delay -min [expr {$min + $shift}] -clock clk -reference_pin $reference $port
    }
  }
}
