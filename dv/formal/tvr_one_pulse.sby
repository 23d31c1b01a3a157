[tasks]
trail
dual
cover

[options]
trail: mode bmc
dual: mode bmc
cover: mode cover
depth 180

[engines]
trail: abc bmc3
dual: abc bmc3
cover: smtbmc yices

[script]
trail: read_slang -DTVR_BUILD_SMALL -G EDGE_MODE=0 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
dual: read_slang -DTVR_BUILD_SMALL -G EDGE_MODE=1 tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
cover: read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_terms.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
prep -top tvr_formal_pulses

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_timebase.sv
rtl/tvr_dpwm_pulse.sv
rtl/tvr_dpwm_terms.sv
rtl/tvr_dpwm_edge.sv
dv/formal/tvr_formal_pulses.sv
