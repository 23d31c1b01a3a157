// Commit atomicity proof harness for the register block.
module tvr_formal_regs
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input addr_t        i_paddr,
    input logic         i_psel,
    input logic         i_penable,
    input logic         i_pwrite,
    input logic  [31:0] i_pwdata,
    input logic  [ 3:0] i_pstrb,
    input logic  [ 2:0] i_pprot,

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

  logic                                     pready;
  logic       [          31:0]              prdata;
  logic                                     pslverr;
  logic                                     irq;
  pwm_cfg_t                                 pwm_cfg;
  pwm_cfg_t                                 pwm_shadow;
  logic                                     commit;
  logic                                     table_recalc;
  ctrl_t                                    ctrl;
  sp_cfg_t                                  sp_cfg;
  comp_cfg_t                                comp_cfg;
  coef_bank_t                               coef_bank0;
  coef_bank_t                               coef_bank1;
  fe_cfg_t                                  fe_cfg;
  logic       [NUM_PHASES-1:0][ IADC_W-1:0] ioffset;
  logic       [NUM_PHASES-1:0][IGAIN_W-1:0] igain;
  prot_cfg_t                                prot_cfg;
  tr_cfg_t                                  tr_cfg;
  auto_cfg_t                                auto_cfg;
  tel_cfg_t                                 tel_cfg;
  cal_cfg_t                                 cal_cfg;
  duty_t                                    duty_ol;
  logic                                     vid_wr;
  vid_t                                     vid_wdata;
  logic                                     fault_clr_latch;
  logic                                     fault_clr_log;
  tune_cfg_t                                tune_cfg;
  logic                                     tune_start;
  logic                                     tune_abort;
  logic                                     coef_sel_wr;

  tvr_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_paddr            (i_paddr),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_pready           (pready),
      .o_prdata           (prdata),
      .o_pslverr          (pslverr),
      .o_irq              (irq),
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
      .o_vid_wr           (vid_wr),
      .o_vid_wdata        (vid_wdata),
      .o_fault_clr_latch  (fault_clr_latch),
      .o_fault_clr_log    (fault_clr_log),
      .o_tune_cfg         (tune_cfg),
      .o_tune_start       (tune_start),
      .o_tune_abort       (tune_abort),
      .o_coef_sel_wr      (coef_sel_wr),
      .i_commit_point     (i_commit_point),
      .i_table_busy       (i_table_busy),
      .i_rail_state       (i_rail_state),
      .i_fault            (i_fault),
      .i_pgood            (i_pgood),
      .i_cal_ready        (i_cal_ready),
      .i_ramping          (i_ramping),
      .i_comp_set         (i_comp_set),
      .i_comp_duty        (i_comp_duty),
      .i_vid_target       (i_vid_target),
      .i_ramp_code        (i_ramp_code),
      .i_ref_code         (i_ref_code),
      .i_active_cnt       (i_active_cnt),
      .i_iph_filt         (i_iph_filt),
      .i_itotal           (i_itotal),
      .i_fault_log        (i_fault_log),
      .i_retry_cnt        (i_retry_cnt),
      .i_fault_locked     (i_fault_locked),
      .i_tel_res          (i_tel_res),
      .i_scale            (i_scale),
      .i_scale_valid      (i_scale_valid),
      .i_tune_status      (i_tune_status),
      .i_bank_lock        (i_bank_lock),
      .i_ramp_done_evt    (i_ramp_done_evt),
      .i_fault_evt        (i_fault_evt),
      .i_dvfs_conflict_evt(i_dvfs_conflict_evt),
      .i_sample_drop_evt  (i_sample_drop_evt),
      .i_cal_err_evt      (i_cal_err_evt),
      .i_isat_evt         (i_isat_evt),
      .i_telem_done_evt   (i_telem_done_evt),
      .i_ph_change_evt    (i_ph_change_evt),
      .i_transient_evt    (i_transient_evt),
      .i_tune_done_evt    (i_tune_done_evt),
      .i_tune_abort_evt   (i_tune_abort_evt)
  );

  // HISTORY
  logic init_r = 1'b1;
  logic live_r;  // previous cycle was out of reset
  logic commit_r;
  pwm_cfg_t active_r;
  pwm_cfg_t shadow_r;

  always_ff @(posedge i_clk) begin
    init_r   <= 1'b0;
    live_r   <= i_rst_n;
    commit_r <= commit;
    active_r <= pwm_cfg;
    shadow_r <= pwm_shadow;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_commit_gated : assert (!commit || (i_commit_point && !ctrl.hold && !i_table_busy));
    end
    if (!init_r && live_r) begin
      a_active_only_at_commit : assert (commit_r || (pwm_cfg == active_r));
      a_active_takes_shadow : assert (!commit_r || (pwm_cfg == shadow_r));
    end
  end

  // REACHABILITY
  logic write_at_commit_r;

  always_ff @(posedge i_clk) begin
    write_at_commit_r <= commit && u_regs.wr;
  end

  always_comb begin
    if (!init_r && live_r) begin
      c_commit_moves : cover (commit_r && (pwm_cfg.period != active_r.period));
      c_write_at_commit : cover (write_at_commit_r && (pwm_shadow != pwm_cfg));
    end
  end

endmodule
