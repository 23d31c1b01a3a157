// Edge schedule of one phase: arms its pulses in commit order and issues their gate events.
module tvr_dpwm_edge
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // times within two periods need only their low bits
    input  coarse_t    i_now,
    input  coarse_t    i_now_lead,
    input  time_t      i_arm_t0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gen_terms_t i_terms,
    input  gen_t       i_terms_gen,
    input  span_t      i_ton_raw,
    input  period_t    i_ton_period,
    input  logic       i_active,
    input  logic       i_diode_emu,   // soft start forces diode emulation
    input  span_t      i_offset,
    input  trim_t      i_trim,
    output gate_evt_t  o_hs_evt,
    output gate_evt_t  o_ls_evt,
    output pulse_cfg_t o_lead_cfg,
    output logic       o_isample
);

  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned NUM_TIMERS = 4;  // enough for two period cuts in a row
  localparam int unsigned TIMER_W = $clog2(NUM_TIMERS);
  localparam int unsigned ISO_W = SUCC_W - POS_W;  // request time, low bits of the coarse time
  localparam int unsigned BOUND_W = SUCC_W + 1;
  localparam rel_t REL_MAX = {1'b0, {(REL_W - 1) {1'b1}}};
  localparam dist_t DIST_MAX = {1'b0, {(CNT_W - 1) {1'b1}}};

  typedef logic [SUCC_W-1:0] start_t;  // low bits of an absolute time, two periods span
  typedef logic [ISO_W-1:0] iso_t;

  // ARMING
  // Capture: start and trim of this phase, once the terms of the new generation are ready.
  gen_t                          gen_seen_r;
  logic                          arm_valid_r;
  logic                          arm_new_r;
  logic                          arm_active_r;
  start_t                        arm_start_r;
  trim_t                         arm_trim_r;

  // Bound the pulse sets on the pulse armed before it
  logic                          arm_ready_r;
  dist_t                         succ_dist_r;
  rel_t                          succ_bound_r;

  start_t                        latest_base_r;  // start cycle of the engine armed last
  rel_t                          latest_margin_r;
  logic                          latest_r;  // engine armed last
  logic                          told_r;  // engine armed last knows its successor
  logic                          dropped_r;  // engine armed last was told its phase dropped

  logic                          capture;
  logic                          use_other;
  logic                          use_latest;
  logic                          dispatch;
  logic                          target;
  logic                          notify;
  logic                          readd;
  logic        [NUM_ENGINES-1:0] arm;
  logic        [NUM_ENGINES-1:0] succ_set;
  dist_t                         arm_dist;

  pulse_arm_t                    arm_edges;
  pos_t                          start_pos;
  rel_t                          trim_x;
  rel_t                          trim_fixed;
  start_t                        succ_diff;
  logic signed [    BOUND_W-1:0] succ_bound;

  // ENGINES
  logic        [NUM_ENGINES-1:0] busy;
  pulse_cfg_t  [NUM_ENGINES-1:0] eng_cfg;
  logic        [NUM_ENGINES-1:0] hs_req;
  logic        [NUM_ENGINES-1:0] ls_req;
  logic        [NUM_ENGINES-1:0] hs_block;
  logic        [NUM_ENGINES-1:0] ls_block;
  logic        [NUM_ENGINES-1:0] ls_yield;
  logic        [NUM_ENGINES-1:0] lead_req;
  logic        [NUM_ENGINES-1:0] lead_seen_r;  // leading edge due since the engine's arming
  gate_evt_t   [NUM_ENGINES-1:0] eng_hs;
  gate_evt_t   [NUM_ENGINES-1:0] eng_ls;

  // COMMIT REGISTER
  gate_evt_t                     hs_evt_r;
  gate_evt_t                     ls_evt_r;
  pulse_cfg_t                    lead_cfg_r;  // settings of the last leading edge issued

  // CURRENT SAMPLE REQUESTS
  logic        [ NUM_TIMERS-1:0] iso_valid_r;
  iso_t        [ NUM_TIMERS-1:0] iso_pre_r;  // edge before the request
  logic                          isample_r;
  /* verilator lint_off UNUSEDSIGNAL */  // request falls on a whole edge
  start_t                        iso_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ NUM_TIMERS-1:0] iso_due;
  logic        [ NUM_TIMERS-1:0] iso_fire;
  logic                          iso_push;
  logic        [ NUM_TIMERS-1:0] iso_load;
  logic        [ NUM_TIMERS-1:0] iso_free;
  logic        [    TIMER_W-1:0] iso_slot;

  // one arming per commit generation
  assign capture = (gen_seen_r != i_terms_gen) && !arm_valid_r;

  assign use_other = !busy[!latest_r];
  assign use_latest = !busy[latest_r];
  assign dispatch = arm_valid_r && arm_ready_r && (!arm_active_r || use_other || use_latest);
  assign target = use_other ? !latest_r : latest_r;
  assign notify = dispatch && busy[latest_r] && !told_r;
  // A dropped pulse still in flight hears of the phase's return as well.
  assign readd = dispatch && arm_active_r && dropped_r && busy[latest_r];

  always_comb begin
    arm      = '0;
    succ_set = '0;
    if (dispatch && arm_active_r) begin
      arm[target] = 1'b1;
    end
    if (notify || readd) begin
      succ_set[latest_r] = 1'b1;
    end
  end

  // EDGE TIMES, from the start position and the generation terms
  // Start, trim and terms hold until the dispatch, so the sums go straight to the engine.
  assign start_pos = arm_start_r[POS_W-1:0];
  assign trim_x = i_terms.cfg.dual_edge ? ((rel_t'(arm_trim_r) + rel_t'(1)) >>> 1) : rel_t'(arm_trim_r);
  assign trim_fixed = i_terms.cfg.dual_edge ? -(rel_t'(arm_trim_r) >>> 1) : rel_t'(0);

  always_comb begin
    arm_edges.start_pos = start_pos;
    arm_edges.trim_lsb  = arm_trim_r[0];
    arm_edges.x_base    = rel_t'(start_pos) + i_terms.x_base + trim_x;
    arm_edges.lo        = rel_t'(start_pos) + i_terms.lo;
    arm_edges.hi        = rel_t'(start_pos) + i_terms.hi;
    arm_edges.fixed     = rel_t'(start_pos) + i_terms.fixed + trim_fixed;
    arm_edges.on_lo     = rel_t'(start_pos) + i_terms.on_lo;
    arm_edges.on_hi     = rel_t'(start_pos) + i_terms.on_hi;
    arm_edges.tail      = rel_t'(start_pos) + i_terms.tail;
    arm_edges.skip      = rel_t'(start_pos) + i_terms.skip;
  end

  // The successor's start is at most two periods after this start cycle.
  assign succ_diff  = arm_start_r - latest_base_r;
  assign succ_bound = BOUND_W'(succ_diff) + BOUND_W'(latest_margin_r);
  assign arm_dist   = dist_t'(i_now_lead[CNT_W-1:0] - arm_start_r[POS_W+:CNT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_seen_r   <= '0;
      arm_valid_r  <= 1'b0;
      arm_new_r    <= 1'b0;
      arm_active_r <= 1'b0;
      arm_ready_r  <= 1'b0;
      latest_r     <= 1'b0;
      told_r       <= 1'b1;
      dropped_r    <= 1'b0;
    end else begin
      arm_new_r <= capture;
      if (capture) begin
        gen_seen_r   <= i_terms_gen;
        arm_valid_r  <= 1'b1;
        arm_active_r <= i_active;
      end else if (dispatch) begin
        arm_valid_r <= 1'b0;
        arm_ready_r <= 1'b0;
        told_r      <= 1'b1;
        if (arm_active_r) begin
          latest_r  <= target;
          told_r    <= 1'b0;
          dropped_r <= 1'b0;
        end else if (notify) begin
          dropped_r <= 1'b1;
        end
      end
      if (arm_new_r) begin
        arm_ready_r <= 1'b1;
      end
    end
  end

  // Start, trim and the successor bound are read only between capture and dispatch, and
  // the latest start only after a dispatch, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (capture) begin
      arm_start_r <= i_arm_t0[SUCC_W-1:0] + (i_active ? start_t'(i_offset) : '0);
      arm_trim_r  <= i_active ? i_trim : '0;
    end
    if (dispatch && arm_active_r) begin
      latest_base_r   <= {arm_start_r[SUCC_W-1:POS_W], pos_t'(0)};
      latest_margin_r <= i_terms.margin;
    end
    if (arm_new_r) begin
      succ_dist_r  <= (|succ_diff[SUCC_W-1-:2]) ? DIST_MAX : dist_t'(succ_diff >> POS_W);
      succ_bound_r <= (succ_bound > BOUND_W'(REL_MAX)) ? REL_MAX : rel_t'(succ_bound);
    end
  end

  // PULSE ENGINES
  // The older engine owns a gate channel when both want it in one cycle, so the pulse in
  // flight ends before the next one starts. latest_r names the engine armed last, the younger.
  assign hs_block[0] = !latest_r && hs_req[1];
  assign hs_block[1] = latest_r && hs_req[0];
  assign ls_block[0] = !latest_r && ls_req[1];
  assign ls_block[1] = latest_r && ls_req[0];
  // An older low-side turn-on in the cycle of the younger leading edge or after it is left out
  // instead, so a trailing-edge pulse followed by a dual-edge one after a mode change never
  // turns its low side on after the younger pulse has turned it off.
  assign ls_yield[0] = latest_r && (lead_req[1] || lead_seen_r[1]);
  assign ls_yield[1] = !latest_r && (lead_req[0] || lead_seen_r[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_seen_r <= '0;
    end else begin
      lead_seen_r <= (lead_seen_r | lead_req) & ~arm;
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    tvr_dpwm_pulse u_pulse (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_arm        (arm[e]),
        .i_arm_cfg    (i_terms.cfg),
        .i_arm_dist   (arm_dist),
        .i_arm_edges  (arm_edges),
        .i_ton_raw    (i_ton_raw),
        .i_ton_period (i_ton_period),
        .i_diode_emu  (i_diode_emu),
        .i_succ_set   (succ_set[e]),
        .i_succ_active(arm_active_r),
        .i_succ_dual  (i_terms.cfg.dual_edge),
        .i_succ_dist  (succ_dist_r),
        .i_succ_bound (succ_bound_r),
        .i_hs_block   (hs_block[e]),
        .i_ls_block   (ls_block[e]),
        .i_ls_yield   (ls_yield[e]),
        .o_busy       (busy[e]),
        .o_cfg        (eng_cfg[e]),
        .o_hs_req     (hs_req[e]),
        .o_ls_req     (ls_req[e]),
        .o_lead_req   (lead_req[e]),
        .o_hs_evt     (eng_hs[e]),
        .o_ls_evt     (eng_ls[e])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_evt_r   <= '0;
      ls_evt_r   <= '0;
      lead_cfg_r <= '0;
    end else begin
      hs_evt_r <= eng_hs[0] | eng_hs[1];
      ls_evt_r <= eng_ls[0] | eng_ls[1];
      if (eng_ls[0].lead) begin
        lead_cfg_r <= eng_cfg[0];
      end else if (eng_ls[1].lead) begin
        lead_cfg_r <= eng_cfg[1];
      end
    end
  end

  // CURRENT SAMPLE REQUESTS
  // Half a period after each start, or after the period start for a shed phase.
  assign iso_time = arm_start_r + start_t'(i_terms.tail[REL_W-1:1]);
  assign iso_push = arm_new_r;

  always_comb begin
    iso_load = '0;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      iso_due[t] = iso_valid_r[t] && ($signed(i_now[ISO_W-1:0] - iso_pre_r[t]) >= 0);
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
      isample_r   <= 1'b0;
    end else begin
      isample_r <= |iso_fire;
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (iso_load[t]) begin
          iso_valid_r[t] <= 1'b1;
        end else if (iso_fire[t]) begin
          iso_valid_r[t] <= 1'b0;
        end
      end
    end
  end

  // request times, read only while their timer is valid
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TIMERS; t++) begin
      if (iso_load[t]) begin
        iso_pre_r[t] <= iso_time[SUCC_W-1:POS_W] - iso_t'(1);
      end
    end
  end

  assign o_hs_evt   = hs_evt_r;
  assign o_ls_evt   = ls_evt_r;
  assign o_lead_cfg = lead_cfg_r;
  assign o_isample  = isample_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // an arming never waits into the next commit generation
  a_arm_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gen_seen_r != i_terms_gen) |-> !arm_valid_r || dispatch);
  // the output stage takes a pulse's settings three edges after its leading edge leaves here
  a_lead_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ls_evt_r.lead |-> !$past(
      ls_evt_r.lead
  ) && !$past(
      ls_evt_r.lead, 2
  ) && !$past(
      ls_evt_r.lead, 3
  ));
  a_single_hs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eng_hs[0].valid && eng_hs[1].valid));
  a_single_ls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eng_ls[0].valid && eng_ls[1].valid));
  a_iso_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iso_push |-> ((iso_load & iso_valid_r & ~iso_due) == '0));
`endif

endmodule
