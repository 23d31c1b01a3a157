// One-pulse-per-period proof harness: time base and the edge schedule of one phase.
module tvr_formal_pulses
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
#(
    parameter int unsigned PHASE = 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input pwm_cfg_t i_cfg,
    input logic     i_commit,
    input ph_cnt_t  i_count,
    input trim_t    i_trim,
    input span_t    i_ton_raw,
    input period_t  i_ton_period
);

  localparam int unsigned LEAD_STAGES = 3;  // commit register to the output register
  localparam int unsigned OFFSET_MUL_W = PERIOD_W + RECIP_W + PH_CNT_W;
  localparam int unsigned OFFSET_SHIFT = 20;

  coarse_t now;
  coarse_t now_lead;
  logic commit_point;
  logic period_tick;
  gen_t arm_gen;
  time_t arm_t0;
  gate_evt_t hs_evt;
  gate_evt_t ls_evt;
  pulse_cfg_t pulse_cfg;
  logic isample;

  // PULSE SHAPE
  // The fixed shape leaves only the count and the commits free, which keeps a deep run small.
  pwm_cfg_t cfg;
  trim_t trim;
  span_t ton_raw;
  period_t ton_period;

`ifdef TVR_FORMAL_FIXED_PULSE
  always_comb begin
    cfg           = i_cfg;
    cfg.period    = period_t'(PERIOD_MIN);
    cfg.dual_edge = 1'b0;
    cfg.dither    = 1'b0;
    cfg.diode_emu = 1'b0;
    cfg.dt_rise   = dt_t'(136);
    cfg.dt_fall   = dt_t'(136);
    cfg.ton_min   = TON_MIN_W'(272);
    cfg.toff_min  = TOFF_MIN_W'(544);
  end
  assign trim       = '0;
  assign ton_raw    = span_t'(PERIOD_MIN * 8);
  assign ton_period = period_t'(PERIOD_MIN);
`else
  assign cfg        = i_cfg;
  assign trim       = i_trim;
  assign ton_raw    = i_ton_raw;
  assign ton_period = i_ton_period;
`endif

  // phase table entry, as the phase manager computes it
  logic active;
  span_t offset;
  logic [OFFSET_MUL_W-1:0] offset_product;

  assign active = (ph_cnt_t'(PHASE) < i_count);
  assign offset_product = OFFSET_MUL_W'(PHASE) * OFFSET_MUL_W'(cfg.period) * OFFSET_MUL_W'(recip_of(
      i_count
  )) + (OFFSET_MUL_W'(1) << (OFFSET_SHIFT - 1));
  assign offset = span_t'(offset_product >> OFFSET_SHIFT);

  tvr_dpwm_timebase u_timebase (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_period      (cfg.period),
      .o_now         (now),
      .o_now_lead    (now_lead),
      .o_commit_point(commit_point),
      .o_period_tick (period_tick),
      .o_arm_gen     (arm_gen),
      .o_arm_t0      (arm_t0)
  );

  tvr_dpwm_edge u_edge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (now),
      .i_now_lead  (now_lead),
      .i_arm_gen   (arm_gen),
      .i_arm_t0    (arm_t0),
      .i_cfg       (cfg),
      .i_active    (active),
      .i_offset    (offset),
      .i_trim      (trim),
      .i_ton_raw   (ton_raw),
      .i_ton_period(ton_period),
      .o_hs_evt    (hs_evt),
      .o_ls_evt    (ls_evt),
      .o_cfg       (pulse_cfg),
      .o_isample   (isample)
  );

  // INPUT GUARANTEES
  // Configuration, count and trims change together, and only at a commit.
  logic init_r = 1'b1;
  logic commit_r;
  pwm_cfg_t cfg_r;
  ph_cnt_t count_r;
  trim_t trim_r;

  always_ff @(posedge i_clk) begin
    init_r   <= 1'b0;
    commit_r <= i_commit && i_rst_n;
    cfg_r    <= i_cfg;
    count_r  <= i_count;
    trim_r   <= i_trim;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_commit || commit_point);
    assume (i_cfg.period >= period_t'(PERIOD_MIN));
    assume (i_cfg.period <= period_t'(PERIOD_MAX));
    assume (i_count >= ph_cnt_t'(1));
    assume (i_count <= ph_cnt_t'(NUM_PHASES));
`ifdef TVR_FORMAL_MIN_PERIOD
    assume (i_cfg.period == period_t'(PERIOD_MIN));
`endif
    if (!init_r && !commit_r) begin
      assume (i_cfg == cfg_r);
      assume (i_count == count_r);
      assume (i_trim == trim_r);
    end
  end

  // LEADING EDGES AT THE OUTPUT REGISTER
  logic [LEAD_STAGES-1:0] lead_pipe_r;
  logic lead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_pipe_r <= '0;
    end else begin
      lead_pipe_r <= {lead_pipe_r[LEAD_STAGES-2:0], ls_evt.valid && ls_evt.lead};
    end
  end

  assign lead = lead_pipe_r[LEAD_STAGES-1];

  // LEADING EDGES PER MASTER PERIOD
  // A window runs from one period tick to the next; the phase is active in it when it is
  // active at the opening tick.
  logic started_r;
  logic window_active_r;
  logic [1:0] leads_r;
  logic [1:0] leads;
  logic window_active;

  assign window_active = period_tick ? active : window_active_r;
  assign leads = (period_tick ? 2'd0 : leads_r) + 2'(lead);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r       <= 1'b0;
      window_active_r <= 1'b0;
      leads_r         <= '0;
    end else begin
      leads_r <= (leads == 2'd3) ? leads_r : leads;
      if (period_tick) begin
        started_r       <= 1'b1;
        window_active_r <= active;
      end
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_no_lead_before_start : assert (started_r || period_tick || !lead);
      a_at_most_one : assert (leads <= 2'(window_active));
      a_one_per_period : assert (!(started_r && period_tick) || (leads_r == 2'(window_active_r)));
    end
  end

  // REACHABILITY
  logic [2:0] changes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changes_r <= '0;
    end else if (commit_r && (i_count != count_r) && (changes_r != '1)) begin
      changes_r <= changes_r + 3'd1;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      c_add_and_drop : cover (period_tick && (changes_r >= 3'd2));
    end
  end

endmodule
