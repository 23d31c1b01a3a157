// Serial numerator engine of the tuned coefficient set on one 16 by 16 multiplier.
module tvr_tune_engine
  import tvr_pkg::*;
#(
    localparam int unsigned COEF_IDX_W = 2  // numerator index, b0..b3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic                        i_stop,
    input  tune_k_t                     i_k,
    input  tune_mix_t                   i_mix,
    /* verilator lint_off UNUSEDSIGNAL */  // the controller copies the denominator
    input  coef_bank_t                  i_bank0,
    input  coef_bank_t                  i_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_busy,
    output logic                        o_wr,
    output logic       [COEF_IDX_W-1:0] o_wr_idx,
    output coef_b_t                     o_wr_b,
    output logic                        o_done
);

  // WIDTHS
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned PROD_W = 2 * LIMB_W;
  localparam int unsigned ACC_W = PROD_W + 2;  // K * m0 + 2^19 and one carry limb
  localparam int unsigned ROUND_SHIFT = 20;
  localparam int unsigned LO_W = 2 * LIMB_W - ROUND_SHIFT;  // result bits below the top limb
  localparam int unsigned SAT_LSB = COEF_B_W - LO_W - 1;  // sign bit of the top limb in b
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned NUM_B = 4;

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) << (ROUND_SHIFT - 1);
  localparam coef_b_t B_MAX = {1'b0, {(COEF_B_W - 1) {1'b1}}};
  localparam coef_b_t B_MIN = {1'b1, {(COEF_B_W - 1) {1'b0}}};

  // Issue slots of one numerator. The mix products come first, with the bubble at slot 4
  // keeping the high limb of m in the accumulator until both of its gain products are issued.
  typedef enum logic [SLOT_W-1:0] {
    SLOT_MIX_L0  = 3'd0,
    SLOT_MIX_L1  = 3'd1,
    SLOT_MIX_H0  = 3'd2,
    SLOT_MIX_H1  = 3'd3,
    SLOT_WAIT    = 3'd4,
    SLOT_GAIN_M0 = 3'd5,
    SLOT_GAIN_M1 = 3'd6,
    SLOT_GAIN_M2 = 3'd7
  } slot_e;

  typedef enum logic [1:0] {
    ACC_LOAD  = 2'd0,  // zero, or half an LSB for the rounding
    ACC_ADD   = 2'd1,
    ACC_SHIFT = 2'd2   // carry of the finished limb
  } acc_op_e;

  typedef logic [LIMB_W-1:0] limb_t;

  // ISSUE
  logic                         run_r;
  logic        [COEF_IDX_W-1:0] idx_r;
  slot_e                        slot_r;
  logic                         last_issue;
  coef_b_t                      b0_sel;
  coef_b_t                      b1_sel;
  limb_t                        w0;
  limb_t                        w1;
  limb_t                        m2_sel;
  logic                         m2_neg;

  // OPERAND STAGE
  logic                         op_valid_r;
  acc_op_e                      op_acc_r;
  logic                         op_sub_r;
  logic                         op_round_r;
  logic                         op_m0_r;  // capture the low limb of m
  logic                         op_lo_r;  // capture the result bits below the top limb
  logic                         op_out_r;
  logic        [COEF_IDX_W-1:0] op_idx_r;
  limb_t                        op_a_r;
  limb_t                        op_b_r;

  // MULTIPLY STAGE
  logic                         mul_valid_r;
  acc_op_e                      mul_acc_r;
  logic                         mul_sub_r;
  logic                         mul_round_r;
  logic                         mul_m0_r;
  logic                         mul_lo_r;
  logic                         mul_out_r;
  logic        [COEF_IDX_W-1:0] mul_idx_r;
  logic        [    PROD_W-1:0] prod_r;

  // ACCUMULATE STAGE
  logic signed [     ACC_W-1:0] acc_base;
  logic signed [     ACC_W-1:0] acc_term;
  logic signed [     ACC_W-1:0] acc_r;
  limb_t                        m0_r;
  logic        [      LO_W-1:0] lo_r;
  logic                         res_valid_r;
  logic                         res_last_r;
  logic        [COEF_IDX_W-1:0] res_idx_r;

  // OUTPUT STAGE
  logic                         top_fits;
  coef_b_t                      b_nxt;
  logic                         wr_r;
  logic        [COEF_IDX_W-1:0] wr_idx_r;
  coef_b_t                      wr_b_r;
  logic                         wr_last_r;
  logic                         done_r;

  // ISSUE SEQUENCE
  assign last_issue = (idx_r == COEF_IDX_W'(NUM_B - 1)) && (slot_r == SLOT_GAIN_M2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      run_r  <= 1'b0;
      idx_r  <= '0;
      slot_r <= SLOT_MIX_L0;
    end else if (i_start) begin
      run_r  <= 1'b1;
      idx_r  <= '0;
      slot_r <= SLOT_MIX_L0;
    end else if (run_r) begin
      run_r  <= !last_issue;
      slot_r <= slot_e'(slot_r + 1'b1);
      if (slot_r == SLOT_GAIN_M2) begin
        idx_r <= idx_r + 1'b1;
      end
    end
  end

  // OPERAND SELECT
  always_comb begin
    unique case (idx_r)
      2'd0: begin
        b0_sel = i_bank0.b0;
        b1_sel = i_bank1.b0;
      end
      2'd1: begin
        b0_sel = i_bank0.b1;
        b1_sel = i_bank1.b1;
      end
      2'd2: begin
        b0_sel = i_bank0.b2;
        b1_sel = i_bank1.b2;
      end
      default: begin
        b0_sel = i_bank0.b3;
        b1_sel = i_bank1.b3;
      end
    endcase
  end

  assign w0 = LIMB_W'(TUNE_MIX_ONE) - LIMB_W'(i_mix);
  assign w1 = LIMB_W'(i_mix);

  // The accumulator holds the high part of m, sign extended, while the gain products issue.
  assign m2_neg = acc_r[ACC_W-1];
  assign m2_sel = m2_neg ? -acc_r[2*LIMB_W-1:LIMB_W] : acc_r[2*LIMB_W-1:LIMB_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= run_r && (slot_r != SLOT_WAIT);
    end
  end

  // High limbs enter as magnitudes, and their sign turns the accumulation into a subtraction.
  always_ff @(posedge i_clk) begin
    op_idx_r   <= idx_r;
    op_sub_r   <= 1'b0;
    op_round_r <= 1'b0;
    op_m0_r    <= 1'b0;
    op_lo_r    <= 1'b0;
    op_out_r   <= 1'b0;
    op_acc_r   <= ACC_ADD;
    op_a_r     <= i_k;
    op_b_r     <= m0_r;
    unique case (slot_r)
      SLOT_MIX_L0: begin
        op_acc_r <= ACC_LOAD;
        op_a_r   <= w0;
        op_b_r   <= b0_sel[LIMB_W-1:0];
      end
      SLOT_MIX_L1: begin
        op_a_r <= w1;
        op_b_r <= b1_sel[LIMB_W-1:0];
      end
      SLOT_MIX_H0: begin
        op_acc_r <= ACC_SHIFT;
        op_sub_r <= b0_sel[COEF_B_W-1];
        op_m0_r  <= 1'b1;
        op_a_r   <= w0;
        op_b_r   <= b0_sel[COEF_B_W-1] ? -b0_sel[COEF_B_W-1:LIMB_W] : b0_sel[COEF_B_W-1:LIMB_W];
      end
      SLOT_MIX_H1: begin
        op_sub_r <= b1_sel[COEF_B_W-1];
        op_a_r   <= w1;
        op_b_r   <= b1_sel[COEF_B_W-1] ? -b1_sel[COEF_B_W-1:LIMB_W] : b1_sel[COEF_B_W-1:LIMB_W];
      end
      SLOT_GAIN_M0: begin
        op_acc_r   <= ACC_LOAD;
        op_round_r <= 1'b1;
      end
      SLOT_GAIN_M1: begin
        op_acc_r <= ACC_SHIFT;
        op_b_r   <= acc_r[LIMB_W-1:0];
      end
      SLOT_GAIN_M2: begin
        op_acc_r <= ACC_SHIFT;
        op_sub_r <= m2_neg;
        op_lo_r  <= 1'b1;
        op_out_r <= 1'b1;
        op_b_r   <= m2_sel;
      end
      default: begin
      end
    endcase
  end

  // MULTIPLY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= op_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_acc_r   <= op_acc_r;
    mul_sub_r   <= op_sub_r;
    mul_round_r <= op_round_r;
    mul_m0_r    <= op_m0_r;
    mul_lo_r    <= op_lo_r;
    mul_out_r   <= op_out_r;
    mul_idx_r   <= op_idx_r;
    prod_r      <= op_a_r * op_b_r;
  end

  // ACCUMULATE
  always_comb begin
    unique case (mul_acc_r)
      ACC_LOAD:  acc_base = mul_round_r ? ROUND_HALF : '0;
      ACC_SHIFT: acc_base = acc_r >>> LIMB_W;
      default:   acc_base = acc_r;
    endcase
  end

  assign acc_term = $signed({{(ACC_W - PROD_W) {1'b0}}, prod_r});

  always_ff @(posedge i_clk) begin
    if (mul_valid_r) begin
      acc_r <= mul_sub_r ? acc_base - acc_term : acc_base + acc_term;
      if (mul_m0_r) begin
        m0_r <= acc_r[LIMB_W-1:0];
      end
      if (mul_lo_r) begin
        lo_r <= acc_r[LIMB_W-1:ROUND_SHIFT-LIMB_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      res_valid_r <= 1'b0;
      res_last_r  <= 1'b0;
    end else begin
      res_valid_r <= mul_valid_r && mul_out_r;
      res_last_r  <= mul_valid_r && mul_out_r && (mul_idx_r == COEF_IDX_W'(NUM_B - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    res_idx_r <= mul_idx_r;
  end

  // SATURATION
  // The accumulator holds the result above its low LO_W bits, so the result fits 32 bits
  // exactly when the accumulator bits from SAT_LSB up are all equal.
  assign top_fits = (acc_r[ACC_W-1:SAT_LSB] == '0) || (acc_r[ACC_W-1:SAT_LSB] == '1);

  always_comb begin
    if (top_fits) begin
      b_nxt = {acc_r[SAT_LSB:0], lo_r};
    end else if (acc_r[ACC_W-1]) begin
      b_nxt = B_MIN;
    end else begin
      b_nxt = B_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      wr_r      <= 1'b0;
      wr_last_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      wr_r      <= res_valid_r;
      wr_last_r <= res_last_r;
      done_r    <= wr_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_valid_r) begin
      wr_idx_r <= res_idx_r;
      wr_b_r   <= b_nxt;
    end
  end

  assign o_busy = run_r || op_valid_r || mul_valid_r || res_valid_r || wr_r;
  assign o_wr = wr_r;
  assign o_wr_idx = wr_idx_r;
  assign o_wr_b = wr_b_r;
  assign o_done = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !done_r);

  a_mix_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> i_mix <= TUNE_MIX_W'(TUNE_MIX_ONE));

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) o_done |-> $past(
      o_wr && (o_wr_idx == COEF_IDX_W'(NUM_B - 1))
  ));

  a_knobs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && $past(
      run_r
  ) |-> $stable(
      i_k
  ) && $stable(
      i_mix
  ));
`endif

endmodule
