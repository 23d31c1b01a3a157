rtl/tvr_pkg.sv
rtl/tvr_comp.sv
dv/unit/comp/tb_comp.sv
