// Cycle counter, master period starts, commit points and arming generations.
module tvr_dpwm_timebase
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  period_t i_period,
    output coarse_t o_now,
    output coarse_t o_now_lead,
    output logic    o_commit_point,
    output logic    o_period_tick,
    output gen_t    o_arm_gen,
    output time_t   o_arm_t0
);

  localparam coarse_t FIRST_COARSE = coarse_t'(FIRST_START);
  localparam time_t FIRST_T0 = time_t'(FIRST_START) << (FINE_W + SUB_W);

  coarse_t now_r;  // number of the edge that ends the current cycle
  coarse_t now_lead_r;  // now_r + COMMIT_LEAD + 1, the lead edge of the next cycle
  time_t   t0_r;  // start of the next master period
  coarse_t tick_pre_r;
  coarse_t cp_pre_r;
  logic    tick_r;
  logic    cp_r;
  logic    started_r;  // first period tick seen
  gen_t    gen_r;
  time_t   arm_t0_r;

  coarse_t t0_coarse;
  logic    tick_nxt;
  logic    cp_nxt;

  assign t0_coarse = t0_r[TIME_W-1-:COARSE_W];
  assign tick_nxt  = (now_r == tick_pre_r);
  assign cp_nxt    = (now_r == cp_pre_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r      <= '0;
      now_lead_r <= coarse_t'(COMMIT_LEAD + 1);
      t0_r       <= FIRST_T0;
      tick_pre_r <= FIRST_COARSE - coarse_t'(1);
      cp_pre_r   <= FIRST_COARSE - coarse_t'(COMMIT_ADVANCE + 1);
      tick_r     <= 1'b0;
      cp_r       <= 1'b0;
      started_r  <= 1'b0;
      gen_r      <= '0;
      arm_t0_r   <= FIRST_T0;
    end else begin
      now_r      <= now_r + coarse_t'(1);
      now_lead_r <= now_lead_r + coarse_t'(1);
      tick_r     <= tick_nxt;
      cp_r       <= cp_nxt;
      started_r  <= started_r || tick_r;
      tick_pre_r <= t0_coarse - coarse_t'(1);
      cp_pre_r   <= t0_coarse - coarse_t'(COMMIT_ADVANCE + 1);

      // period start: the period active now sets the next start
      if (tick_nxt) begin
        t0_r <= t0_r + (time_t'(i_period) << SUB_W);
      end

      // commit edge: pulses armed from here on start in the next period
      if (cp_r) begin
        gen_r    <= gen_r + gen_t'(1);
        arm_t0_r <= t0_r;
      end
    end
  end

  assign o_now          = now_r;
  assign o_now_lead     = now_lead_r;
  // The arming edge before period 0 is not a commit point, so period 0 runs with the reset
  // values whatever is written in the first cycles after reset.
  assign o_commit_point = cp_r && started_r;
  assign o_period_tick  = tick_r;
  assign o_arm_gen      = gen_r;
  assign o_arm_t0       = arm_t0_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // every period start is announced by its commit point
  a_cp_before_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cp_r |-> !tick_r);

  a_no_commit_before_period0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started_r |-> !o_commit_point);
`endif

endmodule
