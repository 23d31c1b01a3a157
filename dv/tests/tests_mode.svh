// PULSE WATCH
// Counts the high-side pulses of every phase in each master period and checks the order of the
// low-side edges, from the gate ports and the periods of the reference model. Times are in
// 1/16 fine step from edge 0, as in the model.
typedef struct {
  int unsigned index;
  longint start;
  longint period;
  longint lead;  // leading low-side turn-off
  longint turn_on;
  longint toff_min;
  bit dual;
  bit skip;  // diode emulation under TON_MIN, no high-side pulse
  bit closed;
  longint stop;  // next start, or S + 16*P of a dropped phase
  bit may_drop;  // dual-edge turn-on at or near its bound
  int count;
} mode_bin_t;

bit mode_watch;
bit mode_watch_q;
int unsigned mode_index;
mode_bin_t mode_bins[NUM_PHASES][$];
mode_bin_t mode_done[NUM_PHASES][$];  // counted, kept for the low-side check
longint mode_hs_on[NUM_PHASES][$];
longint mode_ls_on[NUM_PHASES][$];
bit mode_hs_q[NUM_PHASES];
bit mode_ls_q[NUM_PHASES];
logic [TAP_W-1:0] mode_hs_tap_q[NUM_PHASES];
logic [TAP_W-1:0] mode_ls_tap_q[NUM_PHASES];
longint mode_bins_checked;
longint mode_ls_checked;
longint mode_left_out;
longint mode_skipped;
int mode_errors;

localparam longint MODE_TOL = 48;  // 3 fine steps
localparam longint MODE_MARGIN = 3 * 512;

function automatic void mode_error(string msg);
  mode_errors++;
  tvr_tb_pkg::tb_error(msg);
endfunction

function automatic void mode_clear();
  for (int k = 0; k < NUM_PHASES; k++) begin
    mode_bins[k].delete();
    mode_done[k].delete();
    mode_hs_on[k].delete();
    mode_ls_on[k].delete();
  end
endfunction

// Pin time of a change seen after edge c, with the code the line held before it.
function automatic longint mode_pin(longint c, int k, logic [TAP_W-1:0] tap);
  return c * 512 + longint'($floor(real'(tap) / tvr_tb_pkg::dl_tpc[k] * 512.0));
endfunction

