[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DTVR_BUILD_SMALL tvr_pkg.sv tvr_dpwm_pkg.sv tvr_dpwm_phase.sv tvr_protect.sv tvr_formal_fault.sv --top tvr_formal_fault
prep -top tvr_formal_fault

[files]
rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_phase.sv
rtl/tvr_protect.sv
dv/formal/tvr_formal_fault.sv
