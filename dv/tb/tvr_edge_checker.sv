module tvr_edge_checker
  import tvr_pkg::*;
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

  // A low-side turn-on at most one clock before the next pulse's low-side turn-off is not
  // issued, and neither is that turn-off. Called with the missing edge already taken off the
  // queue, whose new head is the other edge of the pair.
  function automatic bit short_low_pair(ref_event_t e);
    ref_event_t f;
    ref_event_t on_edge;
    ref_event_t off_edge;
    if (e.hs || e.dual_edge || expect_q[e.phase][0].size() == 0) return 0;
    f = expect_q[e.phase][0][0];
    if (f.level == e.level || f.dual_edge) return 0;
    on_edge  = e.level ? e : f;
    off_edge = e.level ? f : e;
    if (off_edge.index != on_edge.index + 1) return 0;
    if ((off_edge.t >>> 9) > (on_edge.t >>> 9) + 1) return 0;
    void'(expect_q[e.phase][0].pop_front());
    chk_short_low++;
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
        if (de_absorbed(e) || short_low_pair(e)) continue;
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
      if (e.dithered && (error < 0 ? -error : error) > 1.0 / tvr_tb_pkg::dl_tpc[k] + 1.0e-9)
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
    // the pulse moves with the on-time.
    if (p.level && p.hs && !e.dual_edge) begin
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
          if (de_absorbed(e) || short_low_pair(e)) continue;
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

  // MAIN LOOP
  ref_event_t stash[$];

  function automatic void drain_pins(real horizon, bit armed);
    while (tvr_tb_pkg::pin_edges.size() > 0) pins.push_back(tvr_tb_pkg::pin_edges.pop_front());
    pins.sort() with (item.t_cyc);
    while (pins.size() > 0 && pins[0].t_cyc < horizon) take_pin(pins.pop_front(), armed);
  endfunction

  always @(posedge clk) begin
    real horizon;
    horizon = real'(ref_cycle - SETTLE);
    while (events.size() > 0) stash.push_back(events.pop_front());
    if (!rst_n) begin
      was_armed = 0;
      clear_state();
      stash.delete();
      tvr_tb_pkg::pin_edges.delete();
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
    end
  end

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
    was_armed = 0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      hs_pin[k] = 0;
      ls_pin[k] = 0;
    end
  end

endmodule
