// APB4 register file, shadowed PWM configuration and the commit.
module tvr_regs
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
  import tvr_regs_sel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  addr_t        i_paddr,
    input  logic         i_psel,
    input  logic         i_penable,
    input  logic         i_pwrite,
    input  logic  [31:0] i_pwdata,
    input  logic  [ 3:0] i_pstrb,
    input  logic  [ 2:0] i_pprot,
    output logic         o_pready,
    output logic  [31:0] o_prdata,
    output logic         o_pslverr,
    output logic         o_irq,

    // Configuration
    output pwm_cfg_t                                 o_pwm_cfg,
    output pwm_cfg_t                                 o_pwm_shadow,
    output logic                                     o_commit,
    output logic                                     o_table_recalc,
    output ctrl_t                                    o_ctrl,
    output sp_cfg_t                                  o_sp_cfg,
    output comp_cfg_t                                o_comp_cfg,
    output coef_bank_t                               o_coef_bank0,
    output coef_bank_t                               o_coef_bank1,
    output fe_cfg_t                                  o_fe_cfg,
    output logic       [NUM_PHASES-1:0][ IADC_W-1:0] o_ioffset,
    output logic       [NUM_PHASES-1:0][IGAIN_W-1:0] o_igain,
    output prot_cfg_t                                o_prot_cfg,
    output tr_cfg_t                                  o_tr_cfg,
    output auto_cfg_t                                o_auto_cfg,
    output tel_cfg_t                                 o_tel_cfg,
    output cal_cfg_t                                 o_cal_cfg,
    output duty_t                                    o_duty_ol,
    output duty_t                                    o_ff_gain,
    output logic                                     o_vid_wr,
    output vid_t                                     o_vid_wdata,
    output logic                                     o_fault_clr_latch,
    output logic                                     o_fault_clr_log,
    output tune_cfg_t                                o_tune_cfg,
    output logic                                     o_tune_start,
    output logic                                     o_tune_abort,
    output logic                                     o_coef_sel_wr,
    output logic                                     o_coef_sel_due,

    // Status
    input logic                                       i_commit_point,
    input logic                                       i_table_busy,
    input rail_state_e                                i_rail_state,
    input logic                                       i_fault,
    input logic                                       i_pgood,
    input logic                                       i_cal_ready,
    input logic                                       i_ramping,
    input coef_set_e                                  i_comp_set,
    input duty_t                                      i_comp_duty,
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
    input logic         [           1:0]              i_bank_lock,

    // Events
    input logic     i_ramp_done_evt,
    input logic     i_fault_evt,
    input logic     i_dvfs_conflict_evt,
    input logic     i_sample_drop_evt,
    input ph_mask_t i_cal_err_evt,
    input ph_mask_t i_isat_evt,
    input logic     i_telem_done_evt,
    input logic     i_ph_change_evt,
    input logic     i_transient_evt,
    input logic     i_tune_done_evt,
    input logic     i_tune_abort_evt
);

  localparam period_t PERIOD_LOW = PERIOD_W'(PERIOD_MIN);
  localparam period_t PERIOD_HIGH = PERIOD_W'(PERIOD_MAX);
  localparam logic [TRIM_MAX_W-1:0] TRIM_MAX_HIGH = TRIM_MAX_W'(TRIM_MAX_LIMIT);

  function automatic pwm_cfg_t pwm_reset();
    pwm_reset.period       = tvr_reg_pkg::PERIOD_RESET[PERIOD_W-1:0];
    pwm_reset.phase_cnt    = ph_cnt_t'(NUM_PHASES);
    pwm_reset.dual_edge    = PWM_MODE_RESET[MODE_DUAL_EDGE];
    pwm_reset.dither       = PWM_MODE_RESET[MODE_DITHER];
    pwm_reset.diode_emu    = PWM_MODE_RESET[MODE_DIODE_EMU];
    pwm_reset.dt_rise      = DT_RISE_RESET[DT_W-1:0];
    pwm_reset.dt_fall      = DT_FALL_RESET[DT_W-1:0];
    pwm_reset.ton_min      = TON_MIN_RESET[TON_MIN_W-1:0];
    pwm_reset.toff_min     = TOFF_MIN_RESET[TOFF_MIN_W-1:0];
    pwm_reset.de_thr       = DE_THR_RESET[CUR_W-1:0];
    pwm_reset.loadline     = LOADLINE_RESET[LL_W-1:0];
    pwm_reset.bal_kp       = BAL_KP_RESET[7:0];
    pwm_reset.bal_ki       = BAL_KI_RESET[7:0];
    pwm_reset.bal_trim_max = BAL_TRIM_MAX_RESET[TRIM_W-1:0];
  endfunction

  function automatic ctrl_t ctrl_from_bits(input logic [CTRL_W-1:0] bits);
    ctrl_from_bits.en        = bits[CTRL_EN];
    ctrl_from_bits.hold      = bits[CTRL_HOLD];
    ctrl_from_bits.open_loop = bits[CTRL_OPEN_LOOP];
    ctrl_from_bits.cal_en    = bits[CTRL_CAL_EN];
    ctrl_from_bits.tr_en     = bits[CTRL_TR_EN];
    ctrl_from_bits.hiccup_en = bits[CTRL_HICCUP_EN];
    ctrl_from_bits.auto_ph   = bits[CTRL_AUTO_PH];
    ctrl_from_bits.bal_en    = bits[CTRL_BAL_EN];
  endfunction

  function automatic tune_cfg_t tune_reset();
    tune_reset.mode      = TUNE_CTRL_RESET[TUNE_CTRL_MODE];
    tune_reset.mix_start = TUNE_CTRL_RESET[TUNE_CTRL_MIX_LSB+:TUNE_MIX_W];
    tune_reset.freq      = TUNE_FREQ_RESET[TUNE_PHASE_W-1:0];
    tune_reset.amp       = TUNE_AMP_RESET[TUNE_AMP_W-1:0];
    tune_reset.avg       = TUNE_AVG_RESET[2:0];
    tune_reset.settle    = TUNE_SETTLE_RESET[7:0];
    tune_reset.pm_target = TUNE_PM_TARGET_RESET[TUNE_ANGLE_W-1:0];
    tune_reset.gtol      = TUNE_GTOL_RESET[3:0];
    tune_reset.ptol      = TUNE_PTOL_RESET[TUNE_ANGLE_W-1:0];
    tune_reset.max_iter  = TUNE_MAX_ITER_RESET[7:0];
    tune_reset.timeout   = TUNE_TIMEOUT_RESET[15:0];
  endfunction

  // STATE
  logic                                     pready_r;
  logic       [          31:0]              prdata_r;
  logic                                     pslverr_r;
  logic                                     coef_sel_due_r;  // COEF_SEL write in its access phase
  logic                                     irq_r;
  reg_e                                     access_reg_r;
  index_t                                   access_index_r;
  logic                                     wr_r;  // accepted write in its access phase
  logic       [          31:0]              wdata_r;

  ctrl_t                                    ctrl_r;
  logic       [   NUM_IRQ-1:0]              irq_status_r;
  logic       [   NUM_IRQ-1:0]              irq_enable_r;
  logic       [DROP_CNT_W-1:0]              drop_cnt_r;
  sp_cfg_t                                  sp_cfg_r;
  pwm_cfg_t                                 shadow_r;
  pwm_cfg_t                                 active_r;
  logic                                     table_recalc_r;
  duty_t                                    duty_ol_r;
  duty_t                                    ff_gain_r;
  comp_cfg_t                                comp_cfg_r;
  coef_bank_t [           1:0]              coef_r;
  auto_cfg_t                                auto_cfg_r;
  fe_cfg_t                                  fe_cfg_r;
  ph_mask_t                                 isat_r;
  logic       [NUM_PHASES-1:0][ IADC_W-1:0] ioffset_r;
  logic       [NUM_PHASES-1:0][IGAIN_W-1:0] igain_r;
  prot_cfg_t                                prot_cfg_r;
  tr_cfg_t                                  tr_cfg_r;
  tel_cfg_t                                 tel_cfg_r;
  logic       [          15:0]              energy_hi_r;
  cal_cfg_t                                 cal_cfg_r;
  ph_mask_t                                 cal_err_r;
  tune_cfg_t                                tune_cfg_r;

  // SETUP PHASE
  logic                                     setup;
  reg_hit_t                                 setup_hit;
  reg_e                                     setup_reg;
  index_t                                   setup_index;
  logic                                     setup_missing;
  logic                                     setup_bank;
  logic                                     range_err;
  logic       [           1:0]              bank_locked;
  logic                                     tune_busy;
  logic                                     setup_err;
  logic       [          31:0]              read_value;

  logic                                     dt_rise_err;
  logic                                     dt_fall_err;
  logic                                     toff_min_err;
  logic       [  TOFF_MIN_W:0]              dead_sum;

  assign setup = i_psel && !i_penable;
  assign setup_hit = decode_hit(i_paddr);
  assign setup_reg = encode(setup_hit);
  assign setup_index = i_paddr[BLOCK_LSB-1:2];
  assign setup_missing = is_phase_block(setup_reg) && (setup_index > LAST_PHASE);
  assign setup_bank = setup_index[BANK_BIT];

  // three-way dead-time rule, one adder per candidate
  assign dead_sum = (TOFF_MIN_W + 1)'(shadow_r.dt_rise) + (TOFF_MIN_W + 1)'(shadow_r.dt_fall);
  assign dt_rise_err = (TOFF_MIN_W + 1)'(shadow_r.toff_min) <
      (TOFF_MIN_W + 1)'(i_pwdata[DT_W-1:0]) + (TOFF_MIN_W + 1)'(shadow_r.dt_fall);
  assign dt_fall_err = (TOFF_MIN_W + 1)'(shadow_r.toff_min) <
      (TOFF_MIN_W + 1)'(shadow_r.dt_rise) + (TOFF_MIN_W + 1)'(i_pwdata[DT_W-1:0]);
  assign toff_min_err = (TOFF_MIN_W + 1)'(i_pwdata[TOFF_MIN_W-1:0]) < dead_sum;

  // BANK LOCKS
  // COEF_SEL locks its bank even while the tuned set is selected. The selection is then the
  // start bank, which the tuner locks anyway, and the bank a COEF_SEL write selects is locked
  // at once, also in the cycles in which the tuner still holds the tuned set selected.
  assign tune_busy = i_tune_status.busy;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_locked[bank] = (comp_cfg_r.coef_sel == 1'(bank)) ||
          (i_comp_set == coef_set_e'(bank)) || i_bank_lock[bank];
    end
  end

  always_comb begin
    range_err = 1'b0;
    case (setup_reg)
      REG_VID_TARGET, REG_BOOT_VID: begin
        range_err = (i_pwdata[VID_W-1:0] > sp_cfg_r.vid_max);
      end
      REG_VID_MAX: begin
        range_err = (i_pwdata[VID_W-1:0] < sp_cfg_r.boot_vid);
      end
      REG_VID_SLEW, REG_SS_SLEW: begin
        range_err = (i_pwdata[SLEW_W-1:0] == '0) || (i_pwdata[SLEW_W-1:0] > SLEW_W'(SLEW_MAX));
      end
      REG_PERIOD: begin
        range_err = (i_pwdata[PERIOD_W-1:0] < PERIOD_LOW) || (i_pwdata[PERIOD_W-1:0] > PERIOD_HIGH);
      end
      REG_PHASE_CNT: begin
        range_err = (i_pwdata[PH_CNT_W-1:0] == '0) ||
            (i_pwdata[PH_CNT_W-1:0] > PH_CNT_W'(NUM_PHASES));
      end
      REG_DT_RISE: range_err = dt_rise_err;
      REG_DT_FALL: range_err = dt_fall_err;
      REG_TOFF_MIN: range_err = toff_min_err;
      REG_DUTY_MIN: begin
        range_err = (i_pwdata[DUTY_W-1:0] > comp_cfg_r.duty_max);
      end
      REG_DUTY_MAX: begin
        range_err = (i_pwdata[DUTY_W-1:0] < comp_cfg_r.duty_min);
      end
      REG_IFILT_SHIFT: begin
        range_err = (i_pwdata[3:0] > 4'(IFILT_SHIFT_MAX));
      end
      REG_BAL_TRIM_MAX: begin
        range_err = (i_pwdata[TRIM_MAX_W-1:0] > TRIM_MAX_HIGH);
      end
      REG_COEF: range_err = bank_locked[setup_bank];
      REG_TUNE_CTRL: begin
        range_err = (tune_busy && !i_pwdata[TUNE_CTRL_ABORT]) ||
            (i_pwdata[TUNE_CTRL_MIX_LSB+:TUNE_MIX_W] > TUNE_MIX_W'(TUNE_MIX_ONE));
      end
      REG_TUNE_MAX_ITER: range_err = tune_busy || (i_pwdata[7:0] == '0);
      default: range_err = is_tune_cfg(setup_reg) && tune_busy;
    endcase
  end

  always_comb begin
    setup_err = 1'b0;
    if (setup_hit == '0) begin
      setup_err = 1'b1;
    end else if (i_pwrite) begin
      setup_err = (i_pstrb != 4'hF) || (is_read_only(setup_reg) && !setup_missing) || range_err;
    end
  end

  // READ DATA
  tvr_regs_read u_read (
      .i_hit          (setup_hit),
      .i_index        (setup_index),
      .i_ctrl         (ctrl_r),
      .i_irq_status   (irq_status_r),
      .i_irq_enable   (irq_enable_r),
      .i_sp_cfg       (sp_cfg_r),
      .i_shadow       (shadow_r),
      .i_active_period(active_r.period),
      .i_duty_ol      (duty_ol_r),
      .i_ff_gain      (ff_gain_r),
      .i_comp_cfg     (comp_cfg_r),
      .i_coef         (coef_r),
      .i_auto_cfg     (auto_cfg_r),
      .i_fe_cfg       (fe_cfg_r),
      .i_isat         (isat_r),
      .i_ioffset      (ioffset_r),
      .i_igain        (igain_r),
      .i_prot_cfg     (prot_cfg_r),
      .i_tr_cfg       (tr_cfg_r),
      .i_tel_cfg      (tel_cfg_r),
      .i_energy_hi    (energy_hi_r),
      .i_cal_cfg      (cal_cfg_r),
      .i_cal_err      (cal_err_r),
      .i_tune_cfg     (tune_cfg_r),
      .i_rail_state   (i_rail_state),
      .i_fault        (i_fault),
      .i_pgood        (i_pgood),
      .i_cal_ready    (i_cal_ready),
      .i_table_busy   (i_table_busy),
      .i_ramping      (i_ramping),
      .i_comp_set     (i_comp_set),
      .i_comp_duty    (i_comp_duty),
      .i_drop_cnt     (drop_cnt_r),
      .i_vid_target   (i_vid_target),
      .i_ramp_code    (i_ramp_code),
      .i_ref_code     (i_ref_code),
      .i_active_cnt   (i_active_cnt),
      .i_iph_filt     (i_iph_filt),
      .i_itotal       (i_itotal),
      .i_fault_log    (i_fault_log),
      .i_retry_cnt    (i_retry_cnt),
      .i_fault_locked (i_fault_locked),
      .i_tel_res      (i_tel_res),
      .i_scale        (i_scale),
      .i_scale_valid  (i_scale_valid),
      .i_tune_status  (i_tune_status),
      .o_value        (read_value)
  );

  // APB RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r       <= 1'b0;
      prdata_r       <= '0;
      pslverr_r      <= 1'b0;
      coef_sel_due_r <= 1'b0;
      access_reg_r   <= REG_NONE;
      access_index_r <= '0;
      wr_r           <= 1'b0;
    end else begin
      pready_r <= 1'b1;
      prdata_r <= (setup && !i_pwrite && (setup_hit != '0)) ? read_value : '0;
      pslverr_r <= setup && setup_err;
      coef_sel_due_r <= setup && i_pwrite && !setup_err && setup_hit[REG_COEF_SEL];
      wr_r <= setup && i_pwrite && !setup_err;
      if (setup) begin
        access_reg_r   <= setup_reg;
        access_index_r <= setup_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) wdata_r <= i_pwdata;
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // WRITE SELECT
  // The refusal was decided in the setup phase. Nothing it depends on can rise before the write
  // lands. The set in use only moves towards a locked selection, and a run and its locks begin
  // only with a TUNE_CTRL write, which is a transfer of its own.
  // A write and its data are taken at the end of the setup phase, because the access phase
  // keeps them. No bus input then reaches a register of another unit through logic.
  logic                wr;
  /* verilator lint_off UNUSEDSIGNAL */  // selects of read-only registers stay unused
  logic [NUM_REGS-1:0] wr_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr = wr_r;

  always_comb begin
    wr_sel = '0;
    wr_sel[access_reg_r] = wr;
  end

  // GLOBAL
  logic [NUM_IRQ-1:0] irq_evt;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_nxt;

  always_comb begin
    irq_evt = '0;
    irq_evt[IRQ_RAMP_DONE] = i_ramp_done_evt;
    irq_evt[IRQ_FAULT] = i_fault_evt;
    irq_evt[IRQ_DVFS_CONFLICT] = i_dvfs_conflict_evt;
    irq_evt[IRQ_SAMPLE_DROP] = i_sample_drop_evt;
    irq_evt[IRQ_CAL_ERR] = |i_cal_err_evt;
    irq_evt[IRQ_ISAT] = |i_isat_evt;
    irq_evt[IRQ_TELEM_DONE] = i_telem_done_evt;
    irq_evt[IRQ_PH_CHANGE] = i_ph_change_evt;
    irq_evt[IRQ_TRANSIENT] = i_transient_evt;
    irq_evt[IRQ_TUNE_DONE] = i_tune_done_evt;
    irq_evt[IRQ_TUNE_ABORT] = i_tune_abort_evt;
  end

  assign irq_clear = wr_sel[REG_IRQ_STATUS] ? wdata_r[NUM_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_evt;
  assign irq_enable_nxt = wr_sel[REG_IRQ_ENABLE] ? wdata_r[NUM_IRQ-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= ctrl_from_bits(CTRL_RESET[CTRL_W-1:0]);
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (wr_sel[REG_CTRL]) ctrl_r <= ctrl_from_bits(wdata_r[CTRL_W-1:0]);
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_ctrl = ctrl_r;
  assign o_irq  = irq_r;

  // SAMPLE DROP COUNT
  // Cleared with IRQ_STATUS.SAMPLE_DROP. A drop in the cycle of the clear counts as the first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_cnt_r <= '0;
    end else if (irq_clear[IRQ_SAMPLE_DROP]) begin
      drop_cnt_r <= DROP_CNT_W'(i_sample_drop_evt);
    end else if (i_sample_drop_evt && drop_cnt_r != '1) begin
      drop_cnt_r <= drop_cnt_r + 1'b1;
    end
  end

  // SETPOINT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_cfg_r.vid_slew <= VID_SLEW_RESET[SLEW_W-1:0];
      sp_cfg_r.boot_vid <= BOOT_VID_RESET[VID_W-1:0];
      sp_cfg_r.ss_slew  <= SS_SLEW_RESET[SLEW_W-1:0];
      sp_cfg_r.vid_max  <= VID_MAX_RESET[VID_W-1:0];
    end else begin
      if (wr_sel[REG_VID_SLEW]) sp_cfg_r.vid_slew <= wdata_r[SLEW_W-1:0];
      if (wr_sel[REG_BOOT_VID]) sp_cfg_r.boot_vid <= wdata_r[VID_W-1:0];
      if (wr_sel[REG_SS_SLEW]) sp_cfg_r.ss_slew <= wdata_r[SLEW_W-1:0];
      if (wr_sel[REG_VID_MAX]) sp_cfg_r.vid_max <= wdata_r[VID_W-1:0];
    end
  end

  assign o_sp_cfg    = sp_cfg_r;
  assign o_vid_wr    = wr_sel[REG_VID_TARGET];
  assign o_vid_wdata = wdata_r[VID_W-1:0];

  // SHADOW AND COMMIT
  // A write that ends at the commit edge lands in the shadow after the copy.
  assign o_commit = i_commit_point && !ctrl_r.hold && !i_table_busy && !table_recalc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r       <= pwm_reset();
      active_r       <= pwm_reset();
      table_recalc_r <= 1'b0;
    end else begin
      if (o_commit) active_r <= shadow_r;

      if (wr_sel[REG_LOADLINE]) shadow_r.loadline <= wdata_r[LL_W-1:0];
      if (wr_sel[REG_PERIOD]) shadow_r.period <= wdata_r[PERIOD_W-1:0];
      if (wr_sel[REG_PHASE_CNT]) shadow_r.phase_cnt <= wdata_r[PH_CNT_W-1:0];
      if (wr_sel[REG_PWM_MODE]) begin
        shadow_r.dual_edge <= wdata_r[MODE_DUAL_EDGE];
        shadow_r.dither    <= wdata_r[MODE_DITHER];
        shadow_r.diode_emu <= wdata_r[MODE_DIODE_EMU];
      end
      if (wr_sel[REG_DT_RISE]) shadow_r.dt_rise <= wdata_r[DT_W-1:0];
      if (wr_sel[REG_DT_FALL]) shadow_r.dt_fall <= wdata_r[DT_W-1:0];
      if (wr_sel[REG_TON_MIN]) shadow_r.ton_min <= wdata_r[TON_MIN_W-1:0];
      if (wr_sel[REG_TOFF_MIN]) shadow_r.toff_min <= wdata_r[TOFF_MIN_W-1:0];
      if (wr_sel[REG_DE_THR]) shadow_r.de_thr <= wdata_r[CUR_W-1:0];
      if (wr_sel[REG_BAL_KP]) shadow_r.bal_kp <= wdata_r[7:0];
      if (wr_sel[REG_BAL_KI]) shadow_r.bal_ki <= wdata_r[7:0];
      if (wr_sel[REG_BAL_TRIM_MAX]) begin
        shadow_r.bal_trim_max <= TRIM_W'(wdata_r[TRIM_MAX_W-1:0]);
      end

      // new shadow period or count seen by the phase manager with the pulse
      table_recalc_r <= wr_sel[REG_PERIOD] || wr_sel[REG_PHASE_CNT];
    end
  end

  assign o_pwm_cfg      = active_r;
  assign o_pwm_shadow   = shadow_r;
  assign o_table_recalc = table_recalc_r;

  // DUTY AND COMPENSATOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_ol_r           <= DUTY_OL_RESET[DUTY_W-1:0];
      ff_gain_r           <= FF_GAIN_RESET[DUTY_W-1:0];
      comp_cfg_r.coef_sel <= 1'b0;
      comp_cfg_r.duty_min <= DUTY_MIN_RESET[DUTY_W-1:0];
      comp_cfg_r.duty_max <= DUTY_MAX_RESET[DUTY_W-1:0];
      coef_r              <= '0;
    end else begin
      if (wr_sel[REG_DUTY_OL]) duty_ol_r <= wdata_r[DUTY_W-1:0];
      if (wr_sel[REG_FF_GAIN]) ff_gain_r <= wdata_r[DUTY_W-1:0];
      if (wr_sel[REG_COEF_SEL]) comp_cfg_r.coef_sel <= wdata_r[0];
      if (wr_sel[REG_DUTY_MIN]) comp_cfg_r.duty_min <= wdata_r[DUTY_W-1:0];
      if (wr_sel[REG_DUTY_MAX]) comp_cfg_r.duty_max <= wdata_r[DUTY_W-1:0];
      for (int bank = 0; bank < 2; bank++) begin
        if (wr_sel[REG_COEF] && access_index_r[BANK_BIT] == 1'(bank)) begin
          case (access_index_r[2:0])
            3'(COEF_A1): coef_r[bank].a1 <= wdata_r[COEF_A_W-1:0];
            3'(COEF_A2): coef_r[bank].a2 <= wdata_r[COEF_A_W-1:0];
            3'(COEF_A3): coef_r[bank].a3 <= wdata_r[COEF_A_W-1:0];
            3'(COEF_B0): coef_r[bank].b0 <= wdata_r[COEF_B_W-1:0];
            3'(COEF_B1): coef_r[bank].b1 <= wdata_r[COEF_B_W-1:0];
            3'(COEF_B2): coef_r[bank].b2 <= wdata_r[COEF_B_W-1:0];
            3'(COEF_B3): coef_r[bank].b3 <= wdata_r[COEF_B_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  assign o_duty_ol      = duty_ol_r;
  assign o_ff_gain      = ff_gain_r;
  assign o_comp_cfg     = comp_cfg_r;
  assign o_coef_bank0   = coef_r[0];
  assign o_coef_bank1   = coef_r[1];
  assign o_coef_sel_wr  = wr_sel[REG_COEF_SEL];
  assign o_coef_sel_due = coef_sel_due_r;

  // PHASE MANAGER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      auto_cfg_r.dwell    <= PH_DWELL_RESET[7:0];
      auto_cfg_r.add_thr  <= PH_ADD_THR_RESET[CUR_W-1:0];
      auto_cfg_r.drop_thr <= PH_DROP_THR_RESET[CUR_W-1:0];
    end else begin
      if (wr_sel[REG_PH_DWELL]) auto_cfg_r.dwell <= wdata_r[7:0];
      if (wr_sel[REG_PH_ADD_THR]) auto_cfg_r.add_thr <= wdata_r[CUR_W-1:0];
      if (wr_sel[REG_PH_DROP_THR]) auto_cfg_r.drop_thr <= wdata_r[CUR_W-1:0];
    end
  end

  assign o_auto_cfg = auto_cfg_r;

  // FRONT END
  ph_mask_t isat_clear;

  assign isat_clear = wr_sel[REG_ISAT] ? wdata_r[NUM_PHASES-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_cfg_r.iadc_blank  <= IADC_BLANK_RESET[7:0];
      fe_cfg_r.ifilt_shift <= IFILT_SHIFT_RESET[3:0];
      isat_r               <= '0;
      ioffset_r            <= '0;
      for (int k = 0; k < NUM_PHASES; k++) igain_r[k] <= IGAIN_RESET[IGAIN_W-1:0];
    end else begin
      if (wr_sel[REG_IADC_BLANK]) fe_cfg_r.iadc_blank <= wdata_r[7:0];
      if (wr_sel[REG_IFILT_SHIFT]) fe_cfg_r.ifilt_shift <= wdata_r[3:0];
      isat_r <= (isat_r & ~isat_clear) | i_isat_evt;
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (wr_sel[REG_IOFFSET] && access_index_r == index_t'(k)) begin
          ioffset_r[k] <= wdata_r[IADC_W-1:0];
        end
        if (wr_sel[REG_IGAIN] && access_index_r == index_t'(k)) begin
          igain_r[k] <= wdata_r[IGAIN_W-1:0];
        end
      end
    end
  end

  assign o_fe_cfg  = fe_cfg_r;
  assign o_ioffset = ioffset_r;
  assign o_igain   = igain_r;

  // PROTECTION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prot_cfg_r.ovp_en      <= PROT_EN_RESET[PROT_OVP];
      prot_cfg_r.uvp_en      <= PROT_EN_RESET[PROT_UVP];
      prot_cfg_r.aocp_en     <= PROT_EN_RESET[PROT_AOCP];
      prot_cfg_r.otp_en      <= PROT_EN_RESET[PROT_OTP];
      prot_cfg_r.ocp_en      <= PROT_EN_RESET[PROT_OCP];
      prot_cfg_r.ovp_thr     <= OVP_CFG_RESET[PV_THR_W-1:0];
      prot_cfg_r.ovp_deb     <= OVP_CFG_RESET[PV_DEB_LSB+:8];
      prot_cfg_r.uvp_thr     <= UVP_CFG_RESET[PV_THR_W-1:0];
      prot_cfg_r.uvp_deb     <= UVP_CFG_RESET[PV_DEB_LSB+:8];
      prot_cfg_r.aocp_thr    <= AOCP_THR_RESET[ITOT_W-2:0];
      prot_cfg_r.aocp_deb    <= AOCP_DEB_RESET[15:0];
      prot_cfg_r.otp_thr     <= OTP_CFG_RESET[TEMP_W-1:0];
      prot_cfg_r.otp_hyst    <= OTP_CFG_RESET[OTP_HYST_LSB+:TEMP_W];
      prot_cfg_r.otp_deb     <= OTP_CFG_RESET[OTP_DEB_LSB+:8];
      prot_cfg_r.ocp_cnt     <= OCP_CNT_RESET[7:0];
      prot_cfg_r.hiccup_time <= HICCUP_CFG_RESET[15:0];
      prot_cfg_r.retry_max   <= HICCUP_CFG_RESET[HICCUP_RETRY_LSB+:8];
      prot_cfg_r.pg_win      <= PG_WIN_RESET[6:0];
      prot_cfg_r.uvp_arm     <= UVP_ARM_RESET[11:0];
    end else begin
      if (wr_sel[REG_PROT_EN]) begin
        prot_cfg_r.ovp_en  <= wdata_r[PROT_OVP];
        prot_cfg_r.uvp_en  <= wdata_r[PROT_UVP];
        prot_cfg_r.aocp_en <= wdata_r[PROT_AOCP];
        prot_cfg_r.otp_en  <= wdata_r[PROT_OTP];
        prot_cfg_r.ocp_en  <= wdata_r[PROT_OCP];
      end
      if (wr_sel[REG_OVP_CFG]) begin
        prot_cfg_r.ovp_thr <= wdata_r[PV_THR_W-1:0];
        prot_cfg_r.ovp_deb <= wdata_r[PV_DEB_LSB+:8];
      end
      if (wr_sel[REG_UVP_CFG]) begin
        prot_cfg_r.uvp_thr <= wdata_r[PV_THR_W-1:0];
        prot_cfg_r.uvp_deb <= wdata_r[PV_DEB_LSB+:8];
      end
      if (wr_sel[REG_AOCP_THR]) prot_cfg_r.aocp_thr <= wdata_r[ITOT_W-2:0];
      if (wr_sel[REG_AOCP_DEB]) prot_cfg_r.aocp_deb <= wdata_r[15:0];
      if (wr_sel[REG_OTP_CFG]) begin
        prot_cfg_r.otp_thr  <= wdata_r[TEMP_W-1:0];
        prot_cfg_r.otp_hyst <= wdata_r[OTP_HYST_LSB+:TEMP_W];
        prot_cfg_r.otp_deb  <= wdata_r[OTP_DEB_LSB+:8];
      end
      if (wr_sel[REG_OCP_CNT]) prot_cfg_r.ocp_cnt <= wdata_r[7:0];
      if (wr_sel[REG_HICCUP_CFG]) begin
        prot_cfg_r.hiccup_time <= wdata_r[15:0];
        prot_cfg_r.retry_max   <= wdata_r[HICCUP_RETRY_LSB+:8];
      end
      if (wr_sel[REG_PG_WIN]) prot_cfg_r.pg_win <= wdata_r[6:0];
      if (wr_sel[REG_UVP_ARM]) prot_cfg_r.uvp_arm <= wdata_r[11:0];
    end
  end

  assign o_prot_cfg        = prot_cfg_r;
  // The clears leave in the cycle of the write, so the protection unit applies them at the
  // edge that ends it, as every other write, and a read right after sees them.
  assign o_fault_clr_latch = wr_sel[REG_FAULT_CLR] && wdata_r[FAULT_CLR_LATCH];
  assign o_fault_clr_log   = wr_sel[REG_FAULT_CLR] && wdata_r[FAULT_CLR_LOG];

  // TRANSIENT RESPONDER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tr_cfg_r.up_lvl      <= TR_UP_LVL_RESET[6:0];
      tr_cfg_r.up_slope    <= TR_UP_SLOPE_RESET[7:0];
      tr_cfg_r.dn_lvl      <= TR_DN_LVL_RESET[6:0];
      tr_cfg_r.dn_slope    <= TR_DN_SLOPE_RESET[7:0];
      tr_cfg_r.ovl_width   <= TR_OVL_WIDTH_RESET[11:0];
      tr_cfg_r.blank_width <= TR_BLANK_WIDTH_RESET[11:0];
      tr_cfg_r.brake       <= TR_CTRL_RESET[TR_CTRL_BRAKE];
      tr_cfg_r.timed       <= TR_CTRL_RESET[TR_CTRL_TIMED];
    end else begin
      if (wr_sel[REG_TR_UP_LVL]) tr_cfg_r.up_lvl <= wdata_r[6:0];
      if (wr_sel[REG_TR_UP_SLOPE]) tr_cfg_r.up_slope <= wdata_r[7:0];
      if (wr_sel[REG_TR_DN_LVL]) tr_cfg_r.dn_lvl <= wdata_r[6:0];
      if (wr_sel[REG_TR_DN_SLOPE]) tr_cfg_r.dn_slope <= wdata_r[7:0];
      if (wr_sel[REG_TR_OVL_WIDTH]) tr_cfg_r.ovl_width <= wdata_r[11:0];
      if (wr_sel[REG_TR_BLANK_WIDTH]) tr_cfg_r.blank_width <= wdata_r[11:0];
      if (wr_sel[REG_TR_CTRL]) begin
        tr_cfg_r.brake <= wdata_r[TR_CTRL_BRAKE];
        tr_cfg_r.timed <= wdata_r[TR_CTRL_TIMED];
      end
    end
  end

  assign o_tr_cfg = tr_cfg_r;

  // TELEMETRY AND CALIBRATION
  // The ENERGY_LO read latches the high word at the edge that registers the low word.
  ph_mask_t cal_err_clear;

  assign cal_err_clear = wr_sel[REG_CAL_ERR] ? wdata_r[NUM_PHASES-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tel_cfg_r.window   <= TELEM_CFG_RESET[3:0];
      energy_hi_r        <= '0;
      cal_cfg_r.interval <= CAL_INTERVAL_RESET[15:0];
      cal_err_r          <= '0;
    end else begin
      if (wr_sel[REG_TELEM_CFG]) tel_cfg_r.window <= wdata_r[3:0];
      if (setup && !i_pwrite && setup_hit[REG_ENERGY_LO]) begin
        energy_hi_r <= i_tel_res.energy[47:32];
      end
      if (wr_sel[REG_CAL_INTERVAL]) cal_cfg_r.interval <= wdata_r[15:0];
      cal_err_r <= (cal_err_r & ~cal_err_clear) | i_cal_err_evt;
    end
  end

  assign o_tel_cfg = tel_cfg_r;
  assign o_cal_cfg = cal_cfg_r;

  // COMPENSATOR TUNING
  // A write with ABORT never changes MODE or MIX, and every other accepted TUNE_CTRL write
  // happens outside a run.
  logic tune_ctrl_wr;

  assign tune_ctrl_wr = wr_sel[REG_TUNE_CTRL] && !wdata_r[TUNE_CTRL_ABORT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tune_cfg_r <= tune_reset();
    end else begin
      if (tune_ctrl_wr) begin
        tune_cfg_r.mode      <= wdata_r[TUNE_CTRL_MODE];
        tune_cfg_r.mix_start <= wdata_r[TUNE_CTRL_MIX_LSB+:TUNE_MIX_W];
      end
      if (wr_sel[REG_TUNE_FREQ]) tune_cfg_r.freq <= wdata_r[TUNE_PHASE_W-1:0];
      if (wr_sel[REG_TUNE_AMP]) tune_cfg_r.amp <= wdata_r[TUNE_AMP_W-1:0];
      if (wr_sel[REG_TUNE_AVG]) tune_cfg_r.avg <= wdata_r[2:0];
      if (wr_sel[REG_TUNE_SETTLE]) tune_cfg_r.settle <= wdata_r[7:0];
      if (wr_sel[REG_TUNE_PM_TARGET]) tune_cfg_r.pm_target <= wdata_r[TUNE_ANGLE_W-1:0];
      if (wr_sel[REG_TUNE_GTOL]) tune_cfg_r.gtol <= wdata_r[3:0];
      if (wr_sel[REG_TUNE_PTOL]) tune_cfg_r.ptol <= wdata_r[TUNE_ANGLE_W-1:0];
      if (wr_sel[REG_TUNE_MAX_ITER]) tune_cfg_r.max_iter <= wdata_r[7:0];
      if (wr_sel[REG_TUNE_TIMEOUT]) tune_cfg_r.timeout <= wdata_r[15:0];
    end
  end

  // The START write carries MODE and MIX to the tuner in its own cycle, so a run starts with
  // the values written together with START.
  always_comb begin
    o_tune_cfg = tune_cfg_r;
    if (tune_ctrl_wr) begin
      o_tune_cfg.mode      = wdata_r[TUNE_CTRL_MODE];
      o_tune_cfg.mix_start = wdata_r[TUNE_CTRL_MIX_LSB+:TUNE_MIX_W];
    end
  end

  assign o_tune_start = wr_sel[REG_TUNE_CTRL] && wdata_r[TUNE_CTRL_START];
  assign o_tune_abort = wr_sel[REG_TUNE_CTRL] && wdata_r[TUNE_CTRL_ABORT];

  // i_pprot carries no meaning for this slave
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  a_active_takes_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> (active_r == $past(
      shadow_r
  )));

  a_penable_with_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  logic apb_setup;
  logic apb_access;
  logic apb_write_access;

  assign apb_setup = i_psel && !i_penable;
  assign apb_access = i_psel && i_penable;
  assign apb_write_access = apb_access && i_pwrite;

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_access |-> $past(apb_setup));

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_setup |=> apb_access);

  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_access |-> $stable(i_paddr));

  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_access |-> $stable(i_pwrite));

  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_write_access |-> $stable(i_pwdata));

  a_strobe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_write_access |-> $stable(i_pstrb));

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_response_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pslverr || o_vid_wr) |-> apb_access);

  a_commit_at_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |-> (i_commit_point && !ctrl_r.hold && !i_table_busy));

  a_active_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_commit |=> $stable(active_r));

  a_recalc_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_recalc |=> !o_table_recalc);

  a_irq_matches_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  a_bank0_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_locked[0] |=> $stable(coef_r[0]));

  a_bank1_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_locked[1] |=> $stable(coef_r[1]));

  a_set_in_use_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_set != coef_set_e'(2'd3));

  a_tune_cfg_kept_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tune_busy |=> $stable(tune_cfg_r));

  a_tune_pulses_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tune_start || o_tune_abort || o_coef_sel_wr) |-> wr);

  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr |-> apb_write_access && (i_pwdata == wdata_r));

  a_decode_onehot :
  assert property (@(posedge i_clk) $onehot0(setup_hit));
`endif

endmodule
