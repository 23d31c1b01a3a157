[tasks]
trail
dual
cover
trail3 deep
dual3 deep
cover3 deep

[options]
trail: mode bmc
dual: mode bmc
cover: mode cover
trail3: mode bmc
dual3: mode bmc
cover3: mode cover
~deep: depth 180
deep: depth 232

[engines]
trail: abc bmc3
dual: abc bmc3
cover: smtbmc yices
trail3: abc bmc3
dual3: abc bmc3
cover3: smtbmc yices

[script]
trail: read_slang -DTVR_BUILD_SMALL -G EDGE_MODE=0 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
dual: read_slang -DTVR_BUILD_SMALL -G EDGE_MODE=1 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
cover: read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
trail3: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_DEEP -G EDGE_MODE=0 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
dual3: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_DEEP -G EDGE_MODE=1 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
cover3: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_DEEP tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
prep -top tvr_formal_pulses

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_timebase.sv
rtl/tvr_dpwm_pulse.sv
rtl/tvr_dpwm_terms.sv
rtl/tvr_dpwm_edge.sv
dv/formal/tvr_formal_pulses.sv
