// Fault shutdown proof harness: protection driving every gate output stage.
module tvr_formal_fault
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_en,
    input logic                                     i_hiccup_en,
    input prot_cfg_t                                i_cfg,
    input rail_state_e                              i_rail_state,
    input logic                                     i_pre_bias,
    input logic                                     i_err_valid,
    input err_t                                     i_err,
    input ph_mask_t                                 i_temp_valid,
    input logic        [NUM_PHASES-1:0][TEMP_W-1:0] i_temp_code,
    input ph_mask_t                                 i_ocp_sync,
    input itot_t                                    i_itotal,
    input logic                                     i_clr_latch,
    input logic                                     i_clr_log,

    input coarse_t                                  i_now,
    input gate_evt_t  [NUM_PHASES-1:0]              i_hs_evt,
    input gate_evt_t  [NUM_PHASES-1:0]              i_ls_evt,
    input pulse_cfg_t [NUM_PHASES-1:0]              i_pulse_cfg,
    input logic       [NUM_PHASES-1:0][SCALE_W-1:0] i_scale,
    input logic                                     i_run,
    input ph_mask_t                                 i_ocp,
    input logic                                     i_blank,
    input logic                                     i_brake,
    input ph_mask_t                                 i_overlap,
    input ph_mask_t                                 i_iph_valid,
    input logic       [NUM_PHASES-1:0][  CUR_W-1:0] i_iph
);

  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_OFF = AGE_W'(3);  // edge 4, with the qualifying edge as edge 1

  logic                                   fault;
  logic                                   fault_evt;
  fault_log_t                             fault_log;
  logic       [           7:0]            retry_cnt;
  logic                                   locked;
  logic                                   pgood;
  ph_mask_t                               hs_en;
  ph_mask_t                               ls_en;
  ph_mask_t                               phase_start;
  ph_mask_t                               edge_evt;
  ph_mask_t                               ocp_trunc_evt;
  logic       [NUM_PHASES-1:0][TAP_W-1:0] hs_tap;
  logic       [NUM_PHASES-1:0][TAP_W-1:0] ls_tap;

  tvr_protect u_protect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_hiccup_en    (i_hiccup_en),
      .i_cfg          (i_cfg),
      .i_rail_state   (i_rail_state),
      .i_pre_bias     (i_pre_bias),
      .i_err_valid    (i_err_valid),
      .i_err          (i_err),
      .i_temp_valid   (i_temp_valid),
      .i_temp_code    (i_temp_code),
      .i_ocp_sync     (i_ocp_sync),
      .i_phase_start  (phase_start),
      .i_ocp_trunc_evt(ocp_trunc_evt),
      .i_itotal       (i_itotal),
      .i_clr_latch    (i_clr_latch),
      .i_clr_log      (i_clr_log),
      .o_fault        (fault),
      .o_fault_evt    (fault_evt),
      .o_fault_log    (fault_log),
      .o_retry_cnt    (retry_cnt),
      .o_locked       (locked),
      .o_pgood        (pgood)
  );

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    tvr_dpwm_phase u_phase (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_now          (i_now),
        .i_hs_evt       (i_hs_evt[k]),
        .i_ls_evt       (i_ls_evt[k]),
        .i_cfg          (i_pulse_cfg[k]),
        .i_scale        (i_scale[k]),
        .i_run          (i_run),
        .i_pre_bias     (i_pre_bias),
        .i_fault        (fault),
        .i_ocp          (i_ocp[k]),
        .i_blank        (i_blank),
        .i_brake        (i_brake),
        .i_overlap      (i_overlap[k]),
        .i_iph_valid    (i_iph_valid[k]),
        .i_iph          (i_iph[k]),
        .o_hs_en        (hs_en[k]),
        .o_ls_en        (ls_en[k]),
        .o_hs_tap       (hs_tap[k]),
        .o_ls_tap       (ls_tap[k]),
        .o_phase_start  (phase_start[k]),
        .o_edge_evt     (edge_evt[k]),
        .o_ocp_trunc_evt(ocp_trunc_evt[k])
    );
  end

  // QUALIFIED FAULTS AND THEIR AGE
  // The qualified condition is evaluated in the cycle after its qualifying edge.
  logic init_r = 1'b1;
  logic qualified;
  logic qualified_r;
  logic held_r;  // latch set since the last qualified fault
  logic [AGE_W-1:0] age_r;
  logic fault_r;
  logic gates_off;

  assign qualified = i_en && u_protect.any_hit;
  assign gates_off = (hs_en == '0) && (ls_en == '0);

  always_ff @(posedge i_clk) begin
    init_r      <= 1'b0;
    fault_r     <= fault;
    qualified_r <= qualified && i_rst_n;
    if (!i_rst_n) begin
      held_r <= 1'b0;
      age_r  <= '0;
    end else if (qualified) begin
      held_r <= 1'b1;
      age_r  <= AGE_W'(1);
    end else begin
      held_r <= held_r && ((age_r == AGE_W'(1)) || fault);
      if (age_r != '1) begin
        age_r <= age_r + AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_latch_next_edge : assert (!qualified_r || fault);
      a_off_while_latched : assert (!(fault && fault_r) || gates_off);
      a_off_in_four_edges : assert (!(held_r && fault && (age_r >= AGE_OFF)) || gates_off);
    end
  end

  // REACHABILITY
  always_comb begin
    if (!init_r && i_rst_n) begin
      c_ovp_fault : cover (qualified && u_protect.ovp_hit && (hs_en != '0));
      c_ocp_fault : cover (qualified && (u_protect.ocp_hit != '0) && (hs_en != '0));
      c_off_at_four : cover (held_r && (age_r == AGE_OFF) && fault);
    end
  end

endmodule
