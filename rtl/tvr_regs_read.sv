// Read data multiplexer for the register file, decided in the APB setup phase.
module tvr_regs_read
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
  import tvr_regs_sel_pkg::*;
(
    input reg_hit_t i_hit,
    input index_t   i_index,

    // Register contents
    input ctrl_t                                    i_ctrl,
    input logic       [   NUM_IRQ-1:0]              i_irq_status,
    input logic       [   NUM_IRQ-1:0]              i_irq_enable,
    input sp_cfg_t                                  i_sp_cfg,
    input pwm_cfg_t                                 i_shadow,
    input period_t                                  i_active_period,
    input duty_t                                    i_duty_ol,
    input duty_t                                    i_ff_gain,
    input comp_cfg_t                                i_comp_cfg,
    input coef_bank_t [           1:0]              i_coef,
    input auto_cfg_t                                i_auto_cfg,
    input fe_cfg_t                                  i_fe_cfg,
    input ph_mask_t                                 i_isat,
    input logic       [NUM_PHASES-1:0][ IADC_W-1:0] i_ioffset,
    input logic       [NUM_PHASES-1:0][IGAIN_W-1:0] i_igain,
    input prot_cfg_t                                i_prot_cfg,
    input tr_cfg_t                                  i_tr_cfg,
    input tel_cfg_t                                 i_tel_cfg,
    input logic       [          15:0]              i_energy_hi,
    input cal_cfg_t                                 i_cal_cfg,
    input ph_mask_t                                 i_cal_err,
    input tune_cfg_t                                i_tune_cfg,

    // Unit status
    input rail_state_e                                i_rail_state,
    input logic                                       i_fault,
    input logic                                       i_pgood,
    input logic                                       i_cal_ready,
    input logic                                       i_table_busy,
    input logic                                       i_ramping,
    input coef_set_e                                  i_comp_set,
    input duty_t                                      i_comp_duty,
    input logic         [DROP_CNT_W-1:0]              i_drop_cnt,
    input vid_t                                       i_vid_target,
    input vid_t                                       i_ramp_code,
    input vid_t                                       i_ref_code,
    input ph_cnt_t                                    i_active_cnt,
    input logic         [NUM_PHASES-1:0][  CUR_W-1:0] i_iph_filt,
    input itot_t                                      i_itotal,
    input fault_log_t                                 i_fault_log,
    input logic         [           7:0]              i_retry_cnt,
    input logic                                       i_fault_locked,
    input tel_res_t                                   i_tel_res,
    input logic         [NUM_PHASES-1:0][SCALE_W-1:0] i_scale,
    input ph_mask_t                                   i_scale_valid,
    input tune_status_t                               i_tune_status,

    output logic [31:0] o_value
);

  logic bank;
  coef_bank_t coef;

  assign bank = i_index[BANK_BIT];
  assign coef = i_coef[bank];

  // COEFFICIENT FIELDS
  logic [31:0] coef_read;
  logic [31:0] tune_b_read;

  always_comb begin
    coef_read = '0;
    case (i_index[2:0])
      3'(COEF_A1): coef_read[COEF_A_W-1:0] = coef.a1;
      3'(COEF_A2): coef_read[COEF_A_W-1:0] = coef.a2;
      3'(COEF_A3): coef_read[COEF_A_W-1:0] = coef.a3;
      3'(COEF_B0): coef_read[COEF_B_W-1:0] = coef.b0;
      3'(COEF_B1): coef_read[COEF_B_W-1:0] = coef.b1;
      3'(COEF_B2): coef_read[COEF_B_W-1:0] = coef.b2;
      3'(COEF_B3): coef_read[COEF_B_W-1:0] = coef.b3;
      default: coef_read = '0;
    endcase
  end

  always_comb begin
    case (i_index[1:0])
      2'd0: tune_b_read = i_tune_status.b0;
      2'd1: tune_b_read = i_tune_status.b1;
      2'd2: tune_b_read = i_tune_status.b2;
      default: tune_b_read = i_tune_status.b3;
    endcase
  end

  // PER-PHASE FIELDS, zero for phases the build lacks
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] iphase_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] tel_avg_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] tel_min_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] tel_max_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] ioffset_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] igain_read;
  logic [MAX_PHASES-1:0][PH_READ_W-1:0] scale_read;

  always_comb begin
    iphase_read  = '0;
    tel_avg_read = '0;
    tel_min_read = '0;
    tel_max_read = '0;
    ioffset_read = '0;
    igain_read   = '0;
    scale_read   = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      iphase_read[k]  = i_iph_filt[k];
      tel_avg_read[k] = i_tel_res.ph_avg[k];
      tel_min_read[k] = i_tel_res.ph_min[k];
      tel_max_read[k] = i_tel_res.ph_max[k];
      ioffset_read[k] = PH_READ_W'(i_ioffset[k]);
      igain_read[k]   = i_igain[k];
      scale_read[k]   = PH_READ_W'(i_scale[k]);
    end
  end

  // REGISTER FIELDS
  // Every register has a slot of its own, which the one-hot select picks with an AND-OR.
  logic [NUM_REGS-1:0][31:0] fields;

  always_comb begin
    fields = '0;
    fields[REG_ID] = ID_VALUE;
    fields[REG_BUILD][PH_CNT_W-1:0] = PH_CNT_W'(NUM_PHASES);
    fields[REG_BUILD][BUILD_VERSION_LSB+:8] = VERSION;
    fields[REG_CTRL][CTRL_EN] = i_ctrl.en;
    fields[REG_CTRL][CTRL_HOLD] = i_ctrl.hold;
    fields[REG_CTRL][CTRL_OPEN_LOOP] = i_ctrl.open_loop;
    fields[REG_CTRL][CTRL_CAL_EN] = i_ctrl.cal_en;
    fields[REG_CTRL][CTRL_TR_EN] = i_ctrl.tr_en;
    fields[REG_CTRL][CTRL_HICCUP_EN] = i_ctrl.hiccup_en;
    fields[REG_CTRL][CTRL_AUTO_PH] = i_ctrl.auto_ph;
    fields[REG_CTRL][CTRL_BAL_EN] = i_ctrl.bal_en;
    fields[REG_STATUS][STATUS_RAIL_LSB+:3] = i_rail_state;
    fields[REG_STATUS][STATUS_FAULT] = i_fault;
    fields[REG_STATUS][STATUS_PGOOD] = i_pgood;
    fields[REG_STATUS][STATUS_CAL_READY] = i_cal_ready;
    fields[REG_STATUS][STATUS_TABLE_BUSY] = i_table_busy;
    fields[REG_STATUS][STATUS_RAMPING] = i_ramping;
    fields[REG_IRQ_STATUS][NUM_IRQ-1:0] = i_irq_status;
    fields[REG_IRQ_ENABLE][NUM_IRQ-1:0] = i_irq_enable;
    fields[REG_ACTIVE_PH][PH_CNT_W-1:0] = i_active_cnt;
    fields[REG_ACTIVE_PERIOD][PERIOD_W-1:0] = i_active_period;

    fields[REG_VID_TARGET][VID_W-1:0] = i_vid_target;
    fields[REG_VID_SLEW][SLEW_W-1:0] = i_sp_cfg.vid_slew;
    fields[REG_BOOT_VID][VID_W-1:0] = i_sp_cfg.boot_vid;
    fields[REG_SS_SLEW][SLEW_W-1:0] = i_sp_cfg.ss_slew;
    fields[REG_VID_MAX][VID_W-1:0] = i_sp_cfg.vid_max;
    fields[REG_VID_STATUS][VID_W-1:0] = i_ramp_code;
    fields[REG_VID_STATUS][VID_REF_LSB+:VID_W] = i_ref_code;
    fields[REG_LOADLINE][LL_W-1:0] = i_shadow.loadline;

    fields[REG_PERIOD][PERIOD_W-1:0] = i_shadow.period;
    fields[REG_PHASE_CNT][PH_CNT_W-1:0] = i_shadow.phase_cnt;
    fields[REG_PWM_MODE][MODE_DUAL_EDGE] = i_shadow.dual_edge;
    fields[REG_PWM_MODE][MODE_DITHER] = i_shadow.dither;
    fields[REG_PWM_MODE][MODE_DIODE_EMU] = i_shadow.diode_emu;
    fields[REG_DT_RISE][DT_W-1:0] = i_shadow.dt_rise;
    fields[REG_DT_FALL][DT_W-1:0] = i_shadow.dt_fall;
    fields[REG_TON_MIN][TON_MIN_W-1:0] = i_shadow.ton_min;
    fields[REG_TOFF_MIN][TOFF_MIN_W-1:0] = i_shadow.toff_min;
    fields[REG_DE_THR][CUR_W-1:0] = i_shadow.de_thr;
    fields[REG_DUTY_OL][DUTY_W-1:0] = i_duty_ol;
    fields[REG_DUTY_MIN][DUTY_W-1:0] = i_comp_cfg.duty_min;
    fields[REG_DUTY_MAX][DUTY_W-1:0] = i_comp_cfg.duty_max;
    fields[REG_BAL_KP][7:0] = i_shadow.bal_kp;
    fields[REG_BAL_KI][7:0] = i_shadow.bal_ki;
    fields[REG_BAL_TRIM_MAX][TRIM_MAX_W-1:0] = i_shadow.bal_trim_max[TRIM_MAX_W-1:0];

    fields[REG_FF_GAIN][DUTY_W-1:0] = i_ff_gain;
    fields[REG_COEF_SEL][0] = i_comp_cfg.coef_sel;
    fields[REG_COEF] = coef_read;
    fields[REG_COMP_STATUS][COMP_STATUS_SET_LSB+:2] = i_comp_set;
    fields[REG_COMP_STATUS][COMP_STATUS_DUTY_LSB+:DUTY_W] = i_comp_duty;
    fields[REG_SAMPLE_DROP_CNT][DROP_CNT_W-1:0] = i_drop_cnt;

    fields[REG_PH_DWELL][7:0] = i_auto_cfg.dwell;
    fields[REG_PH_ADD_THR][CUR_W-1:0] = i_auto_cfg.add_thr;
    fields[REG_PH_DROP_THR][CUR_W-1:0] = i_auto_cfg.drop_thr;

    fields[REG_IADC_BLANK][7:0] = i_fe_cfg.iadc_blank;
    fields[REG_IFILT_SHIFT][3:0] = i_fe_cfg.ifilt_shift;
    fields[REG_ISAT][NUM_PHASES-1:0] = i_isat;
    fields[REG_ITOTAL][ITOT_W-1:0] = i_itotal;
    fields[REG_IOFFSET][PH_READ_W-1:0] = ioffset_read[i_index];
    fields[REG_IGAIN][PH_READ_W-1:0] = igain_read[i_index];
    fields[REG_IPHASE][PH_READ_W-1:0] = iphase_read[i_index];

    fields[REG_PROT_EN][PROT_OVP] = i_prot_cfg.ovp_en;
    fields[REG_PROT_EN][PROT_UVP] = i_prot_cfg.uvp_en;
    fields[REG_PROT_EN][PROT_AOCP] = i_prot_cfg.aocp_en;
    fields[REG_PROT_EN][PROT_OTP] = i_prot_cfg.otp_en;
    fields[REG_PROT_EN][PROT_OCP] = i_prot_cfg.ocp_en;
    fields[REG_OVP_CFG][PV_THR_W-1:0] = i_prot_cfg.ovp_thr;
    fields[REG_OVP_CFG][PV_DEB_LSB+:8] = i_prot_cfg.ovp_deb;
    fields[REG_UVP_CFG][PV_THR_W-1:0] = i_prot_cfg.uvp_thr;
    fields[REG_UVP_CFG][PV_DEB_LSB+:8] = i_prot_cfg.uvp_deb;
    fields[REG_AOCP_THR][ITOT_W-2:0] = i_prot_cfg.aocp_thr;
    fields[REG_AOCP_DEB][15:0] = i_prot_cfg.aocp_deb;
    fields[REG_OTP_CFG][TEMP_W-1:0] = i_prot_cfg.otp_thr;
    fields[REG_OTP_CFG][OTP_HYST_LSB+:TEMP_W] = i_prot_cfg.otp_hyst;
    fields[REG_OTP_CFG][OTP_DEB_LSB+:8] = i_prot_cfg.otp_deb;
    fields[REG_OCP_CNT][7:0] = i_prot_cfg.ocp_cnt;
    fields[REG_HICCUP_CFG][15:0] = i_prot_cfg.hiccup_time;
    fields[REG_HICCUP_CFG][HICCUP_RETRY_LSB+:8] = i_prot_cfg.retry_max;
    fields[REG_FAULT_LOG][3:0] = i_fault_log.src;
    fields[REG_FAULT_LOG][LOG_PHASE_LSB+:PH_IDX_W] = i_fault_log.phase;
    fields[REG_FAULT_LOG][LOG_VALID_BIT] = i_fault_log.valid;
    fields[REG_FAULT_TIME] = i_fault_log.stamp;
    fields[REG_PG_WIN][6:0] = i_prot_cfg.pg_win;
    fields[REG_UVP_ARM][11:0] = i_prot_cfg.uvp_arm;
    fields[REG_PROT_STATUS][7:0] = i_retry_cnt;
    fields[REG_PROT_STATUS][PROT_LOCKED_BIT] = i_fault_locked;

    fields[REG_TR_UP_LVL][6:0] = i_tr_cfg.up_lvl;
    fields[REG_TR_UP_SLOPE][7:0] = i_tr_cfg.up_slope;
    fields[REG_TR_DN_LVL][6:0] = i_tr_cfg.dn_lvl;
    fields[REG_TR_DN_SLOPE][7:0] = i_tr_cfg.dn_slope;
    fields[REG_TR_OVL_WIDTH][11:0] = i_tr_cfg.ovl_width;
    fields[REG_TR_BLANK_WIDTH][11:0] = i_tr_cfg.blank_width;
    fields[REG_TR_CTRL][TR_CTRL_BRAKE] = i_tr_cfg.brake;
    fields[REG_TR_CTRL][TR_CTRL_TIMED] = i_tr_cfg.timed;

    fields[REG_TELEM_CFG][3:0] = i_tel_cfg.window;
    fields[REG_TELEM_IOUT][ITOT_W-1:0] = i_tel_res.itot_avg;
    fields[REG_TELEM_IOUT_MIN][ITOT_W-1:0] = i_tel_res.itot_min;
    fields[REG_TELEM_IOUT_MAX][ITOT_W-1:0] = i_tel_res.itot_max;
    fields[REG_TELEM_VOUT][VID_W-1:0] = i_tel_res.vout_avg;
    fields[REG_TELEM_VOUT_MIN][VID_W-1:0] = i_tel_res.vout_min;
    fields[REG_TELEM_VOUT_MAX][VID_W-1:0] = i_tel_res.vout_max;
    fields[REG_ENERGY_LO] = i_tel_res.energy[31:0];
    fields[REG_ENERGY_HI][15:0] = i_energy_hi;
    fields[REG_TELEM_PH_I][PH_READ_W-1:0] = tel_avg_read[i_index];
    fields[REG_TELEM_PH_MIN][PH_READ_W-1:0] = tel_min_read[i_index];
    fields[REG_TELEM_PH_MAX][PH_READ_W-1:0] = tel_max_read[i_index];

    fields[REG_CAL_INTERVAL][15:0] = i_cal_cfg.interval;
    fields[REG_CAL_STATUS][NUM_PHASES-1:0] = i_scale_valid;
    fields[REG_CAL_ERR][NUM_PHASES-1:0] = i_cal_err;
    fields[REG_DL_SCALE][PH_READ_W-1:0] = scale_read[i_index];

    fields[REG_TUNE_CTRL][TUNE_CTRL_MODE] = i_tune_cfg.mode;
    fields[REG_TUNE_CTRL][TUNE_CTRL_MIX_LSB+:TUNE_MIX_W] = i_tune_cfg.mix_start;
    fields[REG_TUNE_FREQ][TUNE_PHASE_W-1:0] = i_tune_cfg.freq;
    fields[REG_TUNE_AMP][TUNE_AMP_W-1:0] = i_tune_cfg.amp;
    fields[REG_TUNE_AVG][2:0] = i_tune_cfg.avg;
    fields[REG_TUNE_SETTLE][7:0] = i_tune_cfg.settle;
    fields[REG_TUNE_PM_TARGET][TUNE_ANGLE_W-1:0] = i_tune_cfg.pm_target;
    fields[REG_TUNE_GTOL][3:0] = i_tune_cfg.gtol;
    fields[REG_TUNE_PTOL][TUNE_ANGLE_W-1:0] = i_tune_cfg.ptol;
    fields[REG_TUNE_MAX_ITER][7:0] = i_tune_cfg.max_iter;
    fields[REG_TUNE_TIMEOUT][15:0] = i_tune_cfg.timeout;
    fields[REG_TUNE_STATUS][TUNE_STATUS_BUSY] = i_tune_status.busy;
    fields[REG_TUNE_STATUS][TUNE_STATUS_DONE] = i_tune_status.done;
    fields[REG_TUNE_STATUS][TUNE_STATUS_CONVERGED] = i_tune_status.converged;
    fields[REG_TUNE_STATUS][TUNE_STATUS_TUNED] = (i_comp_set == SET_TUNED);
    fields[REG_TUNE_STATUS][TUNE_STATUS_CAUSE_LSB+:4] = i_tune_status.cause;
    fields[REG_TUNE_STATUS][TUNE_STATUS_ITER_LSB+:8] = i_tune_status.iter;
    fields[REG_TUNE_K][TUNE_K_W-1:0] = i_tune_status.k;
    fields[REG_TUNE_MIX][TUNE_MIX_W-1:0] = i_tune_status.mix;
    fields[REG_TUNE_MAG_U] = i_tune_status.mag_u;
    fields[REG_TUNE_MAG_D] = i_tune_status.mag_d;
    fields[REG_TUNE_MARGIN][TUNE_ANGLE_W-1:0] = i_tune_status.margin;
    fields[REG_TUNE_B] = tune_b_read;
  end

  always_comb begin
    o_value = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      o_value |= {32{i_hit[r]}} & fields[r];
    end
  end

endmodule
