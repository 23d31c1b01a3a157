# 425 MHz controller clock, picoseconds
set clk_period 2353
set clock_uncertainty 50
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# The same constraints serve the whole controller and every unit built as its own top. The
# flow names the top in DESIGN_NAME, and the synthesis timing script links tvr_top.
set design tvr_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}

# Comparator flags, unsynchronized at the top and at the port of the synchronizer
set async_patterns [dict create tvr_top i_ocp_flag* tvr_sync i_d*]
set async_inputs {}
if {[dict exists $async_patterns $design]} {
  set async_inputs [get_ports [dict get $async_patterns $design]]
}
set data_inputs [delete_from_list [all_inputs] [concat [get_ports i_clk] $async_inputs]]

# Board-level budgets: inputs arrive late in the cycle, outputs are captured early
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# UNIT PORT BUDGETS
# A unit built as its own top takes the delays of its ports from the whole block, written by
# syn/unit_budgets.tcl.
if {$design ne "tvr_top"} {
  if {![info exists ::env(PORT_BUDGETS)] || ![file exists $::env(PORT_BUDGETS)]} {
    error "no port budgets for $design: set PORT_BUDGETS to the file of syn/unit_budgets.tcl"
  }
  source $::env(PORT_BUDGETS)
  foreach table {unit_input_max unit_input_min unit_output_max unit_output_min} {
    if {![dict exists [set $table] $design]} {
      error "no port budgets for $design in $::env(PORT_BUDGETS)"
    }
  }
  foreach port [concat $data_inputs $async_inputs] {
    if {![dict exists $unit_input_max $design [get_full_name $port]]} {
      error "no budget for input [get_full_name $port] of $design"
    }
  }
  foreach port [all_outputs] {
    if {![dict exists $unit_output_max $design [get_full_name $port]]} {
      error "no budget for output [get_full_name $port] of $design"
    }
  }
  foreach port $data_inputs {
    set name [get_full_name $port]
    set_input_delay -max [dict get $unit_input_max $design $name] -clock clk $port
    set_input_delay -min [dict get $unit_input_min $design $name] -clock clk $port
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set_output_delay -max [dict get $unit_output_max $design $name] -clock clk $port
    set_output_delay -min [dict get $unit_output_min $design $name] -clock clk $port
  }
}

# The comparators switch at any time and are sampled only by the two-flop synchronizer,
# so their delays are placeholders and no path from them is timed.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
