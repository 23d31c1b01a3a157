// Duty register and shared on-time multiplier of the DPWM.
module tvr_dpwm_ontime
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  period_t i_period,
    input  logic    i_duty_valid,
    input  duty_t   i_duty,
    input  logic    i_open_loop,
    input  duty_t   i_duty_ol,
    output span_t   o_ton_raw,
    output period_t o_ton_period
);

  localparam int unsigned HALF_W = PERIOD_W / 2;
  localparam int unsigned PP_W = DUTY_W + HALF_W;
  localparam int unsigned PRODUCT_W = DUTY_W + PERIOD_W;
  localparam int unsigned DUTY_SHIFT = 12;

  // ON-TIME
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
      pp_lo_r      <= PP_W'(duty_r) * PP_W'(i_period[HALF_W-1:0]);
      pp_hi_r      <= PP_W'(duty_r) * PP_W'(i_period[PERIOD_W-1:HALF_W]);
      pp_period_r  <= i_period;
      ton_raw_r    <= span_t'(product >> DUTY_SHIFT);
      ton_period_r <= pp_period_r;
    end
  end

  assign o_ton_raw    = ton_raw_r;
  assign o_ton_period = ton_period_r;

endmodule
