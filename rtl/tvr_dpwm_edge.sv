// Edge schedule of one phase: arms its pulses in commit order and issues their gate events.
module tvr_dpwm_edge
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  coarse_t    i_now,
    input  coarse_t    i_now_lead,
    input  gen_t       i_arm_gen,
    input  time_t      i_arm_t0,
    /* verilator lint_off UNUSEDSIGNAL */  // only the pulse settings are taken
    input  pwm_cfg_t   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_active,
    input  span_t      i_offset,
    input  trim_t      i_trim,
    input  span_t      i_ton_raw,
    input  period_t    i_ton_period,
    output gate_evt_t  o_hs_evt,
    output gate_evt_t  o_ls_evt,
    output pulse_cfg_t o_cfg,
    output logic       o_isample
);

  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned NUM_TIMERS = 4;  // enough for two period cuts in a row
  localparam int unsigned TIMER_W = $clog2(NUM_TIMERS);

  // ARMING
  gen_t                         gen_seen_r;
  logic                         arm_valid_r;
  logic                         arm_new_r;
  logic                         arm_active_r;
  time_t                        arm_start_r;
  pulse_cfg_t                   arm_cfg_r;
  logic                         latest_r;  // engine armed last
  logic                         told_r;  // engine armed last knows its successor

  logic                         capture;
  logic                         use_other;
  logic                         use_latest;
  logic                         dispatch;
  logic                         target;
  logic                         notify;
  logic       [NUM_ENGINES-1:0] arm;
  logic       [NUM_ENGINES-1:0] succ_set;

  // ENGINES
  logic       [NUM_ENGINES-1:0] busy;
  logic       [NUM_ENGINES-1:0] hs_req;
  logic       [NUM_ENGINES-1:0] ls_req;
  logic       [NUM_ENGINES-1:0] hs_block;
  logic       [NUM_ENGINES-1:0] ls_block;
  pulse_cfg_t [NUM_ENGINES-1:0] eng_cfg;
  gate_evt_t  [NUM_ENGINES-1:0] eng_hs;
  gate_evt_t  [NUM_ENGINES-1:0] eng_ls;

  // COMMIT REGISTER
  gate_evt_t                    hs_evt_r;
  gate_evt_t                    ls_evt_r;
  pulse_cfg_t                   cfg_r;

  // CURRENT SAMPLE REQUESTS
  logic       [ NUM_TIMERS-1:0] iso_valid_r;
  coarse_t    [ NUM_TIMERS-1:0] iso_pre_r;  // edge before the request
  logic                         isample_r;
  /* verilator lint_off UNUSEDSIGNAL */  // request falls on a whole edge
  time_t                        iso_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ NUM_TIMERS-1:0] iso_due;
  logic       [ NUM_TIMERS-1:0] iso_fire;
  logic                         iso_push;
  logic       [ NUM_TIMERS-1:0] iso_load;
  logic       [ NUM_TIMERS-1:0] iso_free;
  logic       [    TIMER_W-1:0] iso_slot;

  pulse_cfg_t                   cap_cfg;

  always_comb begin
    cap_cfg           = '0;
    cap_cfg.period    = i_cfg.period;
    cap_cfg.dual_edge = i_cfg.dual_edge;
    cap_cfg.dither    = i_cfg.dither;
    cap_cfg.diode_emu = i_cfg.diode_emu;
    cap_cfg.dt_rise   = i_cfg.dt_rise;
    cap_cfg.dt_fall   = i_cfg.dt_fall;
    cap_cfg.ton_min   = i_cfg.ton_min;
    cap_cfg.toff_min  = i_cfg.toff_min;
    cap_cfg.de_thr    = i_cfg.de_thr;
    cap_cfg.trim      = i_active ? i_trim : '0;
  end

  // one arming per commit generation, captured in the cycle after the commit edge
  assign capture = (gen_seen_r != i_arm_gen) && !arm_valid_r;

  assign use_other = !busy[!latest_r];
  assign use_latest = !busy[latest_r];
  assign dispatch = arm_valid_r && (!arm_active_r || use_other || use_latest);
  assign target = use_other ? !latest_r : latest_r;
  assign notify = dispatch && busy[latest_r] && !told_r;

  always_comb begin
    arm      = '0;
    succ_set = '0;
    if (dispatch && arm_active_r) begin
      arm[target] = 1'b1;
    end
    if (notify) begin
      succ_set[latest_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_seen_r   <= '0;
      arm_valid_r  <= 1'b0;
      arm_new_r    <= 1'b0;
      arm_active_r <= 1'b0;
      arm_start_r  <= '0;
      arm_cfg_r    <= '0;
      latest_r     <= 1'b0;
      told_r       <= 1'b1;
    end else begin
      arm_new_r <= capture;
      if (capture) begin
        gen_seen_r   <= gen_seen_r + gen_t'(1);
        arm_valid_r  <= 1'b1;
        arm_active_r <= i_active;
        arm_start_r  <= i_arm_t0 + (i_active ? time_t'(i_offset) : '0);
        arm_cfg_r    <= cap_cfg;
      end else if (dispatch) begin
        arm_valid_r <= 1'b0;
        told_r      <= 1'b1;
        if (arm_active_r) begin
          latest_r <= target;
          told_r   <= 1'b0;
        end
      end
    end
  end

  // PULSE ENGINES
  // The older engine owns a gate channel when both want it in one cycle.
  assign hs_block[0] = latest_r && hs_req[1];
  assign hs_block[1] = !latest_r && hs_req[0];
  assign ls_block[0] = latest_r && ls_req[1];
  assign ls_block[1] = !latest_r && ls_req[0];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    tvr_dpwm_pulse u_pulse (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_now_lead   (i_now_lead),
        .i_arm        (arm[e]),
        .i_arm_start  (arm_start_r),
        .i_arm_cfg    (arm_cfg_r),
        .i_ton_raw    (i_ton_raw),
        .i_ton_period (i_ton_period),
        .i_succ_set   (succ_set[e]),
        .i_succ_active(arm_active_r),
        .i_succ_dual  (arm_cfg_r.dual_edge),
        .i_succ_start (arm_start_r),
        .i_hs_block   (hs_block[e]),
        .i_ls_block   (ls_block[e]),
        .o_busy       (busy[e]),
        .o_hs_req     (hs_req[e]),
        .o_ls_req     (ls_req[e]),
        .o_cfg        (eng_cfg[e]),
        .o_hs_evt     (eng_hs[e]),
        .o_ls_evt     (eng_ls[e])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_evt_r <= '0;
      ls_evt_r <= '0;
      cfg_r    <= '0;
    end else begin
      hs_evt_r <= eng_hs[0] | eng_hs[1];
      ls_evt_r <= eng_ls[0] | eng_ls[1];
      if (eng_ls[0].lead) begin
        cfg_r <= eng_cfg[0];
      end else if (eng_ls[1].lead) begin
        cfg_r <= eng_cfg[1];
      end
    end
  end

  // CURRENT SAMPLE REQUESTS
  // Half a period after each start, or after the period start for a shed phase.
  assign iso_time = arm_start_r + (time_t'(arm_cfg_r.period) << (SUB_W - 1));
  assign iso_push = arm_new_r;

  always_comb begin
    iso_load = '0;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      iso_due[t] = iso_valid_r[t] && ($signed(i_now - iso_pre_r[t]) >= 0);
    end
    // first free timer; with none free the request in timer 0 goes out now
    iso_free = '0;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      iso_free[t] = !iso_valid_r[t] || iso_due[t];
    end
    iso_slot = '0;
    for (int t = NUM_TIMERS - 1; t >= 0; t--) begin
      if (iso_free[t]) begin
        iso_slot = TIMER_W'(t);
      end
    end
    iso_load[iso_slot] = iso_push;
    iso_fire = iso_due | (iso_load & iso_valid_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iso_valid_r <= '0;
      iso_pre_r   <= '0;
      isample_r   <= 1'b0;
    end else begin
      isample_r <= |iso_fire;
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (iso_load[t]) begin
          iso_valid_r[t] <= 1'b1;
          iso_pre_r[t]   <= iso_time[TIME_W-1-:COARSE_W] - coarse_t'(1);
        end else if (iso_fire[t]) begin
          iso_valid_r[t] <= 1'b0;
        end
      end
    end
  end

  assign o_hs_evt  = hs_evt_r;
  assign o_ls_evt  = ls_evt_r;
  assign o_cfg     = cfg_r;
  assign o_isample = isample_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // an arming never waits into the next commit generation
  a_arm_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gen_seen_r != i_arm_gen) |-> !arm_valid_r || capture || dispatch);
  a_single_hs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eng_hs[0].valid && eng_hs[1].valid));
  a_single_ls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eng_ls[0].valid && eng_ls[1].valid));
  a_iso_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iso_push |-> ((iso_load & iso_valid_r & ~iso_due) == '0));
`endif

endmodule
