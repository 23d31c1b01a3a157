// Compensator tuner: injection and measurement with the run control around them.
module tvr_tune
  import tvr_pkg::*;
#(
    parameter  int unsigned TIMEOUT_SHIFT = TUNE_TIMEOUT_SHIFT,
    localparam int unsigned NUM_BANKS     = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  tune_cfg_t                    i_cfg,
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
    input  logic                         i_duty_valid,
    input  duty_t                        i_duty,
    input  duty_t                        i_duty_u,
    input  logic                         i_duty_clamp,
    input  coef_set_e                    i_set_active,
    input  logic                         i_tuned_taken,
    output tune_inj_t                    o_inj,
    output coef_bank_t                   o_tuned,
    output logic                         o_tuned_new,
    output logic                         o_tuned_sel,
    output logic         [NUM_BANKS-1:0] o_bank_lock,
    output tune_status_t                 o_status,
    output logic                         o_done_evt,
    output logic                         o_abort_evt
);

  logic        run;
  logic        restart;
  tune_inj_t   meas_inj;
  logic        clamp_evt;
  logic        result_valid;
  tune_mag_t   mag_u;
  tune_mag_t   mag_d;
  tune_angle_t margin;

  // MEASUREMENT
  tvr_tune_meas u_meas (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_restart     (restart),
      .i_freq        (i_cfg.freq),
      .i_amp         (i_cfg.amp),
      .i_avg         (i_cfg.avg),
      .i_settle      (i_cfg.settle),
      .i_duty_valid  (i_duty_valid),
      .i_duty        (i_duty),
      .i_duty_u      (i_duty_u),
      .i_duty_clamp  (i_duty_clamp),
      .o_inj         (meas_inj),
      .o_clamp_evt   (clamp_evt),
      .o_result_valid(result_valid),
      .o_mag_u       (mag_u),
      .o_mag_d       (mag_d),
      .o_margin      (margin)
  );

  // RUN CONTROL
  tvr_tune_ctrl #(
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_start       (i_start),
      .i_abort       (i_abort),
      .i_coef_sel_wr (i_coef_sel_wr),
      .i_coef_sel    (i_coef_sel),
      .i_bank0       (i_bank0),
      .i_bank1       (i_bank1),
      .i_en          (i_en),
      .i_open_loop   (i_open_loop),
      .i_rail_state  (i_rail_state),
      .i_ramping     (i_ramping),
      .i_vid_target  (i_vid_target),
      .i_ramp_code   (i_ramp_code),
      .i_fault       (i_fault),
      .i_tr_active   (i_tr_active),
      .i_active_cnt  (i_active_cnt),
      .i_period      (i_period),
      .i_set_active  (i_set_active),
      .i_tuned_taken (i_tuned_taken),
      .i_clamp_evt   (clamp_evt),
      .i_result_valid(result_valid),
      .i_mag_u       (mag_u),
      .i_mag_d       (mag_d),
      .i_margin      (margin),
      .o_run         (run),
      .o_restart     (restart),
      .o_tuned       (o_tuned),
      .o_tuned_new   (o_tuned_new),
      .o_tuned_sel   (o_tuned_sel),
      .o_bank_lock   (o_bank_lock),
      .o_status      (o_status),
      .o_done_evt    (o_done_evt),
      .o_abort_evt   (o_abort_evt)
  );

  // The measurement clears its term a cycle after the run falls, so the term is gated here
  // to stop the injection at the edge where the run ends.
  assign o_inj = run ? meas_inj : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned TIMER_W = $bits(i_cfg.timeout) + TIMEOUT_SHIFT;
  localparam int unsigned AGE_W = TIMER_W + 1;

  logic             attempt;
  logic             ended_r;
  logic [AGE_W-1:0] busy_age_r;
  logic [AGE_W-1:0] busy_limit_r;
  logic             out_of_reset_r;  // the last edge was out of reset

  assign attempt = i_start && !i_abort && !o_status.busy;

  // Cycles since the start edge, and whether the run or refusal has raised its event.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r      <= 1'b0;
      busy_age_r   <= '0;
      busy_limit_r <= '0;
    end else begin
      if (attempt) begin
        ended_r      <= 1'b0;
        busy_age_r   <= AGE_W'(1);
        busy_limit_r <= (AGE_W'(i_cfg.timeout) << TIMEOUT_SHIFT) + AGE_W'(2);
      end else begin
        if (o_done_evt || o_abort_evt) begin
          ended_r <= 1'b1;
        end
        if (o_status.busy && (busy_age_r != '1)) begin
          busy_age_r <= busy_age_r + 1'b1;
        end
      end
    end
  end

  // A value sampled at a reset edge is the state from before that reset, so a property that
  // looks an edge back holds off at the first edge after it.
  always_ff @(posedge i_clk) out_of_reset_r <= i_rst_n;

  a_inj_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_inj != '0) |-> o_status.busy);

  a_tuned_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r && $past(
      o_tuned_new
  ) |-> $stable(
      o_tuned
  ));

  a_busy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_status.busy |-> busy_age_r <= busy_limit_r);

  a_one_event_per_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done_evt || o_abort_evt) |-> !ended_r && !(o_done_evt && o_abort_evt));

  a_events_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done_evt || o_abort_evt) |-> !o_status.busy && o_status.done);

  a_new_with_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tuned_new |-> o_tuned_sel);
`endif

endmodule
