// Load-step detector driving phase overlap, high-side blanking and the compensator hold.
module tvr_transient
  import tvr_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_en,
    input  tr_cfg_t     i_cfg,
    input  rail_state_e i_rail_state,
    input  logic        i_pre_bias,
    input  logic        i_fault,
    input  logic        i_auto,
    input  ph_cnt_t     i_active_cnt,
    input  logic        i_err_valid,
    input  err_t        i_err,
    output ph_mask_t    o_overlap_mask,
    output logic        o_blank,
    output logic        o_comp_hold,
    output logic        o_step_up_evt,
    output logic        o_event_evt
);

  localparam int unsigned COMPARE_W = ERR_W + 2;  // error, its two-sample slope and the limits
  localparam int unsigned WIDTH_W = $bits(i_cfg.ovl_width);

  typedef logic signed [COMPARE_W-1:0] compare_t;
  typedef logic [WIDTH_W-1:0] width_t;

  // ERROR HISTORY
  err_t     err1_r;
  err_t     err2_r;

  // DETECTION
  logic     masked;
  logic     armed_r;
  logic     armed_nxt;
  logic     quiet;
  logic     acting;
  logic     detect;
  compare_t err_wide;
  compare_t slope;
  compare_t up_level;
  compare_t up_slope;
  compare_t down_level;
  compare_t down_slope;
  logic     up_hit;
  logic     down_hit;
  logic     step_up;
  logic     release_hit;
  ph_mask_t active_mask;

  // ACTION
  width_t   overlap_left;
  width_t   blank_left;
  logic     overlap_r;
  logic     blank_r;
  width_t   left_r;
  ph_mask_t mask_r;
  logic     step_up_evt_r;
  logic     event_evt_r;

  // History keeps moving while masked or acting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err1_r <= '0;
      err2_r <= '0;
    end else if (i_err_valid) begin
      err1_r <= i_err;
      err2_r <= err1_r;
    end
  end

  // THRESHOLDS
  // The soft-start ramp leaves a tracking error that would pass for a load step, so the
  // responder waits in run for the first sample that meets neither rule. Every action disarms
  // it the same way, because the error that follows a hold still meets the rule that started
  // it, and acting on it again would keep the compensator held through the whole step.
  assign masked = (i_rail_state != RAIL_RUN) || i_fault || !armed_r;
  assign acting = overlap_r || blank_r;
  assign detect = i_err_valid && i_en && !masked && !acting;
  assign quiet = i_err_valid && !acting && !up_hit && !down_hit;
  assign armed_nxt = (i_rail_state == RAIL_RUN) && !i_fault
      && ((armed_r && !step_up && !release_hit) || quiet);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else begin
      armed_r <= armed_nxt;
    end
  end

  assign err_wide = COMPARE_W'(i_err);
  assign slope = COMPARE_W'(i_err) - COMPARE_W'(err2_r);
  assign up_level = $signed(COMPARE_W'(i_cfg.up_lvl));
  assign up_slope = $signed(COMPARE_W'(i_cfg.up_slope));
  assign down_level = $signed(COMPARE_W'(i_cfg.dn_lvl));
  assign down_slope = $signed(COMPARE_W'(i_cfg.dn_slope));

  assign up_hit = (err_wide >= up_level) || (slope >= up_slope);
  assign down_hit = (err_wide <= -down_level) || (slope <= -down_slope);
  assign step_up = detect && up_hit;
  assign release_hit = detect && down_hit && !up_hit;

  // OVERLAP MASK
  always_comb begin
    for (int unsigned k = 0; k < NUM_PHASES; k++) begin
      active_mask[k] = i_auto || (PH_CNT_W'(k) < i_active_cnt);
    end
  end

  // ACTION TIMER
  // A programmed width of 0 runs for one cycle, like a width of 1.
  assign overlap_left = (i_cfg.ovl_width == '0) ? '0 : i_cfg.ovl_width - 1'b1;
  assign blank_left   = (i_cfg.blank_width == '0) ? '0 : i_cfg.blank_width - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_r <= 1'b0;
      blank_r   <= 1'b0;
      left_r    <= '0;
      mask_r    <= '0;
    end else if (step_up) begin
      overlap_r <= 1'b1;
      left_r    <= overlap_left;
      mask_r    <= active_mask;
    end else if (release_hit) begin
      blank_r <= 1'b1;
      left_r  <= blank_left;
    end else if (acting) begin
      if (left_r == '0) begin
        overlap_r <= 1'b0;
        blank_r   <= 1'b0;
        mask_r    <= '0;
      end else begin
        left_r <= left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_up_evt_r <= 1'b0;
      event_evt_r   <= 1'b0;
    end else begin
      step_up_evt_r <= step_up;
      event_evt_r   <= step_up || release_hit;
    end
  end

  assign o_overlap_mask = mask_r;
  assign o_blank = blank_r;
  // The detecting sample is held back as well, because the jump it carries would otherwise
  // sit in the compensator history and kick the duty when the hold ends.
  assign o_comp_hold = acting || step_up || release_hit;
  assign o_step_up_evt = step_up_evt_r;
  assign o_event_evt = event_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  width_t act_len_r;
  width_t act_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_len_r   <= '0;
      act_width_r <= '0;
    end else if (step_up || release_hit) begin
      act_len_r   <= '0;
      act_width_r <= step_up ? overlap_left : blank_left;
    end else if (acting) begin
      act_len_r <= act_len_r + 1'b1;
    end
  end

  a_masked_in_pre_bias :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pre_bias |-> masked);

  a_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(overlap_r && blank_r));

  a_no_overlap_with_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((|o_overlap_mask) && o_blank));

  a_mask_only_in_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_overlap_mask) |-> overlap_r);

  a_hold_needs_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comp_hold |-> overlap_r || blank_r || step_up || release_hit);

  a_action_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    detect && (up_hit || down_hit) |=> o_event_evt && o_comp_hold);

  a_event_starts_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_evt |-> acting && !$past(
      acting
  ));

  a_detecting_sample_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) detect && (up_hit || down_hit) |-> o_comp_hold);

  a_action_disarms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_up || release_hit |=> !armed_r);

  a_rearm_on_quiet_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !armed_r && armed_nxt |-> quiet);

  a_step_up_is_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_up_evt |-> overlap_r);

  a_width_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acting |-> act_len_r <= act_width_r);

  a_width_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      acting
  ) |-> $past(
      act_len_r
  ) == $past(
      act_width_r
  ));
`endif

endmodule
