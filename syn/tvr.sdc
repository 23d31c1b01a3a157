# 425 MHz controller clock, picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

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

# Board-level budgets: inputs arrive late in the cycle, outputs are captured early. A unit
# built alone gets the same budgets at its own ports. Several units pass a signal from an
# input port to an output port through logic, which keeps a fifth of the period.
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# The comparators switch at any time and are sampled only by the two-flop synchronizer,
# so their delays are placeholders and no path from them is timed.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
