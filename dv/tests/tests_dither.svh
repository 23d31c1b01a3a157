// DUAL-EDGE DITHER ACROSS SKIPPED PULSES
// Long pulses fill the turn-on sum, a short duty then skips a pulse or a few in diode
// emulation, and a long duty follows at a different point of the period each round. The
// reference model checks every edge, and the phase assertions check the turn-on step.
task automatic dither_test_skip();
  localparam int PERIOD = 54325;
  localparam int ROUNDS = 24;
  int period_cycles;
  int skipped;
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 47.37 : 58.61;
  void'($urandom(32'h5EED_0D17));
  period_cycles = ref_period_cycles(PERIOD);
  ref_wr(ADDR_PWM_MODE, (1 << MODE_DUAL_EDGE) | (1 << MODE_DITHER) | (1 << MODE_DIODE_EMU));
  ref_wr(ADDR_DT_RISE, 352);
  ref_wr(ADDR_DT_FALL, 127);
  ref_wr(ADDR_TON_MIN, 714);
  ref_wr(ADDR_TOFF_MIN, 662);
  ref_start_open_loop(PERIOD, 4, 'hFA9A);
  ref_after_commit();
  ref_after_commit();
  tvr_ref_pkg::model.decisions.delete();
  tvr_ref_pkg::model.log_decisions = 1;
  ref_arm();
  for (int i = 0; i < ROUNDS; i++) begin
    ref_cycles(2 * period_cycles + int'($urandom_range(0, period_cycles)));
    ref_wr(ADDR_DUTY_OL, 'h00BE);
    skipped = 1 + i % 3;
    ref_cycles((skipped - 1) * period_cycles + int'($urandom_range(0, period_cycles)));
    ref_wr(ADDR_DUTY_OL, 'hFA9A);
  end
  ref_cycles(2 * period_cycles);
  ref_disarm(longint'(ROUNDS * 4 * 4));
  tvr_ref_pkg::model.log_decisions = 0;

  // the rounds must have skipped pulses in diode emulation
  skipped = 0;
  foreach (tvr_ref_pkg::model.decisions[i])
    if (tvr_ref_pkg::model.decisions[i].skipped && tvr_ref_pkg::model.decisions[i].diode_emu)
      skipped++;
  $display("dither: %0d pulses skipped in %0d decisions", skipped,
           tvr_ref_pkg::model.decisions.size());
  if (skipped < ROUNDS) ref_fail($sformatf("only %0d pulses skipped", skipped));
endtask

// PIN MONITOR
// Rebuilds every pin transition from the enables and the tap codes held across them, and
// checks the dead time before each turn-on. In open loop the committed time of each edge
// follows from the tracked schedule and DUTY_OL, trims being zero with the balancer off.
bit dither_mon_on;
bit dither_round_check;  // every edge within tap rounding of its committed time
ph_mask_t dither_hs_q;
ph_mask_t dither_ls_q;
logic [NUM_PHASES-1:0][TAP_W-1:0] dither_hs_tap_q;
logic [NUM_PHASES-1:0][TAP_W-1:0] dither_ls_tap_q;
int dither_duty;
longint dither_duty_from;  // first edge at which a pulse may start with dither_duty

real dither_off_pin[NUM_PHASES][2];  // newest turn-off at the pin, [phase][hs]
bit dither_off_seen[NUM_PHASES][2];
real dither_on_pin[NUM_PHASES];  // newest high-side turn-on at the pin
longint dither_hs_off[NUM_PHASES];  // committed high-side turn-off of the newest pulse, or -1
int dither_extra[NUM_PHASES];  // taps that turn-off took above its rounded-down code, or -1

longint dither_dead_checks;
real dither_dead_margin;  // shortest dead time at the pins less the programmed one, cycles
longint dither_carry;  // low-side turn-ons rounded up to 63 after a turn-off with an extra tap
real dither_carry_margin;
longint dither_code64[2];  // turn-ons issued as code 0 one edge later, [hs]
longint dither_edge_checks;
real dither_width_low;  // high-side on-time at the pins less the committed one, cycles
real dither_width_high;

bit dither_pair_check;  // turn-offs at their rounded codes, low-side turn-ons one tap up after a step
bit dither_wrap[NUM_PHASES];  // newest turn-off carried from code 63 to 64
bit dither_ls_due[NUM_PHASES];  // newest checked turn-off still waits for its low-side turn-on
int dither_wrap_show;  // carried pairs still to print
longint dither_pair_checks;
longint dither_pair_misses;  // low-side turn-ons off their rounded time
longint dither_wrap_pairs;
longint dither_wrap_misses;
longint dither_wrap_loose;  // of them with the turn-on rounded up to 64 before the step
real dither_wrap_margin;  // shortest dead time at the pins over DT_FALL after a carry, cycles
real dither_wrap_worst;  // largest distance from the rounded time with the step, taps
longint dither_step64;  // low-side turn-ons stepped onto code 64 or above
longint dither_step64_code[2];  // of them at the next edge with code 0 and 1
real dither_step64_worst;  // largest distance from the committed time, taps

function automatic void dither_mon_start();
  for (int k = 0; k < NUM_PHASES; k++) begin
    dither_off_seen[k][0] = 0;
    dither_off_seen[k][1] = 0;
    dither_on_pin[k] = -1.0;
    dither_hs_off[k] = -1;
    dither_extra[k] = -1;
    dither_wrap[k] = 0;
    dither_ls_due[k] = 0;
  end
  dither_mon_on = 1;
endfunction

function automatic void dither_mon_clear();
  dither_dead_checks = 0;
  dither_dead_margin = 1.0e9;
  dither_carry = 0;
  dither_carry_margin = 1.0e9;
  dither_code64[0] = 0;
  dither_code64[1] = 0;
  dither_edge_checks = 0;
  dither_width_low = 1.0e9;
  dither_width_high = -1.0e9;
  dither_pair_checks = 0;
  dither_pair_misses = 0;
  dither_wrap_pairs = 0;
  dither_wrap_misses = 0;
  dither_wrap_loose = 0;
  dither_wrap_margin = 1.0e9;
  dither_wrap_worst = 0.0;
  dither_step64 = 0;
  dither_step64_code[0] = 0;
  dither_step64_code[1] = 0;
  dither_step64_worst = 0.0;
endfunction

function automatic void dither_set_duty_seen(input int duty);
  dither_duty = duty;
  dither_duty_from = longint'(cycle) + 16;
endfunction

function automatic longint dither_scale(input int k);
  return longint'($floor(64.0 * dl_tpc[k]));
endfunction

// Pulse of phase k that owns a change at edge c: every edge of a pulse lies at or after its
// start, less one tap, and before the next start.
function automatic int dither_pulse(input int k, input longint c);
  int m;
  m = sys_period_at(c + 1);
  while (m > 0 && sys_start(m, k) > (c + 1) * 512) m--;
  return m;
endfunction

function automatic longint dither_ton(input int m);
  longint period;
  longint ton;
  period = sys_periods[m].period;
  ton = (longint'(dither_duty) * period) >>> 12;
  if (ton < 16 * sys_periods[m].ton_min) ton = 16 * sys_periods[m].ton_min;
  if (ton > 16 * (period - sys_periods[m].toff_min)) ton = 16 * (period - sys_periods[m].toff_min);
  return ton;
endfunction

function automatic void dither_take(input int k, input bit hs, input bit level, input longint c,
                                    input int tap);
  real t;
  real one_tap;
  int m;
  longint start;
  longint ideal;
  bit known;
  longint scale;
  t = real'(c) + real'(tap) / dl_tpc[k];
  one_tap = 1.0 / dl_tpc[k];
  scale = dither_scale(k);
  m = dither_pulse(k, c);
  start = sys_start(m, k);
  known = 0;
  ideal = 0;
  if (!hs && !level) begin
    ideal = start;
    known = 1;
  end else if (hs && level) begin
    ideal = start + 16 * sys_periods[m].dt_rise;
    known = 1;
  end else if (hs) begin
    ideal = start + 16 * sys_periods[m].dt_rise + dither_ton(m);
    known = start >= dither_duty_from * 512;
  end else if (dither_hs_off[k] >= 0) begin
    ideal = dither_hs_off[k] + 16 * sys_periods[m].dt_fall;
    known = 1;
  end

  // dead time against the other switch's newest turn-off
  if (level && dither_off_seen[k][!hs]) begin
    real dead;
    real margin;
    dead   = real'(hs ? sys_periods[m].dt_rise : sys_periods[m].dt_fall) / 32.0;
    margin = t - dither_off_pin[k][!hs] - dead;
    dither_dead_checks++;
    if (margin < dither_dead_margin) dither_dead_margin = margin;
    if (margin < -1.0e-9)
      tb_error($sformatf(
               "dead time: phase %0d %s on at %.4f, %.4f cycles after the %s turned off, %s %0d is %.5f",
               k,
               hs ? "HS" : "LS",
               t,
               t - dither_off_pin[k][!hs],
               hs ? "LS" : "HS",
               hs ? "DT_RISE" : "DT_FALL",
               hs ? sys_periods[m].dt_rise : sys_periods[m].dt_fall,
               dead
               ));
  end

  // A turn-on rounded up to 64 goes out as code 0 at the next edge.
  if (level && known && tap == 0 && c == (ideal >>> 9) + 1 && (ideal & 511) != 0)
    dither_code64[hs]++;

  // the extra tap of a dithered turn-off, and the rounded-up code of the turn-on after it
  if (hs && !level) begin
    int down;
    down = int'(((ideal & 511) * scale) >>> 15);
    dither_hs_off[k] = known ? ideal : -1;
    dither_extra[k] = -1;
    dither_wrap[k] = 0;
    if (known && c == (ideal >>> 9)) dither_extra[k] = tap - down;

    // Code 63 with the extra tap is 64, which goes out as code 0 at the next edge.
    if (known && c == (ideal >>> 9) + 1 && tap == 0 && down == 63) begin
      dither_extra[k] = 1;
      dither_wrap[k]  = 1;
    end

    if (dither_pair_check && known) begin
      if (dither_extra[k] != 0 && dither_extra[k] != 1)
        tb_error($sformatf(
                 "phase %0d HS off at edge %0d code %0d, committed %0d + %0d/512 rounds down to %0d",
                 k,
                 c,
                 tap,
                 ideal >>> 9,
                 ideal & 511,
                 down
                 ));
      dither_ls_due[k] = 1;
    end
  end
  if (dither_pair_check && hs && level && dither_ls_due[k]) begin
    tb_error($sformatf(
             "phase %0d HS on at edge %0d with no LS turn-on after the HS turn-off committed at %0d + %0d/512",
             k,
             c,
             dither_hs_off[k] >>> 9,
             dither_hs_off[k] & 511
             ));
    dither_ls_due[k] = 0;
  end

  // low-side turn-on at its rounded-up code, one tap more after a turn-off that took the step
  if (dither_pair_check && !hs && level && known && dither_ls_due[k] && dither_extra[k] >= 0) begin
    int up;
    int code;
    longint at;
    real distance;
    string cause;
    up = int'(((ideal & 511) * scale + 32767) >>> 15);
    code = up + dither_extra[k];
    at = ideal >>> 9;
    dither_ls_due[k] = 0;
    dither_pair_checks++;
    if (code >= 64 && dither_extra[k] == 1) begin
      // Issued as code 0 at the next edge, a step onto 64 can fall short of the dead time of the
      // rounded codes, so only that dead time and the bound of two taps are checked here.
      distance = (t - real'(ideal) / 512.0) * dl_tpc[k];
      dither_step64++;
      if (c == at + 1 && tap <= 1) dither_step64_code[tap]++;
      if (distance > dither_step64_worst) dither_step64_worst = distance;
      if (dither_wrap[k]) dither_wrap_loose++;
      if (distance < -1.0e-6 || distance > 2.0 + 1.0e-6)
        tb_error($sformatf(
                 "phase %0d LS on at edge %0d code %0d, %.3f taps after its committed %0d + %0d/512 (rounded up to %0d, one tap more after the HS turn-off at %0d + %0d/512)",
                 k,
                 c,
                 tap,
                 distance,
                 ideal >>> 9,
                 ideal & 511,
                 up,
                 dither_hs_off[k] >>> 9,
                 dither_hs_off[k] & 511
                 ));
    end else begin
      if (code == 64) begin
        at++;
        code = 0;
      end
      distance = (t - real'(at) - real'(code) / dl_tpc[k]) * dl_tpc[k];
      cause = dither_wrap[k] ? ", carried to code 64" : "";
      if (c != at || tap != code) begin
        dither_pair_misses++;
        if (dither_wrap[k]) dither_wrap_misses++;
        tb_error($sformatf(
                 "phase %0d LS on at edge %0d code %0d, expected edge %0d code %0d: committed %0d + %0d/512, DT_FALL %0d after the HS turn-off at %0d + %0d/512 with %0d extra tap%s",
                 k,
                 c,
                 tap,
                 at,
                 code,
                 ideal >>> 9,
                 ideal & 511,
                 sys_periods[m].dt_fall,
                 dither_hs_off[k] >>> 9,
                 dither_hs_off[k] & 511,
                 dither_extra[k],
                 cause
                 ));
      end
      if (distance < 0.0) distance = -distance;
      if (dither_wrap[k] && distance > dither_wrap_worst) dither_wrap_worst = distance;
    end
    if (dither_wrap[k]) begin
      real margin;
      margin = t - dither_off_pin[k][1] - real'(sys_periods[m].dt_fall) / 32.0;
      dither_wrap_pairs++;
      if (margin < dither_wrap_margin) dither_wrap_margin = margin;
      if (dither_wrap_show > 0) begin
        dither_wrap_show--;
        tb_info($sformatf(
                "dither carry: phase %0d HS off committed at %0d + %0d/512 out at edge %0d code 0, LS on at edge %0d code %0d, %.4f cycles after it",
                k,
                dither_hs_off[k] >>> 9,
                dither_hs_off[k] & 511,
                (dither_hs_off[k] >>> 9) + 1,
                c,
                tap,
                t - dither_off_pin[k][1]
                ));
      end
    end
  end
  if (!hs && level && known && dither_extra[k] == 1 &&
      (((ideal & 511) * scale + 32767) >>> 15) == 63) begin
    dither_carry++;
    if (t - dither_off_pin[k][1] < dither_carry_margin + real'(sys_periods[m].dt_fall) / 32.0)
      dither_carry_margin = t - dither_off_pin[k][1] - real'(sys_periods[m].dt_fall) / 32.0;
  end

  // tap rounding, for edges without dither
  if (dither_round_check && known) begin
    real lo;
    real hi;
    lo = real'(ideal) / 512.0 - (level ? 0.0 : one_tap);
    hi = real'(ideal) / 512.0 + (level ? one_tap : 0.0);
    dither_edge_checks++;
    if (t < lo - 1.0e-9 || t > hi + 1.0e-9)
      tb_error($sformatf(
               "phase %0d %s %s at %.4f, committed %.4f, more than tap rounding apart",
               k,
               hs ? "HS" : "LS",
               level ? "on" : "off",
               t,
               real'(ideal) / 512.0
               ));
    if (hs && !level && dither_on_pin[k] >= 0.0) begin
      real excess;
      excess = t - dither_on_pin[k] - real'(dither_ton(m)) / 512.0;
      if (excess < dither_width_low) dither_width_low = excess;
      if (excess > dither_width_high) dither_width_high = excess;
      if (excess < -2.0 * one_tap - 1.0e-9 || excess > 1.0e-9)
        tb_error($sformatf(
                 "phase %0d HS on for %.4f cycles up to %.4f, committed %.4f",
                 k,
                 t - dither_on_pin[k],
                 t,
                 real'(dither_ton(
                     m
                 )) / 512.0
                 ));
    end
  end

  if (!level) begin
    dither_off_pin[k][hs]  = t;
    dither_off_seen[k][hs] = 1;
  end else if (hs) begin
    dither_on_pin[k] = known ? t : -1.0;
  end
endfunction

// The change seen at edge n was made at edge n - 1 with the code held across it.
always @(posedge clk) begin
  if (dither_mon_on && started && cycle > 0) begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (hs_en[k] !== dither_hs_q[k])
        dither_take(k, 1, hs_en[k], longint'(cycle) - 1, int'(dither_hs_tap_q[k]));
      if (ls_en[k] !== dither_ls_q[k])
        dither_take(k, 0, ls_en[k], longint'(cycle) - 1, int'(dither_ls_tap_q[k]));
    end
  end
  dither_hs_q <= hs_en;
  dither_ls_q <= ls_en;
  dither_hs_tap_q <= hs_tap;
  dither_ls_tap_q <= ls_tap;
end

task automatic dither_duty_write(input int duty);
  ref_wr(ADDR_DUTY_OL, duty);
  dither_set_duty_seen(duty);
endtask

// DEAD TIME UNDER DITHER, CODE 64 ON THE LOW SIDE
// Trailing edge with dither on lines of 62.5 to 63 taps per clock, DUTY_OL from 0x0800 to
// 0x3000 and DT_FALL from 60 to 200. A whole-clock period keeps every edge at one fine
// position, so duties are picked where a low-side turn-on rounds up to 63 after a turn-off
// that carries a large remainder, besides a plain grid.
localparam int DITHER_DT_PERIOD = 13600;
localparam int DITHER_DT_ROUNDS = 8;
localparam int DITHER_DT_DWELL = 6;  // periods per duty
localparam int DITHER_DT_LOW = 'h0800;
localparam int DITHER_DT_HIGH = 'h3000;

// First duty from `from` on, wrapping in LOW..HIGH, at which phase k turns its low side on at
// a rounded-up code of 63 after a turn-off whose remainder is at least a quarter tap, or -1.
function automatic int dither_dt_duty(input int k, input int from, input int fall);
  longint scale;
  longint base;
  scale = dither_scale(k);
  base  = tvr_ref_pkg::offset(k, DITHER_DT_PERIOD, int'(NUM_PHASES)) + 16 * longint'(DT_RISE_RESET);
  for (int i = 0; i <= DITHER_DT_HIGH - DITHER_DT_LOW; i++) begin
    int duty;
    longint ton;
    longint off;
    longint on;
    duty = DITHER_DT_LOW + (from - DITHER_DT_LOW + i) % (DITHER_DT_HIGH - DITHER_DT_LOW + 1);
    ton  = (longint'(duty) * DITHER_DT_PERIOD) >>> 12;
    if (ton < 16 * longint'(TON_MIN_RESET)) continue;
    off = (base + ton) & 511;
    on  = (off + 16 * longint'(fall)) & 511;
    if (((on * scale + 32767) >>> 15) == 63 && ((off * scale) & 32767) >= 8192) return duty;
  end
  return -1;
endfunction

task automatic dither_test_dead_time_64();
  int duties[$];
  int falls;
  for (int r = 0; r < DITHER_DT_ROUNDS; r++) begin
    int low;
    int high;
    if (r > 0) apply_reset(10);
    low  = 4095;
    high = 0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      int line;
      line = 4000 + (r + 8 * k) % 31;
      dl_tpc[k] = real'(line) / 64.0;
      if (line < low) low = line;
      if (line > high) high = line;
    end
    ref_wr(ADDR_PWM_MODE, 1 << MODE_DITHER);
    ref_start_open_loop(DITHER_DT_PERIOD, NUM_PHASES, DITHER_DT_LOW);
    dither_set_duty_seen(DITHER_DT_LOW);
    if (r == 0) dither_mon_clear();
    dither_mon_start();
    falls = 0;
    for (int fall = 60 + r; fall <= 200; fall += DITHER_DT_ROUNDS) begin
      int duty;
      ref_wr(ADDR_DT_FALL, fall);
      ref_after_commit();
      ref_after_commit();

      // two targeted duties on different phases, and one from a grid
      duties.delete();
      for (int i = 0; i < 2; i++) begin
        duty = dither_dt_duty(
            (falls + r + i * int'(NUM_PHASES) / 2) % int'(NUM_PHASES),
            DITHER_DT_LOW + ((falls * 7 + r * 3 + i * 5) * 331) % 10240,
            fall
        );
        if (duty >= 0) duties.push_back(duty);
      end
      duties.push_back(DITHER_DT_LOW + ((falls * 8 + r) * 613) % (DITHER_DT_HIGH - DITHER_DT_LOW));
      foreach (duties[i]) begin
        dither_duty_write(duties[i]);
        ref_cycles(DITHER_DT_DWELL * ref_period_cycles(DITHER_DT_PERIOD));
      end
      falls++;
    end
    dither_mon_on = 0;
    tb_info($sformatf(
            "dither dead time: round %0d, lines %0d..%0d, %0d DT_FALL values, %0d carries so far",
            r,
            low,
            high,
            falls,
            dither_carry
            ));
  end
  $display("dither dead time: %0d dead times checked, shortest %.5f cycles over the programmed one",
           dither_dead_checks, dither_dead_margin);
  $display(
      "dither dead time: %0d low-side turn-ons at code 63 after a turn-off with an extra tap, shortest %.5f cycles over DT_FALL",
      dither_carry, dither_carry_margin);
  if (dither_carry == 0)
    tb_error("dither dead time: no low-side turn-on took the extra tap onto 63");
endtask

// INTERVAL CHECKS WITH CODE 64
// Open loop without dither on lines of 4040 to 4095 (63.1 to 64 taps per clock). A whole-clock
// period keeps every edge at its fine position, and a phase whose start has 9 to 15 sixteenths
// of a fine step gets a turn-on at 505 to 511 of 512 through DT_RISE (on-time at TON_MIN) or
// DT_FALL (on-time at P - TOFF_MIN). Such a turn-on rounds up to code 64 once the line is fast
// enough and goes out as code 0 one edge later, which shortens no interval.
localparam int DITHER_64_TOFF_MIN = 1000;
localparam int DITHER_64_DWELL = 8;  // periods per setting

int dither_64_active[16];  // by sixteenths of the start: active phases, period in clocks, phase
int dither_64_clocks[16];
int dither_64_phase [16];

// Every sixteenth of a fine step that some start can take, for periods of 213 to 244 clocks.
function automatic void dither_64_configs();
  foreach (dither_64_active[i]) dither_64_active[i] = 0;
  for (int n = int'(NUM_PHASES); n >= 2; n--)
  for (int clocks = 213; clocks <= 244; clocks++)
  for (int k = 1; k < n; k++) begin
    int sub;
    sub = int'(tvr_ref_pkg::offset(k, 32 * clocks, n) & 15);
    if (dither_64_active[sub] == 0) begin
      dither_64_active[sub] = n;
      dither_64_clocks[sub] = clocks;
      dither_64_phase[sub]  = k;
    end
  end
endfunction

task automatic dither_test_code64();
  int lines = 0;
  int expected = 0;
  dither_64_configs();
  dither_mon_clear();
  for (int line = 4040; line <= 4095; line++) begin
    int least;
    int sub;
    int n;
    int period;
    int k;
    int rise;
    int fall;
    longint start;
    longint hs_before;
    longint ls_before;
    bit reach;

    // the start whose turn-on just passes 63 taps on this line, or the latest one
    least = (63 * 32768) / line + 1 - 496;
    sub   = -1;
    for (int i = 15; i >= 9; i--) if (dither_64_active[i] != 0 && (i >= least || sub < 0)) sub = i;
    if (sub < 0) begin
      tb_error("code 64: no phase start with 9 to 15 sixteenths of a fine step");
      return;
    end
    n = dither_64_active[sub];
    period = 32 * dither_64_clocks[sub];
    k = dither_64_phase[sub];
    reach = (496 + sub) * line > 63 * 32768;
    start = tvr_ref_pkg::offset(k, period, n);
    rise = 96 + int'((31 - (start >>> 4)) & 31);
    fall = 96 + int'((31 - (start >>> 4) - rise + DITHER_64_TOFF_MIN) & 31);

    // turn-on at TON_MIN
    if (line > 4040) apply_reset(10);
    for (int j = 0; j < NUM_PHASES; j++) dl_tpc[j] = real'(line) / 64.0;
    ref_wr(ADDR_CAL_INTERVAL, 32);
    ref_wr(ADDR_TOFF_MIN, DITHER_64_TOFF_MIN);
    ref_wr(ADDR_DT_RISE, rise);
    ref_start_open_loop(period, n, 0);
    dither_set_duty_seen(0);
    dither_round_check = 1;
    dither_mon_start();
    hs_before = dither_code64[1];
    ls_before = dither_code64[0];
    ref_arm();
    ref_cycles(DITHER_64_DWELL * ref_period_cycles(period));

    // low-side turn-on with the on-time at P - TOFF_MIN
    ref_wr(ADDR_DT_FALL, fall);
    dither_duty_write('hFFFF);
    ref_after_commit();
    ref_after_commit();
    ref_cycles(DITHER_64_DWELL * ref_period_cycles(period));
    ref_disarm(longint'(DITHER_64_DWELL * 2 * n));
    dither_mon_on = 0;
    dither_round_check = 0;

    lines++;
    if (reach) expected++;
    tb_info($sformatf(
            "code 64: line %0d, %0d phases at %0d fs, phase %0d at %0d/512 with DT_RISE %0d and DT_FALL %0d, %0d HS and %0d LS turn-ons at code 64",
            line,
            n,
            period,
            k,
            496 + sub,
            rise,
            fall,
            dither_code64[1] - hs_before,
            dither_code64[0] - ls_before
            ));
    if (reach && (dither_code64[1] == hs_before || dither_code64[0] == ls_before))
      tb_error($sformatf(
               "code 64: line %0d at %0d/512 gave %0d HS and %0d LS turn-ons at code 64",
               line,
               496 + sub,
               dither_code64[1] - hs_before,
               dither_code64[0] - ls_before
               ));
  end
  $display(
      "code 64: %0d lines, %0d of them past 63 taps at the chosen start, %0d HS and %0d LS turn-ons at code 64",
      lines, expected, dither_code64[1], dither_code64[0]);
  $display(
      "code 64: %0d edges within tap rounding, HS on-time %.4f to %.4f cycles from the committed one, %0d dead times",
      dither_edge_checks, dither_width_low, dither_width_high, dither_dead_checks);
endtask

// DEAD TIME AFTER A TURN-OFF CARRIED TO CODE 64
// Trailing edge with dither on lines above 63.1 taps per clock. A high-side turn-off 505 to 511 steps
// into a clock rounds down to code 63 there, and when the dither sum carries, the extra tap
// makes it code 64, which goes out as code 0 at the next edge. Its low-side turn-on must still
// take its own rounded-up code plus one tap at its own edge.
localparam int DITHER_CARRY_RISE = 73;
localparam int DITHER_CARRY_FALL = 119;
localparam int DITHER_CARRY_TON_MIN = 382;
localparam int DITHER_CARRY_TOFF_MIN = 406;
localparam int DITHER_CARRY_PERIOD = 9466;
localparam int DITHER_CARRY_DUTY = 57703;
localparam int DITHER_CARRY_LINE = 4086;
localparam int DITHER_CARRY_FIRST = 160;  // periods of the first part
localparam int DITHER_CARRY_ROUNDS = 8;
localparam int DITHER_CARRY_DWELL = 12;  // periods per duty
localparam int DITHER_CARRY_LOW = 'h1000;
localparam int DITHER_CARRY_HIGH = 'hF000;
localparam int DITHER_CARRY_MIN_PAIRS = 20;

// Fine position of the high-side turn-off of phase k within its clock, 1/16 fs.
function automatic int dither_carry_position(input longint t0, input int k, input int period,
                                             input int phases, input int rise, input int duty);
  longint ton;
  ton = (longint'(duty) * period) >>> 12;
  if (ton < 16 * DITHER_CARRY_TON_MIN) ton = 16 * DITHER_CARRY_TON_MIN;
  if (ton > 16 * (period - DITHER_CARRY_TOFF_MIN)) ton = 16 * (period - DITHER_CARRY_TOFF_MIN);
  return int'((16 * t0 + tvr_ref_pkg::offset(k, period, phases) + 16 * rise + ton) & 511);
endfunction

// First duty from `from` on, inside the on-time clamps, that puts phase k's turn-off at x.
function automatic int dither_carry_duty(input longint t0, input int k, input int period,
                                         input int phases, input int rise, input int from,
                                         input int x);
  for (int duty = from; duty <= 'hFFFF; duty++) begin
    longint ton;
    ton = (longint'(duty) * period) >>> 12;
    if (ton <= 16 * DITHER_CARRY_TON_MIN || ton >= 16 * (period - DITHER_CARRY_TOFF_MIN)) continue;
    if (dither_carry_position(t0, k, period, phases, rise, duty) == x) return duty;
  end
  return -1;
endfunction

// Active phase whose turn-offs at PERIOD 9466 include 509/512, or -1.
function automatic int dither_carry_focus(input int phases, input int duty);
  for (int k = 0; k < phases; k++) begin
    int x;
    x = dither_carry_position(0, k, DITHER_CARRY_PERIOD, phases, DITHER_CARRY_RISE, duty);
    if (((x - 509) & 31) == 0) return k;
  end
  return -1;
endfunction

task automatic dither_test_carry_dead_time();
  localparam int PERIODS[3] = '{9600, 7680, 8448};
  localparam int RISES[DITHER_CARRY_ROUNDS] = '{73, 136, 90, 73, 111, 150, 100, 120};
  localparam int FALLS[DITHER_CARRY_ROUNDS] = '{119, 61, 150, 96, 200, 87, 140, 75};
  localparam int TARGETS[7] = '{511, 509, 507, 505, 506, 508, 510};
  localparam int LOW_TARGETS[3] = '{497, 500, 503};
  int phases;
  int focus;
  int duty;
  int offs[$];
  longint first_pairs;

  // FIRST PART
  // PERIOD 9466 steps a turn-off by 416 of 512 a period, so with T0 even every phase visits
  // all 16 positions of its class modulo 32. The duty is the first from DUTY_OL on that puts
  // some active phase in the class of 509, where line 4086 rounds down to 63.
  phases = NUM_PHASES >= 8 ? 8 : int'(NUM_PHASES);
  focus  = -1;
  for (duty = DITHER_CARRY_DUTY; focus < 0 && duty < 'hFFFF; duty++)
    focus = dither_carry_focus(phases, duty);
  duty--;
  for (int k = 0; k < NUM_PHASES; k++) dl_tpc[k] = real'(DITHER_CARRY_LINE) / 64.0;
  ref_wr(ADDR_PWM_MODE, 1 << MODE_DITHER);
  ref_wr(ADDR_DT_RISE, DITHER_CARRY_RISE);
  ref_wr(ADDR_DT_FALL, DITHER_CARRY_FALL);
  ref_wr(ADDR_TON_MIN, DITHER_CARRY_TON_MIN);
  ref_wr(ADDR_TOFF_MIN, DITHER_CARRY_TOFF_MIN);
  ref_wr(ADDR_CAL_INTERVAL, 32);
  ref_start_open_loop(DITHER_CARRY_PERIOD, phases, duty);
  ref_after_commit();
  ref_after_commit();
  dither_mon_clear();
  dither_set_duty_seen(duty);
  dither_mon_start();
  dither_pair_check = 1;
  dither_wrap_show  = 3;
  ref_arm();
  ref_cycles(DITHER_CARRY_FIRST * ref_period_cycles(DITHER_CARRY_PERIOD));
  ref_disarm(longint'(DITHER_CARRY_FIRST * 3 * phases));
  dither_mon_on = 0;
  first_pairs   = dither_wrap_pairs;
  tb_info($sformatf(
          "dither carry: %0d phases at PERIOD %0d and DUTY_OL %0d, phase %0d reaches 509/512, %0d carried pairs",
          phases,
          DITHER_CARRY_PERIOD,
          duty,
          focus,
          first_pairs
          ));
  if (first_pairs == 0) tb_error("dither carry: no turn-off carried to code 64 in the first part");

  // DUTY SWEEP
  // Periods of a multiple of 32 * NUM_PHASES fine steps put every phase at one fine position,
  // so each duty sends the turn-offs of all phases to one target.
  for (int r = 0; r < DITHER_CARRY_ROUNDS; r++) begin
    int period;
    longint t0;
    longint pairs_before;
    period = PERIODS[r%3];
    pairs_before = dither_wrap_pairs;
    for (int k = 0; k < NUM_PHASES; k++) dl_tpc[k] = real'(4095 - (r * 7 + k * 19) % 56) / 64.0;
    ref_wait_scales(40000);

    // The writes follow a commit, so the offset table is ready long before the next one.
    ref_after_commit();
    ref_wr(ADDR_PERIOD, period);
    ref_wr(ADDR_PHASE_CNT, NUM_PHASES);
    ref_wr(ADDR_DT_RISE, RISES[r]);
    ref_wr(ADDR_DT_FALL, FALLS[r]);
    ref_after_commit();
    ref_after_commit();
    t0 = sys_periods[$].t0;
    if (sys_periods[$].period != period || sys_periods[$].count != int'(NUM_PHASES))
      tb_error($sformatf("dither carry: PERIOD %0d not in force in round %0d", period, r));

    dither_set_duty_seen(duty);
    dither_mon_start();
    ref_arm();
    offs.delete();
    foreach (TARGETS[j]) offs.push_back(TARGETS[j]);
    foreach (LOW_TARGETS[j]) offs.push_back(int'((LOW_TARGETS[j] - 16 * FALLS[r]) & 511));
    foreach (offs[j]) begin
      duty = dither_carry_duty(
          t0,
          0,
          period,
          NUM_PHASES,
          RISES[r],
          DITHER_CARRY_LOW + j * (DITHER_CARRY_HIGH - DITHER_CARRY_LOW) / offs.size(),
          offs[j]
      );
      if (duty < 0) begin
        tb_error($sformatf("dither carry: no duty puts the turn-off at %0d/512", offs[j]));
        continue;
      end
      dither_duty_write(duty);
      ref_cycles(DITHER_CARRY_DWELL * ref_period_cycles(period));
    end
    ref_disarm(longint'(DITHER_CARRY_DWELL * offs.size() * 3 * NUM_PHASES));
    dither_mon_on = 0;
    tb_info($sformatf(
            "dither carry: round %0d, PERIOD %0d, DT_RISE %0d, DT_FALL %0d, %0d carried pairs",
            r,
            period,
            RISES[r],
            FALLS[r],
            dither_wrap_pairs - pairs_before
            ));
  end
  dither_pair_check = 0;

  $display(
      "dither carry: %0d pairs after a turn-off carried to code 64 (%0d with the turn-on rounded up to 64, %0d off their rounded time), shortest dead time %.4f cycles over DT_FALL, worst %.3f taps from the rounded time",
      dither_wrap_pairs, dither_wrap_loose, dither_wrap_misses, dither_wrap_margin,
      dither_wrap_worst);
  $display(
      "dither carry: %0d low-side turn-ons checked, %0d off their rounded time, %0d stepped onto code 64 or above (%0d at the next edge with code 0, %0d with code 1, up to %.3f taps late), %0d dead times, shortest %.4f cycles over the programmed one",
      dither_pair_checks, dither_pair_misses, dither_step64, dither_step64_code[0],
      dither_step64_code[1], dither_step64_worst, dither_dead_checks, dither_dead_margin);
  if (dither_wrap_pairs < DITHER_CARRY_MIN_PAIRS)
    tb_error($sformatf(
             "dither carry: only %0d pairs after a carried turn-off, expected at least %0d",
             dither_wrap_pairs,
             DITHER_CARRY_MIN_PAIRS
             ));
endtask

// DISPATCH
task automatic run_dither_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "sys_dither_skip": dither_test_skip();
    "dither_dead_time_64": dither_test_dead_time_64();
    "dither_code64_intervals": dither_test_code64();
    "dither_carry_dead_time": dither_test_carry_dead_time();
    default: found = 0;
  endcase
endtask