// A new master period: close the open bins that it decides and open one per active phase.
function automatic void mode_period(int unsigned m, longint t0, tvr_ref_pkg::ref_cfg_t cfg,
                                    int duty);
  for (int k = 0; k < NUM_PHASES; k++) begin
    mode_bin_t b;
    longint start = 16 * t0 + tvr_ref_pkg::offset(k, cfg.period, cfg.phase_cnt);
    bit active = k < cfg.phase_cnt;
    int last = mode_bins[k].size() - 1;
    if (last >= 0 && !mode_bins[k][last].closed) begin
      mode_bin_t p = mode_bins[k][last];
      longint tail = p.start + 16 * p.period;
      if (active && (p.index + 1 == m || (start >>> 9) <= (tail >>> 9))) begin
        mode_bins[k][last].stop = start;
        mode_bins[k][last].closed = 1;
      end else if (active || p.index + 2 <= m) begin
        mode_bins[k][last].stop = tail;
        mode_bins[k][last].closed = 1;
      end
      if (mode_bins[k][last].closed && p.dual && !p.skip) begin
        longint bound = mode_bins[k][last].stop;
        if (tail < bound) bound = tail;
        bound -= 8 * p.toff_min;
        mode_bins[k][last].may_drop = p.turn_on >= bound - MODE_MARGIN;
      end
    end
    if (!active) continue;
    begin
      longint ton_raw = (longint'(duty) * cfg.period) >>> 12;
      longint ton = ton_raw;
      if (ton < 16 * cfg.ton_min) ton = 16 * cfg.ton_min;
      if (ton > 16 * (cfg.period - cfg.toff_min)) ton = 16 * (cfg.period - cfg.toff_min);
      b.index = m;
      b.start = start;
      b.period = cfg.period;
      b.toff_min = cfg.toff_min;
      b.dual = cfg.dual_edge;
      b.skip = cfg.diode_emu && ton_raw < 16 * cfg.ton_min;
      b.turn_on = cfg.dual_edge ? start + 8 * cfg.period - (ton >>> 1) : start + 16 * cfg.dt_rise;
      b.lead = b.turn_on - 16 * cfg.dt_rise;
      b.closed = 0;
      b.stop = 0;
      b.may_drop = 0;
      b.count = 0;
      mode_bins[k].push_back(b);
    end
  end
endfunction

// Every period of an active phase has one high-side pulse, none where the pulse is skipped,
// and at most one where a dual-edge turn-on meets its bound.
function automatic void mode_count(int k, longint horizon);
  while (mode_bins[k].size() > 0 && mode_bins[k][0].closed &&
         mode_bins[k][0].stop + MODE_MARGIN < horizon) begin
    mode_bin_t b = mode_bins[k].pop_front();
    b.count = 0;
    foreach (mode_hs_on[k][i]) if (mode_hs_on[k][i] >= b.start && mode_hs_on[k][i] < b.stop) b.count++;
    mode_bins_checked++;
    if (b.skip) begin
      mode_skipped++;
      if (b.count != 0)
        mode_error($sformatf(
                   "mode: phase %0d period %0d (S %.4f) has %0d high-side pulses, the skipped pulse none",
                   k, b.index, real'(b.start) / 512.0, b.count));
    end else if (b.may_drop && b.count == 0) begin
      mode_left_out++;
    end else if (b.count != 1) begin
      mode_error($sformatf(
                 "mode: phase %0d period %0d from %.4f to %.4f has %0d high-side pulses, %s",
                 k, b.index, real'(b.start) / 512.0, real'(b.stop) / 512.0, b.count,
                 b.dual ? "dual edge" : "trailing edge"));
    end
    mode_done[k].push_back(b);
  end
  while (mode_done[k].size() > 4) void'(mode_done[k].pop_front());
  while (mode_hs_on[k].size() > 0 && mode_bins[k].size() > 0 &&
         mode_hs_on[k][0] < mode_bins[k][0].start - 2 * 16 * longint'(PERIOD_MAX))
  void'(mode_hs_on[k].pop_front());
endfunction

// A low-side turn-on after a leading low-side turn-off belongs to that pulse, so a high-side
// turn-on lies between the two. A pulse that may have been left out keeps the low side as
// it was, and is passed over.
function automatic void mode_order(int k);
  while (mode_ls_on[k].size() > 0) begin
    longint t = mode_ls_on[k][0];
    int j = -1;
    bit found = 0;
    if (mode_bins[k].size() > 0 && mode_bins[k][0].lead <= t - MODE_TOL) return;
    foreach (mode_done[k][i]) if (mode_done[k][i].lead <= t - MODE_TOL) j = i;
    void'(mode_ls_on[k].pop_front());
    if (j < 0 || (mode_done[k][j].may_drop && mode_done[k][j].count == 0)) continue;
    mode_ls_checked++;
    foreach (mode_hs_on[k][i])
    if (mode_hs_on[k][i] >= mode_done[k][j].lead - MODE_TOL && mode_hs_on[k][i] < t) found = 1;
    if (!found)
      mode_error($sformatf(
                 "mode: phase %0d low side on at %.4f (edge %0d), after the leading edge %.4f of period %0d with no high-side pulse between",
                 k, real'(t) / 512.0, t >>> 9, real'(mode_done[k][j].lead) / 512.0,
                 mode_done[k][j].index));
  end
endfunction

always @(negedge clk) begin
  if (!mode_watch || !tvr_tb_pkg::started) begin
    if (mode_watch_q) mode_clear();
    mode_watch_q = 0;
  end else begin
    longint c;
    c = longint'(tvr_tb_pkg::cycle);
    if (!mode_watch_q) begin
      mode_clear();
      mode_index = tvr_ref_pkg::model.index;
    end
    if (tvr_ref_pkg::model.index != mode_index) begin
      mode_index = tvr_ref_pkg::model.index;
      mode_period(mode_index,
                  tvr_ref_pkg::model.t0_next - tvr_ref_pkg::model.active.period,
                  tvr_ref_pkg::model.active, tvr_ref_pkg::model.duty_ol);
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (mode_watch_q) begin
        if (hs_en[k] === 1'b1 && !mode_hs_q[k]) mode_hs_on[k].push_back(mode_pin(c, k, mode_hs_tap_q[k]));
        if (ls_en[k] === 1'b1 && !mode_ls_q[k]) mode_ls_on[k].push_back(mode_pin(c, k, mode_ls_tap_q[k]));
      end
      mode_count(k, c * 512);
      mode_order(k);
    end
    mode_watch_q = 1;
  end
  for (int k = 0; k < NUM_PHASES; k++) begin
    mode_hs_q[k] = hs_en[k] === 1'b1;
    mode_ls_q[k] = ls_en[k] === 1'b1;
    mode_hs_tap_q[k] = hs_tap[k];
    mode_ls_tap_q[k] = ls_tap[k];
  end
end

initial begin
  mode_watch = 0;
  mode_watch_q = 0;
  mode_bins_checked = 0;
  mode_ls_checked = 0;
  mode_left_out = 0;
  mode_skipped = 0;
  mode_errors = 0;
end

function automatic void mode_report(string what);
  $display("mode: %s: %0d periods counted, %0d skipped, %0d left out, %0d low-side turn-ons ordered",
           what, mode_bins_checked, mode_skipped, mode_left_out, mode_ls_checked);
endfunction

// SETTINGS
typedef struct {
  int dt_rise;
  int dt_fall;
  int toff_min;
  int ton_min;
  bit armed;  // inside the exact-placement bounds, so the model checks every edge
} mode_timing_t;

// +MODE_SET picks one set to reproduce a failure
function automatic void mode_timings(ref mode_timing_t list[$]);
  mode_timing_t all[5] = '{'{136, 136, 800, 300, 1}, '{136, 136, 402, 100, 1},
                           '{136, 136, 272, 100, 0}, '{60, 200, 260, 65, 0},
                           '{200, 60, 260, 65, 0}};
  int only;
  if (!$value$plusargs("MODE_SET=%d", only)) only = -1;
  list.delete();
  foreach (all[i]) if (only < 0 || i == only) list.push_back(all[i]);
endfunction

// Each of the twelve ordered pairs of the four modes once, starting and ending in trailing
// edge without diode emulation.
function automatic int mode_code(int step);
  int walk[13] = '{0, 1, 2, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0};
  int codes[4];
  codes[0] = 0;
  codes[1] = 1 << MODE_DIODE_EMU;
  codes[2] = 1 << MODE_DUAL_EDGE;
  codes[3] = (1 << MODE_DUAL_EDGE) | (1 << MODE_DIODE_EMU);
  return codes[walk[step]];
endfunction

function automatic string mode_name(int code);
  string name;
  name = "trailing";
  if (code[MODE_DUAL_EDGE]) name = "dual";
  if (code[MODE_DIODE_EMU]) name = {name, " DE"};
  return name;
endfunction

function automatic void mode_note(int step, int period, string extra);
  tb_info($sformatf("mode: %s to %s, PERIOD %0d%s", mode_name(mode_code(step - 1)),
                    mode_name(mode_code(step)), period, extra));
endfunction

// MODE SWEEP
// Open loop. Every ordered pair of modes at a low, middle and high duty for each timing set,
// with a PERIOD change at most of the mode changes. The duty and the timing change only in
// trailing edge, where the leading edge does not move with the on-time.
task automatic mode_test_sweep();
  mode_timing_t timings[$];
  int duties[3] = '{'h0A00, 'h8000, 'hFFFF};
  int periods[4] = '{13600, 6800, 6800, 20400};
  int count = int'(NUM_PHASES);
  int loop = 0;
  longint expected = 0;
  bit armed = 0;
  mode_timings(timings);
  ref_start_open_loop(13600, count, duties[0]);
  if (ref_failed) return;
  foreach (timings[t]) begin
    tb_info($sformatf("mode: DT_RISE %0d, DT_FALL %0d, TOFF_MIN %0d, TON_MIN %0d",
                      timings[t].dt_rise, timings[t].dt_fall, timings[t].toff_min,
                      timings[t].ton_min));
    gate_timing(timings[t].dt_rise, timings[t].dt_fall, timings[t].toff_min, timings[t].ton_min);
    repeat (2) ref_after_commit();
    mode_watch = 1;
    if (timings[t].armed) begin
      ref_arm();
      armed = 1;
    end
    foreach (duties[d]) begin
      ref_wr(ADDR_DUTY_OL, duties[d]);
      repeat (2) ref_after_commit();
      for (int s = 1; s < 13; s++) begin
        int period = periods[(s + loop) % 4];
        ref_after_commit();
        mode_note(s, period, "");
        ref_wr(ADDR_PWM_MODE, mode_code(s));
        ref_wr(ADDR_PERIOD, period);
        repeat (3) ref_after_commit();
        if (armed) expected += longint'(3 * count);
      end
      loop++;
    end
    ref_cycles(ref_period_cycles(PERIOD_MAX));
    if (armed) begin
      ref_disarm(expected);
      armed = 0;
    end
    mode_watch = 0;
    ref_cycles(2);
    mode_report($sformatf("timing set %0d", t));
  end
  gate_report("mode sweep");
  if (mode_bins_checked < longint'(timings.size() * 3 * 12 * 2 * count))
    tb_error($sformatf("only %0d periods counted", mode_bins_checked));
endtask

// MODE CHANGES WITH PHASE COUNT CHANGES
// The same walk, with a drop and add-back in the commit of the mode change or next to it:
// dropped with the mode change, added back at the mode change, or dropped one commit after
// it. A drop at 54400 together with a change to 6800 adds the phase back before the end of
// its last pulse.
task automatic mode_test_phases();
  mode_timing_t timings[$];
  int duties[3] = '{'h0A00, 'h8000, 'hFFFF};
  int periods[4] = '{13600, 54400, 6800, 20400};
  int count = int'(NUM_PHASES);
  int drops[3];
  int loop = 0;
  longint expected = 0;
  bit armed = 0;
  drops[0] = count - 1;
  drops[1] = 1;
  drops[2] = (count + 1) / 2;
  mode_timings(timings);
  ref_start_open_loop(13600, count, duties[0]);
  if (ref_failed) return;
  foreach (timings[t]) begin
    tb_info($sformatf("mode: DT_RISE %0d, DT_FALL %0d, TOFF_MIN %0d, TON_MIN %0d",
                      timings[t].dt_rise, timings[t].dt_fall, timings[t].toff_min,
                      timings[t].ton_min));
    gate_timing(timings[t].dt_rise, timings[t].dt_fall, timings[t].toff_min, timings[t].ton_min);
    repeat (2) ref_after_commit();
    mode_watch = 1;
    if (timings[t].armed) begin
      ref_arm();
      armed = 1;
    end
    foreach (duties[d]) begin
      ref_wr(ADDR_DUTY_OL, duties[d]);
      repeat (2) ref_after_commit();
      for (int s = 1; s < 13; s++) begin
        int period = periods[(s + loop) % 4];
        int drop = drops[(s + loop) % 3];
        ref_after_commit();
        mode_note(s, period, $sformatf(", PHASE_CNT %0d %s", drop,
                                       (s + t) % 3 == 0 ? "with it" :
                                       (s + t) % 3 == 1 ? "one commit before" : "one commit after"));
        case ((s + t) % 3)
          0: begin
            ref_wr(ADDR_PWM_MODE, mode_code(s));
            ref_wr(ADDR_PERIOD, period);
            ref_wr(ADDR_PHASE_CNT, drop);
            ref_after_commit();
            ref_wr(ADDR_PHASE_CNT, count);
          end
          1: begin
            ref_wr(ADDR_PHASE_CNT, drop);
            ref_after_commit();
            ref_wr(ADDR_PWM_MODE, mode_code(s));
            ref_wr(ADDR_PERIOD, period);
            ref_wr(ADDR_PHASE_CNT, count);
          end
          default: begin
            ref_wr(ADDR_PWM_MODE, mode_code(s));
            ref_wr(ADDR_PERIOD, period);
            ref_after_commit();
            ref_wr(ADDR_PHASE_CNT, drop);
            ref_after_commit();
            ref_wr(ADDR_PHASE_CNT, count);
          end
        endcase
        repeat (3) ref_after_commit();
        if (armed) expected += longint'(3 * count);
      end
      loop++;
    end
    ref_cycles(ref_period_cycles(PERIOD_MAX));
    if (armed) begin
      ref_disarm(expected);
      armed = 0;
    end
    mode_watch = 0;
    ref_cycles(2);
    mode_report($sformatf("timing set %0d", t));
  end
  gate_report("mode and phase count changes");
  if (mode_bins_checked < longint'(timings.size() * 3 * 12 * 2 * count))
    tb_error($sformatf("only %0d periods counted", mode_bins_checked));
endtask

task automatic run_mode_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "gate_mode_sweep": mode_test_sweep();
    "gate_mode_phases": mode_test_phases();
    default: found = 0;
  endcase
endtask
