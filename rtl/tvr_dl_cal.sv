// Delay-line calibration, one line at a time.
module tvr_dl_cal
  import tvr_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  cal_cfg_t                               i_cfg,
    output ph_mask_t                               o_meas_req,
    input  ph_mask_t                               i_meas_valid,
    input  logic     [NUM_PHASES-1:0][SCALE_W-1:0] i_meas_count,
    output logic     [NUM_PHASES-1:0][SCALE_W-1:0] o_scale,
    output ph_mask_t                               o_scale_valid,
    output ph_mask_t                               o_err_evt,
    output logic                                   o_all_ready
);

  localparam int unsigned TIMER_W = $bits(i_cfg.interval);

  typedef enum logic [1:0] {
    CAL_IDLE,
    CAL_WAIT,
    CAL_GAP
  } cal_state_e;

  typedef logic [TIMER_W-1:0] timer_t;

  cal_state_e                               state_r;
  ph_mask_t                                 line_r;  // line being visited
  ph_mask_t                                 line_next;
  timer_t                                   timer_r;
  logic                                     restart_r;  // enable dropped during a visit
  ph_mask_t                                 req_r;
  ph_mask_t                                 err_r;
  logic       [NUM_PHASES-1:0][SCALE_W-1:0] scale_r;
  ph_mask_t                                 scale_valid_r;
  logic                                     answer;
  scale_t                                   answer_count;
  logic                                     timeout;
  logic                                     in_range;

  // LINE SELECT
  always_comb begin
    answer_count = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      answer_count |= i_meas_count[k] & {SCALE_W{line_r[k]}};
    end
  end

  if (NUM_PHASES > 1) begin : g_rotate
    assign line_next = {line_r[NUM_PHASES-2:0], line_r[NUM_PHASES-1]};
  end else begin : g_single
    assign line_next = line_r;
  end

  assign answer   = (state_r == CAL_WAIT) && ((i_meas_valid & line_r) != '0);
  assign timeout  = (state_r == CAL_WAIT) && !answer && (timer_r == TIMER_W'(CAL_TIMEOUT - 1));
  assign in_range = (answer_count >= SCALE_MIN);

  // VISIT SEQUENCE
  // A visit that is under way when the enable drops still completes. The next
  // visit after the enable returns starts again from line 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= CAL_IDLE;
      line_r    <= '0;
      timer_r   <= '0;
      restart_r <= 1'b0;
      req_r     <= '0;
    end else begin
      req_r <= '0;
      unique case (state_r)
        CAL_IDLE: begin
          if (i_en) begin
            line_r    <= NUM_PHASES'(1);
            req_r     <= NUM_PHASES'(1);
            timer_r   <= '0;
            restart_r <= 1'b0;
            state_r   <= CAL_WAIT;
          end
        end
        CAL_WAIT: begin
          timer_r <= timer_r + 1'b1;
          if (!i_en) begin
            restart_r <= 1'b1;
          end
          if (answer || timeout) begin
            timer_r <= i_cfg.interval;
            if (!i_en || restart_r) begin
              state_r <= CAL_IDLE;
            end else begin
              state_r <= CAL_GAP;
            end
          end
        end
        CAL_GAP: begin
          if (!i_en) begin
            state_r <= CAL_IDLE;
          end else if (timer_r == '0) begin
            line_r  <= line_next;
            req_r   <= line_next;
            state_r <= CAL_WAIT;
          end else begin
            timer_r <= timer_r - 1'b1;
          end
        end
        default: state_r <= CAL_IDLE;
      endcase
    end
  end

  // RESULTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r       <= {NUM_PHASES{SCALE_DEFAULT}};
      scale_valid_r <= '0;
      err_r         <= '0;
    end else begin
      err_r <= '0;
      if (answer && in_range) begin
        for (int k = 0; k < NUM_PHASES; k++) begin
          if (line_r[k]) begin
            scale_r[k] <= answer_count;
          end
        end
        scale_valid_r <= scale_valid_r | line_r;
      end
      if ((answer && !in_range) || timeout) begin
        err_r <= line_r;
      end
    end
  end

  assign o_meas_req    = req_r;
  assign o_scale       = scale_r;
  assign o_scale_valid = scale_valid_r;
  assign o_err_evt     = err_r;
  assign o_all_ready   = &scale_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_meas_req));

  a_req_starts_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_meas_req != '0) |-> (state_r == CAL_WAIT) && (timer_r == '0) && (o_meas_req == line_r));

  // one outstanding request: a request is never raised from the wait state
  a_req_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CAL_WAIT) && (o_meas_req == '0) |=> (o_meas_req == '0));

  a_line_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != CAL_IDLE) |-> $onehot(
      line_r
  ));

  a_timer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CAL_WAIT) |-> (timer_r < TIMER_W'(CAL_TIMEOUT)));

  a_err_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_err_evt));

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_assert
    a_scale_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_scale_valid[k] |-> (o_scale[k] >= SCALE_MIN));
  end
`endif

endmodule
