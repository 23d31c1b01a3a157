// Multiphase digital PWM: time base, shared on-time multiplier, edge schedules and gate outputs.
module tvr_dpwm
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  pwm_cfg_t                               i_cfg,
    input  logic                                   i_commit,
    input  ph_cnt_t                                i_active_cnt,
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

  localparam int unsigned HALF_W = PERIOD_W / 2;
  localparam int unsigned PP_W = DUTY_W + HALF_W;
  localparam int unsigned PRODUCT_W = DUTY_W + PERIOD_W;
  localparam int unsigned DUTY_SHIFT = 12;
  localparam int unsigned TERM_STAGES = 3;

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
  // ton_raw = (duty * P) >> 12, split over two stages; each result carries its period.
  duty_t                   duty_r;
  logic    [     PP_W-1:0] pp_lo_r;
  logic    [     PP_W-1:0] pp_hi_r;
  period_t                 pp_period_r;
  span_t                   ton_raw_r;
  period_t                 ton_period_r;
  logic    [PRODUCT_W-1:0] product;

  assign product = PRODUCT_W'(pp_lo_r) + (PRODUCT_W'(pp_hi_r) << HALF_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      duty_r       <= '0;
      pp_lo_r      <= '0;
      pp_hi_r      <= '0;
      pp_period_r  <= '0;
      ton_raw_r    <= '0;
      ton_period_r <= '0;
    end else begin
      if (i_open_loop) begin
        duty_r <= i_duty_ol;
      end else if (i_duty_valid) begin
        duty_r <= i_duty;
      end
      pp_lo_r      <= PP_W'(duty_r) * PP_W'(i_cfg.period[HALF_W-1:0]);
      pp_hi_r      <= PP_W'(duty_r) * PP_W'(i_cfg.period[PERIOD_W-1:HALF_W]);
      pp_period_r  <= i_cfg.period;
      ton_raw_r    <= span_t'(product >> DUTY_SHIFT);
      ton_period_r <= pp_period_r;
    end
  end

  // GENERATION TERMS
  // Every setting and edge term that is the same for all phases of a commit generation is
  // formed here once, ahead of the arming.
  gen_terms_t               terms;
  gen_t                     terms_gen;
  pulse_cfg_t [NUM_GEN-1:0] bank;
  span_t      [NUM_GEN-1:0] ton_sel;

  // Settings per generation. The entry of the present generation follows the active
  // configuration, which changes only at the commit edge that also starts the generation.
  pulse_cfg_t               gen_cfg;
  pulse_cfg_t               bank_r    [NUM_GEN];
  span_t                    ton_hold_r[NUM_GEN];
  logic       [NUM_GEN-1:0] ton_live;

  always_comb begin
    gen_cfg           = '0;
    gen_cfg.period    = i_cfg.period;
    gen_cfg.dual_edge = i_cfg.dual_edge;
    gen_cfg.dither    = i_cfg.dither;
    gen_cfg.diode_emu = i_cfg.diode_emu;
    gen_cfg.dt_rise   = i_cfg.dt_rise;
    gen_cfg.dt_fall   = i_cfg.dt_fall;
    gen_cfg.ton_min   = i_cfg.ton_min;
    gen_cfg.toff_min  = i_cfg.toff_min;
    gen_cfg.de_thr    = i_cfg.de_thr;
  end

  // An entry is read only by pulses of its own generation, armed after it is written.
  always_ff @(posedge i_clk) begin
    bank_r[arm_gen] <= gen_cfg;
    for (int g = 0; g < NUM_GEN; g++) begin
      if (ton_live[g]) begin
        ton_hold_r[g] <= ton_raw_r;
      end
    end
  end

  // a pulse keeps the last on-time computed with its own period
  always_comb begin
    for (int g = 0; g < NUM_GEN; g++) begin
      ton_live[g] = (ton_period_r == bank_r[g].period);
      bank[g]     = bank_r[g];
      ton_sel[g]  = ton_live[g] ? ton_raw_r : ton_hold_r[g];
    end
  end

  // EDGE TERMS
  // Stage 1: differences of the settings
  gen_t       gen1_r;
  logic       dual1_r;
  rel_t       dtr1_r;  // 16*DT_RISE
  rel_t       p8_1_r;  // 8*P
  rel_t       p16_1_r;  // 16*P
  rel_t       ton_min8_1_r;
  rel_t       ton_min16_1_r;
  rel_t       toff8_1_r;
  rel_t       span1_r;  // 16*(P - TOFF_MIN)
  rel_t       margin_te1_r;
  rel_t       centre_on1_r;
  rel_t       on_lo1_r;
  rel_t       hi_dual1_r;
  rel_t       lo_dual1_r;

  // Stage 2: bounds
  gen_t       gen2_r;
  logic       dual2_r;
  rel_t       dtr2_r;
  rel_t       p8_2_r;
  rel_t       p16_2_r;
  rel_t       toff8_2_r;
  rel_t       margin_te2_r;
  rel_t       centre_on2_r;
  rel_t       on_lo2_r;
  rel_t       on_hi2_r;
  rel_t       hi_te2_r;
  rel_t       lo_te2_r;
  rel_t       hi_dual2_r;
  rel_t       lo_dual2_r;

  // Stage 3: terms of the pulse mode
  gen_t       gen3_r;
  gen_terms_t terms_r;

  rel_t       dt_rise_rel;
  rel_t       toff_rel;
  rel_t       ton_min_rel;
  rel_t       period_rel;

  assign dt_rise_rel = rel_t'(i_cfg.dt_rise);
  assign toff_rel    = rel_t'(i_cfg.toff_min);
  assign ton_min_rel = rel_t'(i_cfg.ton_min);
  assign period_rel  = rel_t'(i_cfg.period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen1_r <= '0;
      gen2_r <= '0;
      gen3_r <= '0;
    end else begin
      gen1_r <= arm_gen;
      gen2_r <= gen1_r;
      gen3_r <= gen2_r;
    end
  end

  // The terms are read only at an arming, after their generation tag has changed.
  always_ff @(posedge i_clk) begin
    dual1_r           <= i_cfg.dual_edge;
    dtr1_r            <= dt_rise_rel <<< SUB_W;
    p8_1_r            <= period_rel <<< (SUB_W - 1);
    p16_1_r           <= period_rel <<< SUB_W;
    ton_min8_1_r      <= ton_min_rel <<< (SUB_W - 1);
    ton_min16_1_r     <= ton_min_rel <<< SUB_W;
    toff8_1_r         <= toff_rel <<< (SUB_W - 1);
    span1_r           <= (period_rel - toff_rel) <<< SUB_W;
    margin_te1_r      <= (dt_rise_rel - toff_rel) <<< SUB_W;
    centre_on1_r      <= (period_rel <<< (SUB_W - 1)) - (dt_rise_rel <<< SUB_W);
    on_lo1_r          <= (toff_rel <<< (SUB_W - 1)) - (dt_rise_rel <<< SUB_W);
    hi_dual1_r        <= (period_rel <<< SUB_W) - (toff_rel <<< (SUB_W - 1));
    lo_dual1_r        <= (period_rel + ton_min_rel) <<< (SUB_W - 1);

    dual2_r           <= dual1_r;
    dtr2_r            <= dtr1_r;
    p8_2_r            <= p8_1_r;
    p16_2_r           <= p16_1_r;
    toff8_2_r         <= toff8_1_r;
    margin_te2_r      <= margin_te1_r;
    centre_on2_r      <= centre_on1_r;
    on_lo2_r          <= on_lo1_r;
    on_hi2_r          <= centre_on1_r - ton_min8_1_r;
    hi_te2_r          <= dtr1_r + span1_r;
    lo_te2_r          <= dtr1_r + ((ton_min16_1_r < span1_r) ? ton_min16_1_r : span1_r);
    hi_dual2_r        <= hi_dual1_r;
    lo_dual2_r        <= (lo_dual1_r < hi_dual1_r) ? lo_dual1_r : hi_dual1_r;

    terms_r.dual_edge <= dual2_r;
    terms_r.x_base    <= dual2_r ? p8_2_r : dtr2_r;
    terms_r.lo        <= dual2_r ? lo_dual2_r : lo_te2_r;
    terms_r.hi        <= dual2_r ? hi_dual2_r : hi_te2_r;
    terms_r.fixed     <= dual2_r ? centre_on2_r : dtr2_r;
    terms_r.on_lo     <= on_lo2_r;
    terms_r.on_hi     <= (on_hi2_r > on_lo2_r) ? on_hi2_r : on_lo2_r;
    terms_r.tail      <= p16_2_r;
    terms_r.margin    <= dual2_r ? -toff8_2_r : margin_te2_r;
  end

  assign terms     = terms_r;
  assign terms_gen = gen3_r;

  // PHASES
  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    gate_evt_t  hs_evt;
    gate_evt_t  ls_evt;
    gen_t       lead_gen;
    pulse_cfg_t cfg;
    logic       active;

    assign active = (PH_CNT_W'(k) < i_active_cnt);

    tvr_dpwm_edge u_edge (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_now      (now),
        .i_now_lead (now_lead),
        .i_arm_gen  (arm_gen),
        .i_arm_t0   (arm_t0),
        .i_terms    (terms),
        .i_terms_gen(terms_gen),
        .i_bank     (bank),
        .i_ton_sel  (ton_sel),
        .i_active   (active),
        .i_offset   (i_offset[k]),
        .i_trim     (i_trim[k]),
        .o_hs_evt   (hs_evt),
        .o_ls_evt   (ls_evt),
        .o_lead_gen (lead_gen),
        .o_isample  (o_isample_req[k])
    );

    // settings of the pulse whose leading edge is in the output stage
    assign cfg = bank[lead_gen];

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
  // terms of a generation are ready a fixed number of edges after its commit
  a_terms_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      arm_gen, TERM_STAGES
  ) == terms_gen) || !$past(
      i_rst_n, TERM_STAGES
  ));

  // one leading edge per active phase in every master period
  ph_mask_t lead_due_r;
  ph_mask_t lead_seen_r;
  ph_mask_t lead_active;
  logic     lead_started_r;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      lead_active[k] = PH_CNT_W'(k) < i_active_cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_due_r     <= '0;
      lead_seen_r    <= '0;
      lead_started_r <= 1'b0;
    end else begin
      lead_seen_r <= (o_period_tick ? '0 : lead_seen_r) | o_phase_start;
      if (o_period_tick) begin
        lead_due_r     <= lead_active;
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
