// Multiphase digital PWM: time base, shared on-time multiplier, edge schedules and gate outputs.
module tvr_dpwm
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  pwm_cfg_t                               i_cfg,
    input  logic                                   i_commit,
    input  ph_mask_t                               i_active,
    input  logic     [NUM_PHASES-1:0][ SPAN_W-1:0] i_offset,
    input  logic     [NUM_PHASES-1:0][ TRIM_W-1:0] i_trim,
    input  logic                                   i_duty_valid,
    input  duty_t                                  i_duty,
    input  logic                                   i_open_loop,
    input  duty_t                                  i_duty_ol,
    input  logic                                   i_run,
    input  logic                                   i_pre_bias,
    input  logic                                   i_fault,
    input  ph_mask_t                               i_ocp,
    input  logic                                   i_blank,
    input  logic                                   i_brake,
    input  ph_mask_t                               i_overlap_mask,
    input  ph_mask_t                               i_iph_valid,
    input  logic     [NUM_PHASES-1:0][  CUR_W-1:0] i_iph,
    input  logic     [NUM_PHASES-1:0][SCALE_W-1:0] i_scale,
    output ph_mask_t                               o_hs_en,
    output ph_mask_t                               o_ls_en,
    output logic     [NUM_PHASES-1:0][  TAP_W-1:0] o_hs_tap,
    output logic     [NUM_PHASES-1:0][  TAP_W-1:0] o_ls_tap,
    output logic                                   o_commit_point,
    output logic                                   o_period_tick,
    output ph_mask_t                               o_phase_start,
    output ph_mask_t                               o_isample_req,
    output ph_mask_t                               o_edge_evt,
    output ph_mask_t                               o_ocp_trunc_evt
);

  // TIME BASE
  coarse_t now;
  coarse_t now_lead;
  gen_t    arm_gen;
  time_t   arm_t0;

  tvr_dpwm_timebase u_timebase (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_period      (i_cfg.period),
      .o_now         (now),
      .o_now_lead    (now_lead),
      .o_commit_point(o_commit_point),
      .o_period_tick (o_period_tick),
      .o_arm_gen     (arm_gen),
      .o_arm_t0      (arm_t0)
  );

  // DUTY AND ON-TIME
  span_t   ton_raw;
  period_t ton_period;

  tvr_dpwm_ontime u_ontime (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_period    (i_cfg.period),
      .i_duty_valid(i_duty_valid),
      .i_duty      (i_duty),
      .i_open_loop (i_open_loop),
      .i_duty_ol   (i_duty_ol),
      .o_ton_raw   (ton_raw),
      .o_ton_period(ton_period)
  );

  // GENERATION TERMS
  gen_terms_t terms;
  gen_t       terms_gen;

  tvr_dpwm_terms u_terms (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_arm_gen  (arm_gen),
      .o_terms    (terms),
      .o_terms_gen(terms_gen)
  );

  // PHASES
  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    gate_evt_t  hs_evt;
    gate_evt_t  ls_evt;
    pulse_cfg_t cfg;  // settings of the pulse whose leading edge is in the output stage

    tvr_dpwm_edge u_edge (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_now       (now),
        .i_now_lead  (now_lead),
        .i_arm_t0    (arm_t0),
        .i_terms     (terms),
        .i_terms_gen (terms_gen),
        .i_ton_raw   (ton_raw),
        .i_ton_period(ton_period),
        .i_active    (i_active[k]),
        .i_diode_emu (i_pre_bias),
        .i_offset    (i_offset[k]),
        .i_trim      (i_trim[k]),
        .o_hs_evt    (hs_evt),
        .o_ls_evt    (ls_evt),
        .o_lead_cfg  (cfg),
        .o_isample   (o_isample_req[k])
    );

    tvr_dpwm_phase u_phase (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_now          (now),
        .i_hs_evt       (hs_evt),
        .i_ls_evt       (ls_evt),
        .i_cfg          (cfg),
        .i_scale        (i_scale[k]),
        .i_run          (i_run),
        .i_pre_bias     (i_pre_bias),
        .i_fault        (i_fault),
        .i_ocp          (i_ocp[k]),
        .i_blank        (i_blank),
        .i_brake        (i_brake),
        .i_overlap      (i_overlap_mask[k]),
        .i_iph_valid    (i_iph_valid[k]),
        .i_iph          (i_iph[k]),
        .o_hs_en        (o_hs_en[k]),
        .o_ls_en        (o_ls_en[k]),
        .o_hs_tap       (o_hs_tap[k]),
        .o_ls_tap       (o_ls_tap[k]),
        .o_phase_start  (o_phase_start[k]),
        .o_edge_evt     (o_edge_evt[k]),
        .o_ocp_trunc_evt(o_ocp_trunc_evt[k])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // one leading edge per active phase in every master period
  ph_mask_t lead_due_r;
  ph_mask_t lead_seen_r;
  logic     lead_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_due_r     <= '0;
      lead_seen_r    <= '0;
      lead_started_r <= 1'b0;
    end else begin
      lead_seen_r <= (o_period_tick ? '0 : lead_seen_r) | o_phase_start;
      if (o_period_tick) begin
        lead_due_r     <= i_active;
        lead_started_r <= 1'b1;
      end
    end
  end

  a_one_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_period_tick |-> ((lead_seen_r & o_phase_start) == '0));
  a_lead_per_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_period_tick && lead_started_r) |-> (lead_seen_r == lead_due_r));

  // the active configuration changes only at a commit point
  a_commit_at_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> o_commit_point);
  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_commit
  ) && $past(
      i_rst_n
  ) |-> $stable(
      i_cfg
  ));
`endif

endmodule
