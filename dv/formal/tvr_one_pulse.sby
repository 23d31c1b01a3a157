[tasks]
bmc
prove
fixed_bmc
cover

[options]
bmc: mode bmc
bmc: depth 720
fixed_bmc: mode bmc
fixed_bmc: depth 720
prove: mode prove
cover: mode cover
cover: depth 720

[engines]
bmc: abc bmc3
fixed_bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
~fixed_bmc: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_MIN_PERIOD tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
fixed_bmc: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_MIN_PERIOD -DTVR_FORMAL_FIXED_PULSE tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_timebase.sv tvr_dpwm_pulse.sv tvr_dpwm_edge.sv tvr_formal_pulses.sv --top tvr_formal_pulses
prep -top tvr_formal_pulses

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_timebase.sv
rtl/tvr_dpwm_pulse.sv
rtl/tvr_dpwm_edge.sv
dv/formal/tvr_formal_pulses.sv
