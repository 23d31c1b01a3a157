# Every registered unit output needs hold delay against the output minimum of its budget,
# so a small unit reaches the flow's cap of hold buffers, a fifth of its cells, before its
# hold is met. The repairs of the clock-tree and global-route steps take the largest cap the
# tool allows, as many buffers as the unit has cells.
rename repair_timing flow_repair_timing
proc repair_timing {args} {
  flow_repair_timing {*}$args -max_buffer_percent 100
}
