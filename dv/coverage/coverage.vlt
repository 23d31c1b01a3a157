`verilator_config

// Only the RTL is measured, and the testbench runs faster without counters.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
