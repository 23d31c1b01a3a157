[tasks]
timeout
timeout_one
timeout_cover
set
set_cover

[options]
timeout: mode prove
timeout_one: mode prove
timeout_cover: mode cover
timeout_cover: depth 24
set: mode prove
set_cover: mode cover
set_cover: depth 40

[engines]
timeout: abc pdr
timeout_one: abc pdr
timeout_cover: smtbmc yices
set: abc pdr
set_cover: smtbmc yices

[script]
timeout: read_slang -DTVR_BUILD_SMALL -G PROOF=0 -G TIMEOUT_SHIFT=2 -G TIMEOUT=3 tvr_pkg.sv tvr_tune_sine_pkg.sv tvr_tune_meas.sv tvr_tune_engine.sv tvr_tune_ctrl.sv tvr_tune.sv tvr_comp.sv tvr_formal_tune.sv --top tvr_formal_tune
timeout_one: read_slang -DTVR_BUILD_SMALL -G PROOF=0 -G TIMEOUT_SHIFT=2 -G TIMEOUT=1 tvr_pkg.sv tvr_tune_sine_pkg.sv tvr_tune_meas.sv tvr_tune_engine.sv tvr_tune_ctrl.sv tvr_tune.sv tvr_comp.sv tvr_formal_tune.sv --top tvr_formal_tune
timeout_cover: read_slang -DTVR_BUILD_SMALL -G PROOF=0 -G TIMEOUT_SHIFT=2 -G TIMEOUT=3 tvr_pkg.sv tvr_tune_sine_pkg.sv tvr_tune_meas.sv tvr_tune_engine.sv tvr_tune_ctrl.sv tvr_tune.sv tvr_comp.sv tvr_formal_tune.sv --top tvr_formal_tune
set: read_slang -DTVR_BUILD_SMALL -G PROOF=1 tvr_pkg.sv tvr_tune_sine_pkg.sv tvr_tune_meas.sv tvr_tune_engine.sv tvr_tune_ctrl.sv tvr_tune.sv tvr_comp.sv tvr_formal_tune.sv --top tvr_formal_tune
set_cover: read_slang -DTVR_BUILD_SMALL -G PROOF=1 tvr_pkg.sv tvr_tune_sine_pkg.sv tvr_tune_meas.sv tvr_tune_engine.sv tvr_tune_ctrl.sv tvr_tune.sv tvr_comp.sv tvr_formal_tune.sv --top tvr_formal_tune
prep -top tvr_formal_tune

[files]
rtl/tvr_pkg.sv
rtl/tvr_tune_sine_pkg.sv
rtl/tvr_tune_meas.sv
rtl/tvr_tune_engine.sv
rtl/tvr_tune_ctrl.sv
rtl/tvr_tune.sv
rtl/tvr_comp.sv
dv/formal/tvr_formal_tune.sv
