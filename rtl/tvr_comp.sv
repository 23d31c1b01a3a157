// Third-order direct form I voltage compensator with a shared history multiplier.
module tvr_comp
  import tvr_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  comp_cfg_t  i_cfg,
    input  coef_bank_t i_bank0,
    input  coef_bank_t i_bank1,
    input  logic       i_err_valid,
    input  err_t       i_err,
    input  logic       i_hold,
    input  logic       i_clear,
    input  duty_t      i_preload,
    input  coef_bank_t i_tuned,
    input  logic       i_tuned_new,
    input  logic       i_tuned_sel,
    input  logic       i_coef_sel_due,
    input  tune_inj_t  i_inj,
    output logic       o_duty_valid,
    output duty_t      o_duty,
    output duty_t      o_duty_u,
    output logic       o_duty_clamp,
    output coef_set_e  o_set_active,
    output logic       o_tuned_taken,
    output logic       o_drop_evt
);

  // WIDTHS
  localparam int unsigned HALF_W = COMP_HIST_W / 2;  // history split for the shared multiplier
  localparam int unsigned OPERAND_W = HALF_W + 1;
  localparam int unsigned MUL_W = COEF_B_W + OPERAND_W;
  localparam int unsigned ROUND_SHIFT = COEF_A_FRAC;
  localparam int unsigned X_FRAC = 4;  // input history in 1/16 mV
  localparam int unsigned ACC_FRAC = COEF_A_FRAC + COMP_FRAC;  // accumulator in 2^-28 duty LSB
  localparam int unsigned SUM_FRAC = COEF_B_FRAC;  // partial sum and sum in 2^-16 duty LSB
  localparam int unsigned PSUM_SHIFT = ACC_FRAC - SUM_FRAC;
  localparam int unsigned Y_SHIFT = SUM_FRAC - COMP_FRAC;
  localparam int unsigned B_SHIFT = ACC_FRAC - COEF_B_FRAC - X_FRAC;
  localparam int unsigned ACC_W = 56;  // three products of each kind fit
  localparam int unsigned ACC_LO_W = ACC_W / 2;
  localparam int unsigned ACC_HI_W = ACC_W - ACC_LO_W;
  localparam int unsigned PFULL_W = ACC_W - PSUM_SHIFT;
  localparam int unsigned PSUM_W = 40;
  localparam int unsigned B0_PROD_W = COEF_B_W + ERR_W;
  localparam int unsigned SUM_W = PSUM_W + 1;
  localparam int unsigned DP_W = DUTY_W + 2;  // signed u + p
  localparam int unsigned INJ_SUM_W = SUM_FRAC + DP_W;
  localparam int unsigned OP_W = 4;
  localparam int unsigned NUM_OPS = 9;

  // BACK-CALCULATION DIVIDER
  localparam int unsigned D_W = PSUM_W + 2;  // signed limit minus partial sum
  localparam int unsigned DMAG_W = D_W - 1;
  localparam int unsigned DIV_W = COEF_B_W;  // |b0|
  localparam int unsigned REM_W = DIV_W + 2;  // partial remainder below 4*|b0|
  localparam int unsigned Q_W = OPERAND_W - 1;  // quotient magnitude, 1/16 mV
  localparam int unsigned DIV_STEPS = Q_W / 2;
  localparam int unsigned LOW_W = Q_W - 2;  // dividend bits below the first step
  localparam int unsigned STEP_W = 3;
  localparam int unsigned SAT_SHIFT = Q_W - X_FRAC;  // |d| >= 2^8 * |b0| saturates q

  // LATENCY BUDGET
  // A partial sum started at an output is ready after the issue sequence plus the
  // multiply, accumulate and fold stages, and the sample then takes the sum and output stages.
  localparam int unsigned START_TO_OUT = NUM_OPS + 4;
  localparam int unsigned ACCEPT_TO_OUT_MAX = DUTY_LAT_MAX - 2;  // front-end and latch edges
  localparam int unsigned WAIT_AGE_MAX = ACCEPT_TO_OUT_MAX - START_TO_OUT;
  localparam int unsigned WAIT_AGE_W = $clog2(WAIT_AGE_MAX + 2);

  localparam logic signed [PSUM_W-1:0] PSUM_MAX = {1'b0, {(PSUM_W - 1) {1'b1}}};
  localparam logic signed [PSUM_W-1:0] PSUM_MIN = {1'b1, {(PSUM_W - 1) {1'b0}}};
  localparam logic [ROUND_SHIFT-1:0] RESID_ZERO = ROUND_SHIFT'(1) << (ROUND_SHIFT - 1);
  // Partial sum of a zero history, which holds the rounding offset 2^19 in 2^-16 duty LSB.
  localparam logic signed [PSUM_W-1:0] PSUM_ZERO = PSUM_W'(1) << (ROUND_SHIFT - 1 - PSUM_SHIFT);
  localparam logic [SUM_FRAC-1:0] DUTY_HALF = SUM_FRAC'(1) << (SUM_FRAC - 1);

  // History products in issue order. An a*y product is split into y halves. b1 goes last,
  // because a clamped sample writes its back-calculated x1 only after the divider.
  typedef enum logic [OP_W-1:0] {
    OP_A1_LO = 4'd0,
    OP_A1_HI = 4'd1,
    OP_A2_LO = 4'd2,
    OP_A2_HI = 4'd3,
    OP_A3_LO = 4'd4,
    OP_A3_HI = 4'd5,
    OP_B2    = 4'd6,
    OP_B3    = 4'd7,
    OP_B1    = 4'd8
  } op_e;

  typedef enum logic [1:0] {
    TERM_B    = 2'd0,
    TERM_A_LO = 2'd1,
    TERM_A_HI = 2'd2
  } term_e;

  typedef logic [COMP_HIST_W-1:0] hist_t;
  typedef logic signed [OPERAND_W-1:0] xhist_t;

  // HISTORIES
  hist_t                          y1_r;
  hist_t                          y2_r;
  hist_t                          y3_r;
  xhist_t                         x1_r;
  xhist_t                         x2_r;
  xhist_t                         x3_r;

  // SAMPLE PATH
  logic                           accept;
  logic                           in_progress;
  logic                           head_free;
  logic                           head_from_wait;
  logic                           head_from_input;
  logic                           sum_load;
  err_t                           head_x_nxt;
  logic signed [   B0_PROD_W-1:0] head_prod_nxt;
  logic                           wait_valid_r;
  logic        [  WAIT_AGE_W-1:0] wait_age_r;
  logic                           wait_stale;
  logic                           wait_live;
  logic                           drop_nxt;
  err_t                           wait_x_r;
  logic                           head_valid_r;
  err_t                           head_x_r;
  logic signed [   B0_PROD_W-1:0] head_prod_r;
  logic                           sum_valid_r;
  err_t                           sum_x_r;
  logic signed [       SUM_W-1:0] sum_r;
  logic signed [        DP_W-1:0] sum_inj_nxt;
  logic        [   INJ_SUM_W-1:0] inj_term;
  logic signed [        DP_W-1:0] sum_inj_r;  // rounded u + p of an unsaturated sum
  tune_inj_t                      inj_r;
  logic                           out_valid_r;
  duty_t                          duty_r;
  duty_t                          duty_u_r;
  logic                           clamp_r;
  duty_t                          duty_nxt;
  logic                           drop_r;

  // INJECTION
  logic signed [        DP_W-1:0] duty_min_s;
  logic signed [        DP_W-1:0] duty_max_s;
  logic signed [        DP_W-1:0] inj_lo;
  logic signed [        DP_W-1:0] inj_hi;
  logic                           top_in;
  duty_t                          duty_lo_inj;
  duty_t                          duty_hi_inj;
  duty_t                          duty_in_inj;
  logic                           clip_hi_inj;
  logic                           clip_in_inj;
  duty_t                          duty_d_nxt;
  logic                           clamp_nxt;

  // SATURATION
  hist_t                          limit_lo;
  hist_t                          limit_hi;
  logic signed [       SUM_W-1:0] limit_lo_s;
  logic signed [       SUM_W-1:0] limit_hi_s;
  logic signed [       SUM_W-1:0] limit_hi_y;  // upper limit as an output, for the divider
  logic                           sat_lo;
  logic                           sat_hi;
  logic                           sat;
  logic                           hist_shift;
  hist_t                          y_nxt;
  hist_t                          preload_hist;
  hist_t                          preload_raw;

  // BACK-CALCULATION
  logic signed [         D_W-1:0] d_lo_r;
  logic signed [         D_W-1:0] d_hi_r;
  logic                           bc_load_r;  // limit minus history sum selected
  logic signed [         D_W-1:0] bc_d_r;
  logic        [       DIV_W-1:0] bc_div_r;
  coef_b_t                        bc_b0;
  logic                           bc_b0_neg_r;
  logic                           bc_norm_r;  // magnitudes ready for the first step
  logic        [      DMAG_W-1:0] bc_mag_r;
  logic        [       REM_W-1:0] bc_div3_r;
  logic                           bc_neg_r;
  logic                           bc_run_r;
  logic        [      STEP_W-1:0] bc_step_r;
  logic        [       REM_W-1:0] bc_rem_r;
  logic        [       LOW_W-1:0] bc_low_r;
  logic        [         Q_W-1:0] bc_q_r;
  logic                           bc_sat_r;
  logic                           bc_done_r;
  logic        [       REM_W-1:0] bc_rem_cur;
  logic        [       REM_W-1:0] bc_div1;
  logic        [       REM_W-1:0] bc_div2;
  logic        [             1:0] bc_digit;
  logic        [       REM_W-1:0] bc_rem_sub;
  logic        [      DMAG_W-1:0] bc_d_mag;
  logic        [         Q_W-1:0] bc_q_mag;
  xhist_t                         bc_x;

  // PARTIAL SUM CONTROL
  coef_set_e                      set_r;
  coef_set_e                      set_sel;
  coef_bank_t                     tuned_r;  // tuned copy in use
  logic                           offered;  // pending copy that a start may take
  logic                           take_ready;  // a start takes the pending tuned copy
  logic                           tuned_ready;  // the tuned set has a copy to run on
  logic                           take;
  logic                           taken_r;
  logic                           clear_d_r;
  logic                           warm_start;  // partial sum of the start-up history
  logic                           start;
  logic                           start_held;  // start without the set restart
  logic                           restart;
  logic                           start_mul;  // start as the product select sees it
  coef_bank_t                     set_cur;
  coef_a_t                        next_a1;  // coefficients of the set a start takes
  coef_b_t                        next_b0;
  coef_b_t                        head_b0;
  logic                           issue;
  op_e                            op_idx;
  op_e                            op_r;
  logic                           run_r;

  // SHARED MULTIPLIER
  coef_b_t                        mul_coef;
  logic signed [   OPERAND_W-1:0] mul_operand;
  term_e                          mul_term;
  logic signed [       MUL_W-1:0] mul_prod;
  logic signed [       MUL_W-1:0] start_prod;
  logic                           mul_valid_r;
  logic                           mul_last_r;
  term_e                          mul_term_r;
  logic signed [       MUL_W-1:0] mul_prod_r;

  // SPLIT ACCUMULATOR
  logic        [ ROUND_SHIFT-1:0] resid_r;  // 2^19 plus the rounding residue of the last output
  logic        [  PSUM_SHIFT-1:0] psum_resid_r;
  logic        [       ACC_W-1:0] acc_add;
  logic                           acc_sub;
  logic        [      ACC_LO_W:0] acc_lo_nxt;
  logic        [    ACC_HI_W-1:0] acc_hi_nxt;
  logic        [      ACC_LO_W:0] acc_lo_r;  // top bit is the carry still owed to acc_hi_r
  logic        [    ACC_HI_W-1:0] acc_hi_r;
  logic                           acc_done_r;
  logic        [    ACC_HI_W-1:0] fold_hi;
  logic signed [     PFULL_W-1:0] fold_full;
  logic        [PFULL_W-PSUM_W:0] fold_top;
  logic                           fold_overflow;
  logic signed [      PSUM_W-1:0] psum_sat;
  logic signed [      PSUM_W-1:0] psum_nxt;
  logic signed [      PSUM_W-1:0] psum_r;
  logic                           psum_valid_r;

  // ACCEPT AND SET RULE
  // A copy stays pending for a cycle after its take, until the tuner has seen the pulse, so
  // the take is masked then to avoid a second restart on the same copy.
  assign accept = i_err_valid && !i_hold && !i_clear;
  assign in_progress = wait_valid_r || head_valid_r || sum_valid_r;

  // The tuner drops its copy at the edge that ends a COEF_SEL write, so the copy is refused
  // during the access phase. The flag is a register block flop, which keeps the APB inputs
  // off the take and the start product.
  assign offered = i_tuned_new && !i_coef_sel_due;
  assign take_ready = i_tuned_sel && offered && !taken_r;

  // The tuned set comes into use only with a take, so a copy withdrawn at its take edge never
  // leaves a partial sum on the copy of an earlier run.
  assign tuned_ready = (set_r == SET_TUNED) || (take_ready && !i_clear);
  assign set_sel = (i_tuned_sel && tuned_ready) ? SET_TUNED :
      (i_cfg.coef_sel ? SET_BANK1 : SET_BANK0);
  assign restart = !out_valid_r && !in_progress && !accept && ((set_sel != set_r) || take_ready);
  assign warm_start = clear_d_r && !i_clear;
  assign start_held = out_valid_r || warm_start;
  assign start = start_held || restart;
  assign take = start && take_ready && !i_clear;

  // A product issued during a clear is dropped, so the product select takes the start
  // without the clear input.
  assign start_mul = out_valid_r || clear_d_r ||
      (!in_progress && !(i_err_valid && !i_hold) && ((set_sel != set_r) || take_ready));

  always_comb begin
    unique case (set_r)
      SET_BANK1: set_cur = i_bank1;
      SET_TUNED: set_cur = tuned_r;
      default:   set_cur = i_bank0;
    endcase
  end

  always_comb begin
    if (i_tuned_sel && tuned_ready) begin
      next_a1 = take_ready ? i_tuned.a1 : tuned_r.a1;
      next_b0 = take_ready ? i_tuned.b0 : tuned_r.b0;
    end else if (i_cfg.coef_sel) begin
      next_a1 = i_bank1.a1;
      next_b0 = i_bank1.b0;
    end else begin
      next_a1 = i_bank0.a1;
      next_b0 = i_bank0.b0;
    end
  end

  // SET IN USE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r   <= SET_BANK0;
      taken_r <= 1'b0;
    end else if (i_clear) begin
      set_r   <= set_sel;
      taken_r <= 1'b0;
    end else begin
      if (start) begin
        set_r <= set_sel;
      end
      taken_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tuned_r <= '0;
    end else if (take) begin
      tuned_r <= i_tuned;
    end
  end

  // SAMPLE ENTRY
  // A waiting sample is used only while it can still meet DUTY_LAT_MAX after a full partial
  // sum, otherwise it is dropped. Each sample that is not used raises one drop event.
  assign head_free = !head_valid_r && !sum_valid_r;
  assign wait_stale = wait_valid_r && (wait_age_r > WAIT_AGE_W'(WAIT_AGE_MAX));
  assign wait_live = wait_valid_r && !wait_stale;
  assign head_from_wait = head_free && wait_live;
  assign head_from_input = head_free && !wait_live && accept;
  assign drop_nxt = wait_valid_r && !head_from_wait && (accept || wait_stale);
  assign head_x_nxt = head_from_wait ? wait_x_r : i_err;

  // The head is loaded only when a sample is accepted or waiting, and a set restart needs
  // neither, so b0 is chosen without the restart. This keeps the hold input, which is logic
  // of the error sample in the responder, out of the b0*x multiply. A head loaded during a
  // clear is discarded, so the clear input is left out of the select as well.
  assign head_b0 = (out_valid_r || clear_d_r) ? next_b0 : set_cur.b0;
  assign head_prod_nxt = B0_PROD_W'(head_b0) * B0_PROD_W'(head_x_nxt);
  assign sum_load = head_valid_r && psum_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_valid_r <= 1'b0;
      wait_age_r   <= '0;
      head_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
      drop_r       <= 1'b0;
    end else begin
      if (accept && !head_from_input) begin
        wait_valid_r <= 1'b1;
        wait_age_r   <= WAIT_AGE_W'(1);
      end else if (head_from_wait || wait_stale) begin
        wait_valid_r <= 1'b0;
      end else if (wait_valid_r) begin
        wait_age_r <= wait_age_r + 1'b1;
      end

      if (head_from_wait || head_from_input) begin
        head_valid_r <= 1'b1;
      end else if (sum_load) begin
        head_valid_r <= 1'b0;
      end

      sum_valid_r <= sum_load;
      drop_r <= drop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !head_from_input) begin
      wait_x_r <= i_err;
    end

    if (head_from_wait || head_from_input) begin
      head_x_r    <= head_x_nxt;
      head_prod_r <= head_prod_nxt;
    end

    if (sum_load) begin
      sum_x_r   <= head_x_r;
      sum_r     <= SUM_W'(head_prod_r) + SUM_W'(psum_r);
      sum_inj_r <= sum_inj_nxt;
      inj_r     <= i_inj;
    end
  end

  // The injected term and the duty rounding join the sum here, beside the unsaturated sum. The
  // top bits are right whenever the sum lies inside the limits, the only case that uses them.
  assign inj_term = {{(INJ_SUM_W - TUNE_INJ_W - SUM_FRAC) {i_inj[TUNE_INJ_W-1]}}, i_inj, DUTY_HALF};
  assign sum_inj_nxt = DP_W'((INJ_SUM_W'(head_prod_r) + INJ_SUM_W'(psum_r) + inj_term) >> SUM_FRAC);

  // OUTPUT SATURATION
  assign limit_lo = {i_cfg.duty_min, {COMP_FRAC{1'b0}}};
  assign limit_hi = {i_cfg.duty_max, {COMP_FRAC{1'b1}}};
  assign limit_lo_s = $signed(SUM_W'({limit_lo, {Y_SHIFT{1'b0}}}));
  assign limit_hi_s = $signed(SUM_W'({limit_hi, {Y_SHIFT{1'b1}}}));
  assign limit_hi_y = $signed(SUM_W'({limit_hi, {Y_SHIFT{1'b0}}}));

  assign sat_lo = (sum_r < limit_lo_s);
  assign sat_hi = !sat_lo && (sum_r > limit_hi_s);
  assign sat = sat_lo || sat_hi;

  always_comb begin
    if (sat_lo) begin
      y_nxt = limit_lo;
    end else if (sat_hi) begin
      y_nxt = limit_hi;
    end else begin
      y_nxt = sum_r[Y_SHIFT+:COMP_HIST_W];
    end
  end

  assign hist_shift  = sum_valid_r;

  // START-UP STATE
  // The clamped start-up duty is registered, one cycle behind the preload input.
  assign preload_raw = {i_preload, {COMP_FRAC{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preload_hist <= '0;
    end else if (preload_raw < limit_lo) begin
      preload_hist <= limit_lo;
    end else if (preload_raw > limit_hi) begin
      preload_hist <= limit_hi;
    end else begin
      preload_hist <= preload_raw;
    end
  end

  // Round the duty to nearest rather than truncate, which halves its error against an
  // exact filter. The history keeps all eight fraction bits.
  assign duty_nxt = (y_nxt[COMP_HIST_W-1:COMP_FRAC] == i_cfg.duty_max) ?
      i_cfg.duty_max : y_nxt[COMP_HIST_W-1:COMP_FRAC] + duty_t'(y_nxt[COMP_FRAC-1]);

  // INJECTED DUTY
  // u + p for the three cases of u, each clamped to the limits in parallel. A u held at the
  // upper limit by the rounding takes the upper candidate, as a saturated one does.
  function automatic duty_t duty_clip(input logic signed [DP_W-1:0] value,
                                      input logic signed [DP_W-1:0] lo,
                                      input logic signed [DP_W-1:0] hi);
    if (value < lo) begin
      return (lo > hi) ? hi[DUTY_W-1:0] : lo[DUTY_W-1:0];
    end else if (value > hi) begin
      return hi[DUTY_W-1:0];
    end else begin
      return value[DUTY_W-1:0];
    end
  endfunction

  assign duty_min_s = $signed({2'b00, i_cfg.duty_min});
  assign duty_max_s = $signed({2'b00, i_cfg.duty_max});
  assign inj_lo = duty_min_s + DP_W'(inj_r);
  assign inj_hi = duty_max_s + DP_W'(inj_r);
  assign top_in = (sum_r[SUM_FRAC+:DUTY_W] == i_cfg.duty_max);

  assign duty_lo_inj = duty_clip(inj_lo, duty_min_s, duty_max_s);
  assign duty_hi_inj = duty_clip(inj_hi, duty_min_s, duty_max_s);
  assign duty_in_inj = duty_clip(sum_inj_r, duty_min_s, duty_max_s);
  assign clip_hi_inj = (inj_hi < duty_min_s) || (inj_hi > duty_max_s);
  assign clip_in_inj = (sum_inj_r < duty_min_s) || (sum_inj_r > duty_max_s);

  always_comb begin
    if (sat_lo) begin
      duty_d_nxt = duty_lo_inj;
      clamp_nxt  = 1'b1;
    end else if (sat_hi) begin
      duty_d_nxt = duty_hi_inj;
      clamp_nxt  = 1'b1;
    end else if (top_in) begin
      duty_d_nxt = duty_hi_inj;
      clamp_nxt  = clip_hi_inj;
    end else begin
      duty_d_nxt = duty_in_inj;
      clamp_nxt  = clip_in_inj;
    end
  end

  // OUTPUT AND HISTORIES
  // A clamped sample shifts in a zero x1, which the divider overwrites before b1 is issued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      duty_r      <= '0;
      duty_u_r    <= '0;
      clamp_r     <= 1'b0;
      y1_r        <= '0;
      y2_r        <= '0;
      y3_r        <= '0;
      x1_r        <= '0;
      x2_r        <= '0;
      x3_r        <= '0;
    end else if (i_clear) begin
      out_valid_r <= 1'b0;
      duty_r      <= '0;
      duty_u_r    <= '0;
      clamp_r     <= 1'b0;
      y1_r        <= preload_hist;
      y2_r        <= preload_hist;
      y3_r        <= preload_hist;
      x1_r        <= '0;
      x2_r        <= '0;
      x3_r        <= '0;
    end else begin
      out_valid_r <= sum_valid_r;
      if (sum_valid_r) begin
        duty_r   <= duty_d_nxt;
        duty_u_r <= duty_nxt;
        clamp_r  <= clamp_nxt;
      end
      if (hist_shift) begin
        y1_r <= y_nxt;
        y2_r <= y1_r;
        y3_r <= y2_r;
        x1_r <= sat ? '0 : (xhist_t'(sum_x_r) <<< X_FRAC);
        x2_r <= x1_r;
        x3_r <= x2_r;
      end else if (bc_done_r) begin
        x1_r <= bc_x;
      end
    end
  end

  // BACK-CALCULATION
  // Limit minus history sum for both limits, one cycle ahead of the clamp decision.
  always_ff @(posedge i_clk) begin
    d_lo_r <= D_W'(limit_lo_s) - D_W'(psum_r);
    d_hi_r <= D_W'(limit_hi_y) - D_W'(psum_r);
  end

  // The sample's set is set_r here, as no partial sum starts in its sum cycle. Reading b0
  // from set_r keeps this load off the set select of the b0*x multiply.
  assign bc_b0 = set_cur.b0;

  always_ff @(posedge i_clk) begin
    if (sum_valid_r && sat) begin
      bc_d_r      <= sat_lo ? d_lo_r : d_hi_r;
      bc_div_r    <= bc_b0[COEF_B_W-1] ? DIV_W'(-bc_b0) : DIV_W'(bc_b0);
      bc_b0_neg_r <= bc_b0[COEF_B_W-1];
    end
  end

  assign bc_d_mag = bc_d_r[D_W-1] ? DMAG_W'(-bc_d_r) : DMAG_W'(bc_d_r);

  always_ff @(posedge i_clk) begin
    if (bc_load_r) begin
      bc_mag_r  <= bc_d_mag;
      bc_neg_r  <= bc_d_r[D_W-1] ^ bc_b0_neg_r;
      bc_div3_r <= REM_W'(bc_div_r) + (REM_W'(bc_div_r) << 1);
    end
  end

  // Radix-4 restoring steps on a partial remainder below 4*|b0|. The dividend is 16*|d|,
  // so its low LOW_W bits are |d| bits 5:0 and four zeros.
  assign bc_rem_cur = bc_norm_r ? REM_W'(bc_mag_r >> (LOW_W - X_FRAC)) : bc_rem_r;
  assign bc_div1 = REM_W'(bc_div_r);
  assign bc_div2 = REM_W'(bc_div_r) << 1;

  always_comb begin
    if (bc_rem_cur >= bc_div3_r) begin
      bc_digit   = 2'd3;
      bc_rem_sub = bc_rem_cur - bc_div3_r;
    end else if (bc_rem_cur >= bc_div2) begin
      bc_digit   = 2'd2;
      bc_rem_sub = bc_rem_cur - bc_div2;
    end else if (bc_rem_cur >= bc_div1) begin
      bc_digit   = 2'd1;
      bc_rem_sub = bc_rem_cur - bc_div1;
    end else begin
      bc_digit   = 2'd0;
      bc_rem_sub = bc_rem_cur;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bc_norm_r) begin
      bc_low_r <= {bc_mag_r[LOW_W-X_FRAC-1:0], {X_FRAC{1'b0}}} << 2;
      bc_rem_r <= {bc_rem_sub[REM_W-3:0], bc_mag_r[LOW_W-X_FRAC-1-:2]};
      bc_q_r   <= Q_W'(bc_digit);
      bc_sat_r <= (bc_mag_r >= (DMAG_W'(bc_div_r) << SAT_SHIFT));
    end else if (bc_run_r) begin
      bc_low_r <= bc_low_r << 2;
      bc_rem_r <= {bc_rem_sub[REM_W-3:0], bc_low_r[LOW_W-1-:2]};
      bc_q_r   <= {bc_q_r[Q_W-3:0], bc_digit};
    end
  end

  assign bc_q_mag = bc_sat_r ? '1 : bc_q_r;
  assign bc_x = bc_neg_r ? -xhist_t'(bc_q_mag) : xhist_t'(bc_q_mag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bc_load_r <= 1'b0;
      bc_norm_r <= 1'b0;
      bc_run_r  <= 1'b0;
      bc_step_r <= '0;
      bc_done_r <= 1'b0;
    end else begin
      bc_load_r <= sum_valid_r && sat;
      bc_norm_r <= bc_load_r;
      if (bc_norm_r) begin
        bc_run_r  <= 1'b1;
        bc_step_r <= STEP_W'(1);
      end else if (bc_run_r) begin
        bc_run_r  <= (bc_step_r != STEP_W'(DIV_STEPS - 1));
        bc_step_r <= bc_step_r + 1'b1;
      end
      bc_done_r <= bc_run_r && (bc_step_r == STEP_W'(DIV_STEPS - 1));
    end
  end

  assign o_duty_valid = out_valid_r;
  assign o_duty = duty_r;
  assign o_duty_u = duty_u_r;
  assign o_duty_clamp = clamp_r;
  assign o_drop_evt = drop_r;
  assign o_set_active = set_r;
  assign o_tuned_taken = taken_r;

  // ISSUE SEQUENCE
  assign issue = start || run_r;
  assign op_idx = start ? OP_A1_LO : op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      run_r <= 1'b0;
      op_r  <= OP_A1_LO;
    end else begin
      if (issue) begin
        run_r <= (op_idx != OP_B1);
        op_r  <= (op_idx == OP_B1) ? OP_A1_LO : op_e'(op_idx + 1'b1);
      end
    end
  end

  // OPERAND SELECT
  always_comb begin
    unique case (op_r)
      OP_A1_LO: begin
        mul_coef = COEF_B_W'(set_cur.a1);
        mul_operand = {1'b0, y1_r[HALF_W-1:0]};
        mul_term = TERM_A_LO;
      end
      OP_A1_HI: begin
        mul_coef = COEF_B_W'(set_cur.a1);
        mul_operand = {1'b0, y1_r[COMP_HIST_W-1:HALF_W]};
        mul_term = TERM_A_HI;
      end
      OP_A2_LO: begin
        mul_coef = COEF_B_W'(set_cur.a2);
        mul_operand = {1'b0, y2_r[HALF_W-1:0]};
        mul_term = TERM_A_LO;
      end
      OP_A2_HI: begin
        mul_coef = COEF_B_W'(set_cur.a2);
        mul_operand = {1'b0, y2_r[COMP_HIST_W-1:HALF_W]};
        mul_term = TERM_A_HI;
      end
      OP_A3_LO: begin
        mul_coef = COEF_B_W'(set_cur.a3);
        mul_operand = {1'b0, y3_r[HALF_W-1:0]};
        mul_term = TERM_A_LO;
      end
      OP_A3_HI: begin
        mul_coef = COEF_B_W'(set_cur.a3);
        mul_operand = {1'b0, y3_r[COMP_HIST_W-1:HALF_W]};
        mul_term = TERM_A_HI;
      end
      OP_B2: begin
        mul_coef = set_cur.b2;
        mul_operand = x2_r;
        mul_term = TERM_B;
      end
      OP_B3: begin
        mul_coef = set_cur.b3;
        mul_operand = x3_r;
        mul_term = TERM_B;
      end
      default: begin
        mul_coef = set_cur.b1;
        mul_operand = x1_r;
        mul_term = TERM_B;
      end
    endcase

    if (start_mul) begin
      mul_term = TERM_A_LO;
    end
  end

  // MULTIPLY STAGE
  // A start always issues a1 times the low half of y1 from the next set, on a multiplier of
  // its own. The set restart waits on the hold input and so reaches only the product select.
  assign mul_prod   = MUL_W'(mul_coef) * MUL_W'(mul_operand);
  assign start_prod = MUL_W'(coef_b_t'(next_a1)) * MUL_W'(xhist_t'({1'b0, y1_r[HALF_W-1:0]}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mul_valid_r <= 1'b0;
      mul_last_r  <= 1'b0;
      mul_term_r  <= TERM_B;
    end else begin
      mul_valid_r <= issue;
      mul_last_r  <= issue && (op_idx == OP_B1);
      mul_term_r  <= mul_term;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      mul_prod_r <= start_mul ? start_prod : mul_prod;
    end
  end

  // ACCUMULATE STAGE
  // The carry out of the low half is added to the high half one product later.
  always_comb begin
    unique case (mul_term_r)
      TERM_A_LO: acc_add = ACC_W'(mul_prod_r);
      TERM_A_HI: acc_add = ACC_W'(mul_prod_r) << HALF_W;
      default:   acc_add = ACC_W'(mul_prod_r) << B_SHIFT;
    endcase
    acc_sub = (mul_term_r != TERM_B);
    if (acc_sub) begin
      acc_add = ~acc_add;
    end
  end

  assign acc_lo_nxt = {1'b0, acc_lo_r[ACC_LO_W-1:0]} + {1'b0, acc_add[ACC_LO_W-1:0]} +
      (ACC_LO_W + 1)'(acc_sub);
  assign acc_hi_nxt = acc_hi_r + acc_add[ACC_W-1:ACC_LO_W] + ACC_HI_W'(acc_lo_r[ACC_LO_W]);

  // ROUNDING RESIDUE
  // Each partial sum starts from the residue of the last output rather than from 2^19. An
  // integrator pole then sees no accumulated rounding error. The partial sum keeps the low
  // 12 bits of the residue, and the sum the 8 bits above them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      resid_r <= RESID_ZERO;
    end else if (hist_shift) begin
      resid_r <= sat ? RESID_ZERO : {sum_r[Y_SHIFT-1:0], psum_resid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      acc_lo_r <= (ACC_LO_W + 1)'(resid_r);
      acc_hi_r <= '0;
    end else if (mul_valid_r) begin
      acc_lo_r <= acc_lo_nxt;
      acc_hi_r <= acc_hi_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_done_r <= 1'b0;
    end else begin
      acc_done_r <= !start && mul_valid_r && mul_last_r;
    end
  end

  // FOLD AND CLAMP STAGE
  // The clamp to 40 bits cannot change the saturated output, as |b0*x| <= 2^38.
  assign fold_hi = acc_hi_r + ACC_HI_W'(acc_lo_r[ACC_LO_W]);
  assign fold_full = {fold_hi, acc_lo_r[ACC_LO_W-1:PSUM_SHIFT]};
  assign fold_top = fold_full[PFULL_W-1:PSUM_W-1];
  assign fold_overflow = (fold_top != '0) && (fold_top != '1);
  assign psum_sat = fold_full[PFULL_W-1] ? PSUM_MIN : PSUM_MAX;
  assign psum_nxt = fold_overflow ? psum_sat : fold_full[PSUM_W-1:0];

  // After reset the histories are zero and their sum is the rounding offset. After a clear the sum of the
  // start-up history is computed in the first cycles, and a sample waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_d_r <= 1'b0;
    end else begin
      clear_d_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psum_valid_r <= 1'b1;
      psum_r       <= PSUM_ZERO;
      psum_resid_r <= '0;
    end else if (i_clear) begin
      psum_valid_r <= 1'b0;
    end else if (start || sum_load) begin
      psum_valid_r <= 1'b0;
    end else if (acc_done_r) begin
      psum_valid_r <= 1'b1;
      psum_r       <= psum_nxt;
      psum_resid_r <= acc_lo_r[PSUM_SHIFT-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned LATENCY_CNT_W = 8;

  // A value sampled at a reset edge is the state from before that reset, so each property
  // that looks an edge back holds off at the first edge after it.
  logic out_of_reset_r;

  always_ff @(posedge i_clk) out_of_reset_r <= i_rst_n;

  // Age of the sample in each stage, counted from the accept edge.
  logic [LATENCY_CNT_W-1:0] age_wait_r;
  logic [LATENCY_CNT_W-1:0] age_head_r;
  logic [LATENCY_CNT_W-1:0] age_sum_r;
  logic [LATENCY_CNT_W-1:0] age_out_r;

  function automatic logic [LATENCY_CNT_W-1:0] age_step(input logic [LATENCY_CNT_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      age_wait_r <= '0;
      age_head_r <= '0;
      age_sum_r  <= '0;
      age_out_r  <= '0;
    end else begin
      age_wait_r <= (accept && !head_from_input) ? LATENCY_CNT_W'(1) : age_step(age_wait_r);
      if (head_from_wait) begin
        age_head_r <= age_step(age_wait_r);
      end else if (head_from_input) begin
        age_head_r <= LATENCY_CNT_W'(1);
      end else begin
        age_head_r <= age_step(age_head_r);
      end
      age_sum_r <= age_step(age_head_r);
      age_out_r <= age_step(age_sum_r);
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_duty_valid |-> age_out_r <= LATENCY_CNT_W'(ACCEPT_TO_OUT_MAX));

  a_wait_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_valid_r |-> LATENCY_CNT_W'(wait_age_r) == age_wait_r);

  a_drop_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      out_of_reset_r && o_drop_evt |-> $past(
      wait_valid_r && !head_from_wait
  ));

  a_one_sample_in_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_valid_r && sum_valid_r));

  a_wait_behind_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_valid_r |-> head_valid_r || sum_valid_r || out_valid_r);

  a_sum_to_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sum_valid_r |=> o_duty_valid);

  a_set_stable_in_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_progress && !out_valid_r |=> $stable(
      o_set_active
  ));

  a_psum_idle_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    psum_valid_r |-> !run_r && !mul_valid_r && !acc_done_r);

  a_run_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> op_r <= OP_B1);


  a_clamp_to_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    sum_valid_r && sat |=> y1_r == $past(
      y_nxt
  ) && resid_r == RESID_ZERO);

  a_backcalc_before_b1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    issue && (op_idx == OP_B1) |-> !bc_load_r && !bc_norm_r && !bc_run_r && !bc_done_r);

  a_backcalc_not_with_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    bc_done_r |-> !sum_valid_r && !(bc_load_r || bc_norm_r || bc_run_r));

  a_start_mul :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |-> start_mul == start);

  a_no_start_in_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sum_valid_r |-> !start);

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (bc_norm_r && !((bc_mag_r >= (DMAG_W'(bc_div_r) << SAT_SHIFT)))) || (bc_run_r && !bc_sat_r)
      |-> bc_rem_sub < bc_div1);

  a_unclamped_x_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    sum_valid_r && !sat |=> x1_r[X_FRAC-1:0] == '0);

  a_clear_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> !o_duty_valid && o_duty == '0);

  // Partial sums started since reset, so that a sample's b0 and its partial sum can be
  // matched to one start.
  localparam int unsigned EPOCH_W = 16;
  logic    [EPOCH_W-1:0] epoch_r;
  logic    [EPOCH_W-1:0] head_epoch_r;
  coef_b_t               head_b0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (start && !i_clear) begin
      epoch_r <= epoch_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_from_wait || head_from_input) begin
      head_epoch_r <= (start && !i_clear) ? epoch_r + 1'b1 : epoch_r;
      head_b0_r    <= head_b0;
    end
  end

  a_sample_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    sum_load |-> head_epoch_r == epoch_r && !start);

  a_sample_one_b0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    sum_load |-> head_b0_r == set_cur.b0);

  a_set_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $changed(
      set_r
  ) |-> $past(
      start || i_clear
  ));

  a_copy_in_use_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) out_of_reset_r && !$past(
      start || i_clear
  ) |-> $stable(
      set_cur
  ));

  a_tuned_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $changed(
      tuned_r
  ) |-> $past(
      take
  ));

  a_tuned_take_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && o_tuned_taken |-> $past(
      start && i_tuned_sel && i_tuned_new && !i_coef_sel_due
  ) && o_set_active == SET_TUNED);

  a_tuned_only_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r &&
    set_r == SET_TUNED && $past(
      set_r
  ) != SET_TUNED |-> $past(
      take
  ));

  a_tuned_take_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tuned_taken |-> !take);

  a_no_take_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_sel_due |-> !take);

  a_no_injection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && o_duty_valid && $past(
      inj_r == '0 && i_cfg.duty_min <= i_cfg.duty_max
  ) |-> o_duty == o_duty_u);

  a_clamp_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      out_of_reset_r && o_duty_valid && $past(
      !sat && i_cfg.duty_min <= i_cfg.duty_max
  ) |-> o_duty_clamp == ($signed(
      {2'b00, o_duty_u}
  ) + DP_W'($past(
      inj_r
  )) != $signed(
      {2'b00, o_duty}
  )));

  a_duty_in_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && o_duty_valid && $past(
      i_cfg.duty_min <= i_cfg.duty_max
  ) |-> o_duty >= $past(
      i_cfg.duty_min
  ) && o_duty <= $past(
      i_cfg.duty_max
  ) && o_duty_u >= $past(
      i_cfg.duty_min
  ) && o_duty_u <= $past(
      i_cfg.duty_max
  ));
`endif

endmodule
