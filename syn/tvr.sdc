# 425 MHz controller clock, picoseconds
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_ocp_flag*}]]

# Board-level budgets: inputs arrive late in the cycle, outputs are captured early
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# The comparator flags are asynchronous and enter through tvr_sync
set_input_delay -max 0 -clock clk [get_ports i_ocp_flag*]
set_input_delay -min 0 -clock clk [get_ports i_ocp_flag*]
set_false_path -from [get_ports i_ocp_flag*]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
