// Multiphase voltage-regulator controller top level.
module tvr_top
  import tvr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // DVFS request
    input  logic i_dvfs_valid,
    input  vid_t i_dvfs_code,
    output logic o_dvfs_ack,

    // Reference DAC
    output vid_t o_ref_code,

    // Error ADC
    output logic o_eadc_strobe,
    input  logic i_eadc_valid,
    input  err_t i_eadc_data,

    // Current ADCs
    output ph_mask_t                              o_iadc_strobe,
    input  ph_mask_t                              i_iadc_valid,
    input  logic     [NUM_PHASES-1:0][IADC_W-1:0] i_iadc_data,

    // Temperature sensors
    input ph_mask_t                              i_temp_valid,
    input logic     [NUM_PHASES-1:0][TEMP_W-1:0] i_temp_code,

    // Overcurrent comparators, asynchronous
    input ph_mask_t i_ocp_flag,

    // Gate drive
    output ph_mask_t                             o_hs_en,
    output ph_mask_t                             o_ls_en,
    output logic     [NUM_PHASES-1:0][TAP_W-1:0] o_hs_tap,
    output logic     [NUM_PHASES-1:0][TAP_W-1:0] o_ls_tap,

    // Delay-line measurement
    output ph_mask_t                               o_dl_meas_req,
    input  ph_mask_t                               i_dl_meas_valid,
    input  logic     [NUM_PHASES-1:0][SCALE_W-1:0] i_dl_meas_count,

    // Status
    output logic o_fault,
    output logic o_pgood
);

  // CONFIGURATION
  pwm_cfg_t                                   pwm_cfg;
  // The phase manager reads only the shadow count and period, and HOLD acts inside the
  // register block.
  /* verilator lint_off UNUSEDSIGNAL */
  pwm_cfg_t                                   pwm_shadow;
  ctrl_t                                      ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  sp_cfg_t                                    sp_cfg;
  comp_cfg_t                                  comp_cfg;
  coef_bank_t                                 coef_bank0;
  coef_bank_t                                 coef_bank1;
  fe_cfg_t                                    fe_cfg;
  logic         [NUM_PHASES-1:0][ IADC_W-1:0] ioffset;
  logic         [NUM_PHASES-1:0][IGAIN_W-1:0] igain;
  prot_cfg_t                                  prot_cfg;
  tr_cfg_t                                    tr_cfg;
  auto_cfg_t                                  auto_cfg;
  tel_cfg_t                                   tel_cfg;
  cal_cfg_t                                   cal_cfg;
  duty_t                                      duty_ol;
  logic                                       commit;
  logic                                       table_recalc;
  logic                                       vid_wr;
  vid_t                                       vid_wdata;
  logic                                       fault_clr_latch;
  logic                                       fault_clr_log;
  tune_cfg_t                                  tune_cfg;
  logic                                       tune_start;
  logic                                       tune_abort;
  logic                                       coef_sel_wr;
  logic                                       coef_sel_due;

  // SETPOINT
  vid_t                                       ref_code;
  vid_t                                       vid_target;
  vid_t                                       ramp_code;
  rail_state_e                                rail_state;
  logic                                       rail_run;
  logic                                       pre_bias;
  logic                                       soft_diode_emu;
  logic                                       comp_clear;
  duty_t                                      comp_preload;
  duty_t                                      ff_gain;
  logic                                       ramping;
  logic                                       ramp_done_evt;
  logic                                       dvfs_conflict_evt;

  // FRONT END
  logic                                       err_valid;
  err_t                                       err_data;
  ph_mask_t                                   iph_valid;
  logic         [NUM_PHASES-1:0][  CUR_W-1:0] iph;
  logic         [NUM_PHASES-1:0][  CUR_W-1:0] iph_filt;
  itot_t                                      itotal;
  ph_mask_t                                   isat_evt;

  // COMPENSATOR AND TRANSIENT
  logic                                       duty_valid;
  duty_t                                      duty;
  duty_t                                      duty_u;
  logic                                       duty_clamp;
  coef_set_e                                  comp_set;
  logic                                       tuned_taken;
  logic                                       sample_drop_evt;
  ph_mask_t                                   overlap_mask;
  logic                                       blank;
  logic                                       brake;
  logic                                       comp_hold;
  logic                                       step_up_evt;
  logic                                       transient_evt;

  // COMPENSATOR TUNING
  tune_inj_t                                  tune_inj;
  coef_bank_t                                 tuned;
  logic                                       tuned_new;
  logic                                       tuned_sel;
  logic         [           1:0]              bank_lock;
  tune_status_t                               tune_status;
  logic                                       tune_done_evt;
  logic                                       tune_abort_evt;

  // PHASE MANAGER AND BALANCER
  logic                                       table_busy;
  ph_cnt_t                                    active_cnt;
  ph_mask_t                                   active_mask;
  logic         [NUM_PHASES-1:0][ SPAN_W-1:0] offset;
  recip_t                                     active_recip;
  logic                                       ph_change_evt;
  logic         [NUM_PHASES-1:0][ TRIM_W-1:0] trim;

  // DPWM
  logic                                       commit_point;
  logic                                       period_tick;
  ph_mask_t                                   phase_start;
  ph_mask_t                                   isample_req;
  ph_mask_t                                   edge_evt;
  ph_mask_t                                   ocp_trunc_evt;

  // PROTECTION
  ph_mask_t                                   ocp_sync;
  logic                                       fault;
  logic                                       fault_evt;
  fault_log_t                                 fault_log;
  logic         [           7:0]              retry_cnt;
  logic                                       fault_locked;
  logic                                       pgood;

  // TELEMETRY AND CALIBRATION
  tel_res_t                                   tel_res;
  logic                                       telem_done_evt;
  logic         [NUM_PHASES-1:0][SCALE_W-1:0] scale;
  ph_mask_t                                   scale_valid;
  ph_mask_t                                   cal_err_evt;
  logic                                       cal_ready;

  // REGISTER BLOCK
  tvr_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_pready           (o_pready),
      .o_prdata           (o_prdata),
      .o_pslverr          (o_pslverr),
      .o_irq              (o_irq),
      .o_pwm_cfg          (pwm_cfg),
      .o_pwm_shadow       (pwm_shadow),
      .o_commit           (commit),
      .o_table_recalc     (table_recalc),
      .o_ctrl             (ctrl),
      .o_sp_cfg           (sp_cfg),
      .o_comp_cfg         (comp_cfg),
      .o_coef_bank0       (coef_bank0),
      .o_coef_bank1       (coef_bank1),
      .o_fe_cfg           (fe_cfg),
      .o_ioffset          (ioffset),
      .o_igain            (igain),
      .o_prot_cfg         (prot_cfg),
      .o_tr_cfg           (tr_cfg),
      .o_auto_cfg         (auto_cfg),
      .o_tel_cfg          (tel_cfg),
      .o_cal_cfg          (cal_cfg),
      .o_duty_ol          (duty_ol),
      .o_ff_gain          (ff_gain),
      .o_vid_wr           (vid_wr),
      .o_vid_wdata        (vid_wdata),
      .o_fault_clr_latch  (fault_clr_latch),
      .o_fault_clr_log    (fault_clr_log),
      .o_tune_cfg         (tune_cfg),
      .o_tune_start       (tune_start),
      .o_tune_abort       (tune_abort),
      .o_coef_sel_wr      (coef_sel_wr),
      .o_coef_sel_due     (coef_sel_due),
      .i_commit_point     (commit_point),
      .i_table_busy       (table_busy),
      .i_rail_state       (rail_state),
      .i_fault            (fault),
      .i_pgood            (pgood),
      .i_cal_ready        (cal_ready),
      .i_ramping          (ramping),
      .i_comp_set         (comp_set),
      .i_comp_duty        (duty),
      .i_vid_target       (vid_target),
      .i_ramp_code        (ramp_code),
      .i_ref_code         (ref_code),
      .i_active_cnt       (active_cnt),
      .i_iph_filt         (iph_filt),
      .i_itotal           (itotal),
      .i_fault_log        (fault_log),
      .i_retry_cnt        (retry_cnt),
      .i_fault_locked     (fault_locked),
      .i_tel_res          (tel_res),
      .i_scale            (scale),
      .i_scale_valid      (scale_valid),
      .i_tune_status      (tune_status),
      .i_bank_lock        (bank_lock),
      .i_ramp_done_evt    (ramp_done_evt),
      .i_fault_evt        (fault_evt),
      .i_dvfs_conflict_evt(dvfs_conflict_evt),
      .i_sample_drop_evt  (sample_drop_evt),
      .i_cal_err_evt      (cal_err_evt),
      .i_isat_evt         (isat_evt),
      .i_telem_done_evt   (telem_done_evt),
      .i_ph_change_evt    (ph_change_evt),
      .i_transient_evt    (transient_evt),
      .i_tune_done_evt    (tune_done_evt),
      .i_tune_abort_evt   (tune_abort_evt)
  );

  // SETPOINT SEQUENCER
  tvr_setpoint u_setpoint (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_en               (ctrl.en),
      .i_cfg              (sp_cfg),
      .i_loadline         (pwm_cfg.loadline),
      .i_vid_wr           (vid_wr),
      .i_vid_wdata        (vid_wdata),
      .i_dvfs_valid       (i_dvfs_valid),
      .i_dvfs_code        (i_dvfs_code),
      .o_dvfs_ack         (o_dvfs_ack),
      .i_err_valid        (err_valid),
      .i_err              (err_data),
      .i_itotal           (itotal),
      .i_fault            (fault),
      .i_cal_ready        (cal_ready),
      .i_ff_gain          (ff_gain),
      .o_ref_code         (ref_code),
      .o_vid_target       (vid_target),
      .o_ramp_code        (ramp_code),
      .o_rail_state       (rail_state),
      .o_run              (rail_run),
      .o_pre_bias         (pre_bias),
      .o_diode_emu        (soft_diode_emu),
      .o_comp_clear       (comp_clear),
      .o_comp_preload     (comp_preload),
      .o_ramping          (ramping),
      .o_ramp_done_evt    (ramp_done_evt),
      .o_dvfs_conflict_evt(dvfs_conflict_evt)
  );

  assign o_ref_code = ref_code;

  // ADC FRONT END
  tvr_adc_fe u_adc_fe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (ctrl.en),
      .i_cfg        (fe_cfg),
      .i_ioffset    (ioffset),
      .i_igain      (igain),
      .i_phase_start(phase_start),
      .i_isample_req(isample_req),
      .i_edge_evt   (edge_evt),
      .o_eadc_strobe(o_eadc_strobe),
      .i_eadc_valid (i_eadc_valid),
      .i_eadc_data  (i_eadc_data),
      .o_iadc_strobe(o_iadc_strobe),
      .i_iadc_valid (i_iadc_valid),
      .i_iadc_data  (i_iadc_data),
      .o_err_valid  (err_valid),
      .o_err        (err_data),
      .o_iph_valid  (iph_valid),
      .o_iph        (iph),
      .o_iph_filt   (iph_filt),
      .o_itotal     (itotal),
      .o_isat_evt   (isat_evt)
  );

  // VOLTAGE COMPENSATOR
  tvr_comp u_comp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (comp_cfg),
      .i_bank0       (coef_bank0),
      .i_bank1       (coef_bank1),
      .i_tuned       (tuned),
      .i_tuned_new   (tuned_new),
      .i_tuned_sel   (tuned_sel),
      .i_coef_sel_due(coef_sel_due),
      .i_inj         (tune_inj),
      .i_err_valid   (err_valid),
      .i_err         (err_data),
      .i_hold        (comp_hold),
      .i_clear       (comp_clear),
      .i_preload     (comp_preload),
      .o_duty_valid  (duty_valid),
      .o_duty        (duty),
      .o_duty_u      (duty_u),
      .o_duty_clamp  (duty_clamp),
      .o_set_active  (comp_set),
      .o_tuned_taken (tuned_taken),
      .o_drop_evt    (sample_drop_evt)
  );

  // COMPENSATOR TUNING
  tvr_tune u_tune (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (tune_cfg),
      .i_start      (tune_start),
      .i_abort      (tune_abort),
      .i_coef_sel_wr(coef_sel_wr),
      .i_coef_sel   (comp_cfg.coef_sel),
      .i_bank0      (coef_bank0),
      .i_bank1      (coef_bank1),
      .i_en         (ctrl.en),
      .i_open_loop  (ctrl.open_loop),
      .i_rail_state (rail_state),
      .i_ramping    (ramping),
      .i_vid_target (vid_target),
      .i_ramp_code  (ramp_code),
      .i_fault      (fault),
      .i_tr_active  (comp_hold),
      .i_active_cnt (active_cnt),
      .i_period     (pwm_cfg.period),
      .i_duty_valid (duty_valid),
      .i_duty       (duty),
      .i_duty_u     (duty_u),
      .i_duty_clamp (duty_clamp),
      .i_set_active (comp_set),
      .i_tuned_taken(tuned_taken),
      .o_inj        (tune_inj),
      .o_tuned      (tuned),
      .o_tuned_new  (tuned_new),
      .o_tuned_sel  (tuned_sel),
      .o_bank_lock  (bank_lock),
      .o_status     (tune_status),
      .o_done_evt   (tune_done_evt),
      .o_abort_evt  (tune_abort_evt)
  );

  // TRANSIENT RESPONDER
  tvr_transient u_transient (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (ctrl.tr_en),
      .i_cfg         (tr_cfg),
      .i_rail_state  (rail_state),
      .i_pre_bias    (pre_bias),
      .i_ramping     (ramping),
      .i_fault       (fault),
      .i_auto        (ctrl.auto_ph),
      .i_active_cnt  (active_cnt),
      .i_err_valid   (err_valid),
      .i_err         (err_data),
      .o_overlap_mask(overlap_mask),
      .o_blank       (blank),
      .o_brake       (brake),
      .o_comp_hold   (comp_hold),
      .o_step_up_evt (step_up_evt),
      .o_event_evt   (transient_evt)
  );

  // PHASE MANAGER
  tvr_phase_mgr u_phase_mgr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_cnt   (pwm_shadow.phase_cnt),
      .i_shadow_period(pwm_shadow.period),
      .i_recalc       (table_recalc),
      .i_commit       (commit),
      .i_auto         (ctrl.auto_ph),
      .i_auto_cfg     (auto_cfg),
      .i_itotal       (itotal),
      .i_period_tick  (period_tick),
      .i_step_up      (step_up_evt),
      .i_soft_start   (rail_state == RAIL_SOFT),
      .o_table_busy   (table_busy),
      .o_active_cnt   (active_cnt),
      .o_active_mask  (active_mask),
      .o_offset       (offset),
      .o_recip        (active_recip),
      .o_ph_change_evt(ph_change_evt)
  );

  // CURRENT BALANCER
  tvr_balance u_balance (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (ctrl.bal_en),
      .i_kp         (pwm_cfg.bal_kp),
      .i_ki         (pwm_cfg.bal_ki),
      .i_trim_max   (pwm_cfg.bal_trim_max),
      .i_active_cnt (active_cnt),
      .i_recip      (active_recip),
      .i_iph_filt   (iph_filt),
      .i_period_tick(period_tick),
      .i_commit     (commit),
      .o_trim       (trim)
  );

  // MULTIPHASE DPWM
  tvr_dpwm u_dpwm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (pwm_cfg),
      .i_commit       (commit),
      .i_active       (active_mask),
      .i_offset       (offset),
      .i_trim         (trim),
      .i_duty_valid   (duty_valid),
      .i_duty         (duty),
      .i_open_loop    (ctrl.open_loop),
      .i_duty_ol      (duty_ol),
      .i_run          (rail_run),
      .i_pre_bias     (soft_diode_emu),
      .i_fault        (fault),
      .i_ocp          (ocp_sync),
      .i_blank        (blank),
      .i_brake        (brake),
      .i_overlap_mask (overlap_mask),
      .i_iph_valid    (iph_valid),
      .i_iph          (iph),
      .i_scale        (scale),
      .o_hs_en        (o_hs_en),
      .o_ls_en        (o_ls_en),
      .o_hs_tap       (o_hs_tap),
      .o_ls_tap       (o_ls_tap),
      .o_commit_point (commit_point),
      .o_period_tick  (period_tick),
      .o_phase_start  (phase_start),
      .o_isample_req  (isample_req),
      .o_edge_evt     (edge_evt),
      .o_ocp_trunc_evt(ocp_trunc_evt)
  );

  // PROTECTION
  tvr_sync #(
      .WIDTH(NUM_PHASES)
  ) u_ocp_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_ocp_flag),
      .o_q    (ocp_sync)
  );

  tvr_protect u_protect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (ctrl.en),
      .i_hiccup_en    (ctrl.hiccup_en),
      .i_cfg          (prot_cfg),
      .i_rail_state   (rail_state),
      .i_pre_bias     (pre_bias),
      .i_err_valid    (err_valid),
      .i_err          (err_data),
      .i_temp_valid   (i_temp_valid),
      .i_temp_code    (i_temp_code),
      .i_ocp_sync     (ocp_sync),
      .i_phase_start  (phase_start),
      .i_ocp_trunc_evt(ocp_trunc_evt),
      .i_itotal       (itotal),
      .i_clr_latch    (fault_clr_latch),
      .i_clr_log      (fault_clr_log),
      .o_fault        (fault),
      .o_fault_evt    (fault_evt),
      .o_fault_log    (fault_log),
      .o_retry_cnt    (retry_cnt),
      .o_locked       (fault_locked),
      .o_pgood        (pgood)
  );

  assign o_fault = fault;
  assign o_pgood = pgood;

  // TELEMETRY
  tvr_telemetry u_telemetry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (tel_cfg),
      .i_period_tick(period_tick),
      .i_period     (pwm_cfg.period),
      .i_iph_filt   (iph_filt),
      .i_itotal     (itotal),
      .i_err_valid  (err_valid),
      .i_err        (err_data),
      .i_ref_code   (ref_code),
      .o_res        (tel_res),
      .o_done_evt   (telem_done_evt)
  );

  // DELAY-LINE CALIBRATION
  tvr_dl_cal u_dl_cal (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (ctrl.cal_en),
      .i_cfg        (cal_cfg),
      .o_meas_req   (o_dl_meas_req),
      .i_meas_valid (i_dl_meas_valid),
      .i_meas_count (i_dl_meas_count),
      .o_scale      (scale),
      .o_scale_valid(scale_valid),
      .o_err_evt    (cal_err_evt),
      .o_all_ready  (cal_ready)
  );

endmodule
