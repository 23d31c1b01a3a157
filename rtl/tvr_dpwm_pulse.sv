// One pulse of one phase: tracks its moving edges, applies the commit rule and issues its gate events.
module tvr_dpwm_pulse
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_arm,
    input  pulse_cfg_t i_arm_cfg,
    input  dist_t      i_arm_dist,
    input  pulse_arm_t i_arm_edges,
    input  span_t      i_ton_raw,
    input  period_t    i_ton_period,
    input  logic       i_diode_emu,
    input  logic       i_succ_set,
    input  logic       i_succ_active,
    input  logic       i_succ_dual,
    input  dist_t      i_succ_dist,
    input  rel_t       i_succ_bound,
    input  logic       i_hs_block,
    input  logic       i_ls_block,
    input  logic       i_ls_yield,     // the younger pulse's leading edge is due in this cycle
    input  logic       i_tail_yield,   // or was due at an earlier edge
    output logic       o_busy,
    output pulse_cfg_t o_cfg,
    output logic       o_hs_req,
    output logic       o_ls_req,
    output logic       o_lead_req,
    output gate_evt_t  o_hs_evt,
    output gate_evt_t  o_ls_evt
);

  localparam int unsigned WAIT_W = DT_W - FINE_W + 1;
  localparam int unsigned SUM_W = POS_W + 1;
  localparam dist_t DIST_MAX = {1'b0, {(CNT_W - 1) {1'b1}}};
  // dead times and a blocked edge, in cycles, from the successor's start to the release
  localparam int RELEASE_SLACK = 2 * (1 << (DT_W - FINE_W)) + 4;

  // ARMED PULSE
  logic                    busy_r;
  logic                    fresh_r;  // armed at the last edge, moving edges not yet summed
  /* verilator lint_off UNUSEDSIGNAL */  // the output stage takes the rest at the leading edge
  pulse_cfg_t              cfg_r;  // settings of the commit that armed this pulse
  /* verilator lint_on UNUSEDSIGNAL */
  span_t                   ton_hold_r;  // last on-time computed with this pulse's period
  pos_t                    start_pos_r;
  logic                    trim_lsb_r;
  dist_t                   dist_r;  // edge COMMIT_LEAD ahead, counted from the start cycle

  // EDGE TIMES, relative to the start cycle
  rel_t                    x_base_r;
  rel_t                    lo_r;
  rel_t                    hi_r;
  rel_t                    fixed_r;  // high side on, or in dual edge mode the leading edge base
  rel_t                    on_lo_r;
  rel_t                    on_hi_r;
  rel_t                    tail_r;
  rel_t                    x_r;
  rel_t                    x_on_r;
  rel_t                    skip_r;  // moving edge at an on-time of TON_MIN before the trim
  rel_t                    room_r;  // latest leading edge whose turn-on lies before hi_r

  // SUCCESSOR
  logic                    succ_known_r;
  logic                    succ_active_r;
  logic                    succ_dual_r;
  dist_t                   succ_dist_r;

  // PROGRESS
  logic                    start_done_r;
  logic                    lead_done_r;
  logic                    hs_on_done_r;
  logic                    hs_off_done_r;
  logic                    ls_on_done_r;
  logic                    tail_done_r;
  logic                    skipped_r;
  logic                    dropped_r;
  logic                    hs_on_pend_r;
  logic       [WAIT_W-1:0] hs_on_wait_r;
  pos_t                    hs_on_pos_r;
  logic                    ls_on_pend_r;
  logic       [WAIT_W-1:0] ls_on_wait_r;
  pos_t                    ls_on_pos_r;

  logic                    ready;
  logic                    dual;
  logic                    ton_live;
  span_t                   ton_sel;
  span_t                   ton_half;
  logic                    carry_off;
  logic                    carry_on;
  rel_t                    dt_rise_rel;

  /* verilator lint_off UNUSEDSIGNAL */  // only their position bits leave the stage
  rel_t                    edge_e;
  rel_t                    edge_l;
  /* verilator lint_on UNUSEDSIGNAL */
  dist_t                   e_dist;
  dist_t                   l_dist;
  dist_t                   hs_on_dist;
  dist_t                   tail_dist;

  logic                    start_fire;
  logic                    lead_due;
  logic                    drop_now;
  logic                    lead_fire;
  pos_t                    lead_pos;
  logic       [ SUM_W-1:0] hs_sum;
  logic       [WAIT_W-1:0] hs_cycles;
  logic                    skip_now;
  logic                    skip_fire;
  logic                    hs_on_now;
  logic                    hs_on_pend_due;
  logic                    hs_on_due;
  logic                    hs_on_fire;
  pos_t                    hs_on_pos;
  logic                    hs_off_due;
  logic                    hs_off_fire;
  pos_t                    hs_off_pos;
  logic       [ SUM_W-1:0] ls_sum;
  logic       [WAIT_W-1:0] ls_cycles;
  logic                    ls_now_due;
  logic                    ls_pend_due;
  logic                    ls_on_req;
  logic                    succ_close;
  logic                    tail_close;
  logic                    ls_on_fire;
  logic                    ls_on_drop;
  pos_t                    ls_on_pos;
  logic                    tail_due;
  logic                    tail_fire;
  logic                    succ_readd;
  logic                    succ_take;
  logic                    done;

  assign dual = cfg_r.dual_edge;
  assign ready = busy_r && !fresh_r;
  assign dt_rise_rel = rel_t'(cfg_r.dt_rise) <<< SUB_W;

  // ON-TIME
  // A pulse follows the on-time while its own period is active and keeps the last one after.
  assign ton_live = (i_ton_period == cfg_r.period);
  assign ton_sel = ton_live ? i_ton_raw : ton_hold_r;
  assign ton_half = ton_sel >> 1;

  // halving (ton_raw + trim) splits into halves plus the carry of the two low bits
  assign carry_off = ton_sel[0] & !trim_lsb_r;
  assign carry_on = ton_sel[0] & trim_lsb_r;

  // COMMIT RULE
  // trailing edge mode: high side off; dual edge mode: high side off and low side off
  always_comb begin
    if (x_r > hi_r) begin
      edge_e = hi_r;
    end else if (x_r < lo_r) begin
      edge_e = lo_r;
    end else begin
      edge_e = x_r;
    end
    if (x_on_r < on_lo_r) begin
      edge_l = on_lo_r;
    end else if (x_on_r > on_hi_r) begin
      edge_l = on_hi_r;
    end else begin
      edge_l = x_on_r;
    end
  end

  assign e_dist = dist_t'(edge_e >>> POS_W);
  assign l_dist = dist_t'(edge_l >>> POS_W);
  assign hs_on_dist = dist_t'(fixed_r >>> POS_W);
  assign tail_dist = dist_t'(tail_r >>> POS_W);

  // START AND LEADING EDGE
  assign start_fire = ready && !start_done_r && (dist_r >= 0) && (dual || !i_ls_block);
  assign lead_due = ready && !lead_done_r && (dual ? (l_dist <= dist_r) : (dist_r >= 0));
  assign lead_fire = lead_due && !i_ls_block && !drop_now;
  always_comb begin
    if (dual) begin
      lead_pos = (l_dist == dist_r) ? edge_l[POS_W-1:0] : '0;
    end else begin
      lead_pos = (dist_r == '0) ? start_pos_r : '0;
    end
  end

  // PULSE WITHOUT ROOM
  // A dual-edge pulse whose turn-off bound falls at or before its turn-on issues no edge, and
  // its low side stays on until the successor's leading edge. It is decided when the leading
  // edge or the bound enters the commit window, whichever comes first, so the engine is free
  // before the successor starts. A leading edge still outside the window lies past the bound.
  assign drop_now = ready && dual && !lead_done_r &&
      (lead_due || (dist_t'(hi_r >>> POS_W) <= dist_r)) &&
      ((edge_l >= room_r) || ((rel_t'(dist_r) <<< POS_W) >= room_r));

  // PULSE SKIPPING
  // In diode emulation a pulse whose on-time is short of TON_MIN at its high-side turn-on
  // decision drops its high-side pulse and the low-side turn-on after it. Dual edge mode
  // decides at the leading edge, trailing edge mode at the fixed turn-on.
  assign skip_now = (cfg_r.diode_emu || i_diode_emu) && (dual ? (x_on_r > skip_r) : (x_r < skip_r));
  assign skip_fire = skip_now && (dual ? lead_fire : (hs_on_due && (lead_done_r || lead_fire)));

  // HIGH SIDE ON
  // dual edge mode: DT_RISE after the committed low-side turn-off
  assign hs_sum = SUM_W'(lead_pos) + SUM_W'({cfg_r.dt_rise[FINE_W-1:0], {SUB_W{1'b0}}});
  assign hs_cycles = WAIT_W'(cfg_r.dt_rise[DT_W-1:FINE_W]) + WAIT_W'(hs_sum[POS_W]);
  assign hs_on_now = dual && lead_fire && (hs_cycles == '0);
  assign hs_on_pend_due = hs_on_pend_r && (hs_on_wait_r == '0);
  always_comb begin
    if (dual) begin
      hs_on_due = ready && !hs_on_done_r && (hs_on_pend_due || (lead_due && (hs_cycles == '0)));
      hs_on_pos = hs_on_pend_r ? hs_on_pos_r : hs_sum[POS_W-1:0];
    end else begin
      hs_on_due = ready && (lead_done_r || lead_due) && !hs_on_done_r && (hs_on_dist <= dist_r);
      hs_on_pos = (hs_on_dist == dist_r) ? fixed_r[POS_W-1:0] : '0;
    end
  end
  assign hs_on_fire = hs_on_due && !i_hs_block && !skip_fire &&
      (dual ? (hs_on_pend_due || hs_on_now) : (lead_done_r || lead_fire));

  // HIGH SIDE OFF
  assign hs_off_due = ready && hs_on_done_r && !hs_off_done_r && (e_dist <= dist_r);
  assign hs_off_fire = hs_off_due && !i_hs_block;
  assign hs_off_pos = (e_dist == dist_r) ? edge_e[POS_W-1:0] : '0;

  // LOW SIDE ON, DT_FALL after the committed high-side turn-off
  assign ls_sum = SUM_W'(hs_off_pos) + SUM_W'({cfg_r.dt_fall[FINE_W-1:0], {SUB_W{1'b0}}});
  assign ls_cycles = WAIT_W'(cfg_r.dt_fall[DT_W-1:FINE_W]) + WAIT_W'(ls_sum[POS_W]);
  assign ls_now_due = hs_off_due && (ls_cycles == '0);
  assign ls_pend_due = ls_on_pend_r && (ls_on_wait_r == '0);
  assign ls_on_req = (hs_off_fire && (ls_cycles == '0)) || ls_pend_due;
  assign ls_on_pos = ls_pend_due ? ls_on_pos_r : ls_sum[POS_W-1:0];

  // A fixed leading edge replaces a low-side turn-on that would land on it or one edge before it.
  assign succ_close = succ_known_r && succ_active_r && !succ_dual_r &&
      ((CNT_W + 1)'(signed'(succ_dist_r)) <= (CNT_W + 1)'(signed'(dist_r)) + (CNT_W + 1)'(1));
  // So does the turn-off at S + 16*P of a dropped phase, also when the dead time puts the
  // turn-on after it (dual edge mode with DT_FALL above TOFF_MIN/2). The turn-off still comes
  // and parks the phase, which stays tri-stated from the high-side turn-off.
  assign tail_close = succ_known_r && !succ_active_r &&
      ((CNT_W + 1)'(signed'(tail_dist)) <= (CNT_W + 1)'(signed'(dist_r)) + (CNT_W + 1)'(1));
  // A turn-on that meets the next pulse's leading edge in one cycle lands on its edge, so it
  // gives way and is left out as well.
  assign ls_on_drop = ls_on_req && (succ_close || tail_close || i_ls_yield);
  assign ls_on_fire = ls_on_req && !succ_close && !tail_close && !i_ls_yield && !i_ls_block;

  // DROPPED PHASE: low side off a period after the start
  // A phase added back later whose first leading edge comes before S + 16*P (dual edge mode
  // with DT_RISE above TOFF_MIN/2) has already turned the low side off. The turn-off is then
  // left out, so it cannot park the phase under the new pulse.
  assign tail_due = ready && ls_on_done_r && succ_known_r && !succ_active_r && !tail_done_r &&
      (tail_dist <= dist_r);
  assign tail_fire = tail_due && !i_ls_block && !i_tail_yield;

  // A phase added back no later than the cycle of this dropped pulse's S + 16*P takes the new
  // pulse as its successor. The new leading edge then turns the low side off, and the engine
  // is free after this pulse's last edge instead of at S + 16*P.
  assign succ_readd = i_succ_set && succ_known_r && !succ_active_r && i_succ_active &&
      !tail_done_r && (i_succ_dist <= tail_dist);
  assign succ_take = (i_succ_set && !succ_known_r) || succ_readd;

  assign done = ready && start_done_r && hs_off_done_r && ls_on_done_r && succ_known_r &&
      (succ_active_r || tail_done_r);

  // EDGE TIMES
  // Loaded at arming and read only while the engine is busy, so they need no reset.
  always_ff @(posedge i_clk) begin
    room_r <= hi_r - dt_rise_rel;
    if (dual) begin
      x_r    <= x_base_r + rel_t'(ton_half) + rel_t'(carry_off);
      x_on_r <= fixed_r + ~rel_t'(ton_half) + rel_t'(!carry_on);
    end else begin
      x_r <= x_base_r + rel_t'(ton_sel);
    end

    if (i_arm) begin
      cfg_r       <= i_arm_cfg;
      ton_hold_r  <= i_ton_raw;
      start_pos_r <= i_arm_edges.start_pos;
      trim_lsb_r  <= i_arm_edges.trim_lsb;
      dist_r      <= i_arm_dist;
      x_base_r    <= i_arm_edges.x_base;
      lo_r        <= i_arm_edges.lo;
      hi_r        <= i_arm_edges.hi;
      fixed_r     <= i_arm_edges.fixed;
      on_lo_r     <= i_arm_edges.on_lo;
      on_hi_r     <= i_arm_edges.on_hi;
      tail_r      <= i_arm_edges.tail;
      skip_r      <= i_arm_edges.skip;
    end else begin
      if (ton_live) begin
        ton_hold_r <= i_ton_raw;
      end
      if (dist_r != DIST_MAX) begin
        dist_r <= dist_r + dist_t'(1);
      end
      // next pulse of this phase: its start bounds this trailing edge
      if (succ_take) begin
        succ_dist_r <= i_succ_dist;
        if (i_succ_active && (i_succ_bound < hi_r)) begin
          hi_r   <= i_succ_bound;
          room_r <= i_succ_bound - dt_rise_rel;
        end
        if (i_succ_active && (i_succ_bound < lo_r)) begin
          lo_r <= i_succ_bound;
        end
      end
      // an edge that the older pulse's edge held off the channel goes out one edge late, fine 0
      if (hs_on_due && i_hs_block) begin
        hs_on_pos_r <= '0;
      end else if (lead_fire) begin
        hs_on_pos_r <= hs_sum[POS_W-1:0];
      end
      if (ls_on_req && i_ls_block) begin
        ls_on_pos_r <= '0;
      end else if (hs_off_fire) begin
        ls_on_pos_r <= ls_sum[POS_W-1:0];
      end
    end
  end

  // PROGRESS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      fresh_r       <= 1'b0;
      succ_known_r  <= 1'b0;
      succ_active_r <= 1'b0;
      succ_dual_r   <= 1'b0;
      start_done_r  <= 1'b0;
      lead_done_r   <= 1'b0;
      hs_on_done_r  <= 1'b0;
      hs_off_done_r <= 1'b0;
      ls_on_done_r  <= 1'b0;
      tail_done_r   <= 1'b0;
      skipped_r     <= 1'b0;
      dropped_r     <= 1'b0;
      hs_on_pend_r  <= 1'b0;
      hs_on_wait_r  <= '0;
      ls_on_pend_r  <= 1'b0;
      ls_on_wait_r  <= '0;
    end else begin
      fresh_r <= i_arm;
      if (i_arm) begin
        busy_r        <= 1'b1;
        succ_known_r  <= 1'b0;
        succ_active_r <= 1'b0;
        succ_dual_r   <= 1'b0;
        start_done_r  <= 1'b0;
        lead_done_r   <= 1'b0;
        hs_on_done_r  <= 1'b0;
        hs_off_done_r <= 1'b0;
        ls_on_done_r  <= 1'b0;
        tail_done_r   <= 1'b0;
        skipped_r     <= 1'b0;
        dropped_r     <= 1'b0;
        hs_on_pend_r  <= 1'b0;
        ls_on_pend_r  <= 1'b0;
      end else begin
        if (succ_take) begin
          succ_known_r  <= 1'b1;
          succ_active_r <= i_succ_active;
          succ_dual_r   <= i_succ_dual;
        end

        if (start_fire) begin
          start_done_r <= 1'b1;
        end
        if (lead_fire) begin
          lead_done_r <= 1'b1;
          // a turn-on due with the leading edge but held off the channel waits one edge
          if (dual && ((hs_cycles != '0) || !hs_on_fire) && !skip_fire) begin
            hs_on_pend_r <= 1'b1;
            hs_on_wait_r <= (hs_cycles != '0) ? hs_cycles - WAIT_W'(1) : '0;
          end
        end
        if (hs_on_fire) begin
          hs_on_done_r <= 1'b1;
          hs_on_pend_r <= 1'b0;
        end else if (hs_on_pend_r && (hs_on_wait_r != '0)) begin
          hs_on_wait_r <= hs_on_wait_r - WAIT_W'(1);
        end
        if (hs_off_fire) begin
          hs_off_done_r <= 1'b1;
          if (ls_cycles == '0) begin
            ls_on_done_r <= ls_on_fire || ls_on_drop;
            ls_on_pend_r <= !(ls_on_fire || ls_on_drop);
            ls_on_wait_r <= '0;
          end else begin
            ls_on_pend_r <= 1'b1;
            ls_on_wait_r <= ls_cycles - WAIT_W'(1);
          end
        end else if (ls_pend_due && (ls_on_fire || ls_on_drop)) begin
          ls_on_pend_r <= 1'b0;
          ls_on_done_r <= 1'b1;
        end else if (ls_on_pend_r && (ls_on_wait_r != '0)) begin
          ls_on_wait_r <= ls_on_wait_r - WAIT_W'(1);
        end
        if (skip_fire) begin
          skipped_r     <= 1'b1;
          hs_on_done_r  <= 1'b1;
          hs_off_done_r <= 1'b1;
          ls_on_done_r  <= 1'b1;
        end
        if (drop_now) begin
          dropped_r     <= 1'b1;
          lead_done_r   <= 1'b1;
          hs_on_done_r  <= 1'b1;
          hs_off_done_r <= 1'b1;
          ls_on_done_r  <= 1'b1;
        end
        if (tail_fire || (tail_due && i_tail_yield)) begin
          tail_done_r <= 1'b1;
        end
        if (done) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // GATE EVENTS
  always_comb begin
    o_hs_evt = '0;
    o_ls_evt = '0;
    if (hs_off_fire) begin
      o_hs_evt.valid = 1'b1;
      o_hs_evt.pos   = hs_off_pos;
    end else if (hs_on_fire) begin
      o_hs_evt.valid = 1'b1;
      o_hs_evt.on    = 1'b1;
      o_hs_evt.pos   = hs_on_pos;
    end
    if (lead_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.lead  = 1'b1;
      o_ls_evt.pos   = lead_pos;
    end else if (ls_on_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.on    = 1'b1;
      o_ls_evt.pos   = ls_on_pos;
    end else if (tail_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.pos   = (tail_dist == dist_r) ? tail_r[POS_W-1:0] : '0;
    end
    o_ls_evt.start = start_fire;
  end

  assign o_busy = busy_r;
  assign o_cfg = cfg_r;
  assign o_hs_req = (hs_on_due && !(skip_now && !hs_on_pend_r) && !drop_now) || hs_off_due;
  assign o_ls_req = (lead_due && !drop_now) ||
      ((ls_now_due || ls_pend_due) && !succ_close && !tail_close && !i_ls_yield) ||
      (tail_due && !i_tail_yield);
  assign o_lead_req = lead_due && !drop_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  // fixed edges are issued exactly COMMIT_LEAD edges ahead
  a_start_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fire |-> (dist_r == '0));
  // (or one edge late when the older pulse of the phase held the channel)
  a_hs_on_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_on_fire && !dual |-> (hs_on_dist == dist_r) || $past(
      hs_on_due && i_hs_block
  ));
  // the committed trailing edge never passes the maximum on-time
  a_max_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_off_fire |-> ((e_dist == dist_r) || ((rel_t'(dist_r) <<< POS_W) <= hi_r)));
  // a high side turns on in diode emulation only at an on-time of at least TON_MIN
  a_skip_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_on_fire && !hs_on_pend_r |-> !skip_now);
  // a skipped pulse keeps its high side off and its low side off after the leading edge
  a_skip_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skipped_r |-> !o_hs_evt.valid && !ls_on_fire);
  // a pulse without room stays silent
  a_drop_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (drop_now || dropped_r) |-> !o_hs_evt.valid && !o_ls_evt.valid);
  a_ls_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lead_fire, ls_on_fire, tail_fire}
  ));
  // an arming comes while its own period is active, so the hold starts from a live on-time
  a_arm_ton_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> (i_ton_period == i_arm_cfg.period));
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> !busy_r);
  // a second successor comes only to a dropped pulse, when its phase is added back
  a_succ_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_succ_set |-> !succ_known_r || (!succ_active_r && i_succ_active));
  // a re-added phase is told before the low-side turn-off at S + 16*P is due
  a_readd_before_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) succ_readd |-> !tail_due);
  // an engine with an active successor is free soon after that successor's start
  a_release_by_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && succ_known_r && succ_active_r |->
      (CNT_W + 2)'(signed'(dist_r)) <= (CNT_W + 2)'(signed'(succ_dist_r)) + (CNT_W + 2)'(RELEASE_SLACK));
  a_succ_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_succ_set |-> busy_r && !i_arm);
  // edges of one pulse come in order
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hs_off_fire |-> hs_on_done_r) and (hs_on_fire |-> (lead_done_r || lead_fire)));
  // the start-cycle distance never saturates while an edge is still to come
  a_dist_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !done |-> dist_r != DIST_MAX);
`endif

endmodule
