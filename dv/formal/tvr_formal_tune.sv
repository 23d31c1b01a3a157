// Tuning proof harnesses: the run time limit and the set in use of the compensator.
module tvr_formal_tune
  import tvr_pkg::*;
#(
    parameter int unsigned PROOF         = 0,  // 0 run time limit, 1 set in use
    parameter int unsigned TIMEOUT_SHIFT = 2,
    parameter int unsigned TIMEOUT       = 3   // TUNE_TIMEOUT
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input tune_cfg_t   i_cfg,
    input logic        i_start,
    input logic        i_abort,
    input logic        i_coef_sel_wr,
    input logic        i_coef_sel,
    input coef_bank_t  i_bank0,
    input coef_bank_t  i_bank1,
    input logic        i_en,
    input logic        i_open_loop,
    input rail_state_e i_rail_state,
    input logic        i_ramping,
    input vid_t        i_vid_target,
    input vid_t        i_ramp_code,
    input logic        i_fault,
    input logic        i_tr_active,
    input ph_cnt_t     i_active_cnt,
    input period_t     i_period,
    input logic        i_duty_valid,
    input duty_t       i_duty,
    input duty_t       i_duty_u,
    input logic        i_duty_clamp,
    input coef_set_e   i_set_active,
    input logic        i_tuned_taken,

    input comp_cfg_t  i_comp_cfg,
    input logic       i_err_valid,
    input err_t       i_err,
    input logic       i_hold,
    input logic       i_clear,
    input duty_t      i_preload,
    input coef_bank_t i_tuned,
    input logic       i_tuned_new,
    input logic       i_tuned_sel,
    input logic       i_coef_sel_due,
    input tune_inj_t  i_inj
);

  if (PROOF == 0) begin : g_timeout
    localparam int unsigned LIMIT = TIMEOUT << TIMEOUT_SHIFT;
    localparam int unsigned COUNT_W = $clog2(LIMIT + 2) + 1;

    tune_cfg_t          cfg;
    tune_inj_t          inj;
    coef_bank_t         tuned;
    logic               tuned_new;
    logic               tuned_sel;
    logic         [1:0] bank_lock;
    tune_status_t       status;
    logic               done_evt;
    logic               abort_evt;

    always_comb begin
      cfg = i_cfg;
      cfg.timeout = 16'(TIMEOUT);
    end

    tvr_tune #(
        .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
    ) u_tune (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (cfg),
        .i_start      (i_start),
        .i_abort      (i_abort),
        .i_coef_sel_wr(i_coef_sel_wr),
        .i_coef_sel   (i_coef_sel),
        .i_bank0      (i_bank0),
        .i_bank1      (i_bank1),
        .i_en         (i_en),
        .i_open_loop  (i_open_loop),
        .i_rail_state (i_rail_state),
        .i_ramping    (i_ramping),
        .i_vid_target (i_vid_target),
        .i_ramp_code  (i_ramp_code),
        .i_fault      (i_fault),
        .i_tr_active  (i_tr_active),
        .i_active_cnt (i_active_cnt),
        .i_period     (i_period),
        .i_duty_valid (i_duty_valid),
        .i_duty       (i_duty),
        .i_duty_u     (i_duty_u),
        .i_duty_clamp (i_duty_clamp),
        .i_set_active (i_set_active),
        .i_tuned_taken(i_tuned_taken),
        .o_inj        (inj),
        .o_tuned      (tuned),
        .o_tuned_new  (tuned_new),
        .o_tuned_sel  (tuned_sel),
        .o_bank_lock  (bank_lock),
        .o_status     (status),
        .o_done_evt   (done_evt),
        .o_abort_evt  (abort_evt)
    );

    // BUSY CYCLES
    // A run that starts at edge s is busy after s, so a run that ends at s + LIMIT is busy for
    // LIMIT cycles.
    logic               init_r = 1'b1;
    logic [COUNT_W-1:0] busy_cycles_r;
    logic               timed_out_r;

    always_ff @(posedge i_clk) begin
      init_r <= 1'b0;
      if (!i_rst_n || !status.busy) begin
        busy_cycles_r <= '0;
      end else if (busy_cycles_r != '1) begin
        busy_cycles_r <= busy_cycles_r + COUNT_W'(1);
      end
      timed_out_r <= i_rst_n && status.busy && (busy_cycles_r == COUNT_W'(LIMIT - 1));
    end

    // The register block accepts a START while busy only together with ABORT.
    always_comb begin
      if (init_r) begin
        assume (!i_rst_n);
      end
      assume (!(status.busy && i_start && !i_abort));
    end

    // PROPERTIES
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_busy_within_timeout : assert (busy_cycles_r <= COUNT_W'(LIMIT));
      end
    end

    // REACHABILITY
    always_comb begin
      if (!init_r && i_rst_n) begin
        c_busy : cover (status.busy);
        c_timeout : cover (timed_out_r && !status.busy && (status.cause == TUNE_ABORT_TIMEOUT));
      end
    end
  end else begin : g_set

    // SET IN USE OF THE COMPENSATOR
    // A sample is in progress from the edge that accepts it to the edge of its output, and the
    // set in use may change at either end but not between them. A sample that arrives while
    // another is in progress is not followed. Every followed sample has its output or a clear
    // within SAMPLE_AGE cycles, which a_sample_output proves, so the release there never
    // applies.
    localparam int unsigned SAMPLE_AGE = 24;
    localparam int unsigned AGE_W = 5;

    logic comp_init_r = 1'b1;
    logic duty_valid;
    duty_t duty;
    duty_t duty_u;
    logic duty_clamp;
    coef_set_e set_active;
    logic tuned_taken;
    logic drop_evt;
    logic accept;
    logic accept_r;
    logic settled_r = 1'b0;  // a cycle out of the first reset
    logic output_followed_r;  // the output of a followed sample was in the last cycle
    coef_set_e set_r;
    logic [AGE_W-1:0] age_r;  // 0 while no sample is followed
    logic access_r;  // COEF_SEL access phase in the last cycle
    logic access_offer_r;  // a copy was offered and selected during it
    logic access_offer_d_r;

    tvr_comp u_comp (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (i_comp_cfg),
        .i_bank0       (i_bank0),
        .i_bank1       (i_bank1),
        .i_err_valid   (i_err_valid),
        .i_err         (i_err),
        .i_hold        (i_hold),
        .i_clear       (i_clear),
        .i_preload     (i_preload),
        .i_tuned       (i_tuned),
        .i_tuned_new   (i_tuned_new),
        .i_tuned_sel   (i_tuned_sel),
        .i_coef_sel_due(i_coef_sel_due),
        .i_inj         (i_inj),
        .o_duty_valid  (duty_valid),
        .o_duty        (duty),
        .o_duty_u      (duty_u),
        .o_duty_clamp  (duty_clamp),
        .o_set_active  (set_active),
        .o_tuned_taken (tuned_taken),
        .o_drop_evt    (drop_evt)
    );

    assign accept = i_err_valid && !i_hold && !i_clear;

    always_ff @(posedge i_clk) begin
      comp_init_r       <= 1'b0;
      set_r             <= set_active;
      settled_r         <= i_rst_n && !comp_init_r;
      accept_r          <= accept && i_rst_n;
      output_followed_r <= duty_valid && (age_r != '0);
      access_r          <= i_coef_sel_due && i_rst_n;
      access_offer_r    <= i_coef_sel_due && i_tuned_new && i_tuned_sel && i_rst_n;
      access_offer_d_r  <= access_offer_r && i_rst_n;
      if (!i_rst_n || duty_valid || i_clear || (age_r == AGE_W'(SAMPLE_AGE))) begin
        age_r <= '0;
      end else if (age_r != '0) begin
        age_r <= age_r + AGE_W'(1);
      end else if (accept_r) begin
        age_r <= AGE_W'(1);
      end
    end

    always_comb begin
      if (comp_init_r) begin
        assume (!i_rst_n);
      end
    end

    always_comb begin
      if (!comp_init_r && i_rst_n) begin
        a_set_between_samples : assert ((set_active == set_r) || (age_r == '0) || duty_valid);
        a_set_legal : assert (set_active != 2'd3);
        a_sample_output : assert (age_r != AGE_W'(SAMPLE_AGE));
        a_no_take_in_access : assert (!(tuned_taken && access_r));
      end
    end

    always_comb begin
      if (!comp_init_r && i_rst_n) begin
        c_tuned_taken : cover (tuned_taken && settled_r);
        c_change_after_output : cover ((set_active != set_r) && output_followed_r && settled_r);
        c_change_to_tuned : cover ((set_active != set_r) && (set_active == SET_TUNED) && settled_r);
        c_change_from_tuned : cover ((set_active != set_r) && (set_r == SET_TUNED) && settled_r);
        c_sample_followed : cover ((age_r == AGE_W'(12)) && (set_active == SET_TUNED));
        c_take_after_access : cover (tuned_taken && access_offer_d_r && settled_r);
      end
    end
  end

endmodule
