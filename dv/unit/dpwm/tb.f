rtl/tvr_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_dpwm_timebase.sv
rtl/tvr_dpwm_ontime.sv
rtl/tvr_dpwm_pulse.sv
rtl/tvr_dpwm_terms.sv
rtl/tvr_dpwm_edge.sv
rtl/tvr_dpwm_phase.sv
rtl/tvr_dpwm.sv
dv/unit/dpwm/tb_dpwm.sv
-CFLAGS -DVL_USER_FINISH
-CFLAGS -DVL_USER_STOP
dv/tb/tvr_tb_exit.cpp
