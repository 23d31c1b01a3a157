rtl/tvr_pkg.sv
rtl/tvr_tune_sine_pkg.sv
rtl/tvr_tune_meas.sv
dv/unit/tune_meas/tb_tune_meas.sv
