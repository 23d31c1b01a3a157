// Injection phase, duty correlators and vectoring CORDIC of the compensator tuner.
module tvr_tune_meas
  import tvr_pkg::*;
  import tvr_tune_sine_pkg::*;
#(
    localparam int unsigned AVG_W    = 3,
    localparam int unsigned SETTLE_W = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_run,
    input  logic                         i_restart,
    input  tune_phase_t                  i_freq,
    input  logic        [TUNE_AMP_W-1:0] i_amp,
    input  logic        [     AVG_W-1:0] i_avg,
    input  logic        [  SETTLE_W-1:0] i_settle,
    input  logic                         i_duty_valid,
    input  duty_t                        i_duty,
    input  duty_t                        i_duty_u,
    input  logic                         i_duty_clamp,
    output tune_inj_t                    o_inj,
    output logic                         o_clamp_evt,
    output logic                         o_result_valid,
    output tune_mag_t                    o_mag_u,
    output tune_mag_t                    o_mag_d,
    output tune_angle_t                  o_margin
);

  // WIDTHS
  localparam int unsigned COUNT_W = SETTLE_W;  // boundaries of the settling or of a window
  localparam int unsigned INDEX_W = TUNE_TABLE_W + 2;  // full-wave table index
  localparam int unsigned OPERAND_W = 16;
  localparam int unsigned PROD_W = 2 * OPERAND_W;
  localparam int unsigned ACC_W = TUNE_ACC_W;
  localparam int unsigned HALF_W = ACC_W / 2;  // the sums add in two halves
  localparam int unsigned NUM_SUMS = 4;

  // CORDIC
  // The sums are shifted so that the larger part fills NORM_W bits, and the iterations carry
  // GUARD_W more fraction bits and two bits of growth for the gain and the diagonal.
  localparam int unsigned NUM_VEC = 2;  // U and D, side by side
  localparam int unsigned SHIFT_W = $clog2(ACC_W);
  localparam int unsigned SHIFT_MAX = ACC_W - 2;  // shift of a sum of one LSB
  localparam int unsigned LZC_W = 1 << SHIFT_W;
  localparam int unsigned NORM_W = 23;
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned CORDIC_W = NORM_W + 2 + GUARD_W;
  localparam int unsigned MANT_W = TUNE_CORDIC_GAIN_W;
  localparam int unsigned MANT_SHIFT = CORDIC_W - 1 - MANT_W;
  localparam int unsigned SCALED_W = MANT_W + TUNE_CORDIC_GAIN_W;
  // MAG = scaled * 2^(SHIFT_MAX - shift - avg - SCALE_BIAS)
  localparam int unsigned SCALE_BIAS = NORM_W + GUARD_W + TUNE_CORDIC_GAIN_W - 2 - MANT_SHIFT;
  localparam int unsigned LEFT_MAX = SHIFT_MAX - SCALE_BIAS;
  localparam int unsigned WIDE_W = SCALED_W + LEFT_MAX;
  localparam int unsigned ANGLE_W = TUNE_CORDIC_ANGLE_W;
  localparam int unsigned ANGLE_FRAC = ANGLE_W - TUNE_ANGLE_W;
  localparam int unsigned ITER_W = TUNE_CORDIC_ITER_W;

  localparam logic [INDEX_W-1:0] QUARTER_TURN = INDEX_W'(1) << TUNE_TABLE_W;
  localparam tune_cordic_angle_t HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam tune_cordic_angle_t ANGLE_ROUND = ANGLE_W'(1) << (ANGLE_FRAC - 1);
  localparam logic signed [OPERAND_W-1:0] DIFF_MAX = {1'b0, {(OPERAND_W - 1) {1'b1}}};
  localparam logic signed [OPERAND_W-1:0] DIFF_MIN = {1'b1, {(OPERAND_W - 1) {1'b0}}};
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // Products of one output, in issue order. The injected term goes first, as it has to
  // reach the compensator within four cycles of the output.
  typedef enum logic [2:0] {
    OP_IDLE = 3'd0,
    OP_INJ  = 3'd1,
    OP_US   = 3'd2,
    OP_UC   = 3'd3,
    OP_DS   = 3'd4,
    OP_DC   = 3'd5
  } op_e;

  // Correlation sums, OP_US onwards in the same order
  typedef enum logic [1:0] {
    SUM_US = 2'd0,
    SUM_UC = 2'd1,
    SUM_DS = 2'd2,
    SUM_DC = 2'd3
  } sum_e;

  typedef enum logic [1:0] {
    MEAS_IDLE   = 2'd0,
    MEAS_SETTLE = 2'd1,
    MEAS_WINDOW = 2'd2
  } meas_e;

  typedef enum logic [2:0] {
    CORDIC_IDLE  = 3'd0,
    CORDIC_LEAD  = 3'd1,
    CORDIC_NORM  = 3'd2,
    CORDIC_ITER  = 3'd3,
    CORDIC_GAIN  = 3'd4,
    CORDIC_SCALE = 3'd5
  } cordic_e;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CORDIC_W-1:0] cordic_t;

  // RUN AND WINDOW CONTROL
  logic run_r;
  logic run_start;
  logic restart;
  logic sample;
  logic boundary;
  tune_phase_t phase_sum;
  tune_phase_t phase_r;
  meas_e meas_r;
  meas_e meas_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] window_count_last;
  logic head_r;  // the next output opens a window
  logic head_nxt;
  logic in_window;
  logic window_last;
  logic clamp_evt_r;

  // CURRENT OUTPUT
  duty_t u_last_r;
  duty_t d_last_r;
  operand_t du_r;
  operand_t dd_r;
  logic [INDEX_W-1:0] index_r;  // table index of phi[n]
  logic acc_en_r;  // output lies in a window
  logic first_r;
  logic last_r;

  // SHARED MULTIPLIER
  op_e op_r;
  logic [INDEX_W-1:0] table_index;
  tune_sin_t table_value;
  operand_t issue_a;
  op_e mul_op_r;
  operand_t mul_a_r;
  tune_sin_t mul_b_r;
  op_e prod_op_r;
  prod_t prod_r;
  tune_inj_t inj_nxt;
  tune_inj_t inj_r;

  // SATURATING SUMS
  sum_e acc_sel;
  acc_t acc_old;
  acc_t acc_prod;
  logic [HALF_W:0] lo_nxt;
  logic lo_valid_r;
  sum_e lo_sel_r;
  logic [HALF_W:0] lo_r;  // top bit is the carry into the upper half
  logic [HALF_W-1:0] hi_old_r;
  logic [HALF_W-1:0] hi_prod_r;
  logic [HALF_W-1:0] hi_nxt;
  logic acc_overflow;
  acc_t acc_new;
  logic acc_write;
  logic window_end;

  // CORDIC
  cordic_e cordic_r;
  logic [ITER_W-1:0] iter_r;
  tune_cordic_angle_t atan_step;
  tune_angle_t margin_nxt;
  logic cordic_kill;
  logic result_valid_r;
  tune_mag_t mag_u_r;
  tune_mag_t mag_d_r;
  tune_angle_t margin_r;

  // SUMS AND CORDIC VECTORS
  acc_t sum_r[NUM_SUMS];
  logic [SHIFT_W-1:0] shift_nxt[NUM_VEC];
  logic [SHIFT_W-1:0] shift_r[NUM_VEC];
  logic zero_nxt[NUM_VEC];
  logic zero_r[NUM_VEC];
  logic [ACC_W-1:0] lead_bits[NUM_VEC];
  logic [SHIFT_W-1:0] scale_shift_r[NUM_VEC];
  logic signed [ACC_W-1:0] x_shifted[NUM_VEC];
  logic signed [ACC_W-1:0] y_shifted[NUM_VEC];
  logic signed [NORM_W-1:0] x_norm[NUM_VEC];
  logic signed [NORM_W-1:0] y_norm[NUM_VEC];
  logic signed [NORM_W-1:0] x_turned[NUM_VEC];
  logic signed [NORM_W-1:0] y_turned[NUM_VEC];
  cordic_t x_r[NUM_VEC];
  cordic_t y_r[NUM_VEC];
  tune_cordic_angle_t z_r[NUM_VEC];
  cordic_t x_step[NUM_VEC];
  cordic_t y_step[NUM_VEC];
  logic [MANT_W-1:0] mant[NUM_VEC];
  logic [SCALED_W-1:0] scaled_r[NUM_VEC];
  logic [WIDE_W-1:0] wide[NUM_VEC];
  tune_mag_t mag_nxt[NUM_VEC];

  function automatic operand_t diff_sat(input duty_t now, input duty_t last);
    logic signed [DUTY_W:0] diff;
    diff = $signed({1'b0, now}) - $signed({1'b0, last});
    if (diff > (DUTY_W + 1)'(DIFF_MAX)) begin
      return DIFF_MAX;
    end else if (diff < (DUTY_W + 1)'(DIFF_MIN)) begin
      return DIFF_MIN;
    end
    return diff[OPERAND_W-1:0];
  endfunction

  // Leading zeros in halving steps, which keeps the depth logarithmic
  function automatic logic [SHIFT_W-1:0] lead_zeros(input logic [LZC_W-1:0] bits);
    logic [  LZC_W-1:0] rest;
    logic [SHIFT_W-1:0] count;
    rest  = bits;
    count = '0;
    for (int s = SHIFT_W - 1; s >= 0; s--) begin
      if ((rest >> (LZC_W - (1 << s))) == '0) begin
        count[s] = 1'b1;
        rest = rest << (1 << s);
      end
    end
    return count;
  endfunction

  // Sine of a full-wave index from the quarter-wave table, by symmetry
  function automatic tune_sin_t sine_of(input logic [INDEX_W-1:0] index);
    logic [TUNE_TABLE_W-1:0] entry;
    tune_sin_t magnitude;
    entry = index[TUNE_TABLE_W] ? ~index[TUNE_TABLE_W-1:0] : index[TUNE_TABLE_W-1:0];
    magnitude = tune_sin_t'(tune_sine_quarter(entry));
    return index[INDEX_W-1] ? -magnitude : magnitude;
  endfunction

  // PHASE AND BOUNDARIES
  // An output in the cycle where i_run rises still belongs to the set before the run.
  assign run_start = i_run && !run_r;
  assign restart = i_run && (i_restart || run_start);
  assign sample = i_duty_valid && i_run && run_r;
  assign {boundary, phase_sum} = {1'b0, phase_r} + {1'b0, i_freq};
  assign window_count_last = (COUNT_W'(1) << i_avg) - 1'b1;

  // SETTLING AND WINDOWS
  // A restart wins over an output in the same cycle, which then counts for neither.
  always_comb begin
    meas_nxt = meas_r;
    count_nxt = count_r;
    head_nxt = head_r;
    in_window = 1'b0;
    window_last = 1'b0;
    if (!i_run) begin
      meas_nxt  = MEAS_IDLE;
      count_nxt = '0;
      head_nxt  = 1'b0;
    end else if (restart) begin
      meas_nxt  = MEAS_SETTLE;
      count_nxt = '0;
      head_nxt  = 1'b0;
    end else if (sample) begin
      unique case (meas_r)
        MEAS_SETTLE: begin
          if (boundary && (count_r >= i_settle)) begin
            meas_nxt  = MEAS_WINDOW;
            count_nxt = '0;
            head_nxt  = 1'b1;
          end else if (boundary) begin
            count_nxt = count_r + 1'b1;
          end
        end
        MEAS_WINDOW: begin
          in_window = 1'b1;
          head_nxt  = 1'b0;
          if (boundary && (count_r >= window_count_last)) begin
            window_last = 1'b1;
            count_nxt   = '0;
            head_nxt    = 1'b1;
          end else if (boundary) begin
            count_nxt = count_r + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      phase_r     <= '0;
      meas_r      <= MEAS_IDLE;
      count_r     <= '0;
      head_r      <= 1'b0;
      acc_en_r    <= 1'b0;
      first_r     <= 1'b0;
      last_r      <= 1'b0;
      clamp_evt_r <= 1'b0;
    end else begin
      run_r       <= i_run;
      meas_r      <= meas_nxt;
      count_r     <= count_nxt;
      head_r      <= head_nxt;
      clamp_evt_r <= in_window && i_duty_clamp;
      if (!i_run) begin
        phase_r <= '0;
      end else if (sample) begin
        phase_r <= phase_sum;
      end
      if (!i_run || restart) begin
        acc_en_r <= 1'b0;
      end else if (sample) begin
        acc_en_r <= in_window;
      end
      if (sample) begin
        first_r <= head_r;
        last_r  <= window_last;
      end
    end
  end

  // FIRST DIFFERENCES
  always_ff @(posedge i_clk) begin
    if (i_duty_valid) begin
      u_last_r <= i_duty_u;
      d_last_r <= i_duty;
      du_r     <= diff_sat(i_duty_u, u_last_r);
      dd_r     <= diff_sat(i_duty, d_last_r);
      index_r  <= phase_r[TUNE_PHASE_W-1-:INDEX_W];
    end
  end

  // ISSUE SEQUENCE
  // An output at cycle t issues the injected term at t+1 and the four correlation products at
  // t+2 to t+5, whose sums are written by t+8. The next output comes 13 cycles or more after
  // t, the least spacing of compensator outputs, so the multiplier and the sums are idle by
  // then. The injected term is on o_inj from t+4 and the compensator reads it in the sum
  // stage of the next output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      op_r <= OP_IDLE;
    end else if (sample || run_start) begin
      op_r <= OP_INJ;
    end else begin
      unique case (op_r)
        OP_INJ:  op_r <= acc_en_r ? OP_US : OP_IDLE;
        OP_US:   op_r <= OP_UC;
        OP_UC:   op_r <= OP_DS;
        OP_DS:   op_r <= OP_DC;
        default: op_r <= OP_IDLE;
      endcase
    end
  end

  // OPERAND SELECT
  always_comb begin
    unique case (op_r)
      OP_INJ: begin
        table_index = phase_r[TUNE_PHASE_W-1-:INDEX_W];
        issue_a = operand_t'(i_amp);
      end
      OP_US: begin
        table_index = index_r;
        issue_a = du_r;
      end
      OP_UC: begin
        table_index = index_r + QUARTER_TURN;
        issue_a = du_r;
      end
      OP_DS: begin
        table_index = index_r;
        issue_a = dd_r;
      end
      default: begin
        table_index = index_r + QUARTER_TURN;
        issue_a = dd_r;
      end
    endcase
  end

  assign table_value = sine_of(table_index);

  // MULTIPLY STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      mul_op_r  <= OP_IDLE;
      prod_op_r <= OP_IDLE;
    end else begin
      mul_op_r  <= op_r;
      prod_op_r <= mul_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_r != OP_IDLE) begin
      mul_a_r <= issue_a;
      mul_b_r <= table_value;
    end
    if (mul_op_r != OP_IDLE) begin
      prod_r <= PROD_W'(mul_a_r) * PROD_W'(mul_b_r);
    end
  end

  // INJECTED TERM
  assign inj_nxt = prod_r[TUNE_SIN_FRAC+:TUNE_INJ_W] + TUNE_INJ_W'(prod_r[TUNE_SIN_FRAC-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      inj_r <= '0;
    end else if (prod_op_r == OP_INJ) begin
      inj_r <= inj_nxt;
    end
  end

  // The register clears one cycle after i_run falls, so the output is gated as well. The
  // compensator then adds no injection from the edge at which the run ends.
  assign o_inj = i_run ? inj_r : '0;

  // LOWER HALF OF THE SUM
  // The first output of a window loads its product, so windows follow each other without a
  // clear between them.
  assign acc_sel = sum_e'(2'(prod_op_r - OP_US));
  assign acc_old = first_r ? '0 : sum_r[acc_sel];
  assign acc_prod = ACC_W'(prod_r);
  assign lo_nxt = {1'b0, acc_old[HALF_W-1:0]} + {1'b0, acc_prod[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      lo_valid_r <= 1'b0;
    end else begin
      lo_valid_r <= (prod_op_r >= OP_US);
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_op_r >= OP_US) begin
      lo_sel_r  <= acc_sel;
      lo_r      <= lo_nxt;
      hi_old_r  <= acc_old[ACC_W-1:HALF_W];
      hi_prod_r <= acc_prod[ACC_W-1:HALF_W];
    end
  end

  // UPPER HALF AND SATURATION
  assign hi_nxt = hi_old_r + hi_prod_r + HALF_W'(lo_r[HALF_W]);
  assign acc_overflow = (hi_old_r[HALF_W-1] == hi_prod_r[HALF_W-1]) &&
      (hi_nxt[HALF_W-1] != hi_old_r[HALF_W-1]);
  assign acc_new = acc_overflow ? (hi_old_r[HALF_W-1] ? ACC_MIN : ACC_MAX) :
      {hi_nxt, lo_r[HALF_W-1:0]};

  // A restart drops the products still in flight, as acc_en_r falls with it.
  assign acc_write = lo_valid_r && acc_en_r;
  assign window_end = acc_write && (lo_sel_r == SUM_DC) && last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      for (int k = 0; k < NUM_SUMS; k++) begin
        sum_r[k] <= '0;
      end
    end else if (acc_write) begin
      sum_r[lo_sel_r] <= acc_new;
    end
  end

  // CORDIC SEQUENCE
  // The sums are read in the lead and normalize steps, before the first product of the next
  // window is written 13 cycles or more after the window's last output.
  assign cordic_kill = !i_run || restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cordic_kill) begin
      cordic_r <= CORDIC_IDLE;
      iter_r   <= '0;
    end else begin
      unique case (cordic_r)
        CORDIC_IDLE: begin
          if (window_end) begin
            cordic_r <= CORDIC_LEAD;
          end
        end
        CORDIC_LEAD: cordic_r <= CORDIC_NORM;
        CORDIC_NORM: begin
          cordic_r <= CORDIC_ITER;
          iter_r   <= '0;
        end
        CORDIC_ITER: begin
          if (iter_r == ITER_W'(TUNE_CORDIC_ITERS - 1)) begin
            cordic_r <= CORDIC_GAIN;
          end
          iter_r <= iter_r + 1'b1;
        end
        CORDIC_GAIN: cordic_r <= CORDIC_SCALE;
        default: cordic_r <= CORDIC_IDLE;
      endcase
    end
  end

  // LEAD STEP
  // Both parts of a vector take the shift of the larger one. The ones' complement of a
  // negative part sets its leading bit, which keeps -2^k as narrow as 2^k - 1.
  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) begin
      lead_bits[v] = (sum_r[2*v] ^ {ACC_W{sum_r[2*v][ACC_W-1]}}) |
          (sum_r[2*v+1] ^ {ACC_W{sum_r[2*v+1][ACC_W-1]}});
      shift_nxt[v] = lead_zeros({lead_bits[v][ACC_W-2:1], 1'b1, (LZC_W - ACC_W + 1)'(0)});
      zero_nxt[v] = (sum_r[2*v] == '0) && (sum_r[2*v+1] == '0);
    end
  end

  // NORMALIZE STEP
  // A vector with a negative real part is turned by a half turn into the right half plane,
  // negating in ones' complement. The one LSB of error is below the CORDIC precision.
  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) begin
      x_shifted[v] = sum_r[2*v] <<< shift_r[v];
      y_shifted[v] = sum_r[2*v+1] <<< shift_r[v];
      x_norm[v] = x_shifted[v][ACC_W-1-:NORM_W];
      y_norm[v] = y_shifted[v][ACC_W-1-:NORM_W];
      x_turned[v] = x_norm[v][NORM_W-1] ? ~x_norm[v] : x_norm[v];
      y_turned[v] = x_norm[v][NORM_W-1] ? ~y_norm[v] : y_norm[v];
    end
  end

  // ITERATIONS
  assign atan_step = tune_atan(iter_r);

  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) begin
      x_step[v] = x_r[v] >>> iter_r;
      y_step[v] = y_r[v] >>> iter_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < NUM_VEC; v++) begin
      if (cordic_r == CORDIC_LEAD) begin
        shift_r[v] <= shift_nxt[v];
        zero_r[v]  <= zero_nxt[v];
      end

      if (cordic_r == CORDIC_NORM) begin
        scale_shift_r[v] <= shift_r[v] + SHIFT_W'(i_avg);
        x_r[v] <= cordic_t'(x_turned[v]) <<< GUARD_W;
        y_r[v] <= cordic_t'(y_turned[v]) <<< GUARD_W;
        // U carries the rounding of the margin
        z_r[v] <= (x_norm[v][NORM_W-1] ? HALF_TURN : '0) + ((v == 0) ? ANGLE_ROUND : '0);
      end else if (cordic_r == CORDIC_ITER) begin
        if (y_r[v][CORDIC_W-1]) begin
          x_r[v] <= x_r[v] - y_step[v];
          y_r[v] <= y_r[v] + x_step[v];
          if (!zero_r[v]) begin
            z_r[v] <= z_r[v] - atan_step;
          end
        end else begin
          x_r[v] <= x_r[v] + y_step[v];
          y_r[v] <= y_r[v] - x_step[v];
          if (!zero_r[v]) begin
            z_r[v] <= z_r[v] + atan_step;
          end
        end
      end

      if (cordic_r == CORDIC_GAIN) begin
        scaled_r[v] <= SCALED_W'(mant[v]) * SCALED_W'(TUNE_CORDIC_INV_GAIN);
      end
    end
  end

  // GAIN AND SCALE
  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) begin
      mant[v] = x_r[v][CORDIC_W-2-:MANT_W];
      wide[v] = {scaled_r[v], LEFT_MAX'(0)} >> scale_shift_r[v];
      mag_nxt[v] = (wide[v][WIDE_W-1:TUNE_MAG_W] != '0) ? '1 : wide[v][TUNE_MAG_W-1:0];
    end
  end

  assign margin_nxt = TUNE_ANGLE_W'((z_r[0] - z_r[1]) >> ANGLE_FRAC);

  // RESULTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      mag_u_r        <= '0;
      mag_d_r        <= '0;
      margin_r       <= '0;
    end else begin
      result_valid_r <= (cordic_r == CORDIC_SCALE) && !cordic_kill;
      if ((cordic_r == CORDIC_SCALE) && !cordic_kill) begin
        mag_u_r  <= mag_nxt[0];
        mag_d_r  <= mag_nxt[1];
        margin_r <= margin_nxt;
      end
    end
  end

  assign o_clamp_evt = clamp_evt_r;
  assign o_result_valid = result_valid_r;
  assign o_mag_u = mag_u_r;
  assign o_mag_d = mag_d_r;
  assign o_margin = margin_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned OUTPUT_SPACING_MIN = 13;
  localparam int unsigned BOUNDARY_CNT_W = 16;

  logic [BOUNDARY_CNT_W-1:0] boundaries_r;  // since the last restart
  logic                      window_done_r;  // a window ended since the last restart

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || restart) begin
      boundaries_r <= '0;
    end else if (sample && boundary && (boundaries_r != '1)) begin
      boundaries_r <= boundaries_r + 1'b1;
    end
    if (!i_rst_n || !i_run || restart) begin
      window_done_r <= 1'b0;
    end else if (window_end) begin
      window_done_r <= 1'b1;
    end
  end

  a_inj_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |-> o_inj == '0);

  a_inj_within_amp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_inj <= $signed(
      {1'b0, i_amp}
  )) && (o_inj >= -$signed(
      {1'b0, i_amp}
  )));

  a_output_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample |=> !i_duty_valid [* OUTPUT_SPACING_MIN - 1]);

  a_schedule_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample |-> (op_r == OP_IDLE) && (mul_op_r == OP_IDLE) && (prod_op_r == OP_IDLE) && !lo_valid_r);

  a_sums_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cordic_r inside {CORDIC_LEAD, CORDIC_NORM}) |-> !acc_write);

  a_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |-> cordic_r == CORDIC_IDLE);

  a_window_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_end |-> boundaries_r >= BOUNDARY_CNT_W'(i_settle) + 1 + (BOUNDARY_CNT_W'(1) << i_avg));

  a_cordic_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_r == CORDIC_LEAD |-> $past(
      window_end
  ));

  a_result_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> window_done_r);

  a_result_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid);

  a_clamp_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clamp_evt |-> $past(
      sample && !restart && (meas_r == MEAS_WINDOW) && i_duty_clamp
  ));

  a_cordic_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cordic_r inside {CORDIC_ITER, CORDIC_GAIN}) |-> !x_r[0][CORDIC_W-1] && !x_r[1][CORDIC_W-1]);
`endif

endmodule
