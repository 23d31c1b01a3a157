// Run control, knob rules and pending copy of the compensator tuner.
module tvr_tune_ctrl
  import tvr_pkg::*;
#(
    parameter  int unsigned TIMEOUT_SHIFT = TUNE_TIMEOUT_SHIFT,
    localparam int unsigned NUM_BANKS     = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // injection and window settings go to the measurement
    input  tune_cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_start,
    input  logic                         i_abort,
    input  logic                         i_coef_sel_wr,
    input  logic                         i_coef_sel,
    input  coef_bank_t                   i_bank0,
    input  coef_bank_t                   i_bank1,
    input  logic                         i_en,
    input  logic                         i_open_loop,
    input  rail_state_e                  i_rail_state,
    input  logic                         i_ramping,
    input  vid_t                         i_vid_target,
    input  vid_t                         i_ramp_code,
    input  logic                         i_fault,
    input  logic                         i_tr_active,
    input  ph_cnt_t                      i_active_cnt,
    input  period_t                      i_period,
    input  coef_set_e                    i_set_active,
    input  logic                         i_tuned_taken,
    input  logic                         i_clamp_evt,
    input  logic                         i_result_valid,
    input  tune_mag_t                    i_mag_u,
    input  tune_mag_t                    i_mag_d,
    input  tune_angle_t                  i_margin,
    output logic                         o_run,
    output logic                         o_restart,
    output coef_bank_t                   o_tuned,
    output logic                         o_tuned_new,
    output logic                         o_tuned_sel,
    output logic         [NUM_BANKS-1:0] o_bank_lock,
    output tune_status_t                 o_status,
    output logic                         o_done_evt,
    output logic                         o_abort_evt
);

  // WIDTHS AND CONSTANTS
  localparam int unsigned COEF_IDX_W = 2;
  localparam int unsigned TIMER_W = $bits(i_cfg.timeout) + TIMEOUT_SHIFT;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned DIFF_W = TUNE_MAG_W + 1;
  localparam int unsigned RAW_K_W = TUNE_K_W + 1;
  localparam int unsigned RAW_MIX_W = TUNE_MIX_W + 1;  // signed
  localparam int unsigned STATE_W = 4;
  localparam int unsigned ITER_W = $bits(i_cfg.max_iter);

  localparam tune_k_t K_START = tune_k_t'(1 << TUNE_K_FRAC);
  localparam tune_k_t K_MIN = tune_k_t'(TUNE_K_MIN);
  localparam tune_k_t K_MAX = tune_k_t'(TUNE_K_MAX);
  localparam tune_mix_t MIX_ONE = tune_mix_t'(TUNE_MIX_ONE);
  localparam logic [SHIFT_W-1:0] SHIFT_FIRST = SHIFT_W'(TUNE_GAIN_SHIFT_FIRST);
  localparam logic [SHIFT_W-1:0] SHIFT_LAST = SHIFT_W'(TUNE_GAIN_SHIFT_LAST);
  localparam tune_mix_t MIX_STEP_FIRST = tune_mix_t'(TUNE_MIX_STEP_FIRST);
  localparam logic signed [RAW_MIX_W-1:0] MIX_ONE_WIDE = RAW_MIX_W'(TUNE_MIX_ONE);

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE       = 4'd0,
    ST_COMPUTE    = 4'd1,  // engine builds the pending copy
    ST_OFFER      = 4'd2,  // copy complete, waiting for the compensator to take it
    ST_MEASURE    = 4'd3,  // waiting for a window result
    ST_EVAL_DIFF  = 4'd4,
    ST_EVAL_ABS   = 4'd5,
    ST_EVAL_TEST  = 4'd6,
    ST_DECIDE     = 4'd7,
    ST_STEP_SHIFT = 4'd8,
    ST_STEP_ADD   = 4'd9,
    ST_STEP_CLAMP = 4'd10
  } state_e;

  // RUN STATE
  state_e                          state_r;
  state_e                          state_nxt;
  logic                            busy;
  logic                            mode_r;  // 1 gain and phase
  ph_cnt_t                         cnt_r;
  period_t                         period_r;
  logic         [   NUM_BANKS-1:0] run_mask_r;  // banks the run builds from
  logic         [   NUM_BANKS-1:0] use_mask_r;  // banks of the copy the compensator took
  logic         [     TIMER_W-1:0] remain_r;
  logic                            run_r;
  logic                            restart_r;
  logic                            new_r;
  logic                            sel_r;
  logic                            done_evt_r;
  logic                            abort_evt_r;

  // START CHECKS
  logic                            start_req;
  logic                            rail_ok;
  logic                            denom_equal;
  logic                            refuse;
  tune_cause_e                     refuse_cause;

  // ABORTS
  logic                            abort;
  tune_cause_e                     abort_cause;
  logic                            limit_hit;
  logic                            iter_hit;

  // WINDOW EVALUATION
  logic signed  [      DIFF_W-1:0] diff_r;
  tune_mag_t                       tol_r;
  tune_angle_t                     pdiff_r;
  tune_mag_t                       abs_diff_r;
  logic         [TUNE_ANGLE_W-1:0] abs_pdiff_r;
  logic                            u_above_r;  // MAG_U > MAG_D, lower K
  logic                            margin_low_r;  // below target, raise a
  logic                            gain_ok_r;
  logic                            phase_ok_r;
  logic                            converged;
  logic         [      ITER_W-1:0] iter_inc;
  logic                            gain_turn_r;  // phase mode: this window makes a gain step
  logic                            step_gain;
  logic                            step_null;

  // KNOBS
  tune_k_t                         k_r;
  tune_mix_t                       mix_r;
  logic         [     SHIFT_W-1:0] shift_r;
  logic         [     SHIFT_W-1:0] shift_nxt;
  tune_mix_t                       mix_step_r;
  tune_mix_t                       mix_step_nxt;
  logic                            gain_dir_r;  // direction of the previous gain step, 1 down
  logic                            gain_seen_r;
  logic                            mix_dir_r;  // direction of the previous phase step, 1 up
  logic                            mix_seen_r;
  logic                            k_limit_r;  // previous gain step ended at a limit
  logic                            mix_limit_r;
  logic                            step_gain_r;
  tune_k_t                         k_delta_r;
  logic         [     RAW_K_W-1:0] k_raw_r;
  logic signed  [   RAW_MIX_W-1:0] mix_wide;
  logic signed  [   RAW_MIX_W-1:0] mix_step_wide;
  logic signed  [   RAW_MIX_W-1:0] mix_raw_r;
  logic                            at_limit;
  tune_k_t                         k_clamped;
  tune_mix_t                       mix_clamped;

  // ENGINE
  logic                            eng_start_r;
  logic                            eng_busy;
  logic                            eng_wr;
  logic         [  COEF_IDX_W-1:0] eng_wr_idx;
  coef_b_t                         eng_wr_b;
  logic                            eng_done;

  // STATUS
  tune_status_t                    status_r;

  assign busy = (state_r != ST_IDLE);

  // START CHECKS
  // START with ABORT does nothing outside a run.
  assign start_req = i_start && !i_abort && !busy;
  assign rail_ok = i_en && (i_rail_state == RAIL_RUN) && !i_ramping &&
      (i_ramp_code == i_vid_target) && !i_open_loop && !i_tr_active;
  assign denom_equal = (i_bank0.a1 == i_bank1.a1) && (i_bank0.a2 == i_bank1.a2) &&
      (i_bank0.a3 == i_bank1.a3);

  always_comb begin
    refuse = 1'b1;
    if (i_fault) begin
      refuse_cause = TUNE_REFUSE_FAULT;
    end else if (!rail_ok) begin
      refuse_cause = TUNE_REFUSE_RAIL;
    end else if ((i_cfg.freq == '0) || i_cfg.freq[TUNE_PHASE_W-1]) begin
      refuse_cause = TUNE_REFUSE_FREQ;
    end else if (i_cfg.mode && !denom_equal) begin
      refuse_cause = TUNE_REFUSE_DENOM;
    end else begin
      refuse = 1'b0;
      refuse_cause = TUNE_CAUSE_NONE;
    end
  end

  // ABORT PRIORITY
  // Window results give the last two causes, so any other cause wins over them and over a
  // convergence in the same cycle.
  assign limit_hit = (state_r == ST_STEP_CLAMP) && at_limit &&
      (step_gain_r ? k_limit_r : mix_limit_r);
  assign iter_hit = (state_r == ST_DECIDE) && !converged && (iter_inc == i_cfg.max_iter);

  always_comb begin
    abort = busy;
    if (i_fault) begin
      abort_cause = TUNE_ABORT_FAULT;
    end else if (!i_en || i_open_loop) begin
      abort_cause = TUNE_ABORT_EN;
    end else if ((i_rail_state != RAIL_RUN) || i_ramping || (i_ramp_code != i_vid_target)) begin
      abort_cause = TUNE_ABORT_RAMP;
    end else if (i_tr_active) begin
      abort_cause = TUNE_ABORT_TRANSIENT;
    end else if ((i_active_cnt != cnt_r) || (i_period != period_r)) begin
      abort_cause = TUNE_ABORT_COMMIT;
    end else if (i_coef_sel_wr) begin
      abort_cause = TUNE_ABORT_COEF_SEL;
    end else if (i_abort) begin
      abort_cause = TUNE_ABORT_REQUEST;
    end else if (remain_r[TIMER_W-1:1] == '0) begin
      abort_cause = TUNE_ABORT_TIMEOUT;
    end else if (i_clamp_evt) begin
      abort_cause = TUNE_ABORT_CLAMP;
    end else if (limit_hit) begin
      abort_cause = TUNE_ABORT_LIMIT;
    end else if (iter_hit) begin
      abort_cause = TUNE_ABORT_ITER;
    end else begin
      abort = 1'b0;
      abort_cause = TUNE_CAUSE_NONE;
    end
  end

  // WINDOW EVALUATION
  // The tests take three stages of one add each. The results are held in the status
  // registers, so the evaluation reads them from there.
  assign iter_inc  = status_r.iter + 1'b1;
  assign converged = gain_ok_r && (!mode_r || phase_ok_r);
  assign step_gain = !mode_r || gain_turn_r;
  assign step_null = step_gain ? gain_ok_r : phase_ok_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_EVAL_DIFF) begin
      diff_r  <= $signed({1'b0, status_r.mag_u}) - $signed({1'b0, status_r.mag_d});
      tol_r   <= status_r.mag_d >> i_cfg.gtol;
      pdiff_r <= status_r.margin - i_cfg.pm_target;
    end

    if (state_r == ST_EVAL_ABS) begin
      abs_diff_r   <= diff_r[DIFF_W-1] ? TUNE_MAG_W'(-diff_r) : TUNE_MAG_W'(diff_r);
      abs_pdiff_r  <= pdiff_r[TUNE_ANGLE_W-1] ? TUNE_ANGLE_W'(-pdiff_r) : TUNE_ANGLE_W'(pdiff_r);
      u_above_r    <= !diff_r[DIFF_W-1] && (diff_r != '0);
      margin_low_r <= pdiff_r[TUNE_ANGLE_W-1];
    end

    if (state_r == ST_EVAL_TEST) begin
      gain_ok_r  <= (abs_diff_r <= tol_r);
      phase_ok_r <= (abs_pdiff_r <= i_cfg.ptol);
    end
  end

  // STEP RULES
  assign mix_wide = $signed({1'b0, mix_r});
  assign mix_step_wide = $signed({1'b0, mix_step_r});

  always_comb begin
    shift_nxt = shift_r;
    if (gain_seen_r && (u_above_r != gain_dir_r) && (shift_r != SHIFT_LAST)) begin
      shift_nxt = shift_r + 1'b1;
    end

    mix_step_nxt = mix_step_r;
    if (mix_seen_r && (margin_low_r != mix_dir_r) && (mix_step_r != tune_mix_t'(1))) begin
      mix_step_nxt = mix_step_r >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_STEP_SHIFT) begin
      k_delta_r <= k_r >> shift_nxt;
    end

    if (state_r == ST_STEP_ADD) begin
      k_raw_r <= u_above_r ? RAW_K_W'(k_r) - RAW_K_W'(k_delta_r) :
          RAW_K_W'(k_r) + RAW_K_W'(k_delta_r);
      mix_raw_r <= margin_low_r ? mix_wide + mix_step_wide : mix_wide - mix_step_wide;
    end
  end

  // A step ends at a limit when the clamp stops it short or when it starts at the limit it
  // pushes against.
  always_comb begin
    k_clamped   = k_raw_r[TUNE_K_W-1:0];
    mix_clamped = mix_raw_r[TUNE_MIX_W-1:0];
    if (step_gain_r) begin
      if (u_above_r) begin
        at_limit = (k_r == K_MIN) || (k_raw_r < RAW_K_W'(K_MIN));
        if (k_raw_r < RAW_K_W'(K_MIN)) begin
          k_clamped = K_MIN;
        end
      end else begin
        at_limit = (k_r == K_MAX) || (k_raw_r > RAW_K_W'(K_MAX));
        if (k_raw_r > RAW_K_W'(K_MAX)) begin
          k_clamped = K_MAX;
        end
      end
    end else begin
      if (margin_low_r) begin
        at_limit = (mix_r == MIX_ONE) || (mix_raw_r > MIX_ONE_WIDE);
        if (mix_raw_r > MIX_ONE_WIDE) begin
          mix_clamped = MIX_ONE;
        end
      end else begin
        at_limit = (mix_r == '0) || mix_raw_r[RAW_MIX_W-1];
        if (mix_raw_r[RAW_MIX_W-1]) begin
          mix_clamped = '0;
        end
      end
    end
  end

  // STATE MACHINE
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (start_req && !refuse) begin
          state_nxt = ST_COMPUTE;
        end
      end
      ST_COMPUTE: begin
        if (eng_done) begin
          state_nxt = ST_OFFER;
        end
      end
      ST_OFFER: begin
        if (i_tuned_taken) begin
          state_nxt = ST_MEASURE;
        end
      end
      ST_MEASURE: begin
        if (i_result_valid) begin
          state_nxt = ST_EVAL_DIFF;
        end
      end
      ST_EVAL_DIFF: state_nxt = ST_EVAL_ABS;
      ST_EVAL_ABS: state_nxt = ST_EVAL_TEST;
      ST_EVAL_TEST: state_nxt = ST_DECIDE;
      ST_DECIDE: begin
        if (converged) begin
          state_nxt = ST_IDLE;
        end else if (step_null) begin
          state_nxt = ST_MEASURE;
        end else begin
          state_nxt = ST_STEP_SHIFT;
        end
      end
      ST_STEP_SHIFT: state_nxt = ST_STEP_ADD;
      ST_STEP_ADD: state_nxt = ST_STEP_CLAMP;
      ST_STEP_CLAMP: state_nxt = ST_COMPUTE;
      default: state_nxt = ST_IDLE;
    endcase

    if (abort) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // RUN CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r      <= 1'b0;
      cnt_r       <= '0;
      period_r    <= '0;
      run_mask_r  <= '0;
      use_mask_r  <= '0;
      remain_r    <= '0;
      run_r       <= 1'b0;
      restart_r   <= 1'b0;
      new_r       <= 1'b0;
      sel_r       <= 1'b0;
      eng_start_r <= 1'b0;
      done_evt_r  <= 1'b0;
      abort_evt_r <= 1'b0;
    end else begin
      restart_r   <= 1'b0;
      eng_start_r <= 1'b0;
      done_evt_r  <= 1'b0;
      abort_evt_r <= 1'b0;

      if (busy) begin
        remain_r <= remain_r - 1'b1;
      end

      // The take pulse follows the take edge by a cycle, and the copy may already be in use
      // when an abort lands in that cycle, so the banks it came from are recorded even then.
      if (i_tuned_taken) begin
        new_r      <= 1'b0;
        use_mask_r <= run_mask_r;
      end

      if (abort) begin
        run_r       <= 1'b0;
        new_r       <= 1'b0;
        sel_r       <= 1'b0;
        abort_evt_r <= 1'b1;
      end else if (start_req) begin
        if (refuse) begin
          abort_evt_r <= 1'b1;
        end else begin
          mode_r      <= i_cfg.mode;
          cnt_r       <= i_active_cnt;
          period_r    <= i_period;
          run_mask_r  <= i_cfg.mode ? '1 : (i_coef_sel ? 2'b10 : 2'b01);
          remain_r    <= TIMER_W'(i_cfg.timeout) << TIMEOUT_SHIFT;
          eng_start_r <= 1'b1;
        end
      end else begin
        unique case (state_r)
          ST_COMPUTE: begin
            if (eng_done) begin
              new_r <= 1'b1;
              sel_r <= 1'b1;
            end
          end
          ST_OFFER: begin
            if (i_tuned_taken) begin
              run_r     <= 1'b1;
              restart_r <= 1'b1;
            end
          end
          ST_DECIDE: begin
            if (converged) begin
              run_r      <= 1'b0;
              done_evt_r <= 1'b1;
            end
          end
          ST_STEP_CLAMP: begin
            eng_start_r <= 1'b1;
          end
          default: begin
          end
        endcase

        // A COEF_SEL write outside a run returns the compensator to the banks.
        if (!busy && i_coef_sel_wr) begin
          sel_r <= 1'b0;
        end
      end
    end
  end

  // KNOBS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_r         <= '0;
      mix_r       <= '0;
      shift_r     <= SHIFT_FIRST;
      mix_step_r  <= MIX_STEP_FIRST;
      gain_dir_r  <= 1'b0;
      gain_seen_r <= 1'b0;
      mix_dir_r   <= 1'b0;
      mix_seen_r  <= 1'b0;
      k_limit_r   <= 1'b0;
      mix_limit_r <= 1'b0;
      gain_turn_r <= 1'b1;
      step_gain_r <= 1'b1;
    end else if (start_req && !refuse) begin
      k_r         <= K_START;
      mix_r       <= i_cfg.mode ? i_cfg.mix_start : (i_coef_sel ? MIX_ONE : '0);
      shift_r     <= SHIFT_FIRST;
      mix_step_r  <= MIX_STEP_FIRST;
      gain_seen_r <= 1'b0;
      mix_seen_r  <= 1'b0;
      k_limit_r   <= 1'b0;
      mix_limit_r <= 1'b0;
      gain_turn_r <= 1'b1;
    end else if (!abort) begin
      unique case (state_r)
        ST_DECIDE: begin
          if (!converged) begin
            gain_turn_r <= !step_gain;
            step_gain_r <= step_gain;
          end
        end
        ST_STEP_SHIFT: begin
          if (step_gain_r) begin
            shift_r     <= shift_nxt;
            gain_dir_r  <= u_above_r;
            gain_seen_r <= 1'b1;
          end else begin
            mix_step_r <= mix_step_nxt;
            mix_dir_r  <= margin_low_r;
            mix_seen_r <= 1'b1;
          end
        end
        ST_STEP_CLAMP: begin
          if (step_gain_r) begin
            k_r       <= k_clamped;
            k_limit_r <= at_limit;
          end else begin
            mix_r       <= mix_clamped;
            mix_limit_r <= at_limit;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // COEFFICIENT ENGINE
  tvr_tune_engine u_engine (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (eng_start_r),
      .i_stop  (abort),
      .i_k     (k_r),
      .i_mix   (mix_r),
      .i_bank0 (i_bank0),
      .i_bank1 (i_bank1),
      .o_busy  (eng_busy),
      .o_wr    (eng_wr),
      .o_wr_idx(eng_wr_idx),
      .o_wr_b  (eng_wr_b),
      .o_done  (eng_done)
  );

  // PENDING COPY
  // The engine writes only while the copy is not offered, and the denominator is copied at
  // the start, when no copy is offered either.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tuned <= '0;
    end else begin
      if (start_req && !refuse) begin
        o_tuned.a1 <= i_coef_sel ? i_bank1.a1 : i_bank0.a1;
        o_tuned.a2 <= i_coef_sel ? i_bank1.a2 : i_bank0.a2;
        o_tuned.a3 <= i_coef_sel ? i_bank1.a3 : i_bank0.a3;
      end
      if (eng_wr && !abort) begin
        unique case (eng_wr_idx)
          2'd0: o_tuned.b0 <= eng_wr_b;
          2'd1: o_tuned.b1 <= eng_wr_b;
          2'd2: o_tuned.b2 <= eng_wr_b;
          default: o_tuned.b3 <= eng_wr_b;
        endcase
      end
    end
  end

  // STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else if (abort) begin
      status_r.done  <= 1'b1;
      status_r.cause <= abort_cause;
      if (iter_hit && (abort_cause == TUNE_ABORT_ITER)) begin
        status_r.iter <= iter_inc;
      end
    end else if (start_req) begin
      status_r.done      <= 1'b1;
      status_r.converged <= 1'b0;
      status_r.cause     <= refuse_cause;
      if (!refuse) begin
        status_r.done <= 1'b0;
        status_r.iter <= '0;
      end
    end else begin
      unique case (state_r)
        ST_COMPUTE: begin
          if (eng_done) begin
            status_r.k   <= k_r;
            status_r.mix <= mix_r;
            status_r.b0  <= o_tuned.b0;
            status_r.b1  <= o_tuned.b1;
            status_r.b2  <= o_tuned.b2;
            status_r.b3  <= o_tuned.b3;
          end
        end
        ST_MEASURE: begin
          if (i_result_valid) begin
            status_r.mag_u  <= i_mag_u;
            status_r.mag_d  <= i_mag_d;
            status_r.margin <= i_margin;
          end
        end
        ST_DECIDE: begin
          if (converged) begin
            status_r.done      <= 1'b1;
            status_r.converged <= 1'b1;
          end else begin
            status_r.iter <= iter_inc;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    o_status      = status_r;
    o_status.busy = busy;
  end

  // BANK LOCK
  // A copy taken at the edge where a run ends is in use before its take pulse arrives, so the
  // pulse holds the run's banks locked for that cycle.
  assign o_bank_lock = ((busy || sel_r || i_tuned_taken) ? run_mask_r : '0) |
      ((i_set_active == SET_TUNED) ? use_mask_r : '0);

  assign o_run = run_r;
  assign o_restart = restart_r;
  // The COEF_SEL access phase is masked in the compensator, not here, because a path from the
  // register block through this unit to the take cannot meet timing.
  assign o_tuned_new = new_r;
  assign o_tuned_sel = sel_r;
  assign o_done_evt = done_evt_r;
  assign o_abort_evt = abort_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic out_of_reset_r;  // the last edge was out of reset

  always_ff @(posedge i_clk) out_of_reset_r <= i_rst_n;

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= ST_STEP_CLAMP);

  a_run_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> busy);

  a_copy_written_unoffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_wr |-> !new_r);

  a_offer_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_r |-> (state_r == ST_OFFER) && sel_r);

  a_engine_in_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_busy |-> state_r == ST_COMPUTE);

  a_knobs_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy |-> (k_r >= K_MIN) && (mix_r <= MIX_ONE));

  a_shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (shift_r >= SHIFT_FIRST) && (shift_r <= SHIFT_LAST));

  a_mix_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mix_step_r >= tune_mix_t'(1)) && (mix_step_r <= MIX_STEP_FIRST));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_evt_r && abort_evt_r));

  a_done_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_evt_r || abort_evt_r |-> status_r.done && !busy);

  a_take_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset_r && i_tuned_taken |-> new_r || $past(
      new_r
  ));
`endif

endmodule
