# Hold is repaired once more after the clock tree with 40 ps of margin, because registered
# unit outputs came out of routing up to 25 ps short of their hold budget at the fast corner
# after the flow's own repair. A small unit needs more hold buffers than the flow's cap of a
# fifth of its cells, so the cap is raised to half.
estimate_parasitics -placement
repair_timing -hold -hold_margin 40 -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
