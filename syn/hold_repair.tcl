# Every registered unit output needs hold delay against the output minimum of its budget,
# so a small unit reaches the flow's cap of hold buffers, a fifth of its cells, before its
# hold is met. The repairs of the clock-tree and global-route steps take the largest cap the
# tool allows, as many buffers as the unit has cells.
#
# Port paths came out of routing up to 25 ps short of their hold budget at the fast corner
# after a repair with 5 ps of margin, while paths inside a unit held. A margin that large on
# every register would buffer most of the DPWM's flops, so only the port paths are repaired
# with PORT_HOLD_MARGIN more, their minimum delays lowered by that much for one more hold
# repair and then set back.
source [file join [file dirname [file normalize [info script]]] unit_ports.tcl]

if {[info commands flow_repair_timing] eq {}} {
  rename repair_timing flow_repair_timing
}

proc repair_timing {args} {
  set reference [unit_clock_reference]
  puts "port delays against the clock at [get_full_name $reference]"
  unit_port_delays $reference 0
  flow_repair_timing {*}$args -max_buffer_percent 100
  if {$::env(PORT_HOLD_MARGIN) > 0} {
    unit_port_delays $reference $::env(PORT_HOLD_MARGIN)
    flow_repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
    unit_port_delays $reference 0
  }
}
