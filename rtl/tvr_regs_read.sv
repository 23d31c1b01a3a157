// Read data multiplexer for the register file, decided in the APB setup phase.
module tvr_regs_read
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
  import tvr_regs_sel_pkg::*;
(
    input reg_e   i_sel,
    input index_t i_index,

    // Register contents
    input ctrl_t                                                i_ctrl,
    input logic      [   NUM_IRQ-1:0]                           i_irq_status,
    input logic      [   NUM_IRQ-1:0]                           i_irq_enable,
    input sp_cfg_t                                              i_sp_cfg,
    input pwm_cfg_t                                             i_shadow,
    input period_t                                              i_active_period,
    input duty_t                                                i_duty_ol,
    input duty_t                                                i_ff_gain,
    input comp_cfg_t                                            i_comp_cfg,
    input logic      [           1:0][NUM_COEF-1:0][COEF_W-1:0] i_coef,
    input auto_cfg_t                                            i_auto_cfg,
    input fe_cfg_t                                              i_fe_cfg,
    input ph_mask_t                                             i_isat,
    input logic      [NUM_PHASES-1:0][  IADC_W-1:0]             i_ioffset,
    input logic      [NUM_PHASES-1:0][ IGAIN_W-1:0]             i_igain,
    input prot_cfg_t                                            i_prot_cfg,
    input tr_cfg_t                                              i_tr_cfg,
    input tel_cfg_t                                             i_tel_cfg,
    input logic      [          15:0]                           i_energy_hi,
    input cal_cfg_t                                             i_cal_cfg,
    input ph_mask_t                                             i_cal_err,

    // Unit status
    input rail_state_e                               i_rail_state,
    input logic                                      i_fault,
    input logic                                      i_pgood,
    input logic                                      i_cal_ready,
    input logic                                      i_table_busy,
    input logic                                      i_ramping,
    input logic                                      i_comp_bank,
    input duty_t                                     i_comp_duty,
    input logic        [DROP_CNT_W-1:0]              i_drop_cnt,
    input vid_t                                      i_vid_target,
    input vid_t                                      i_ramp_code,
    input vid_t                                      i_ref_code,
    input ph_cnt_t                                   i_active_cnt,
    input logic        [NUM_PHASES-1:0][  CUR_W-1:0] i_iph_filt,
    input itot_t                                     i_itotal,
    input fault_log_t                                i_fault_log,
    input logic        [           7:0]              i_retry_cnt,
    input logic                                      i_fault_locked,
    input tel_res_t                                  i_tel_res,
    input logic        [NUM_PHASES-1:0][SCALE_W-1:0] i_scale,
    input ph_mask_t                                  i_scale_valid,

    output logic [31:0] o_value
);

  logic bank;

  assign bank = i_index[BANK_BIT];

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
  always_comb begin
    o_value = '0;
    case (i_sel)
      REG_ID: o_value = ID_VALUE;
      REG_BUILD: begin
        o_value[PH_CNT_W-1:0] = PH_CNT_W'(NUM_PHASES);
        o_value[BUILD_VERSION_LSB+:8] = VERSION;
      end
      REG_CTRL: begin
        o_value[CTRL_EN] = i_ctrl.en;
        o_value[CTRL_HOLD] = i_ctrl.hold;
        o_value[CTRL_OPEN_LOOP] = i_ctrl.open_loop;
        o_value[CTRL_CAL_EN] = i_ctrl.cal_en;
        o_value[CTRL_TR_EN] = i_ctrl.tr_en;
        o_value[CTRL_HICCUP_EN] = i_ctrl.hiccup_en;
        o_value[CTRL_AUTO_PH] = i_ctrl.auto_ph;
        o_value[CTRL_BAL_EN] = i_ctrl.bal_en;
      end
      REG_STATUS: begin
        o_value[STATUS_RAIL_LSB+:3] = i_rail_state;
        o_value[STATUS_FAULT] = i_fault;
        o_value[STATUS_PGOOD] = i_pgood;
        o_value[STATUS_CAL_READY] = i_cal_ready;
        o_value[STATUS_TABLE_BUSY] = i_table_busy;
        o_value[STATUS_RAMPING] = i_ramping;
      end
      REG_IRQ_STATUS: o_value[NUM_IRQ-1:0] = i_irq_status;
      REG_IRQ_ENABLE: o_value[NUM_IRQ-1:0] = i_irq_enable;
      REG_ACTIVE_PH: o_value[PH_CNT_W-1:0] = i_active_cnt;
      REG_ACTIVE_PERIOD: o_value[PERIOD_W-1:0] = i_active_period;

      REG_VID_TARGET: o_value[VID_W-1:0] = i_vid_target;
      REG_VID_SLEW: o_value[SLEW_W-1:0] = i_sp_cfg.vid_slew;
      REG_BOOT_VID: o_value[VID_W-1:0] = i_sp_cfg.boot_vid;
      REG_SS_SLEW: o_value[SLEW_W-1:0] = i_sp_cfg.ss_slew;
      REG_VID_MAX: o_value[VID_W-1:0] = i_sp_cfg.vid_max;
      REG_VID_STATUS: begin
        o_value[VID_W-1:0] = i_ramp_code;
        o_value[VID_REF_LSB+:VID_W] = i_ref_code;
      end
      REG_LOADLINE: o_value[LL_W-1:0] = i_shadow.loadline;

      REG_PERIOD: o_value[PERIOD_W-1:0] = i_shadow.period;
      REG_PHASE_CNT: o_value[PH_CNT_W-1:0] = i_shadow.phase_cnt;
      REG_PWM_MODE: begin
        o_value[MODE_DUAL_EDGE] = i_shadow.dual_edge;
        o_value[MODE_DITHER] = i_shadow.dither;
        o_value[MODE_DIODE_EMU] = i_shadow.diode_emu;
      end
      REG_DT_RISE: o_value[DT_W-1:0] = i_shadow.dt_rise;
      REG_DT_FALL: o_value[DT_W-1:0] = i_shadow.dt_fall;
      REG_TON_MIN: o_value[TON_MIN_W-1:0] = i_shadow.ton_min;
      REG_TOFF_MIN: o_value[TOFF_MIN_W-1:0] = i_shadow.toff_min;
      REG_DE_THR: o_value[CUR_W-1:0] = i_shadow.de_thr;
      REG_DUTY_OL: o_value[DUTY_W-1:0] = i_duty_ol;
      REG_DUTY_MIN: o_value[DUTY_W-1:0] = i_comp_cfg.duty_min;
      REG_DUTY_MAX: o_value[DUTY_W-1:0] = i_comp_cfg.duty_max;
      REG_BAL_KP: o_value[7:0] = i_shadow.bal_kp;
      REG_BAL_KI: o_value[7:0] = i_shadow.bal_ki;
      REG_BAL_TRIM_MAX: o_value[TRIM_MAX_W-1:0] = i_shadow.bal_trim_max[TRIM_MAX_W-1:0];

      REG_FF_GAIN: o_value[DUTY_W-1:0] = i_ff_gain;
      REG_COEF_SEL: o_value[0] = i_comp_cfg.coef_sel;
      REG_COEF: o_value[COEF_W-1:0] = i_coef[bank][i_index[2:0]];
      REG_COMP_STATUS: begin
        o_value[0] = i_comp_bank;
        o_value[COMP_DUTY_LSB+:DUTY_W] = i_comp_duty;
      end
      REG_SAMPLE_DROP_CNT: o_value[DROP_CNT_W-1:0] = i_drop_cnt;

      REG_PH_DWELL: o_value[7:0] = i_auto_cfg.dwell;
      REG_PH_ADD_THR: o_value[CUR_W-1:0] = i_auto_cfg.add_thr;
      REG_PH_DROP_THR: o_value[CUR_W-1:0] = i_auto_cfg.drop_thr;

      REG_IADC_BLANK: o_value[7:0] = i_fe_cfg.iadc_blank;
      REG_IFILT_SHIFT: o_value[3:0] = i_fe_cfg.ifilt_shift;
      REG_ISAT: o_value[NUM_PHASES-1:0] = i_isat;
      REG_ITOTAL: o_value[ITOT_W-1:0] = i_itotal;
      REG_IOFFSET: o_value[PH_READ_W-1:0] = ioffset_read[i_index];
      REG_IGAIN: o_value[PH_READ_W-1:0] = igain_read[i_index];
      REG_IPHASE: o_value[PH_READ_W-1:0] = iphase_read[i_index];

      REG_PROT_EN: begin
        o_value[PROT_OVP]  = i_prot_cfg.ovp_en;
        o_value[PROT_UVP]  = i_prot_cfg.uvp_en;
        o_value[PROT_AOCP] = i_prot_cfg.aocp_en;
        o_value[PROT_OTP]  = i_prot_cfg.otp_en;
        o_value[PROT_OCP]  = i_prot_cfg.ocp_en;
      end
      REG_OVP_CFG: begin
        o_value[PV_THR_W-1:0]  = i_prot_cfg.ovp_thr;
        o_value[PV_DEB_LSB+:8] = i_prot_cfg.ovp_deb;
      end
      REG_UVP_CFG: begin
        o_value[PV_THR_W-1:0]  = i_prot_cfg.uvp_thr;
        o_value[PV_DEB_LSB+:8] = i_prot_cfg.uvp_deb;
      end
      REG_AOCP_THR: o_value[ITOT_W-2:0] = i_prot_cfg.aocp_thr;
      REG_AOCP_DEB: o_value[15:0] = i_prot_cfg.aocp_deb;
      REG_OTP_CFG: begin
        o_value[TEMP_W-1:0] = i_prot_cfg.otp_thr;
        o_value[OTP_HYST_LSB+:TEMP_W] = i_prot_cfg.otp_hyst;
        o_value[OTP_DEB_LSB+:8] = i_prot_cfg.otp_deb;
      end
      REG_OCP_CNT: o_value[7:0] = i_prot_cfg.ocp_cnt;
      REG_HICCUP_CFG: begin
        o_value[15:0] = i_prot_cfg.hiccup_time;
        o_value[HICCUP_RETRY_LSB+:8] = i_prot_cfg.retry_max;
      end
      REG_FAULT_LOG: begin
        o_value[3:0] = i_fault_log.src;
        o_value[LOG_PHASE_LSB+:PH_IDX_W] = i_fault_log.phase;
        o_value[LOG_VALID_BIT] = i_fault_log.valid;
      end
      REG_FAULT_TIME: o_value = i_fault_log.stamp;
      REG_PG_WIN: o_value[6:0] = i_prot_cfg.pg_win;
      REG_UVP_ARM: o_value[11:0] = i_prot_cfg.uvp_arm;
      REG_PROT_STATUS: begin
        o_value[7:0] = i_retry_cnt;
        o_value[PROT_LOCKED_BIT] = i_fault_locked;
      end

      REG_TR_UP_LVL: o_value[6:0] = i_tr_cfg.up_lvl;
      REG_TR_UP_SLOPE: o_value[7:0] = i_tr_cfg.up_slope;
      REG_TR_DN_LVL: o_value[6:0] = i_tr_cfg.dn_lvl;
      REG_TR_DN_SLOPE: o_value[7:0] = i_tr_cfg.dn_slope;
      REG_TR_OVL_WIDTH: o_value[11:0] = i_tr_cfg.ovl_width;
      REG_TR_BLANK_WIDTH: o_value[11:0] = i_tr_cfg.blank_width;
      REG_TR_CTRL: begin
        o_value[TR_CTRL_BRAKE] = i_tr_cfg.brake;
        o_value[TR_CTRL_TIMED] = i_tr_cfg.timed;
      end

      REG_TELEM_CFG: o_value[3:0] = i_tel_cfg.window;
      REG_TELEM_IOUT: o_value[ITOT_W-1:0] = i_tel_res.itot_avg;
      REG_TELEM_IOUT_MIN: o_value[ITOT_W-1:0] = i_tel_res.itot_min;
      REG_TELEM_IOUT_MAX: o_value[ITOT_W-1:0] = i_tel_res.itot_max;
      REG_TELEM_VOUT: o_value[VID_W-1:0] = i_tel_res.vout_avg;
      REG_TELEM_VOUT_MIN: o_value[VID_W-1:0] = i_tel_res.vout_min;
      REG_TELEM_VOUT_MAX: o_value[VID_W-1:0] = i_tel_res.vout_max;
      REG_ENERGY_LO: o_value = i_tel_res.energy[31:0];
      REG_ENERGY_HI: o_value[15:0] = i_energy_hi;
      REG_TELEM_PH_I: o_value[PH_READ_W-1:0] = tel_avg_read[i_index];
      REG_TELEM_PH_MIN: o_value[PH_READ_W-1:0] = tel_min_read[i_index];
      REG_TELEM_PH_MAX: o_value[PH_READ_W-1:0] = tel_max_read[i_index];

      REG_CAL_INTERVAL: o_value[15:0] = i_cal_cfg.interval;
      REG_CAL_STATUS: o_value[NUM_PHASES-1:0] = i_scale_valid;
      REG_CAL_ERR: o_value[NUM_PHASES-1:0] = i_cal_err;
      REG_DL_SCALE: o_value[PH_READ_W-1:0] = scale_read[i_index];
      default: o_value = '0;
    endcase
  end

endmodule
