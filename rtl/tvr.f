rtl/tvr_pkg.sv
rtl/tvr_tune_sine_pkg.sv
rtl/tvr_reg_pkg.sv
rtl/tvr_regs_sel_pkg.sv
rtl/tvr_dpwm_pkg.sv
rtl/tvr_sync.sv
rtl/tvr_regs_read.sv
rtl/tvr_regs.sv
rtl/tvr_setpoint.sv
rtl/tvr_adc_fe.sv
rtl/tvr_comp.sv
rtl/tvr_tune_meas.sv
rtl/tvr_tune_engine.sv
rtl/tvr_tune_ctrl.sv
rtl/tvr_tune.sv
rtl/tvr_transient.sv
rtl/tvr_phase_mgr.sv
rtl/tvr_balance.sv
rtl/tvr_dpwm_timebase.sv
rtl/tvr_dpwm_ontime.sv
rtl/tvr_dpwm_pulse.sv
rtl/tvr_dpwm_terms.sv
rtl/tvr_dpwm_edge.sv
rtl/tvr_dpwm_phase.sv
rtl/tvr_dpwm.sv
rtl/tvr_protect.sv
rtl/tvr_telemetry.sv
rtl/tvr_dl_cal.sv
rtl/tvr_top.sv
