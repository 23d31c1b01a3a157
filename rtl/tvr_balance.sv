// Phase current balancer, one zero-sum set of on-time trims per master period.
module tvr_balance
  import tvr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_en,
    input  logic    [           7:0]             i_kp,
    input  logic    [           7:0]             i_ki,
    input  trim_t                                i_trim_max,
    input  ph_cnt_t                              i_active_cnt,
    input  recip_t                               i_recip,
    input  logic    [NUM_PHASES-1:0][ CUR_W-1:0] i_iph_filt,
    input  logic                                 i_period_tick,
    input  logic                                 i_commit,
    output logic    [NUM_PHASES-1:0][TRIM_W-1:0] o_trim
);

  localparam int unsigned GAIN_W = 8;
  localparam int unsigned SUM_W = ITOT_W;
  localparam int unsigned MEAN_W = CUR_W + 2;
  localparam int unsigned DIFF_W = CUR_W + 2;
  localparam int unsigned RECIP_LO_W = 13;
  localparam int unsigned MUL_X_W = SUM_W;
  localparam int unsigned PROD_W = MUL_X_W + RECIP_LO_W + 1;
  localparam int unsigned KP_SHIFT = 4;
  localparam int unsigned KI_SHIFT = 8;
  localparam int unsigned KP_TERM_W = DIFF_W + GAIN_W + 1 - KP_SHIFT;
  localparam int unsigned KI_TERM_W = DIFF_W + GAIN_W + 1 - KI_SHIFT;
  localparam int unsigned INT_SUM_W = KI_TERM_W + 1;
  localparam int unsigned RAW_SUM_W = KP_TERM_W + 1;
  localparam int unsigned CLAMP_W = 24;

  // A trim raw(k) - mt reaches 2*TRIM_MAX and trim(0) up to NUM_PHASES more. TRIM_MAX is
  // limited to this value so that every trim fits trim_t and the sum stays exactly zero.
  localparam int unsigned TRIM_SAFE = (2 ** (TRIM_W - 1) - 1 - NUM_PHASES) / 2;

  typedef logic [NUM_PHASES-1:0][CUR_W-1:0] cur_vec_t;
  typedef logic [NUM_PHASES-1:0][TRIM_W-1:0] trim_vec_t;

  typedef enum logic [3:0] {
    BAL_IDLE     = 4'd0,
    BAL_SUM      = 4'd1,
    BAL_MEAN_LO  = 4'd2,
    BAL_MEAN_HI  = 4'd3,
    BAL_MEAN_ADD = 4'd4,
    BAL_PASS     = 4'd5,
    BAL_DRAIN    = 4'd6,
    BAL_MT_LO    = 4'd7,
    BAL_MT_HI    = 4'd8,
    BAL_MT_ADD   = 4'd9,
    BAL_TRIM     = 4'd10,
    BAL_FIX      = 4'd11
  } bal_state_e;

  function automatic cur_t pick_cur(input cur_vec_t vec, input ph_idx_t idx);
    cur_t value = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (ph_idx_t'(k) == idx) value = cur_t'(vec[k]);
    end
    return value;
  endfunction

  function automatic trim_t pick_trim(input trim_vec_t vec, input ph_idx_t idx);
    trim_t value = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (ph_idx_t'(k) == idx) value = trim_t'(vec[k]);
    end
    return value;
  endfunction

  function automatic trim_t clamp_trim(input logic signed [CLAMP_W-1:0] value, input trim_t limit);
    logic signed [CLAMP_W-1:0] hi;
    logic signed [CLAMP_W-1:0] lo;
    hi = CLAMP_W'(limit);
    lo = -hi;
    if (value > hi) return limit;
    if (value < lo) return -limit;
    return value[TRIM_W-1:0];
  endfunction

  // START AND ABORT
  bal_state_e              state_r;
  ph_cnt_t                 cnt_seen_r;
  logic                    cnt_change;
  logic                    abort;
  logic                    start;
  ph_idx_t                 idx_r;
  logic                    half_r;  // second cycle of a phase in the pass
  logic                    idx_last;
  cur_vec_t                snap_r;
  ph_cnt_t                 n_r;
  recip_t                  recip_r;
  logic       [GAIN_W-1:0] kp_r;
  logic       [GAIN_W-1:0] ki_r;
  trim_t                   tm_r;
  trim_t                   tm_limit;

  // A count change comes from a commit. Trims and the work in progress restart from zero.
  assign cnt_change = i_active_cnt != cnt_seen_r;
  assign abort = !i_en || cnt_change;
  assign start = i_period_tick && !abort;
  assign idx_last = ({1'b0, idx_r} + 1'b1) == {1'b0, n_r};

  always_comb begin
    tm_limit = i_trim_max;
    if (i_trim_max < 0) tm_limit = '0;
    else if (i_trim_max > trim_t'(TRIM_SAFE)) tm_limit = trim_t'(TRIM_SAFE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cnt_seen_r <= ph_cnt_t'(NUM_PHASES);
    else cnt_seen_r <= i_active_cnt;
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      snap_r <= i_iph_filt;
      n_r <= i_active_cnt;
      recip_r <= i_recip;
      kp_r <= i_kp;
      ki_r <= i_ki;
      tm_r <= tm_limit;
    end
  end

  // SEQUENCE
  logic p1_valid_r;
  logic p2_valid_r;
  logic p3_valid_r;
  logic p4_valid_r;
  logic p5_valid_r;
  logic p6_valid_r;
  logic p7_valid_r;
  logic pass_busy;

  assign pass_busy = p1_valid_r || p2_valid_r || p3_valid_r || p4_valid_r || p5_valid_r ||
      p6_valid_r || p7_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      state_r <= BAL_IDLE;
      idx_r   <= '0;
      half_r  <= 1'b0;
    end else if (start) begin
      state_r <= BAL_SUM;
      idx_r   <= '0;
      half_r  <= 1'b0;
    end else begin
      unique case (state_r)
        BAL_IDLE: ;
        BAL_SUM: begin
          idx_r <= idx_r + 1'b1;
          if (idx_last) state_r <= BAL_MEAN_LO;
        end
        BAL_MEAN_LO: state_r <= BAL_MEAN_HI;
        BAL_MEAN_HI: state_r <= BAL_MEAN_ADD;
        BAL_MEAN_ADD: begin
          idx_r   <= '0;
          half_r  <= 1'b0;
          state_r <= BAL_PASS;
        end
        BAL_PASS: begin
          half_r <= !half_r;
          if (half_r) begin
            idx_r <= idx_r + 1'b1;
            if (idx_last) state_r <= BAL_DRAIN;
          end
        end
        BAL_DRAIN: if (!pass_busy) state_r <= BAL_MT_LO;
        BAL_MT_LO: state_r <= BAL_MT_HI;
        BAL_MT_HI: state_r <= BAL_MT_ADD;
        BAL_MT_ADD: begin
          idx_r   <= '0;
          state_r <= BAL_TRIM;
        end
        BAL_TRIM: begin
          idx_r <= idx_r + 1'b1;
          if (idx_last) state_r <= BAL_FIX;
        end
        BAL_FIX: state_r <= BAL_IDLE;
        default: state_r <= BAL_IDLE;
      endcase
    end
  end

  // SHARED MULTIPLIER
  // A RECIP product is formed from its low and high parts in two cycles. A phase of the pass
  // takes the BAL_KP product in one cycle and the BAL_KI product in the next.
  logic signed [     SUM_W-1:0] sum_r;
  logic signed [     SUM_W-1:0] raw_sum_r;
  logic signed [    MEAN_W-1:0] mean_r;
  trim_t                        mt_r;
  logic signed [    DIFF_W-1:0] diff_r;
  logic signed [   MUL_X_W-1:0] mul_x;
  logic        [RECIP_LO_W-1:0] mul_y;
  trim_t                        trim_new;
  logic signed [    PROD_W-1:0] prod_r;
  logic signed [    PROD_W-1:0] prod_lo_r;
  logic signed [    PROD_W-1:0] quot_sum;
  logic signed [    PROD_W-1:0] quot;

  always_comb begin
    mul_x = '0;
    mul_y = '0;
    if (p1_valid_r) begin
      mul_x = MUL_X_W'(diff_r);
      mul_y = RECIP_LO_W'(kp_r);
    end else if (p2_valid_r) begin
      mul_x = MUL_X_W'(diff_r);
      mul_y = RECIP_LO_W'(ki_r);
    end else begin
      case (state_r)
        BAL_MEAN_LO: begin
          mul_x = sum_r;
          mul_y = recip_r[RECIP_LO_W-1:0];
        end
        BAL_MEAN_HI: begin
          mul_x = sum_r;
          mul_y = RECIP_LO_W'(recip_r[RECIP_W-1:RECIP_LO_W]);
        end
        BAL_MT_LO: begin
          mul_x = raw_sum_r;
          mul_y = recip_r[RECIP_LO_W-1:0];
        end
        BAL_MT_HI: begin
          mul_x = raw_sum_r;
          mul_y = RECIP_LO_W'(recip_r[RECIP_W-1:RECIP_LO_W]);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r    <= mul_x * $signed({1'b0, mul_y});
    prod_lo_r <= prod_r;
  end

  // floor(x * RECIP / 2^24) from the low and high products
  assign quot_sum = (prod_lo_r >>> RECIP_LO_W) + prod_r;
  assign quot = quot_sum >>> (RECIP_SHIFT - RECIP_LO_W);

  // MEAN
  always_ff @(posedge i_clk) begin
    if (start) sum_r <= '0;
    else if (state_r == BAL_SUM) sum_r <= sum_r + SUM_W'(pick_cur(snap_r, idx_r));

    if (state_r == BAL_MEAN_ADD) mean_r <= quot[MEAN_W-1:0];
    if (state_r == BAL_MT_ADD) mt_r <= quot[TRIM_W-1:0];
  end

  // PER-PHASE PASS
  ph_idx_t                     p1_idx_r;
  ph_idx_t                     p2_idx_r;
  ph_idx_t                     p3_idx_r;
  ph_idx_t                     p4_idx_r;
  ph_idx_t                     p5_idx_r;
  ph_idx_t                     p6_idx_r;
  logic signed [INT_SUM_W-1:0] int_sum_r;
  logic signed [KP_TERM_W-1:0] kp_term_r;
  logic signed [KP_TERM_W-1:0] kp_term_d_r;
  trim_t                       int_new;
  trim_t                       int_new_r;
  logic signed [RAW_SUM_W-1:0] raw_pre_r;
  trim_t                       raw_new;
  trim_t                       raw_new_r;
  trim_vec_t                   int_r;
  ph_idx_t                     int_idx;
  trim_t                       int_pick;
  trim_t                       int_shift;

  // The pass reads the integrators, and the trim step moves each one by the mean raw trim.
  assign int_idx   = (state_r == BAL_TRIM) ? idx_r : p3_idx_r;
  assign int_pick  = pick_trim(int_r, int_idx);
  assign int_shift = clamp_trim(CLAMP_W'(int_pick) - CLAMP_W'(mt_r), tm_r);
  assign int_new   = clamp_trim(CLAMP_W'(int_sum_r), tm_r);
  assign raw_new   = clamp_trim(CLAMP_W'(raw_pre_r), tm_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort || start) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      p4_valid_r <= 1'b0;
      p5_valid_r <= 1'b0;
      p6_valid_r <= 1'b0;
      p7_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= state_r == BAL_PASS && !half_r;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      p4_valid_r <= p3_valid_r;
      p5_valid_r <= p4_valid_r;
      p6_valid_r <= p5_valid_r;
      p7_valid_r <= p6_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // e(k) = mean - Ifilt(k)
    diff_r   <= mean_r - DIFF_W'(pick_cur(snap_r, idx_r));
    p1_idx_r <= idx_r;
    p2_idx_r <= p1_idx_r;
    p3_idx_r <= p2_idx_r;
    p4_idx_r <= p3_idx_r;
    p5_idx_r <= p4_idx_r;
    p6_idx_r <= p5_idx_r;

    // proportional term, then integrator sum
    if (p2_valid_r) kp_term_r <= prod_r[KP_SHIFT+:KP_TERM_W];
    if (p3_valid_r) int_sum_r <= INT_SUM_W'(int_pick) + prod_r[KI_SHIFT+:INT_SUM_W];

    // integrator clamp, then raw trim
    int_new_r <= int_new;
    if (p4_valid_r) kp_term_d_r <= kp_term_r;
    raw_pre_r <= RAW_SUM_W'(kp_term_d_r) + RAW_SUM_W'(int_new_r);
    raw_new_r <= raw_new;

    // The raw sum is reused for the sum of trims 1 to N-1.
    if (state_r == BAL_MEAN_ADD || state_r == BAL_MT_ADD) raw_sum_r <= '0;
    else if (p7_valid_r) raw_sum_r <= raw_sum_r + SUM_W'(raw_new_r);
    else if (state_r == BAL_TRIM && idx_r != '0) raw_sum_r <= raw_sum_r + SUM_W'(trim_new);
  end

  // Integrators of phases at or above the count are zero. Taking the mean raw trim out of the
  // integrators keeps their sum near zero, so a common drift from the rounding of the integral
  // term or from the clamp never pins the raw trims at the clamp.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_en) begin
      int_r <= '0;
    end else if (cnt_change) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (k >= int'(i_active_cnt)) int_r[k] <= '0;
      end
    end else if (p5_valid_r) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (ph_idx_t'(k) == p5_idx_r) int_r[k] <= int_new_r;
      end
    end else if (state_r == BAL_TRIM) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (ph_idx_t'(k) == idx_r) int_r[k] <= int_shift;
      end
    end
  end

  // ZERO-SUM TRIMS
  // The pending trims are built in place, one phase per cycle. Raw trims are written by the
  // pass, the mean raw trim is subtracted from phases 1 to N-1, and trim(0) is the negated sum
  // of those. The commit comes at least 160 cycles after the tick, so it never sees a
  // partial set.
  trim_vec_t pend_r;
  trim_vec_t trim_r;

  assign trim_new = pick_trim(pend_r, idx_r) - mt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort || start) begin
      pend_r <= '0;
    end else if (p6_valid_r) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (ph_idx_t'(k) == p6_idx_r) pend_r[k] <= raw_new;
      end
    end else if (state_r == BAL_TRIM) begin
      for (int k = 1; k < NUM_PHASES; k++) begin
        if (ph_idx_t'(k) == idx_r) pend_r[k] <= trim_new;
      end
    end else if (state_r == BAL_FIX) begin
      pend_r[0] <= -raw_sum_r[TRIM_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) trim_r <= '0;
    else if (i_commit) trim_r <= pend_r;
  end

  // Zero in the cycle after a count-changing commit, so trims balanced over the old count never drive.
  assign o_trim = abort ? '0 : trim_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  trim_t pend_tm_r;
  trim_t act_tm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_tm_r <= '0;
      act_tm_r  <= '0;
    end else begin
      if (state_r == BAL_FIX) pend_tm_r <= tm_r;
      if (i_commit) act_tm_r <= pend_tm_r;
    end
  end

  function automatic logic signed [SUM_W-1:0] trim_sum(input trim_vec_t vec);
    logic signed [SUM_W-1:0] total = '0;
    for (int k = 0; k < NUM_PHASES; k++) total += SUM_W'(trim_t'(vec[k]));
    return total;
  endfunction

  function automatic logic trims_bounded(input trim_vec_t vec, input ph_cnt_t cnt,
                                         input trim_t limit);
    int bound;
    for (int k = 0; k < NUM_PHASES; k++) begin
      bound = (k == 0) ? 2 * int'(limit) + int'(cnt) : 2 * int'(limit);
      if (k >= int'(cnt) && vec[k] != '0) return 1'b0;
      if (int'(trim_t'(vec[k])) > bound || int'(trim_t'(vec[k])) < -bound) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic ints_bounded(input trim_vec_t vec, input ph_cnt_t cnt);
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (k >= int'(cnt) && vec[k] != '0) return 1'b0;
      if (int'(trim_t'(vec[k])) > int'(TRIM_SAFE) || int'(trim_t'(vec[k])) < -int'(TRIM_SAFE))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  a_trim_sum_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_sum(o_trim) == '0);

  a_pend_sum_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BAL_IDLE |-> trim_sum(
      pend_r
  ) == '0);

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> state_r == BAL_IDLE);

  a_trim_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trims_bounded(
      o_trim, i_active_cnt, act_tm_r
  ));

  a_int_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cnt_change |-> ints_bounded(
      int_r, i_active_cnt
  ));

  a_trim_zero_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |-> o_trim == '0);

  a_pass_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r |-> ({1'b0, p1_idx_r} < {1'b0, n_r}));

  a_quot_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == BAL_MEAN_ADD || state_r == BAL_MT_ADD) |->
      quot == PROD_W'($signed(
      quot[MEAN_W-1:0]
  )));

  a_trim0_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BAL_FIX |-> raw_sum_r == SUM_W'(trim_t'(raw_sum_r[TRIM_W-1:0])));

  a_recip_matches_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_recip == recip_of(
      i_active_cnt
  ));
`endif

endmodule
