[tasks]
spec
free

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
spec: read_slang -DTVR_BUILD_SMALL -DTVR_FORMAL_SCHEDULE tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
free: read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_formal_phase.sv --top tvr_formal_phase
prep -top tvr_formal_phase

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_phase.sv
dv/formal/tvr_formal_phase.sv
