rtl/tvr_pkg.sv
rtl/tvr_tune_engine.sv
dv/unit/tune_engine/tb_tune_engine.sv
