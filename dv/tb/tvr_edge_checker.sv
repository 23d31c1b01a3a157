module tvr_edge_checker
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
  import tvr_ref_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Pin edges are handled this many cycles after the edge that launched them, so every
  // delayed transition of a phase has arrived and they can be taken in time order.
  localparam longint SETTLE = 4;
  localparam real TOL = 1.0 / 32.0;  // one fine step, in cycles
  // Calibration counts carry 6 fraction bits, so a scaled tap can land up to
  // 1/64 tap early; this is the largest effect of that on a dead time.
  localparam real SCALE_EPS = 1.0 / (64.0 * 40.0);
  // A drifting line moves between calibration visits, which are at most one round of every
  // built line apart, so a delay of up to one clock may be off by the drift over that round.
  localparam real CAL_ROUND = real'(NUM_PHASES) * (256.0 + 128.0 + 8.0) + 256.0;

  ref_event_t expect_q[NUM_PHASES][2][$];
  tvr_tb_pkg::pin_edge_t pins[$];

  bit hs_pin[NUM_PHASES];
  bit ls_pin[NUM_PHASES];
  bit started[NUM_PHASES];
  longint first_start[NUM_PHASES];
  real last_ls_off[NUM_PHASES];
  real last_hs_off[NUM_PHASES];
  real last_hs_on[NUM_PHASES];
  real max_on[NUM_PHASES];
  real lead_time[NUM_PHASES];
  int unsigned lead_index[NUM_PHASES];
  bit lead_valid[NUM_PHASES];
  bit de_mode[NUM_PHASES];  // the newest high-side turn-off was in diode emulation
  bit de_tripped[NUM_PHASES];  // the low side is off early, so the next leading edge has none
  bit was_armed;

  // SWITCH INTERVAL STATE
  // Intervals are judged once the exception windows around them are known: a fault drops the
  // gates up to 4 edges after it qualifies, and the low side of an override comes on up to
  // DT_FALL after the high side went off.
  localparam real FLOOR = 1.0;  // two transitions of one output are at least one clock apart
  localparam longint JUDGE_LAG = 32;
  localparam longint PAD = 24;
  localparam longint REACH = 4 * longint'(PERIOD_MAX) / 32;

  typedef struct {
    int     phase;
    bit     hs;
    bit     on;
    real    t_from;
    real    t_to;
    longint edge_from;  // change edges of the enable
    longint edge_to;
  } span_t;

  typedef struct {
    longint from;
    longint to;
  } window_t;

  span_t spans[$];
  real sw_time[NUM_PHASES][2];  // newest transition per switch, [phase][hs]
  longint sw_edge[NUM_PHASES][2];  // its change edge
  longint changes[NUM_PHASES][2][$];  // change edges of the enables, ahead of their pin edges
  bit en_prev[NUM_PHASES][2];
  int trace_phase;
  longint trace_from;
  longint trace_to;
  bit sw_level[NUM_PHASES][2];
  bit sw_seen[NUM_PHASES][2];
  real sw_off[NUM_PHASES][2];  // newest turn-off per switch
  bit sw_off_seen[NUM_PHASES][2];
  bit line_trusted[NUM_PHASES];
  window_t ocp_win[NUM_PHASES][$];
  window_t stop_win[$];  // fault, and the rail enabled or disabled
  window_t start_win[$];  // soft start, with diode emulation forced
  window_t action_win[$];  // possible transient overlap or blank
  window_t auto_win[$];  // automatic phase count
  bit start_open;
  bit fault_q;
  bit en_q;
  longint mark_last;
  bit [NUM_PHASES-1:0] ocp_seen;

  function automatic void fail(string msg);
    if (chk_errors == 0) chk_first_error = msg;
    chk_errors++;
    if (chk_errors <= 10) $display("tvr_edge_checker: %s", msg);
  endfunction

  function automatic void clear_state();
    for (int k = 0; k < NUM_PHASES; k++) begin
      expect_q[k][0].delete();
      expect_q[k][1].delete();
      started[k] = 0;
      lead_valid[k] = 0;
      last_ls_off[k] = -1.0e9;
      last_hs_off[k] = -1.0e9;
      last_hs_on[k] = -1.0e9;
      max_on[k] = 1.0e9;
      de_mode[k] = 0;
      de_tripped[k] = 0;
    end
  endfunction

  function automatic real scale_eps(int k);
    real drift = tvr_tb_pkg::dl_drift[k] < 0 ? -tvr_tb_pkg::dl_drift[k] : tvr_tb_pkg::dl_drift[k];
    return SCALE_EPS + drift * 1.0e-6 * CAL_ROUND / 40.0;
  endfunction

  // A dithered edge may carry one more tap than the rounded code.
  function automatic real tolerance(ref_event_t e);
    return e.dithered ? TOL + 1.0 / tvr_tb_pkg::dl_tpc[e.phase] : TOL;
  endfunction

  // The leading edge after a diode-emulation turn-off finds the low side already off.
  function automatic bit de_absorbed(ref_event_t e);
    if (e.hs || e.level || !de_tripped[e.phase]) return 0;
    de_tripped[e.phase] = 0;
    return 1;
  endfunction

  // EXPECTED EDGES, kept in time order per phase and switch
  function automatic void take_event(ref_event_t e);
    int pos;
    if (e.start < chk_arm_cycle * UNITS_PER_CYCLE) return;
    if (!started[e.phase] || e.start < first_start[e.phase]) begin
      started[e.phase] = 1;
      first_start[e.phase] = e.start;
    end
    pos = expect_q[e.phase][e.hs].size();
    while (pos > 0 && expect_q[e.phase][e.hs][pos-1].t > e.t) pos--;
    expect_q[e.phase][e.hs].insert(pos, e);
  endfunction

  // ONE PIN EDGE, in time order
  function automatic void take_pin(tvr_tb_pkg::pin_edge_t p, bit armed);
    int k = p.phase;
    real t = p.t_cyc;
    ref_event_t e;
    real error;
    real dither_slack;
    bit matched = 0;

    take_span(p);

    // interlock at the pins
    if (p.level && p.hs && ls_pin[k])
      fail($sformatf("shoot-through: phase %0d high side on at %.4f", k, t));
    if (p.level && !p.hs && hs_pin[k])
      fail($sformatf("shoot-through: phase %0d low side on at %.4f", k, t));
    if (p.hs) hs_pin[k] = p.level;
    else ls_pin[k] = p.level;
    if (!p.hs && p.level) de_tripped[k] = 0;

    if (!armed || !started[k]) return;
    if (t * UNITS_PER_CYCLE < real'(first_start[k]) - 16.0) return;

    // match against the model
    while (expect_q[k][p.hs].size() > 0) begin
      e = expect_q[k][p.hs][0];
      error = t - real'(e.t) / UNITS_PER_CYCLE;
      if (error > tolerance(e) + 1.0e-9) begin
        void'(expect_q[k][p.hs].pop_front());
        if (de_absorbed(e)) continue;
        fail($sformatf(
             "phase %0d %s %s missing at %.4f (period %0d)",
             k,
             p.hs ? "HS" : "LS",
             e.level ? "on" : "off",
             real'(e.t) / UNITS_PER_CYCLE,
             e.index
             ));
        continue;
      end
      if (error < -tolerance(e) - 1.0e-9) break;
      matched = 1;
      void'(expect_q[k][p.hs].pop_front());
      break;
    end
    // in diode emulation the low side turns off once a current sample is below DE_THR
    if (!matched && !p.hs && !p.level && de_mode[k] && !de_tripped[k]) begin
      chk_de_trips[k].push_back(t);
      de_tripped[k]  = 1;
      last_ls_off[k] = t;
      return;
    end
    if (!matched) begin
      fail($sformatf(
           "phase %0d %s %s at %.4f not in the schedule",
           k,
           p.hs ? "HS" : "LS",
           p.level ? "on" : "off",
           t
           ));
      return;
    end
    if (e.level != p.level) begin
      fail($sformatf(
           "phase %0d %s level %0d at %.4f, schedule has %0d",
           k,
           p.hs ? "HS" : "LS",
           p.level,
           t,
           e.level
           ));
    end
    chk_edges++;
    if (!e.dithered && (error < 0 ? -error : error) * 32.0 > chk_worst_fs)
      chk_worst_fs = (error < 0 ? -error : error) * 32.0;
    if (e.hs && e.level) begin
      chk_on_sum[k] += error;
      chk_on_count[k]++;
      if ((error < 0 ? -error : error) > chk_on_worst[k])
        chk_on_worst[k] = error < 0 ? -error : error;
    end
    if (e.hs && !e.level) begin
      chk_off_sum[k] += error;
      chk_off_count[k]++;
      if ((error < 0 ? -error : error) > chk_off_worst[k])
        chk_off_worst[k] = error < 0 ? -error : error;
      de_mode[k] = e.diode_emu;
      // the scale's own rounding comes on top of the one tap of dither
      if (e.dithered && (error < 0 ? -error : error) > 1.0 / tvr_tb_pkg::dl_tpc[k] + scale_eps(
              k
          ) + 1.0e-9)
        fail($sformatf(
             "phase %0d dithered HS off at %.4f is %.3f taps from %.4f",
             k,
             t,
             error * tvr_tb_pkg::dl_tpc[k],
             real'(e.t) / UNITS_PER_CYCLE
             ));
    end

    // dead time, on-time and spacing
    if (p.level && p.hs) begin
      chk_dead_checks++;
      if (t - last_ls_off[k] < real'(e.dead) / UNITS_PER_CYCLE - scale_eps(k))
        fail($sformatf(
             "phase %0d dead time %.4f before HS on at %.4f, programmed %.4f",
             k,
             t - last_ls_off[k],
             t,
             real'(e.dead) / UNITS_PER_CYCLE
             ));
      last_hs_on[k] = t;
      max_on[k] = real'(e.max_on) / UNITS_PER_CYCLE;
    end
    if (p.level && !p.hs) begin
      chk_dead_checks++;
      if (t - last_hs_off[k] < real'(e.dead) / UNITS_PER_CYCLE - scale_eps(k))
        fail($sformatf(
             "phase %0d dead time %.4f before LS on at %.4f, programmed %.4f",
             k,
             t - last_hs_off[k],
             t,
             real'(e.dead) / UNITS_PER_CYCLE
             ));
    end
    // A dithered turn-off may land one tap past the bound on the ideal edge, and in dual-edge
    // mode the turn-on one tap early.
    if (!p.level && p.hs) begin
      dither_slack   = e.dithered ? (e.dual_edge ? 2.0 : 1.0) / tvr_tb_pkg::dl_tpc[k] : 0.0;
      last_hs_off[k] = t;
      if (t - last_hs_on[k] > max_on[k] + scale_eps(k) + dither_slack)
        fail($sformatf(
             "phase %0d HS on for %.4f cycles up to %.4f, maximum %.4f",
             k,
             t - last_hs_on[k],
             t,
             max_on[k]
             ));
    end
    if (!p.level && !p.hs) last_ls_off[k] = t;

    // Spacing of the leading edges, taken from the high-side turn-on so that a phase added
    // from tri-state, which has no low side to turn off, is measured too. In dual-edge mode
    // the pulse moves with the on-time, and a turn-on held by the output stage has moved.
    if (p.level && p.hs && !e.dual_edge && !e.moved) begin
      lead_time[k]  = t - real'(e.dead) / UNITS_PER_CYCLE;
      lead_index[k] = e.index;
      lead_valid[k] = 1;
      if (k > 0 && lead_valid[k-1] && lead_index[k-1] == e.index) begin
        real spacing = t - real'(e.dead) / UNITS_PER_CYCLE - lead_time[k-1];
        real ideal = real'(e.period) / (32.0 * e.active);
        real miss = spacing > ideal ? spacing - ideal : ideal - spacing;
        chk_spacing_checks++;
        if (miss * 32.0 > chk_worst_spacing_fs) chk_worst_spacing_fs = miss * 32.0;
        if (miss > TOL + 1.0e-9)
          fail($sformatf(
               "phases %0d and %0d lead %.4f apart in period %0d, P/N is %.4f",
               k - 1,
               k,
               spacing,
               e.index,
               ideal
               ));
      end
    end
  endfunction

  // Edges left over once the horizon has passed them.
  function automatic void sweep(real horizon);
    for (int k = 0; k < NUM_PHASES; k++) begin
      for (int hs = 0; hs < 2; hs++) begin
        while (expect_q[k][hs].size() > 0 &&
               real'(expect_q[k][hs][0].t) / UNITS_PER_CYCLE <
               horizon - tolerance(
            expect_q[k][hs][0]
        ) - 1.0e-9) begin
          ref_event_t e = expect_q[k][hs].pop_front();
          if (de_absorbed(e)) continue;
          fail($sformatf(
               "phase %0d %s %s missing at %.4f (period %0d)",
               k,
               hs != 0 ? "HS" : "LS",
               e.level ? "on" : "off",
               real'(e.t) / UNITS_PER_CYCLE,
               e.index
               ));
        end
      end
    end
  endfunction


  // SWITCH INTERVALS
  function automatic void widen(ref window_t list[$], input longint from, input longint to);
    window_t w;
    if (list.size() > 0 && list[$].to >= from - 1) begin
      if (to > list[$].to) list[$].to = to;
      return;
    end
    w.from = from;
    w.to   = to;
    list.push_back(w);
  endfunction

  function automatic void prune(ref window_t list[$], input longint oldest);
    while (list.size() > 0 && list[0].to < oldest) void'(list.pop_front());
  endfunction

  function automatic bit meets(ref window_t list[$], input real t_from, input real t_to);
    foreach (list[i]) if (real'(list[i].from) <= t_to && real'(list[i].to) >= t_from) return 1;
    return 0;
  endfunction

  // Settings of every pulse that can own an edge between t_from and t_to: the active copies
  // of the model from one reach before t_from. A commit that the design takes one period later
  // than the model keeps the older copy in that reach, so the bounds hold for it too.
  function automatic void cfg_range(real t_from, real t_to, output ref_cfg_t lo,
                                    output ref_cfg_t hi, output bit moved);
    int last = model.cfg_marks.size() - 1;
    bit first = 1;
    moved = 0;
    lo = model.active;
    hi = model.active;
    for (int i = last; i >= 0; i--) begin
      ref_cfg_t c = model.cfg_marks[i].cfg;
      longint   ends = (i == last) ? 64'sh7fff_ffff_ffff : model.cfg_marks[i+1].edge_index;
      if (real'(model.cfg_marks[i].edge_index) > t_to) continue;
      if (real'(ends) < t_from - real'(REACH)) break;
      if (first) begin
        lo = c;
        hi = c;
        first = 0;
      end
      if (c.period != lo.period || c.phase_cnt != lo.phase_cnt) moved = 1;
      if (c.period < lo.period) lo.period = c.period;
      if (c.period > hi.period) hi.period = c.period;
      if (c.dt_rise < lo.dt_rise) lo.dt_rise = c.dt_rise;
      if (c.dt_rise > hi.dt_rise) hi.dt_rise = c.dt_rise;
      if (c.dt_fall < lo.dt_fall) lo.dt_fall = c.dt_fall;
      if (c.dt_fall > hi.dt_fall) hi.dt_fall = c.dt_fall;
      if (c.ton_min < lo.ton_min) lo.ton_min = c.ton_min;
      if (c.toff_min < lo.toff_min) lo.toff_min = c.toff_min;
      if (c.toff_min > hi.toff_min) hi.toff_min = c.toff_min;
      hi.dual_edge |= c.dual_edge;
      hi.diode_emu |= c.diode_emu;
      hi.dither |= c.dither;
      lo.dual_edge &= c.dual_edge;
    end
  endfunction

  function automatic void short_span(span_t s, real bound, string rule);
    gate_short++;
    tvr_tb_pkg::tb_error($sformatf(
                         "switch interval: phase %0d %s %s for %.4f cycles from %.4f, %s allows %.4f",
                         s.phase,
                         s.hs ? "HS" : "LS",
                         s.on ? "on" : "off",
                         s.t_to - s.t_from,
                         s.t_from,
                         rule,
                         bound
                         ));
  endfunction

  // Lower bound of one interval in cycles, from the settings and the events in force. Two
  // changes of one enable are at least one clock apart, less one tap at the pins, whatever
  // caused them. Away from overrides the bounds of the schedule hold as well.
  function automatic void judge_span(span_t s);
    ref_cfg_t lo;
    ref_cfg_t hi;
    bit moved;
    bit override;
    bit diode;
    real length = s.t_to - s.t_from;
    real slack;
    real floor_len;
    real bound;
    real on_min;
    real between_a;
    real between_b;
    string rule;
    int k = s.phase;

    if (!line_trusted[k]) return;
    gate_spans++;
    if (length < gate_min_any[s.hs][s.on]) gate_min_any[s.hs][s.on] = length;
    floor_len = FLOOR - 1.0 / tvr_tb_pkg::dl_tpc[k];
    if (length < floor_len - 2.0 * scale_eps(k) - 1.0e-9)
      short_span(s, floor_len, "one clock less one tap");

    cfg_range(s.t_from, s.t_to, lo, hi, moved);
    override = meets(ocp_win[k], s.t_from, s.t_to) || meets(stop_win, s.t_from, s.t_to) ||
        meets(action_win, s.t_from, s.t_to);

    // Only an immediate turn-off may follow a change at the next edge, and a turn-on never.
    if (s.edge_from >= 0 && s.edge_to >= 0 && s.edge_to - s.edge_from < 2 && (!s.on || !override)) begin
      gate_short++;
      tvr_tb_pkg::tb_error($sformatf(
                           "two-edge rule: phase %0d %s %s from edge %0d (pin %.4f) to edge %0d (pin %.4f)%s",
                           k,
                           s.hs ? "HS" : "LS",
                           s.on ? "on" : "off",
                           s.edge_from,
                           s.t_from,
                           s.edge_to,
                           s.t_to,
                           s.on ? " with no immediate turn-off in force" : ""
                           ));
    end
    if (override) return;
    diode = hi.diode_emu || meets(start_win, s.t_from, s.t_to);
    // the automatic count, and soft start, which holds every phase until run
    moved |= meets(
        auto_win, s.t_from - real'(REACH), s.t_to
    ) || meets(
        start_win, s.t_from - real'(REACH), s.t_to
    );
    gate_spans_plain++;

    // Each edge rounds by up to one tap, a dithered one by one more, and the scale by the
    // calibration error.
    slack  = (hi.dither ? 4.0 : 2.0) / tvr_tb_pkg::dl_tpc[k] + 2.0 * scale_eps(k) + 1.0e-9;

    // In dual-edge mode a shorter period or an earlier offset cuts the turn-off to its bound.
    on_min = real'(lo.ton_min) / 32.0;
    if (moved && hi.dual_edge) on_min = floor_len;

    // Between two pulses: the earlier one turns its high side off at least A before the next
    // start, and the later one has its leading edge at least B after it, in each mode present.
    between_a = 1.0e9;
    between_b = 1.0e9;
    if (!lo.dual_edge) begin
      between_a = real'(lo.toff_min - hi.dt_rise);
      between_b = 0.0;
    end
    if (hi.dual_edge) begin
      if (real'(lo.toff_min) / 2.0 < between_a) between_a = real'(lo.toff_min) / 2.0;
      if (real'(lo.toff_min) / 2.0 - real'(hi.dt_rise) < between_b)
        between_b = real'(lo.toff_min) / 2.0 - real'(hi.dt_rise);
    end

    if (s.hs && s.on) begin
      bound = on_min;
      rule  = "TON_MIN";
    end else if (s.hs) begin
      bound = (between_a + between_b + real'(lo.dt_rise)) / 32.0;
      rule  = "A + B' + DT_RISE'";
    end else if (s.on) begin
      bound = (between_a + between_b - real'(hi.dt_fall)) / 32.0;
      rule  = "A + B' - DT_FALL";
      // the last pulse of a dropped phase ends at S + 16*P
      if (moved && (between_a - real'(hi.dt_fall)) / 32.0 < bound) begin
        bound = (between_a - real'(hi.dt_fall)) / 32.0;
        rule  = "A - DT_FALL";
      end
      if (diode) begin
        bound = floor_len;
        rule  = "diode emulation";
      end
    end else begin
      bound = real'(lo.dt_rise + lo.dt_fall) / 32.0 + on_min;
      rule  = "DT_RISE + TON_MIN + DT_FALL";
    end
    // a scheduled interval under two change edges is left out or held, never made shorter
    if (bound < floor_len + slack) begin
      bound = floor_len + slack;
      rule  = "two change edges";
    end
    if (length < gate_min_plain[s.hs][s.on]) gate_min_plain[s.hs][s.on] = length;
    if (length < bound - slack) short_span(s, bound, rule);
  endfunction

  // Every pin transition, armed or not: close the interval it ends and check the dead time
  // against the other switch's newest turn-off.
  function automatic void take_span(tvr_tb_pkg::pin_edge_t p);
    int k = p.phase;
    span_t s;
    ref_cfg_t lo;
    ref_cfg_t hi;
    bit moved;
    real dead;
    longint change = changes[k][p.hs].size() > 0 ? changes[k][p.hs].pop_front() : -1;
    if (k == trace_phase && p.t_cyc >= real'(trace_from) && p.t_cyc <= real'(trace_to))
      $display(
          "gate trace: phase %0d %s %s at %.4f, change edge %0d",
          k,
          p.hs ? "HS" : "LS",
          p.level ? "on" : "off",
          p.t_cyc,
          change
      );
    if (sw_seen[k][p.hs] && sw_level[k][p.hs] != p.level) begin
      s.phase = k;
      s.hs = p.hs;
      s.on = sw_level[k][p.hs];
      s.t_from = sw_time[k][p.hs];
      s.t_to = p.t_cyc;
      s.edge_from = sw_edge[k][p.hs];
      s.edge_to = change;
      if (line_trusted[k]) spans.push_back(s);
    end
    if (p.level && sw_off_seen[k][!p.hs] && line_trusted[k]) begin
      cfg_range(p.t_cyc, p.t_cyc, lo, hi, moved);
      dead = real'(p.hs ? lo.dt_rise : lo.dt_fall) / 32.0;
      gate_dead_checks++;
      if (p.t_cyc - sw_off[k][!p.hs] < dead - scale_eps(k) - 1.0e-9)
        tvr_tb_pkg::tb_error($sformatf(
                             "dead time: phase %0d %s on at %.4f, %.4f cycles after the %s turned off, %s is %.4f",
                             k,
                             p.hs ? "HS" : "LS",
                             p.t_cyc,
                             p.t_cyc - sw_off[k][!p.hs],
                             p.hs ? "LS" : "HS",
                             p.hs ? "DT_RISE" : "DT_FALL",
                             dead
                             ));
    end
    if (!p.level) begin
      sw_off[k][p.hs] = p.t_cyc;
      sw_off_seen[k][p.hs] = 1;
    end
    sw_time[k][p.hs]  = p.t_cyc;
    sw_edge[k][p.hs]  = change;
    sw_level[k][p.hs] = p.level;
    sw_seen[k][p.hs]  = 1;
  endfunction

  function automatic void judge_spans(real horizon);
    while (spans.size() > 0 && spans[0].t_to < horizon - real'(JUDGE_LAG))
    judge_span(spans.pop_front());
  endfunction

  function automatic void clear_spans();
    spans.delete();
    stop_win.delete();
    start_win.delete();
    action_win.delete();
    auto_win.delete();
    start_open = 0;
    fault_q = 0;
    en_q = 0;
    mark_last = -1;
    for (int k = 0; k < NUM_PHASES; k++) begin
      ocp_win[k].delete();
      line_trusted[k] = 1;
      for (int hs = 0; hs < 2; hs++) begin
        sw_seen[k][hs] = 0;
        sw_off_seen[k][hs] = 0;
        changes[k][hs].delete();
      end
    end
  endfunction

  // Events of the edge just taken, from the stimulus and the top-level outputs.
  function automatic void note_events(longint c);
    bit fault_now = tvr_tb_top.fault === 1'b1;
    bit en_now = model.en;
    longint width;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (ocp_seen[k] || tvr_tb_top.ocp_flag[k] !== 1'b0) widen(ocp_win[k], c - 2, c + 3 + PAD);
      if (tvr_tb_pkg::dl_meas_override[k] != -1) line_trusted[k] = 0;
    end
    if (fault_now || fault_now != fault_q || en_now != en_q) widen(stop_win, c - 8, c + PAD);
    // soft start follows an enable and a fault, and ends in run before power good
    if ((en_now && !en_q) || (!fault_now && fault_q)) start_open = 1;
    if (tvr_tb_top.pgood === 1'b1 || !en_now) start_open = 0;
    if (tvr_tb_top.psel === 1'b1 && tvr_tb_top.penable === 1'b1 && tvr_tb_top.pready === 1'b1 &&
        tvr_tb_top.pwrite === 1'b0 && tvr_tb_top.paddr === ADDR_STATUS &&
        tvr_tb_top.prdata[2:0] === 3'(RAIL_RUN))
      start_open = 0;
    if (start_open) widen(start_win, c - 8, c + PAD);
    if (model.auto_ph) widen(auto_win, c - 8, c + PAD);
    width = longint'(model.tr_ovl_width > model.tr_blank_width ?
                     model.tr_ovl_width : model.tr_blank_width);
    if (width == 0) width = 1;
    begin
      int first = model.tr_marks.size();
      while (first > 0 && model.tr_marks[first-1] > mark_last) first--;
      for (int i = first; i < model.tr_marks.size(); i++)
      widen(action_win, model.tr_marks[i] - 2, model.tr_marks[i] + 4 + width + PAD);
    end
    if (model.tr_marks.size() > 0) mark_last = model.tr_marks[$];
    ocp_seen = '0;
    fault_q = fault_now;
    en_q = en_now;
    for (int k = 0; k < NUM_PHASES; k++) prune(ocp_win[k], c - 4 * REACH);
    prune(stop_win, c - 4 * REACH);
    prune(start_win, c - 4 * REACH);
    prune(action_win, c - 4 * REACH);
    prune(auto_win, c - 4 * REACH);
  endfunction

  // MAIN LOOP
  ref_event_t stash[$];

  function automatic void drain_pins(real horizon, bit armed);
    while (tvr_tb_pkg::pin_edges.size() > 0) pins.push_back(tvr_tb_pkg::pin_edges.pop_front());
    pins.sort() with (item.t_cyc);
    while (pins.size() > 0 && pins[0].t_cyc < horizon) take_pin(pins.pop_front(), armed);
  endfunction

  // The enable seen at edge n was set at edge n - 1, as the delay-line models take it.
  function automatic void note_changes();
    for (int k = 0; k < NUM_PHASES; k++) begin
      bit level[2];
      level[0] = tvr_tb_top.ls_en[k] === 1'b1;
      level[1] = tvr_tb_top.hs_en[k] === 1'b1;
      for (int hs = 0; hs < 2; hs++) begin
        if (level[hs] != en_prev[k][hs] && tvr_tb_pkg::started && tvr_tb_pkg::cycle > 0)
          changes[k][hs].push_back(longint'(tvr_tb_pkg::cycle) - 1);
        en_prev[k][hs] = level[hs];
      end
    end
  endfunction

  always @(posedge clk) begin
    real horizon;
    horizon = real'(ref_cycle - SETTLE);
    note_changes();
    while (events.size() > 0) stash.push_back(events.pop_front());
    if (!rst_n) begin
      was_armed = 0;
      clear_state();
      clear_spans();
      stash.delete();
      tvr_tb_pkg::pin_edges.delete();
      pins.delete();
      for (int k = 0; k < NUM_PHASES; k++) begin
        hs_pin[k] = 0;
        ls_pin[k] = 0;
      end
    end else if (!chk_armed) begin
      if (was_armed) begin
        drain_pins(horizon, 1);
        sweep(horizon - 1.0);
        was_armed = 0;
        clear_state();
      end
      drain_pins(horizon, 0);
      stash = stash.find(item) with (item.start >= ref_cycle * UNITS_PER_CYCLE);
      note_events(ref_cycle);
      judge_spans(horizon);
    end else begin
      if (!was_armed) begin
        clear_state();
        // a low side already off at arming, in pre-bias for example, has no leading edge
        for (int k = 0; k < NUM_PHASES; k++) de_tripped[k] = !ls_pin[k];
        was_armed = 1;
      end
      while (stash.size() > 0) take_event(stash.pop_front());
      drain_pins(horizon, 1);
      sweep(horizon - 1.0);
      note_events(ref_cycle);
      judge_spans(horizon);
    end
  end

  // The comparator flag is asynchronous, so a pulse between two edges counts as well.
  always @(tvr_tb_top.ocp_flag) ocp_seen |= tvr_tb_top.ocp_flag;

  initial begin
    chk_armed = 0;
    chk_errors = 0;
    chk_edges = 0;
    chk_worst_fs = 0.0;
    chk_spacing_checks = 0;
    chk_worst_spacing_fs = 0.0;
    chk_short_low = 0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      chk_off_sum[k] = 0.0;
      chk_off_worst[k] = 0.0;
      chk_off_count[k] = 0;
      chk_on_sum[k] = 0.0;
      chk_on_worst[k] = 0.0;
      chk_on_count[k] = 0;
    end
    chk_dead_checks = 0;
    chk_first_error = "";
    gate_spans = 0;
    gate_spans_plain = 0;
    gate_short = 0;
    gate_dead_checks = 0;
    for (int hs = 0; hs < 2; hs++)
    for (int on = 0; on < 2; on++) begin
      gate_min_plain[hs][on] = 1.0e9;
      gate_min_any[hs][on]   = 1.0e9;
    end
    ocp_seen = '0;
    clear_spans();
    for (int k = 0; k < NUM_PHASES; k++) begin
      en_prev[k][0] = 0;
      en_prev[k][1] = 0;
    end
    if (!$value$plusargs("GATE_TRACE=%d", trace_phase)) trace_phase = -1;
    if (!$value$plusargs("GATE_TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("GATE_TRACE_TO=%d", trace_to)) trace_to = 64'sh7fff_ffff;
    was_armed = 0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      hs_pin[k] = 0;
      ls_pin[k] = 0;
    end
  end

endmodule
