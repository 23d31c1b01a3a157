// Test-plan cover points, bound into every tvr_top.
module tvr_cover
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 and DVFS ports
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic        i_pready,
    input logic        i_pslverr,
    input logic        i_dvfs_valid,
    input logic        i_dvfs_ack,

    // Gate and ADC ports
    input ph_mask_t i_hs_en,
    input ph_mask_t i_ls_en,
    input logic     i_eadc_strobe,
    input logic     i_fault,

    // Configuration
    input ctrl_t     i_ctrl,
    input pwm_cfg_t  i_pwm_cfg,
    input ph_cnt_t   i_shadow_cnt,
    input comp_cfg_t i_comp_cfg,
    input duty_t     i_duty_ol,

    // Setpoint
    input rail_state_e            i_rail_state,
    input logic                   i_rail_run,
    input logic                   i_soft_diode_emu,
    input logic                   i_dvfs_conflict_evt,
    input logic        [LL_W-1:0] i_loadline_used,

    // Front end, compensator and transient responder
    input logic                                     i_err_valid,
    input ph_mask_t                                 i_iph_valid,
    input logic         [NUM_PHASES-1:0][CUR_W-1:0] i_iph,
    input logic                                     i_duty_valid,
    input duty_t                                    i_duty,
    input logic                                     i_sample_drop_evt,
    input ph_mask_t                                 i_overlap_mask,
    input logic                                     i_blank,
    input logic                                     i_transient_evt,
    input coef_set_e                                i_comp_set,
    input logic         [           1:0]            i_bank_lock,
    input tune_cfg_t                                i_tune_cfg,
    input tune_status_t                             i_tune_status,
    input logic                                     i_tune_done_evt,
    input logic                                     i_tune_abort_evt,

    // Phase manager, balancer and DPWM
    input ph_cnt_t                               i_active_cnt,
    input logic     [NUM_PHASES-1:0][TRIM_W-1:0] i_trim,
    input logic                                  i_period_tick,
    input ph_mask_t                              i_phase_start,
    input ph_mask_t                              i_ocp_trunc_evt,

    // Protection
    input ph_mask_t         i_ocp_sync,
    input logic             i_fault_set,
    input fault_src_e       i_fault_src,
    input logic       [7:0] i_retry_cnt,
    input logic             i_fault_locked,

    // Telemetry and calibration
    input logic                                   i_telem_done_evt,
    input logic     [NUM_PHASES-1:0][SCALE_W-1:0] i_scale,
    input ph_mask_t                               i_scale_valid
);

  localparam int unsigned DE_WINDOW = 6;  // cycles from a low current sample to the low-side turn-off
  localparam int unsigned NEAR = 4;  // cycles counted as the same sample

  // PREVIOUS CYCLE
  ph_cnt_t                                   count_r;
  ph_mask_t                                  hs_r;
  ph_mask_t                                  ls_r;
  logic                                      fault_r;
  rail_state_e                               rail_state_r;
  logic        [           7:0]              retry_r;
  logic                                      locked_r;
  logic                                      overlap_r;
  logic                                      blank_r;
  logic                                      phase_start_any_r;
  logic                                      err_valid_r;
  logic                                      coef_sel_r;
  logic        [      LL_W-1:0]              loadline_r;
  logic        [NUM_PHASES-1:0][SCALE_W-1:0] scale_r;
  ph_mask_t                                  scale_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r           <= '0;
      hs_r              <= '0;
      ls_r              <= '0;
      fault_r           <= 1'b0;
      rail_state_r      <= RAIL_OFF;
      retry_r           <= '0;
      locked_r          <= 1'b0;
      overlap_r         <= 1'b0;
      blank_r           <= 1'b0;
      phase_start_any_r <= 1'b0;
      err_valid_r       <= 1'b0;
      coef_sel_r        <= 1'b0;
      loadline_r        <= '0;
      scale_r           <= '0;
      scale_valid_r     <= '0;
    end else begin
      count_r           <= i_active_cnt;
      hs_r              <= i_hs_en;
      ls_r              <= i_ls_en;
      fault_r           <= i_fault;
      rail_state_r      <= i_rail_state;
      retry_r           <= i_retry_cnt;
      locked_r          <= i_fault_locked;
      overlap_r         <= |i_overlap_mask;
      blank_r           <= i_blank;
      phase_start_any_r <= i_ctrl.en && (|i_phase_start);
      err_valid_r       <= i_err_valid;
      coef_sel_r        <= i_comp_cfg.coef_sel;
      loadline_r        <= i_loadline_used;
      scale_r           <= i_scale;
      scale_valid_r     <= i_scale_valid;
    end
  end

  // EVENTS
  logic     switching;
  logic     count_up;
  logic     count_down;
  logic     fault_rise;
  ph_mask_t active;
  ph_mask_t hs_rise;
  ph_mask_t hs_fall;
  ph_mask_t ls_rise;
  ph_mask_t ls_fall;
  ph_mask_t shed_busy;  // dropped phase still finishing its last pulse
  logic     count_pending;

  assign switching  = i_rail_run && !i_fault;
  assign count_up   = switching && (i_active_cnt > count_r);
  assign count_down = switching && (i_active_cnt < count_r);
  assign fault_rise = i_fault && !fault_r;
  assign count_pending = !i_ctrl.auto_ph && (i_shadow_cnt != i_active_cnt);
  assign hs_rise    = i_hs_en & ~hs_r;
  assign hs_fall    = ~i_hs_en & hs_r;
  assign ls_rise    = i_ls_en & ~ls_r;
  assign ls_fall    = ~i_ls_en & ls_r;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      active[k]    = k < int'(i_active_cnt);
      shed_busy[k] = !active[k] && (hs_r[k] || ls_r[k]);
    end
  end

  // ON-TIME CLAMPS
  duty_t                        duty_used_r;
  logic     [SPAN_W+DUTY_W-1:0] ton_raw_wide;
  span_t                        ton_raw;
  logic     [       SPAN_W+1:0] ton_lo;
  logic     [       SPAN_W+1:0] ton_hi;
  ph_mask_t                     below_min;
  ph_mask_t                     above_max;
  ph_mask_t                     below_min_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_used_r <= '0;
      below_min_r <= '0;
    end else begin
      if (i_ctrl.open_loop) begin
        duty_used_r <= i_duty_ol;
      end else if (i_duty_valid) begin
        duty_used_r <= i_duty;
      end
      below_min_r <= below_min;
    end
  end

  assign ton_raw_wide = (SPAN_W + DUTY_W)'(duty_used_r) * (SPAN_W + DUTY_W)'(i_pwm_cfg.period);
  assign ton_raw = span_t'(ton_raw_wide >> 12);
  assign ton_lo = (SPAN_W + 2)'(i_pwm_cfg.ton_min) << SUB_W;
  assign ton_hi = ((SPAN_W + 2)'(i_pwm_cfg.period) - (SPAN_W + 2)'(i_pwm_cfg.toff_min)) << SUB_W;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      logic signed [SPAN_W+2:0] ton;
      ton = $signed({3'b000, ton_raw}) + (SPAN_W + 3)'($signed(i_trim[k]));
      below_min[k] = ton < $signed({1'b0, ton_lo});
      above_max[k] = ton > $signed({1'b0, ton_hi});
    end
  end

  // LOW SIDE ACROSS THE PERIOD BOUNDARY
  // A dead time that opens at a high-side turn-off and spans a period tick.
  ph_mask_t dead_r;
  ph_mask_t dead_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r      <= '0;
      dead_tick_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (i_hs_en[k] || i_ls_en[k]) begin
          dead_r[k]      <= 1'b0;
          dead_tick_r[k] <= 1'b0;
        end else if (hs_fall[k]) begin
          dead_r[k]      <= 1'b1;
          dead_tick_r[k] <= i_period_tick;
        end else if (dead_r[k] && i_period_tick) begin
          dead_tick_r[k] <= 1'b1;
        end
      end
    end
  end

  // DIODE EMULATION
  // A current sample below DE_THR after the high side turned off arms the entry, and the
  // tri-state lasts until the next turn-on.
  logic                               de_mode;
  logic     [$clog2(DE_WINDOW+1)-1:0] de_arm_r      [NUM_PHASES];
  ph_mask_t                           de_enter;
  ph_mask_t                           de_tristate_r;

  assign de_mode = i_pwm_cfg.diode_emu || i_soft_diode_emu;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      de_enter[k] = de_mode && ls_fall[k] && !i_hs_en[k] && (de_arm_r[k] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      de_arm_r      <= '{default: '0};
      de_tristate_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (de_mode && i_iph_valid[k] && ($signed(
                i_iph[k]
            ) < $signed(
                i_pwm_cfg.de_thr
            )) && i_ls_en[k] && !i_hs_en[k]) begin
          de_arm_r[k] <= ($clog2(DE_WINDOW + 1))'(DE_WINDOW);
        end else if (de_arm_r[k] != '0) begin
          de_arm_r[k] <= de_arm_r[k] - 1'b1;
        end
        if (de_enter[k]) begin
          de_tristate_r[k] <= 1'b1;
        end else if (i_hs_en[k] || i_ls_en[k]) begin
          de_tristate_r[k] <= 1'b0;
        end
      end
    end
  end

  // BANK SWITCH AND TRANSIENT ENTRY
  logic [3:0] since_sel_r;
  logic [3:0] since_transient_r;
  logic       sel_change;

  assign sel_change = i_comp_cfg.coef_sel != coef_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_sel_r       <= '1;
      since_transient_r <= '1;
    end else begin
      if (sel_change) begin
        since_sel_r <= '0;
      end else if (since_sel_r != '1) begin
        since_sel_r <= since_sel_r + 1'b1;
      end
      if (i_transient_evt) begin
        since_transient_r <= '0;
      end else if (since_transient_r != '1) begin
        since_transient_r <= since_transient_r + 1'b1;
      end
    end
  end

  // APB ACCESS
  logic apb_done;

  assign apb_done = i_psel && i_penable && i_pready;

  // coefficient writes and their bank
  logic coef_wr;
  logic coef_bank;

  assign coef_wr   = apb_done && i_pwrite && (i_paddr[11:6] == ADDR_COEF_BASE[11:6]);
  assign coef_bank = i_paddr[5];

  // COVER POINTS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Phase count reached, and a step up and down from each count, while the rail switches
  c_count_1 :
  cover property (switching && i_active_cnt == 4'd1);
  if (NUM_PHASES >= 2) begin : g_count_2
    c_count_2 :
    cover property (switching && i_active_cnt == 4'd2);
    c_add_from_1 :
    cover property (count_up && count_r == 4'd1);
    c_drop_from_2 :
    cover property (count_down && count_r == 4'd2);
  end
  if (NUM_PHASES >= 3) begin : g_count_3
    c_count_3 :
    cover property (switching && i_active_cnt == 4'd3);
    c_add_from_2 :
    cover property (count_up && count_r == 4'd2);
    c_drop_from_3 :
    cover property (count_down && count_r == 4'd3);
  end
  if (NUM_PHASES >= 4) begin : g_count_4
    c_count_4 :
    cover property (switching && i_active_cnt == 4'd4);
    c_add_from_3 :
    cover property (count_up && count_r == 4'd3);
    c_drop_from_4 :
    cover property (count_down && count_r == 4'd4);
  end
  if (NUM_PHASES >= 5) begin : g_count_5
    c_count_5 :
    cover property (switching && i_active_cnt == 4'd5);
    c_add_from_4 :
    cover property (count_up && count_r == 4'd4);
    c_drop_from_5 :
    cover property (count_down && count_r == 4'd5);
  end
  if (NUM_PHASES >= 6) begin : g_count_6
    c_count_6 :
    cover property (switching && i_active_cnt == 4'd6);
    c_add_from_5 :
    cover property (count_up && count_r == 4'd5);
    c_drop_from_6 :
    cover property (count_down && count_r == 4'd6);
  end
  if (NUM_PHASES >= 7) begin : g_count_7
    c_count_7 :
    cover property (switching && i_active_cnt == 4'd7);
    c_add_from_6 :
    cover property (count_up && count_r == 4'd6);
    c_drop_from_7 :
    cover property (count_down && count_r == 4'd7);
  end
  if (NUM_PHASES >= 8) begin : g_count_8
    c_count_8 :
    cover property (switching && i_active_cnt == 4'd8);
    c_add_from_7 :
    cover property (count_up && count_r == 4'd7);
    c_drop_from_8 :
    cover property (count_down && count_r == 4'd8);
  end
  if (NUM_PHASES >= 9) begin : g_count_9
    c_count_9 :
    cover property (switching && i_active_cnt == 4'd9);
    c_add_from_8 :
    cover property (count_up && count_r == 4'd8);
    c_drop_from_9 :
    cover property (count_down && count_r == 4'd9);
  end
  if (NUM_PHASES >= 10) begin : g_count_10
    c_count_10 :
    cover property (switching && i_active_cnt == 4'd10);
    c_add_from_9 :
    cover property (count_up && count_r == 4'd9);
    c_drop_from_10 :
    cover property (count_down && count_r == 4'd10);
  end
  if (NUM_PHASES >= 11) begin : g_count_11
    c_count_11 :
    cover property (switching && i_active_cnt == 4'd11);
    c_add_from_10 :
    cover property (count_up && count_r == 4'd10);
    c_drop_from_11 :
    cover property (count_down && count_r == 4'd11);
  end
  if (NUM_PHASES >= 12) begin : g_count_12
    c_count_12 :
    cover property (switching && i_active_cnt == 4'd12);
    c_add_from_11 :
    cover property (count_up && count_r == 4'd11);
    c_drop_from_12 :
    cover property (count_down && count_r == 4'd12);
  end
  c_auto_add :
  cover property (i_ctrl.auto_ph && count_up);
  c_auto_drop :
  cover property (i_ctrl.auto_ph && count_down);

  // Pulse modes and clamps
  c_trail_dither :
  cover property (switching && !i_pwm_cfg.dual_edge && i_pwm_cfg.dither && (|i_phase_start));
  c_dual_dither :
  cover property (switching && i_pwm_cfg.dual_edge && i_pwm_cfg.dither && (|i_phase_start));
  c_ton_min_clamp :
  cover property (switching && |(i_phase_start & active & below_min));
  c_toff_min_clamp :
  cover property (switching && |(i_phase_start & active & above_max));
  c_ton_min_shed :
  cover property (count_down && |(below_min_r & shed_busy));
  c_ls_on_next_period :
  cover property (switching && |(ls_rise & dead_r & (dead_tick_r |{NUM_PHASES{i_period_tick}})));
  c_diode_emu_enter :
  cover property (|de_enter);
  c_diode_emu_leave :
  cover property (|(de_tristate_r & hs_rise));
  c_diode_emu_soft_start :
  cover property (i_soft_diode_emu && (|de_enter));

  // Protection
  c_ocp_truncate :
  cover property (|i_ocp_trunc_evt);
  c_ocp_shed_phase :
  cover property (|(i_ocp_sync & shed_busy));
  c_fault_ovp :
  cover property (i_fault_set && i_fault_src == FLT_OVP);
  c_fault_uvp :
  cover property (i_fault_set && i_fault_src == FLT_UVP);
  c_fault_otp :
  cover property (i_fault_set && i_fault_src == FLT_OTP);
  c_fault_ocp_count :
  cover property (i_fault_set && i_fault_src == FLT_OCP);
  c_fault_aocp :
  cover property (i_fault_set && i_fault_src == FLT_AOCP);
  c_hiccup_restart :
  cover property (i_ctrl.hiccup_en && i_retry_cnt == retry_r + 8'd1);
  c_retry_limit :
  cover property (i_fault_locked && !locked_r);
  c_fault_soft_start :
  cover property (fault_rise && rail_state_r == RAIL_SOFT);
  c_fault_phase_change :
  cover property (fault_rise && (|shed_busy));
  c_fault_overlap :
  cover property (fault_rise && overlap_r);

  // Transient responder
  c_step_up_overlap :
  cover property ((|i_overlap_mask) && !overlap_r);
  c_release_blank :
  cover property (i_blank && !blank_r);
  c_coef_lock_selected :
  cover property (coef_wr && i_pslverr && coef_bank == i_comp_cfg.coef_sel);
  c_coef_lock_tuned :
  cover property (coef_wr && i_pslverr && coef_bank != i_comp_cfg.coef_sel &&
      i_comp_set != coef_set_e'(coef_bank) && i_bank_lock[coef_bank]);
  c_coef_write_beside_tuned :
  cover property (coef_wr && !i_pslverr && i_comp_set == SET_TUNED);
  c_bank_switch_transient :
  cover property ((sel_change && since_transient_r <= 4'(NEAR))
      || (i_transient_evt && since_sel_r <= 4'(NEAR)));

  // Compensator tuning
  // A run's status settles by the cycle after its event.
  logic tune_end_r;
  logic tune_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tune_end_r   <= 1'b0;
      tune_abort_r <= 1'b0;
    end else begin
      tune_end_r   <= i_tune_done_evt;
      tune_abort_r <= i_tune_abort_evt;
    end
  end

  c_tune_converged_gain :
  cover property (tune_end_r && i_tune_status.converged && !i_tune_cfg.mode);
  c_tune_converged_phase :
  cover property (tune_end_r && i_tune_status.converged && i_tune_cfg.mode);
  c_tune_refuse_rail :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_REFUSE_RAIL);
  c_tune_refuse_fault :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_REFUSE_FAULT);
  c_tune_refuse_freq :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_REFUSE_FREQ);
  c_tune_refuse_denom :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_REFUSE_DENOM);
  c_tune_abort_fault :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_FAULT);
  c_tune_abort_en :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_EN);
  c_tune_abort_ramp :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_RAMP);
  c_tune_abort_transient :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_TRANSIENT);
  c_tune_abort_commit :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_COMMIT);
  c_tune_abort_clamp :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_CLAMP);
  c_tune_abort_limit :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_LIMIT);
  c_tune_abort_iter :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_ITER);
  c_tune_abort_timeout :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_TIMEOUT);
  c_tune_abort_request :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_REQUEST);
  c_tune_abort_coef_sel :
  cover property (tune_abort_r && i_tune_status.cause == TUNE_ABORT_COEF_SEL);

  // Rail sequence and targets
  c_rail_off :
  cover property (i_rail_state == RAIL_OFF && rail_state_r != RAIL_OFF);
  c_rail_wait_cal :
  cover property (i_rail_state == RAIL_WAIT_CAL);
  c_rail_search :
  cover property (i_rail_state == RAIL_SEARCH);
  c_rail_soft_start :
  cover property (i_rail_state == RAIL_SOFT);
  c_rail_run :
  cover property (i_rail_state == RAIL_RUN);
  c_rail_fault :
  cover property (i_rail_state == RAIL_FAULT);
  c_dvfs_soft_start :
  cover property (i_dvfs_valid && !i_dvfs_ack && i_rail_state == RAIL_SOFT);
  c_dvfs_apb_race :
  cover property (i_dvfs_conflict_evt);
  c_loadline_step :
  cover property (i_rail_run && i_loadline_used != loadline_r);

  // Error samples
  c_strobe_skip :
  cover property (phase_start_any_r && !i_eadc_strobe);
  c_sample_drop :
  cover property (i_sample_drop_evt);
  c_sample_replaced :
  cover property (i_sample_drop_evt && err_valid_r);

  // Registers, telemetry and calibration
  c_apb_error :
  cover property (apb_done && i_pslverr);
  c_telem_window :
  cover property (i_telem_done_evt);
  c_energy_lo_read :
  cover property (apb_done && !i_pwrite && !i_pslverr && i_paddr == ADDR_ENERGY_LO);
  c_scale_change :
  cover property (|(scale_valid_r & i_scale_valid) && (i_scale != scale_r));

endmodule

bind tvr_top tvr_cover u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_psel             (i_psel),
    .i_penable          (i_penable),
    .i_pwrite           (i_pwrite),
    .i_paddr            (i_paddr),
    .i_pready           (o_pready),
    .i_pslverr          (o_pslverr),
    .i_dvfs_valid       (i_dvfs_valid),
    .i_dvfs_ack         (o_dvfs_ack),
    .i_hs_en            (o_hs_en),
    .i_ls_en            (o_ls_en),
    .i_eadc_strobe      (o_eadc_strobe),
    .i_fault            (o_fault),
    .i_ctrl             (ctrl),
    .i_pwm_cfg          (pwm_cfg),
    .i_shadow_cnt       (pwm_shadow.phase_cnt),
    .i_comp_cfg         (comp_cfg),
    .i_duty_ol          (duty_ol),
    .i_rail_state       (rail_state),
    .i_rail_run         (rail_run),
    .i_soft_diode_emu   (soft_diode_emu),
    .i_dvfs_conflict_evt(dvfs_conflict_evt),
    .i_loadline_used    (u_setpoint.ll_use_r),
    .i_err_valid        (err_valid),
    .i_iph_valid        (iph_valid),
    .i_iph              (iph),
    .i_duty_valid       (duty_valid),
    .i_duty             (duty),
    .i_sample_drop_evt  (sample_drop_evt),
    .i_overlap_mask     (overlap_mask),
    .i_blank            (blank),
    .i_transient_evt    (transient_evt),
    .i_comp_set         (comp_set),
    .i_bank_lock        (bank_lock),
    .i_tune_cfg         (tune_cfg),
    .i_tune_status      (tune_status),
    .i_tune_done_evt    (tune_done_evt),
    .i_tune_abort_evt   (tune_abort_evt),
    .i_active_cnt       (active_cnt),
    .i_trim             (trim),
    .i_period_tick      (period_tick),
    .i_phase_start      (phase_start),
    .i_ocp_trunc_evt    (ocp_trunc_evt),
    .i_ocp_sync         (ocp_sync),
    .i_fault_set        (u_protect.fault_set),
    .i_fault_src        (u_protect.set_src),
    .i_retry_cnt        (retry_cnt),
    .i_fault_locked     (fault_locked),
    .i_telem_done_evt   (telem_done_evt),
    .i_scale            (scale),
    .i_scale_valid      (scale_valid)
);
