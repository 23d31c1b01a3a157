# Hold delay of the board inputs, placed once at each port before the design is resized.
#
# A board input is launched near the controller's clock pin and captured by registers at the
# block's clock latency, so every path from it needs about that much delay at the fast
# corner. The hold repair of the flow inserts its buffers at the nets nearest the failing
# registers: a reset or bus input that reaches thousands of registers through their
# next-state logic gets a chain at each of them, which fills a register unit's core, and a
# valid input gets chains at every level of its enable logic, which a slow-corner path then
# crosses several times. One chain at the port gives every path from it the delay once.
#
# The chain of a port is sized from the fast-corner hold slack of its worst path and is held
# within the slow-corner setup slack of its worst path, so a port is never padded into a
# setup failure. What the estimate misses is left to the hold repair of the later steps.

proc port_pad_slack {port min_max corner} {
  set ends [find_timing_paths -from $port -path_delay $min_max -corner $corner \
              -group_path_count 1]
  if {[llength $ends] == 0} {
    return {}
  }
  return [get_property [lindex $ends 0] slack]
}

proc port_pad_insert {port net_name location index} {
  set name [string map {[ _ ] _} [get_full_name $port]]
  insert_buffer -buffer_cell $::env(PORT_PAD_CELL) -net $net_name -location $location \
    -buffer_name port_pad_${name}_$index -net_name port_pad_${name}_${index}_n
}

proc port_pad {} {
  source $::env(PORT_BUDGETS)
  set design $::env(DESIGN_NAME)
  set hold_target $::env(PORT_PAD_HOLD_SLACK)
  set setup_floor $::env(PORT_PAD_SETUP_SLACK)
  set block [ord::get_db_block]
  set padded 0
  set buffers 0
  estimate_parasitics -placement
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {![dict exists $unit_board_ports $design $name]} {
      continue
    }
    set hold [port_pad_slack $port min BC]
    set setup [port_pad_slack $port max WC]
    if {$hold eq {} || $setup eq {} || $hold >= $hold_target} {
      continue
    }
    set bterm [$block findBTerm $name]
    set box [$bterm getBBox]
    set location [list [ord::dbu_to_microns [expr {([$box xMin] + [$box xMax]) / 2}]] \
                    [ord::dbu_to_microns [expr {([$box yMin] + [$box yMax]) / 2}]]]
    set net_name [[$bterm getNet] getName]
    # The first buffer gives the delay of a chain stage at both corners; the chain then grows
    # by that measure until the hold target is met or the setup slack is spent.
    set count 0
    while {$count < 200} {
      if {$count == 0} {
        set need 1
      } else {
        set hold_now [port_pad_slack $port min BC]
        set setup_now [port_pad_slack $port max WC]
        set hold_step [expr {($hold_now - $hold) / $count}]
        set setup_step [expr {($setup - $setup_now) / $count}]
        if {$hold_now >= $hold_target || $hold_step <= 0} {
          break
        }
        set need [expr {int(ceil(($hold_target - $hold_now) / $hold_step))}]
        if {$setup_step > 0} {
          set need [expr {min($need, int(floor(($setup_now - $setup_floor) / $setup_step)))}]
        }
        if {$need < 1} {
          break
        }
      }
      for {set index 0} {$index < $need} {incr index} {
        port_pad_insert $port $net_name $location $count
        incr count
      }
      estimate_parasitics -placement
    }
    incr padded
    incr buffers $count
    puts [format "port padding: %s %d buffers, hold %.1f to %.1f ps" $name $count $hold \
            [port_pad_slack $port min BC]]
  }
  estimate_parasitics -placement
  puts "port padding: $buffers buffers on $padded board inputs"
}

port_pad
