// Gate output stage of one phase: tap conversion, overrides, interlock and the output register.
module tvr_dpwm_phase
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  coarse_t    i_now,
    input  gate_evt_t  i_hs_evt,
    input  gate_evt_t  i_ls_evt,
    /* verilator lint_off UNUSEDSIGNAL */  // edge times are fixed upstream
    input  pulse_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scale_t     i_scale,
    input  logic       i_run,
    input  logic       i_pre_bias,
    input  logic       i_fault,
    input  logic       i_ocp,
    input  logic       i_blank,
    input  logic       i_brake,
    input  logic       i_overlap,
    input  logic       i_iph_valid,
    input  cur_t       i_iph,
    output logic       o_hs_en,
    output logic       o_ls_en,
    output tap_t       o_hs_tap,
    output tap_t       o_ls_tap,
    output logic       o_phase_start,
    output logic       o_edge_evt,
    output logic       o_ocp_trunc_evt
);

  localparam int unsigned AGE_W = DT_W - FINE_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned OFF_AT_W = POS_W + 1;
  localparam logic [OFF_AT_W-1:0] OFF_AT_NEXT = OFF_AT_W'(1 << POS_W);
  localparam int unsigned GAP_W = AGE_W + POS_W + 2;
  localparam logic [PROD_W:0] CEIL_ADD = (PROD_W + 1)'((1 << TAP_SHIFT) - 1);  // wide enough to reach 64

  // TAP PIPELINE
  gate_evt_t hs1_r;
  gate_evt_t ls1_r;
  logic [PROD_W-1:0] hs1_prod_r;
  logic [PROD_W-1:0] ls1_prod_r;
  gate_evt_t hs2_r;
  gate_evt_t ls2_r;
  tap_t hs2_tap_r;
  tap_t ls2_tap_r;
  logic hs2_late_r;
  logic ls2_late_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the lead flag rides only on the low side
  gate_evt_t hs3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  gate_evt_t ls3_r;
  logic hs3_late_r;
  logic ls3_late_r;

  logic [PROD_W-TAP_SHIFT:0] hs_round;
  logic [PROD_W-TAP_SHIFT:0] ls_round;
  logic [PROD_W-TAP_SHIFT:0] hs_taps;
  logic [TAP_SHIFT-1:0] dither_acc_r;
  logic [TAP_SHIFT:0] dither_sum;
  logic dither_hs;
  logic dither_carry;
  logic ls_bump_r;
  logic ls_bump;
  logic [PROD_W-TAP_SHIFT:0] ls_taps;
  logic [SCALE_W-1:0] ls1_scale_r;
  logic [PROD_W+1:0] ls_spill;
  tap_t ls_code;
  logic [TAP_SHIFT:0] on_acc_r;  // summed round-up of dithered turn-ons, one whole tap of headroom
  logic [TAP_SHIFT+1:0] on_sum;
  logic [TAP_SHIFT-1:0] on_rise;
  logic on_dither_r;  // the pulse led last dithers its turn-on
  logic on_step_r;  // and its turn-on takes one tap less
  logic lead1;
  logic on1;
  logic on_dither_lead;
  logic on_step_lead;
  logic on_dither;
  logic on_step;

  // OUTPUT STATE
  logic hs_en_r;
  logic ls_en_r;
  tap_t hs_tap_r;
  tap_t ls_tap_r;
  logic hs_tap_ok_r;  // tap holds the code of the next scheduled transition
  logic ls_tap_ok_r;
  logic hs_def_r;  // scheduled transition moved one edge by a rounded-up tap
  logic ls_def_r;
  pos_t hs_def_pos_r;  // committed position of a moved high-side transition
  logic hs_def_on_r;
  logic ls_def_on_r;
  logic def_lead_r;
  logic sched_hs_r;
  logic sched_ls_r;
  logic tri_r;
  logic park_r;  // dropped phase past its last low-side turn-off
  logic hs_lock_r;
  logic de_lock_r;
  logic de_win_r;
  pulse_cfg_t cfg_r;
  /* verilator lint_off UNUSEDSIGNAL */  // edge times are fixed upstream
  pulse_cfg_t cfg_use;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AGE_W-1:0] hs_age_r;  // edges since the last low-side turn-off
  logic [AGE_W-1:0] ls_age_r;  // edges since the last high-side turn-off, as committed
  logic [OFF_AT_W-1:0] hs_off_at_r;  // position of the last turn-off, a full clock for an override
  logic [OFF_AT_W-1:0] ls_off_at_r;
  logic trunc_done_r;
  logic edge_evt_r;
  logic trunc_evt_r;
  logic hs_chg_r;  // high-side enable changed at the last edge
  logic ls_chg_r;
  logic hs_void_r;  // high-side pulse left out as a runt; its low-side turn-on goes with it

  logic ev_hs;
  logic ev_hs_on;
  logic ev_ls;
  logic ev_ls_on;
  logic nx_hs_off;
  logic nx_ls_off;
  logic runt_hs;
  logic runt_ls;
  logic late_runt_hs;
  logic late_runt_ls;
  logic lost_hs_on;
  logic void_ls;
  logic ev_hs_use;
  logic ev_ls_use;
  logic lead;
  logic sched_hs_nxt;
  logic sched_ls_nxt;
  logic run_ok;
  logic tri_nxt;
  logic tri_hold;
  logic brake;
  logic tail_evt;
  logic park_nxt;
  logic hs_force_off;
  logic hs_lock_nxt;
  logic de_active;
  logic de_trip;
  logic iph_low;
  logic de_lock_nxt;
  logic de_win_nxt;
  logic want_hs;
  logic want_ls;
  logic ls_off_now;
  logic ls_off_sched;
  logic hs_pair;
  logic hs_sched_on;
  pos_t hs_on_pos;
  pos_t ls_off_pos;
  logic signed [GAP_W-1:0] hs_gap;
  logic signed [GAP_W-1:0] hs_dead;
  logic hs_gap_ok;
  logic hs_nxt;
  logic hs_off_now;
  logic hs_off_sched;
  logic [GAP_W-1:0] hs_off_back;
  logic ls_pair;
  logic ls_sched_on;
  pos_t ls_on_pos;
  pos_t hs_off_pos;
  logic signed [GAP_W-1:0] ls_gap;
  logic signed [GAP_W-1:0] ls_dead;
  logic ls_gap_ok;
  logic ls_nxt;
  logic hs_chg;
  logic ls_chg;
  logic trunc;
  logic imm_off;
  logic hs_keep_on;
  logic hs_keep_off;
  logic ls_keep_on;
  logic ls_keep_off;
  logic hs_held;
  logic ls_held;

  // PULSE SETTINGS
  // taken over at each leading edge, so a pulse in flight keeps its own dead times
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (lead) begin
      cfg_r <= i_cfg;
    end
  end

  assign cfg_use = lead ? i_cfg : cfg_r;

  // TAP CONVERSION
  // ceil for turn-on edges, floor for turn-off edges; 64 and up move one edge later
  assign hs_round = hs1_r.on ? (PROD_W-TAP_SHIFT+1)'(({1'b0, hs1_prod_r} + CEIL_ADD) >> TAP_SHIFT)
                             : (PROD_W-TAP_SHIFT+1)'(hs1_prod_r >> TAP_SHIFT);
  assign ls_round = ls1_r.on ? (PROD_W-TAP_SHIFT+1)'(({1'b0, ls1_prod_r} + CEIL_ADD) >> TAP_SHIFT)
                             : (PROD_W-TAP_SHIFT+1)'(ls1_prod_r >> TAP_SHIFT);

  // DITHER
  // The tap remainder of each modulated high-side turn-off is summed per phase; a carry adds
  // one tap. The low-side turn-on that follows takes the same extra tap to keep its dead time.
  assign dither_hs = cfg_use.dither && hs1_r.valid && !hs1_r.on;
  assign dither_sum = {1'b0, dither_acc_r} + {1'b0, hs1_prod_r[TAP_SHIFT-1:0]};
  assign dither_carry = dither_hs && dither_sum[TAP_SHIFT];
  assign ls_bump = ls1_r.valid && ls1_r.on && (dither_hs ? dither_carry : ls_bump_r);

  // Dual-edge turn-on: the round-up of each turn-on is summed, and once it reaches a whole tap
  // the next pulse takes one tap off both its leading low-side turn-off and its turn-on. The
  // step is decided at the low-side edge, which comes first, and only where that code is at
  // least 1, so the turn-on never moves closer to any earlier low-side turn-off than the dead
  // time. A turn-on at code 0 keeps its code and leaves the sum whole for the next pulse.
  assign lead1 = ls1_r.valid && ls1_r.lead;
  assign on1 = hs1_r.valid && hs1_r.on;
  assign on_dither_lead = i_cfg.dual_edge && i_cfg.dither;
  assign on_step_lead = on_dither_lead && on_acc_r[TAP_SHIFT] && (ls_round != '0);
  assign on_dither = lead1 ? on_dither_lead : on_dither_r;
  assign on_step = on1 && (lead1 ? on_step_lead : on_step_r) && (hs_round != '0);
  assign on_rise = TAP_SHIFT'(-hs1_prod_r[TAP_SHIFT-1:0]);
  assign on_sum = (TAP_SHIFT + 2)'(on_acc_r) + (TAP_SHIFT + 2)'(on_rise) -
      (on_step ? (TAP_SHIFT + 2)'(1 << TAP_SHIFT) : '0);

  assign hs_taps = hs_round + (PROD_W - TAP_SHIFT + 1)'(dither_carry) -
      (PROD_W - TAP_SHIFT + 1)'(on_step);
  assign ls_taps = ls_round + (PROD_W - TAP_SHIFT + 1)'(ls_bump) -
      (PROD_W - TAP_SHIFT + 1)'(lead1 && on_step_lead);

  // A turn-on whose extra tap carries it to code 64 goes out at the next edge like any other
  // code of 64, but not with code 0. On a line of fewer than 64 taps per clock that edge comes
  // before the 64th tap, so the code there is rounded up from one tap past the unrounded
  // turn-on, less one clock.
  assign ls_spill = (PROD_W + 2)'(ls1_prod_r) + (PROD_W + 2)'(CEIL_ADD) +
      (PROD_W + 2)'(1 << TAP_SHIFT) - (PROD_W + 2)'({ls1_scale_r, POS_W'(0)});
  assign ls_code = (ls_bump && ls_taps[TAP_W]) ? tap_t'(ls_spill >> TAP_SHIFT) : tap_t'(ls_taps);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dither_acc_r <= '0;
      ls_bump_r    <= 1'b0;
    end else begin
      if (dither_hs) begin
        dither_acc_r <= dither_sum[TAP_SHIFT-1:0];
      end
      if (ls1_r.valid && ls1_r.on) begin
        ls_bump_r <= 1'b0;
      end else if (dither_hs) begin
        ls_bump_r <= dither_carry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_acc_r    <= '0;
      on_dither_r <= 1'b0;
      on_step_r   <= 1'b0;
    end else begin
      if (on1 && on_dither) begin
        on_acc_r <= on_sum[TAP_SHIFT+1] ? '1 : on_sum[TAP_SHIFT:0];
      end
      if (on1) begin
        on_dither_r <= 1'b0;
        on_step_r   <= 1'b0;
      end else if (lead1) begin
        on_dither_r <= on_dither_lead;
        on_step_r   <= on_step_lead;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs1_r      <= '0;
      ls1_r      <= '0;
      hs2_r      <= '0;
      ls2_r      <= '0;
      hs2_late_r <= 1'b0;
      ls2_late_r <= 1'b0;
      hs3_r      <= '0;
      ls3_r      <= '0;
      hs3_late_r <= 1'b0;
      ls3_late_r <= 1'b0;
    end else begin
      hs1_r      <= i_hs_evt;
      ls1_r      <= i_ls_evt;

      hs2_r      <= hs1_r;
      ls2_r      <= ls1_r;
      hs2_late_r <= hs1_r.valid && hs_taps[TAP_W];
      ls2_late_r <= ls1_r.valid && ls_taps[TAP_W];

      hs3_r      <= hs2_r;
      ls3_r      <= ls2_r;
      hs3_late_r <= hs2_late_r;
      ls3_late_r <= ls2_late_r;
    end
  end

  // products and codes follow their events and are used only with them
  always_ff @(posedge i_clk) begin
    hs1_prod_r  <= PROD_W'(i_hs_evt.pos) * PROD_W'(i_scale);
    ls1_prod_r  <= PROD_W'(i_ls_evt.pos) * PROD_W'(i_scale);
    ls1_scale_r  <= i_scale;
    hs2_tap_r    <= tap_t'(hs_taps);
    ls2_tap_r    <= ls_code;
    hs_def_pos_r <= hs3_r.pos;
  end

  // SCHEDULE AT THIS EDGE
  assign ev_hs = (hs3_r.valid && !hs3_late_r) || hs_def_r;
  assign ev_hs_on = hs_def_r ? hs_def_on_r : hs3_r.on;
  assign ev_ls = (ls3_r.valid && !ls3_late_r) || ls_def_r;
  assign ev_ls_on = ls_def_r ? ls_def_on_r : ls3_r.on;
  assign lead = ls3_r.valid && ls3_r.lead;

  // RUNT PAIRS
  // The next scheduled change of each output, when it falls on the next edge: an event one
  // stage back that keeps its edge, or this stage's event moved one edge by a code of 64.
  // A scheduled turn-on followed there by a turn-off is left out, and the turn-off then finds
  // the output off. A high-side pulse left out takes its low-side turn-on with it, so the
  // phase stays tri-stated until its next leading edge. No turn-on of any source is made
  // one edge before a scheduled turn-off of the same output.
  assign nx_hs_off = (hs3_r.valid && hs3_late_r) ? !hs3_r.on : (hs2_r.valid && !hs2_late_r && !hs2_r.on);
  assign nx_ls_off = (ls3_r.valid && ls3_late_r) ? !ls3_r.on : (ls2_r.valid && !ls2_late_r && !ls2_r.on);
  assign runt_hs = ev_hs && ev_hs_on && nx_hs_off;
  assign runt_ls = ev_ls && ev_ls_on && nx_ls_off;
  // A turn-on moved one edge by a code of 64 onto the edge of the next turn-off is left out
  // here, before it moves, and a turn-on on the edge of a turn-off so moved is lost under it.
  assign late_runt_hs = hs3_r.valid && hs3_late_r && hs3_r.on && hs2_r.valid && !hs2_late_r && !hs2_r.on;
  assign late_runt_ls = ls3_r.valid && ls3_late_r && ls3_r.on && ls2_r.valid && !ls2_late_r && !ls2_r.on;
  assign lost_hs_on = hs_def_r && !hs_def_on_r && hs3_r.valid && !hs3_late_r && hs3_r.on;
  assign void_ls = ev_ls && ev_ls_on && hs_void_r && !lead;
  assign ev_hs_use = ev_hs && !runt_hs;
  assign ev_ls_use = ev_ls && !runt_ls && !void_ls;

  assign sched_hs_nxt = ev_hs_use ? ev_hs_on : sched_hs_r;
  assign sched_ls_nxt = ev_ls_use ? ev_ls_on : sched_ls_r;

  // A low-side turn-off that leads no pulse is the tail of a dropped phase.
  assign tail_evt = ev_ls && !ev_ls_on && (ls_def_r ? !def_lead_r : !ls3_r.lead);
  assign park_nxt = !lead && (park_r || tail_evt);

  // OVERRIDES
  // A phase that stops switching restarts at its next leading edge; so does a high side
  // that an override turned off or kept off.
  assign run_ok = i_run && !i_fault;
  assign tri_hold = tri_r && !lead;
  assign brake = i_blank && i_brake;
  assign tri_nxt = !run_ok || tri_hold || brake;
  assign hs_force_off = i_ocp || i_blank;
  // Every override takes the lock, also one that ends before the scheduled turn-on. The
  // interlock would otherwise hold that turn-on behind the low side the override left on, and
  // the pulse would still end at its scheduled turn-off, as a runt.
  assign hs_lock_nxt = !tri_nxt && ((hs_lock_r && !lead) || hs_force_off);
  assign de_active = cfg_use.diode_emu || i_pre_bias;
  assign iph_low = ($signed(i_iph) < $signed(cfg_use.de_thr));
  assign de_trip = de_active && i_iph_valid && iph_low && de_win_nxt;
  // diode emulation acts only after this pulse's high side has turned off
  assign de_win_nxt = !lead && (de_win_r || (sched_hs_r && !sched_hs_nxt));
  assign de_lock_nxt = !tri_nxt && ((de_lock_r && !lead) || de_trip);

  // An override that turns the high side off does not turn the low side of a parked phase on,
  // so a dropped phase finishes its pulse, truncated or not, and then stays tri-stated.
  // A phase still waiting for its first leading edge is treated like a parked one, so the
  // overlap of auto mode reaches a built phase that has not switched since the rail started.
  always_comb begin
    if (!run_ok) begin
      want_hs = 1'b0;
      want_ls = 1'b0;
    end else if (hs_force_off) begin
      want_hs = 1'b0;
      want_ls = !park_nxt && !tri_hold && !brake;
    end else if (i_overlap) begin
      want_hs = 1'b1;
      want_ls = 1'b0;
    end else if (tri_hold) begin
      want_hs = 1'b0;
      want_ls = 1'b0;
    end else if (hs_lock_nxt) begin
      want_hs = 1'b0;
      want_ls = !de_lock_nxt && !park_nxt;
    end else begin
      want_hs = sched_hs_nxt;
      want_ls = sched_ls_nxt && !de_lock_nxt;
    end
  end

  // INTERLOCK
  // Every turn-off is recorded as its edge age and position; an override turn-off counts from
  // the next edge, position 0. A turn-on needs the recorded time plus the dead time of the
  // pulse in force: a scheduled one is measured at its own position, any other at position 0,
  // which the tap it happens to hold can only delay. The high side wins a conflicting request,
  // so the two enables are never high together.
  //
  // A high-side turn-off moved one edge by a code of 64 is recorded at its committed time, the
  // edge before at its own position. Only the dither tap makes such a turn-off, on a line of
  // more than 63 taps per clock, so its pin edge lies under half a fine step later. The paired
  // low-side turn-on takes the same extra tap, and a turn-on at position 0 lies on the fine-step
  // grid of the dead time, so both keep their dead time at the pins.
  //
  // TWO-EDGE RULE
  // An output that changed at the last edge does not change at this one, except for a
  // turn-off under a fault, a stopped rail, OCP or a blank. A held change is made at the next
  // edge if it is still wanted, as an unscheduled one.
  assign imm_off = !run_ok || i_ocp || i_blank;
  assign hs_keep_on = hs_chg_r && hs_en_r && !imm_off;
  assign hs_keep_off = (hs_chg_r && !hs_en_r) || nx_hs_off;
  assign ls_keep_on = ls_chg_r && ls_en_r && !imm_off;
  assign ls_keep_off = (ls_chg_r && !ls_en_r) || nx_ls_off;

  assign ls_off_now = ls_en_r && !want_ls && !ls_keep_on;
  assign ls_off_sched = ls_off_now && ev_ls && !ev_ls_on && ls_tap_ok_r;
  assign ls_off_pos = ls_def_r ? pos_t'(0) : ls3_r.pos;
  assign hs_sched_on = ev_hs_use && ev_hs_on && hs_tap_ok_r;
  assign hs_on_pos = (hs_sched_on && !hs_def_r) ? hs3_r.pos : pos_t'(0);
  assign hs_dead = GAP_W'({cfg_use.dt_rise, {SUB_W{1'b0}}});
  assign hs_gap = ls_off_now ? (GAP_W'(hs_on_pos) - GAP_W'(ls_off_pos)) :
      ((GAP_W'(hs_age_r) << POS_W) + GAP_W'(hs_on_pos) - GAP_W'(ls_off_at_r));
  assign hs_gap_ok = (ls_off_now ? ls_off_sched : !ls_en_r) && (hs_gap >= hs_dead);
  assign hs_pair = hs_sched_on && hs_gap_ok;
  assign hs_nxt = hs_keep_on || (want_hs && (hs_en_r || (hs_gap_ok && !hs_keep_off)));

  assign hs_off_now = hs_en_r && !hs_nxt;
  assign hs_off_sched = hs_off_now && ev_hs && !ev_hs_on && hs_tap_ok_r;
  assign hs_off_pos = hs_def_r ? hs_def_pos_r : hs3_r.pos;
  assign hs_off_back = hs_def_r ? GAP_W'(1 << POS_W) : '0;
  assign ls_sched_on = ev_ls_use && ev_ls_on && ls_tap_ok_r;
  assign ls_on_pos = (ls_sched_on && !ls_def_r) ? ls3_r.pos : pos_t'(0);
  assign ls_dead = GAP_W'({cfg_use.dt_fall, {SUB_W{1'b0}}});
  assign ls_gap = hs_off_now ? (GAP_W'(ls_on_pos) + hs_off_back - GAP_W'(hs_off_pos)) :
      ((GAP_W'(ls_age_r) << POS_W) + GAP_W'(ls_on_pos) - GAP_W'(hs_off_at_r));
  assign ls_gap_ok = (hs_off_now ? hs_off_sched : !hs_en_r) && (ls_gap >= ls_dead);
  assign ls_pair = ls_sched_on && ls_gap_ok;
  assign ls_nxt = ls_keep_on || (want_ls && !hs_nxt && (ls_en_r || (ls_gap_ok && !ls_keep_off)));

  // A change held at this edge is made at the next one with tap code 0, set here.
  assign hs_held = (hs_keep_on && !want_hs) || (hs_chg_r && !hs_en_r && want_hs && hs_gap_ok);
  assign ls_held = (ls_keep_on && !want_ls) || (ls_chg_r && !ls_en_r && want_ls && !hs_nxt && ls_gap_ok);

  assign hs_chg = (hs_nxt != hs_en_r);
  assign ls_chg = (ls_nxt != ls_en_r);

  assign trunc = i_ocp && run_ok && sched_hs_nxt && !trunc_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_en_r      <= 1'b0;
      ls_en_r      <= 1'b0;
      hs_tap_r     <= '0;
      ls_tap_r     <= '0;
      hs_tap_ok_r  <= 1'b0;
      ls_tap_ok_r  <= 1'b0;
      hs_def_r     <= 1'b0;
      ls_def_r     <= 1'b0;
      hs_def_on_r  <= 1'b0;
      ls_def_on_r  <= 1'b0;
      def_lead_r   <= 1'b0;
      sched_hs_r   <= 1'b0;
      sched_ls_r   <= 1'b0;
      tri_r        <= 1'b1;
      park_r       <= 1'b0;
      hs_lock_r    <= 1'b0;
      de_lock_r    <= 1'b0;
      de_win_r     <= 1'b0;
      hs_age_r     <= '0;
      ls_age_r     <= '0;
      hs_off_at_r  <= OFF_AT_NEXT;
      ls_off_at_r  <= OFF_AT_NEXT;
      trunc_done_r <= 1'b0;
      edge_evt_r   <= 1'b0;
      trunc_evt_r  <= 1'b0;
      hs_chg_r     <= 1'b0;
      ls_chg_r     <= 1'b0;
      hs_void_r    <= 1'b0;
    end else begin
      hs_chg_r <= hs_chg;
      ls_chg_r <= ls_chg;
      if (runt_hs || late_runt_hs || lost_hs_on) begin
        hs_void_r <= 1'b1;
      end else if (lead) begin
        hs_void_r <= 1'b0;
      end
      hs_en_r     <= hs_nxt;
      ls_en_r     <= ls_nxt;
      sched_hs_r  <= sched_hs_nxt;
      sched_ls_r  <= sched_ls_nxt;
      tri_r       <= tri_nxt;
      park_r      <= park_nxt;
      hs_lock_r   <= hs_lock_nxt;
      de_lock_r   <= de_lock_nxt;
      de_win_r    <= de_win_nxt;
      hs_def_r    <= hs3_r.valid && hs3_late_r && !late_runt_hs;
      ls_def_r    <= ls3_r.valid && ls3_late_r && !late_runt_ls;
      hs_def_on_r <= hs3_r.on;
      ls_def_on_r <= ls3_r.on;
      def_lead_r  <= ls3_r.lead;
      edge_evt_r  <= hs_chg || ls_chg;

      // tap of the next transition, loaded one edge ahead and held across its own edge
      if (hs_chg || (hs3_r.valid && hs3_late_r)) begin
        hs_tap_ok_r <= hs_tap_ok_r && !hs_chg;
      end else if (hs_held) begin
        hs_tap_r    <= '0;
        hs_tap_ok_r <= 1'b0;
      end else if (hs2_r.valid) begin
        hs_tap_r    <= hs2_tap_r;
        hs_tap_ok_r <= 1'b1;
      end else begin
        hs_tap_r    <= '0;
        hs_tap_ok_r <= 1'b0;
      end
      if (ls_chg || (ls3_r.valid && ls3_late_r)) begin
        ls_tap_ok_r <= ls_tap_ok_r && !ls_chg;
      end else if (ls_held) begin
        ls_tap_r    <= '0;
        ls_tap_ok_r <= 1'b0;
      end else if (ls2_r.valid) begin
        ls_tap_r    <= ls2_tap_r;
        ls_tap_ok_r <= 1'b1;
      end else begin
        ls_tap_r    <= '0;
        ls_tap_ok_r <= 1'b0;
      end

      // dead-time bookkeeping
      // The ages start at 0 in reset: a reset can cut a pulse short, so the first
      // turn-on after it waits out the longest dead time.
      if (ls_off_now) begin
        hs_age_r    <= AGE_W'(1);
        ls_off_at_r <= ls_off_sched ? OFF_AT_W'(ls_off_pos) : OFF_AT_NEXT;
      end else if (hs_age_r != AGE_MAX) begin
        hs_age_r <= hs_age_r + AGE_W'(1);
      end
      if (hs_off_now) begin
        ls_age_r    <= (hs_off_sched && hs_def_r) ? AGE_W'(2) : AGE_W'(1);
        hs_off_at_r <= hs_off_sched ? OFF_AT_W'(hs_off_pos) : OFF_AT_NEXT;
      end else if (ls_age_r != AGE_MAX) begin
        ls_age_r <= ls_age_r + AGE_W'(1);
      end

      // one truncation report per pulse; one at the leading edge itself belongs to the new pulse
      trunc_evt_r <= trunc;
      if (lead) begin
        trunc_done_r <= trunc;
      end else if (trunc) begin
        trunc_done_r <= 1'b1;
      end
    end
  end

  assign o_hs_en         = hs_en_r;
  assign o_ls_en         = ls_en_r;
  assign o_hs_tap        = hs_tap_r;
  assign o_ls_tap        = ls_tap_r;
  assign o_phase_start   = ls3_r.start;
  assign o_edge_evt      = edge_evt_r;
  assign o_ocp_trunc_evt = trunc_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fault_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fault |=> !hs_en_r && !ls_en_r);

  localparam int unsigned ATIME_W = COARSE_W + POS_W;
  typedef logic [ATIME_W-1:0] atime_t;

  atime_t hs_off_time_r;  // committed
  atime_t hs_off_edge_r;  // at the edge where the enable fell
  atime_t ls_off_time_r;
  atime_t hs_on_at;
  atime_t ls_on_at;
  logic [COARSE_W-1:0] hs_on_cycles_r;
  logic ovl_seen_r;
  logic [1:0] hs_ons_r;
  coarse_t target1_r;  // edge each committed event was issued for
  coarse_t target2_r;
  coarse_t target3_r;
  /* verilator lint_off UNUSEDSIGNAL */  // whole cycles only
  period_t max_on;
  /* verilator lint_on UNUSEDSIGNAL */
  coarse_t max_on_cycles;
  coarse_t max_on_cycles_r;  // of the pulse that turned the high side on
  logic past_ok_r;  // the last edge was no reset edge

  // A leading edge of the next pulse can share an edge with this pulse's high-side turn-off,
  // so the bound is taken from the settings in force at the turn-on.
  assign max_on = cfg_use.period - period_t'(cfg_use.toff_min);
  assign max_on_cycles = coarse_t'(max_on[PERIOD_W-1:FINE_W]) + coarse_t'(2);

  assign hs_on_at = {i_now, (hs_pair && !hs_def_r) ? hs3_r.pos : pos_t'(0)};
  assign ls_on_at = {i_now, (ls_pair && !ls_def_r) ? ls3_r.pos : pos_t'(0)};

  always_ff @(posedge i_clk) begin
    past_ok_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_off_time_r   <= '0;
      hs_off_edge_r   <= '0;
      ls_off_time_r   <= '0;
      hs_on_cycles_r  <= '0;
      max_on_cycles_r <= '0;
      ovl_seen_r      <= 1'b0;
      hs_ons_r        <= '0;
      target1_r       <= '0;
      target2_r       <= '0;
      target3_r       <= '0;
    end else begin
      target1_r <= i_now + coarse_t'(COMMIT_LEAD - 1);
      target2_r <= target1_r;
      target3_r <= target2_r;
      if (hs_off_now) begin
        hs_off_time_r <= hs_off_sched ? {i_now - coarse_t'(hs_def_r), hs_off_pos} :
            {i_now + coarse_t'(1), pos_t'(0)};
        hs_off_edge_r <= (hs_off_sched && !hs_def_r) ? {i_now, hs_off_pos} :
            {i_now + coarse_t'(!hs_off_sched), pos_t'(0)};
      end
      if (ls_off_now) begin
        ls_off_time_r <= ls_off_sched ? {i_now, ls_off_pos} : {i_now + coarse_t'(1), pos_t'(0)};
      end
      hs_on_cycles_r <= hs_nxt ? hs_on_cycles_r + coarse_t'(1) : '0;
      if (hs_nxt && !hs_en_r) begin
        max_on_cycles_r <= max_on_cycles;
      end
      if (!hs_nxt) begin
        ovl_seen_r <= 1'b0;
      end else if (i_overlap) begin
        ovl_seen_r <= 1'b1;
      end
      if (lead) begin
        hs_ons_r <= '0;
      end else if (ev_hs && ev_hs_on && (hs_ons_r != 2'd3)) begin
        hs_ons_r <= hs_ons_r + 2'd1;
      end
    end
  end

  // every committed edge reaches the output register at its own coarse time
  a_commit_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hs3_r.valid || ls3_r.valid) && $past(
      i_rst_n, 3
  ) |-> (target3_r == i_now));
  a_brake_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) brake |=> !hs_en_r && !ls_en_r);
  a_parked_ls_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_r && !sched_ls_r |-> !ls_en_r);
  a_never_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hs_en_r && ls_en_r));
  // the tap checks compare with the edge before, so they skip the edge after a reset edge
  a_hs_tap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_ok_r && $changed(
      hs_en_r
  ) |-> $stable(
      hs_tap_r
  ));
  a_ls_tap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_ok_r && $changed(
      ls_en_r
  ) |-> $stable(
      ls_tap_r
  ));
  // dead time in fine time from every turn-off to the complementary turn-on
  a_dead_time_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hs_nxt && !hs_en_r && !ls_off_now) |->
      ((hs_on_at - ls_off_time_r) >= atime_t'({cfg_use.dt_rise, {SUB_W{1'b0}}})));
  // A scheduled low-side turn-on takes the extra tap of a turn-off moved by a code of 64, so
  // it is measured from the committed turn-off, any other from the edge where the enable fell.
  a_dead_time_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ls_nxt && !ls_en_r && !hs_off_now) |->
      ((ls_on_at - (ls_pair ? hs_off_time_r : hs_off_edge_r)) >=
       atime_t'({cfg_use.dt_fall, {SUB_W{1'b0}}})));
  // high side never on past the maximum on-time unless an overlap holds it
  a_max_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hs_en_r && !ovl_seen_r && !i_overlap) |->
      (hs_on_cycles_r <= max_on_cycles_r));
  // one scheduled high-side pulse per leading edge
  a_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hs_ons_r <= 2'd1);
  // pipeline keeps one edge between transitions of one output, except a turn-on lost under a
  // turn-off that a code of 64 moved onto its edge
  a_hs_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_def_r |-> !(hs3_r.valid && !hs3_late_r) || lost_hs_on);
  a_ls_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ls_def_r |-> !(ls3_r.valid && !ls3_late_r));
  // A turn-on step is taken by the turn-on of its own pulse. Only a pulse with no turn-on, a
  // skipped one, leaves it decided at the next leading edge, and the sum still holds it.
  a_on_step_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead1 && on_step_r |-> (hs_ons_r == '0) && on_acc_r[TAP_SHIFT]);
  // the turn-on sum moves only at a dithered turn-on
  a_on_sum_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(on1 && on_dither) |=> $stable(
      on_acc_r
  ));

  // SHORTEST SWITCH INTERVALS (architecture, Output stage)
  // Two-edge rule at the gate outputs: an enable that changed at one edge changes again at the
  // next only by an immediate turn-off (fault or stopped rail, OCP, blank with or without
  // braking), decided from the inputs of that edge.
  a_hs_two_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_hs_en
  ) ##1 $changed(
      o_hs_en
  ) |-> !o_hs_en && $past(
      imm_off
  ));
  a_ls_two_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_ls_en
  ) ##1 $changed(
      o_ls_en
  ) |-> !o_ls_en && $past(
      imm_off
  ));

  // Scheduled intervals, in 1/16 fs of committed time, between two changes that both come
  // from the schedule at their own edges: the table's bounds for the settings in force. An
  // interval longer than AGE_SAT cycles is longer than every bound.
  localparam int unsigned IAGE_W = 8;
  localparam logic [IAGE_W-1:0] IAGE_SAT = '1;
  typedef struct packed {
    logic [TON_MIN_W-1:0] ton_min;
    logic [TOFF_MIN_W-1:0] toff_min;
    dt_t dt_rise;
    dt_t dt_fall;
    period_t period;
    logic dual_edge;
  } ivl_cfg_t;

  atime_t hs_son_t_r;  // last high-side turn-on, when scheduled
  atime_t hs_soff_t_r;  // last high-side turn-off, when scheduled
  atime_t ls_son_t_r;
  atime_t ls_soff_t_r;
  logic hs_son_r;  // the high side's last change was a scheduled turn-on
  logic hs_soff_r;
  logic ls_son_r;
  logic ls_soff_lead_r;  // the low side's last change was a scheduled leading-edge turn-off
  logic [IAGE_W-1:0] hs_iage_r;  // cycles since the high side's last change
  logic [IAGE_W-1:0] ls_iage_r;
  /* verilator lint_off UNUSEDSIGNAL */  // each check reads the settings it needs
  ivl_cfg_t hs_off_cfg_r;  // settings of the pulse of the last high-side turn-off
  ivl_cfg_t ls_on_cfg_r;  // and of the last low-side turn-on
  ivl_cfg_t cfg_before_r;  // settings in force before the last leading edge
  /* verilator lint_on UNUSEDSIGNAL */
  logic hs_before_r;  // the high side has been on since before the last leading edge
  pos_t ls_def_pos_r;  // committed position of an event that a code of 64 moved
  ivl_cfg_t cfg_now;
  logic hs_son_now;
  logic hs_soff_now;
  logic ls_son_now;
  logic ls_soff_now;
  atime_t hs_chg_t;
  atime_t ls_chg_t;
  int hs_on_min;  // trailing edge: Ton, or the maximum on-time where that is smaller
  int hs_off_min;
  int ls_on_min;
  int ls_off_min;

  // a high-side turn-off and a low-side turn-on end the pulse in force before this edge's lead
  assign cfg_now = '{
          ton_min: cfg_r.ton_min,
          toff_min: cfg_r.toff_min,
          dt_rise: cfg_r.dt_rise,
          dt_fall: cfg_r.dt_fall,
          period: cfg_r.period,
          dual_edge: cfg_r.dual_edge
      };
  assign hs_son_now = hs_nxt && !hs_en_r && hs_pair;
  assign hs_soff_now = hs_off_sched;
  assign ls_son_now = ls_nxt && !ls_en_r && ls_pair;
  assign ls_soff_now = ls_off_sched;
  // committed time of the scheduled change at this edge, also where a code of 64 moved it
  assign hs_chg_t = hs_def_r ? {i_now - coarse_t'(1), hs_def_pos_r} : {i_now, hs3_r.pos};
  assign ls_chg_t = ls_def_r ? {i_now - coarse_t'(1), ls_def_pos_r} : {i_now, ls3_r.pos};

  // Between two pulses the bounds take each pulse's own settings: the earlier pulse's
  // high-side turn-off lies at most TOFF_MIN (trailing edge, less DT_RISE) or TOFF_MIN/2 (dual
  // edge) before the next start S', the next pulse's leading edge at least 0 (trailing edge) or
  // TOFF_MIN/2 - DT_RISE (dual edge) after it, and a dropped phase's turn-off is at S + 16*P.
  always_comb begin
    int span;
    int lead_after;  // leading edge of this pulse after its start, at the least
    span = 16 * (int'(cfg_r.period) - int'(cfg_r.toff_min));
    hs_on_min = (16 * int'(cfg_r.ton_min) < span) ? 16 * int'(cfg_r.ton_min) : span;
    ls_off_min = 16 * int'(cfg_r.dt_rise) + hs_on_min + 16 * int'(cfg_r.dt_fall);
    lead_after = cfg_use.dual_edge ? 8 * int'(cfg_use.toff_min) - 16 * int'(cfg_use.dt_rise) : 0;
    hs_off_min = lead_after + 16 * int'(cfg_use.dt_rise) +
        (hs_off_cfg_r.dual_edge ? 8 * int'(hs_off_cfg_r.toff_min) :
                                  16 * (int'(hs_off_cfg_r.toff_min) - int'(hs_off_cfg_r.dt_rise)));
    ls_on_min = (lead ? lead_after : 0) - 16 * int'(ls_on_cfg_r.dt_fall) +
        (ls_on_cfg_r.dual_edge ? 8 * int'(ls_on_cfg_r.toff_min) :
                                 16 * (int'(ls_on_cfg_r.toff_min) - int'(ls_on_cfg_r.dt_rise)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_son_r       <= 1'b0;
      hs_soff_r      <= 1'b0;
      ls_son_r       <= 1'b0;
      ls_soff_lead_r <= 1'b0;
      hs_iage_r      <= IAGE_SAT;
      ls_iage_r      <= IAGE_SAT;
      hs_before_r    <= 1'b0;
    end else begin
      ls_def_pos_r <= ls3_r.pos;

      // A dual-edge leading edge can come before the high-side turn-off of the trailing-edge
      // pulse before it (DT_RISE above 3*TOFF_MIN/4), so that turn-off keeps its own settings.
      if (lead) begin
        cfg_before_r <= cfg_now;
        hs_before_r  <= hs_en_r && hs_nxt;
      end else if (hs_chg) begin
        hs_before_r <= 1'b0;
      end
      if (hs_chg) begin
        hs_son_r  <= hs_son_now;
        hs_soff_r <= hs_soff_now;
        hs_iage_r <= '0;
        if (hs_son_now) begin
          hs_son_t_r <= hs_chg_t;
        end
        if (hs_soff_now) begin
          hs_soff_t_r  <= hs_chg_t;
          hs_off_cfg_r <= hs_before_r ? cfg_before_r : cfg_now;
        end
      end else if (hs_iage_r != IAGE_SAT) begin
        hs_iage_r <= hs_iage_r + IAGE_W'(1);
      end
      if (ls_chg) begin
        ls_son_r       <= ls_son_now;
        ls_soff_lead_r <= ls_soff_now && lead;
        ls_iage_r      <= '0;
        if (ls_son_now) begin
          ls_son_t_r  <= ls_chg_t;
          ls_on_cfg_r <= cfg_now;
        end
        if (ls_soff_now) begin
          ls_soff_t_r <= ls_chg_t;
        end
      end else if (ls_iage_r != IAGE_SAT) begin
        ls_iage_r <= ls_iage_r + IAGE_W'(1);
      end
    end
  end

  // high side on: trailing-edge mode (dual edge can be cut by the bound of a shrinking period)
  a_hs_on_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_chg && hs_soff_now && hs_son_r && !cfg_r.dual_edge && (hs_iage_r != IAGE_SAT) |->
      (int'(hs_chg_t - hs_son_t_r) >= hs_on_min))
  else $error("high side on %0d < %0d (1/16 fs)", int'(hs_chg_t - hs_son_t_r), hs_on_min);
  // high side off, between two pulses
  a_hs_off_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_chg && hs_son_now && hs_soff_r && (hs_iage_r != IAGE_SAT) |->
      (int'(hs_chg_t - hs_soff_t_r) >= hs_off_min))
  else $error("high side off %0d < %0d (1/16 fs)", int'(hs_chg_t - hs_soff_t_r), hs_off_min);
  // low side on, to the next pulse's leading edge or the turn-off at S + 16*P
  a_ls_on_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls_chg && ls_soff_now && ls_son_r && (ls_iage_r != IAGE_SAT) |->
      (int'(ls_chg_t - ls_son_t_r) >= ls_on_min))
  else
    $error(
        "low side on %0d < %0d (1/16 fs), lead %0d, dual %0d toff %0d dtr %0d dtf %0d",
        int'(ls_chg_t - ls_son_t_r),
        ls_on_min,
        lead,
        ls_on_cfg_r.dual_edge,
        ls_on_cfg_r.toff_min,
        ls_on_cfg_r.dt_rise,
        ls_on_cfg_r.dt_fall
    );
  // low side off, from a leading edge to the low-side turn-on of its pulse, trailing-edge mode
  a_ls_off_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls_chg && ls_son_now && ls_soff_lead_r && !cfg_r.dual_edge && (ls_iage_r != IAGE_SAT) |->
      (int'(ls_chg_t - ls_soff_t_r) >= ls_off_min))
  else $error("low side off %0d < %0d (1/16 fs)", int'(ls_chg_t - ls_soff_t_r), ls_off_min);
`endif

endmodule
