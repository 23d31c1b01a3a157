[tasks]
spec
free
cover
pins

[options]
spec: mode prove
free: mode prove
cover: mode cover
cover: depth 24
pins: mode bmc
pins: depth 30

[engines]
spec: abc --keep-going pdr
free: abc --keep-going pdr
cover: smtbmc yices
pins: smtbmc yices

[script]
spec: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_SCHEDULE tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
free: read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
cover: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_SCHEDULE tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
pins: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_SCHEDULE -DTVR_FORMAL_PINS tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
prep -top tvr_formal_phase

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_phase.sv
dv/formal/tvr_formal_phase.sv
