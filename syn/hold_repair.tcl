# Every registered unit output needs hold delay against the output minimum of its budget,
# so a small unit reaches the flow's cap of hold buffers, a fifth of its cells, before its
# hold is met. The repairs of the clock-tree and global-route steps take the largest cap the
# tool allows, as many buffers as the unit has cells.
#
# Port paths came out of routing up to 25 ps short of their hold budget at the fast corner
# after a repair with 5 ps of margin, while paths inside a unit held. A margin that large on
# every flop of the DPWM asked for a hold buffer on a third of its cells and congested the
# router, so only the port paths are repaired with PORT_HOLD_MARGIN more. Their minimum
# delays are lowered by that much for the hold repair and then set back to the budget.
if {[info commands flow_repair_timing] eq {}} {
  rename repair_timing flow_repair_timing
}

proc set_port_min_delays {extra} {
  source $::env(PORT_BUDGETS)
  set design $::env(DESIGN_NAME)
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {[dict exists $unit_input_min $design $name]} {
      set_input_delay -min [expr {[dict get $unit_input_min $design $name] - $extra}] \
        -clock clk $port
    }
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set_output_delay -min [expr {[dict get $unit_output_min $design $name] - $extra}] \
      -clock clk $port
  }
}

proc repair_timing {args} {
  flow_repair_timing {*}$args -max_buffer_percent 100
  if {[info exists ::env(PORT_BUDGETS)] && $::env(PORT_HOLD_MARGIN) > 0} {
    set_port_min_delays $::env(PORT_HOLD_MARGIN)
    flow_repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
    set_port_min_delays 0
  }
}
