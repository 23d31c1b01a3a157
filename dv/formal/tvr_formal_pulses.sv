// One-pulse-per-period proof harness: DPWM arming and edge schedule of one free phase.
module tvr_formal_pulses
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
#(
    parameter int unsigned SMALL_PERIOD = 1700,  // fine steps
    parameter int unsigned EDGE_MODE = 2  // 0 trailing edge, 1 dual edge, 2 either
) (
    input logic     i_clk,
    input ph_idx_t  i_phase,
    input pwm_cfg_t i_cfg,
    input logic     i_commit,
    input ph_cnt_t  i_count,
    input trim_t    i_trim,
    input span_t    i_ton_raw,
    input logic     i_diode_emu
);

  // SMALL BUILD RANGES, fine steps
  // Dead times and minimum times are the register ranges scaled by a quarter.
  localparam int unsigned SMALL_DT_MAX = 127;
  localparam int unsigned SMALL_TON_MIN_MAX = 255;
  localparam int unsigned SMALL_TOFF_MIN_MAX = 255;

  localparam int unsigned START_STAGES = 3;  // edge unit output to the output register
  localparam int unsigned OFFSET_MUL_W = PERIOD_W + RECIP_W + PH_IDX_W;
  localparam int unsigned OFFSET_SHIFT = 20;

  // RESET
  // Reset is applied in the first cycle only. Every register of the design is reset, so a later
  // reset leads back to the same states.
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // ACTIVE CONFIGURATION, with the period fixed
  pwm_cfg_t cfg;
  period_t  ton_period;

  always_comb begin
    cfg        = i_cfg;
    cfg.period = period_t'(SMALL_PERIOD);
    if (EDGE_MODE < 2) begin
      cfg.dual_edge = EDGE_MODE[0];
    end
  end

  assign ton_period = period_t'(SMALL_PERIOD);

  // PHASE TABLE ENTRY, as the phase manager computes it
  // Every entry is a constant, so the table replaces the multiplier.
  logic  active;
  span_t offset;

  assign active = (PH_CNT_W'(i_phase) < i_count);

  always_comb begin
    offset = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      for (int n = 1; n <= NUM_PHASES; n++) begin
        if ((i_phase == ph_idx_t'(k)) && (i_count == ph_cnt_t'(n))) begin
          offset = span_t'((OFFSET_MUL_W'(k) * OFFSET_MUL_W'(SMALL_PERIOD) *
                            OFFSET_MUL_W'(recip_of(ph_cnt_t'(n))) +
                            (OFFSET_MUL_W'(1) << (OFFSET_SHIFT - 1))) >> OFFSET_SHIFT);
        end
      end
    end
  end

  // DESIGN UNDER PROOF
  // Every module, port and internal name the proof uses is in this section.
  logic             period_tick;
  logic             commit_point;
  logic             start_evt;  // pulse start at the edge unit output
  logic       [1:0] engine_busy;

  coarse_t          now;
  coarse_t          now_lead;
  gen_t             arm_gen;
  time_t            arm_t0;
  gen_terms_t       terms;
  gen_t             terms_gen;
  gate_evt_t        hs_evt;
  gate_evt_t        ls_evt;
  pulse_cfg_t       lead_cfg;
  logic             isample;

  tvr_dpwm_timebase u_timebase (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_period      (cfg.period),
      .o_now         (now),
      .o_now_lead    (now_lead),
      .o_commit_point(commit_point),
      .o_period_tick (period_tick),
      .o_arm_gen     (arm_gen),
      .o_arm_t0      (arm_t0)
  );

  tvr_dpwm_terms u_terms (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_arm_gen  (arm_gen),
      .o_terms    (terms),
      .o_terms_gen(terms_gen)
  );

  tvr_dpwm_edge u_edge (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_now       (now),
      .i_now_lead  (now_lead),
      .i_arm_t0    (arm_t0),
      .i_terms     (terms),
      .i_terms_gen (terms_gen),
      .i_ton_raw   (i_ton_raw),
      .i_ton_period(ton_period),
      .i_active    (active),
      .i_diode_emu (i_diode_emu),
      .i_offset    (offset),
      .i_trim      (i_trim),
      .o_hs_evt    (hs_evt),
      .o_ls_evt    (ls_evt),
      .o_lead_cfg  (lead_cfg),
      .o_isample   (isample)
  );

  assign start_evt   = ls_evt.start;
  assign engine_busy = {u_edge.g_engine[1].u_pulse.busy_r, u_edge.g_engine[0].u_pulse.busy_r};

  // INPUT GUARANTEES
  // Configuration, count and trims change together, and only in the cycle after a commit.
  logic     commit_r;
  ph_idx_t  phase_r;
  pwm_cfg_t cfg_r;
  ph_cnt_t  count_r;
  trim_t    trim_r;

  always_ff @(posedge i_clk) begin
    commit_r <= i_commit && rst_n;
    phase_r  <= i_phase;
    cfg_r    <= i_cfg;
    count_r  <= i_count;
    trim_r   <= i_trim;
  end

  always_comb begin
    if (!init_r) begin
      assume (i_phase == phase_r);
    end
    assume (i_phase < ph_idx_t'(NUM_PHASES));
    assume (!i_commit || commit_point);
    assume (i_count >= ph_cnt_t'(1));
    assume (i_count <= ph_cnt_t'(NUM_PHASES));
    assume (i_cfg.dt_rise <= dt_t'(SMALL_DT_MAX));
    assume (i_cfg.dt_fall <= dt_t'(SMALL_DT_MAX));
    assume (i_cfg.ton_min <= TON_MIN_W'(SMALL_TON_MIN_MAX));
    assume (i_cfg.toff_min <= TOFF_MIN_W'(SMALL_TOFF_MIN_MAX));
    assume (i_cfg.toff_min >= TOFF_MIN_W'(i_cfg.dt_rise) + TOFF_MIN_W'(i_cfg.dt_fall));
    if (!init_r && !commit_r) begin
      assume (i_cfg == cfg_r);
      assume (i_count == count_r);
      assume (i_trim == trim_r);
    end

    // on-time: duty times the period, shifted by 12
    assume (i_ton_raw <= (span_t'(SMALL_PERIOD) << SUB_W));
  end

  // PULSE STARTS AT THE OUTPUT REGISTER
  logic [START_STAGES-1:0] start_pipe_r;
  logic                    start;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      start_pipe_r <= '0;
    end else begin
      start_pipe_r <= {start_pipe_r[START_STAGES-2:0], start_evt};
    end
  end

  assign start = start_pipe_r[START_STAGES-1];

  // STARTS PER MASTER PERIOD
  // A window runs from one period tick to the next. The phase is due a pulse in it when it is
  // active at the opening tick.
  logic [1:0] ticks_r;
  logic       due_r;
  logic       due_last_r;  // due in the window before
  logic [1:0] starts_r;
  logic [1:0] starts;
  logic       due;
  logic       check;

  assign due = period_tick ? active : due_r;
  assign starts = (period_tick ? 2'd0 : starts_r) + 2'(start);
  assign check = (ticks_r != '0) && period_tick;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ticks_r    <= '0;
      due_r      <= 1'b0;
      due_last_r <= 1'b0;
      starts_r   <= '0;
    end else begin
      starts_r <= (starts == 2'd3) ? starts_r : starts;
      if (period_tick) begin
        ticks_r    <= (ticks_r == 2'd3) ? ticks_r : ticks_r + 2'd1;
        due_r      <= active;
        due_last_r <= due_r;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_no_start_before_tick : assert ((ticks_r != '0) || period_tick || !start);
      a_at_most_one : assert (starts <= 2'(due));
      a_one_per_period : assert (!check || (starts_r == 2'(due_r)));
    end
  end

  // COUNT CHANGES AND ADD-BACK
  // The commit in one window sets the count of the next. A phase dropped at one commit and
  // added back at the next has only its dropped pulse in flight, so an engine that is busy at
  // the add-back holds that pulse.
  logic       active_r;
  logic       readd;
  logic       changed_r;  // count changed at the commit of this window
  logic [1:0] changes_r;  // count changed for the window now open, and the one before
  logic       due_before_r;  // due two windows back
  logic [1:0] held_r;  // engines busy at the add-back and not yet free
  logic       released_r;

  assign readd = commit_r && active && !active_r && !due_r && due_last_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r     <= 1'b0;
      changed_r    <= 1'b0;
      changes_r    <= '0;
      due_before_r <= 1'b0;
      held_r       <= '0;
      released_r   <= 1'b0;
    end else begin
      active_r <= active;
      if (commit_r && (i_count != count_r)) begin
        changed_r <= 1'b1;
      end else if (period_tick) begin
        changed_r <= 1'b0;
      end
      if (period_tick) begin
        changes_r    <= {changes_r[0], changed_r};
        due_before_r <= due_last_r;
      end
      if (readd) begin
        held_r     <= engine_busy;
        released_r <= 1'b0;
      end else begin
        held_r <= held_r & engine_busy;
        if ((held_r & ~engine_busy) != '0) begin
          released_r <= 1'b1;
        end
      end
    end
  end

  // REACHABILITY
  // Checks that close the first window of an added phase, or the first after a drop. The
  // add-back and two changes in a row need a third period, so only the three-period tasks
  // define TVR_FORMAL_DEEP.
  logic change;

  assign change = check && (ticks_r >= 2'd2) && (due_r != due_last_r);

  always_comb begin
    if (rst_n) begin
      c_add : cover (change && due_r);
      c_drop : cover (change && !due_r);
      c_both_busy : cover ((ticks_r != '0) && (engine_busy == 2'b11));
`ifdef TVR_FORMAL_DEEP
      c_readd_held : cover (readd && (engine_busy != '0));
      c_readd_checked : cover (check && due_r && !due_last_r && due_before_r && released_r);
      c_two_changes : cover (check && (changes_r == 2'b11));
`endif
    end
  end

endmodule
