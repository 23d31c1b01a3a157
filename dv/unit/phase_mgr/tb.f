rtl/tvr_pkg.sv
rtl/tvr_phase_mgr.sv
dv/unit/phase_mgr/tb_phase_mgr.sv
-CFLAGS -DVL_USER_FINISH
-CFLAGS -DVL_USER_STOP
dv/tb/tvr_tb_exit.cpp
