// DITHER CARRIES AGAINST THEIR PAIRED EDGES
// A dithered high-side turn-off whose rounded-down code is 63 and that takes the extra tap goes
// out as code 0 one edge later. This family checks the edges paired with such moved edges in
// dual-edge mode, with short dead times in both modes, and under cycle-by-cycle OCP.

// PAIR MONITOR
// Rebuilds every pin transition from the enables and the tap codes held across them. The
// committed time of each scheduled edge follows from the tracked schedule and DUTY_OL (the
// balancer is off, so every trim is zero), and the monitor checks the code of every edge
// against it, the paired low-side turn-on exactly, and every dead time at the pins.
localparam int PAIR_LS_OFF = 0;
localparam int PAIR_HS_ON = 1;
localparam int PAIR_HS_OFF = 2;

bit pair_mon_on;
bit pair_dual;
ph_mask_t pair_hs_q;
ph_mask_t pair_ls_q;
logic [NUM_PHASES-1:0][TAP_W-1:0] pair_hs_tap_q;
logic [NUM_PHASES-1:0][TAP_W-1:0] pair_ls_tap_q;

int pair_duty_old;
int pair_duty_new;
longint pair_write_edge;  // edge that ended the newest DUTY_OL write

bit pair_on[NUM_PHASES][2];  // pin level, [phase][hs]
bit pair_off_seen[NUM_PHASES][2];
real pair_off_pin[NUM_PHASES][2];  // newest turn-off at the pin
int pair_lead_m[NUM_PHASES];  // pulse of the newest leading low-side turn-off, or -1
longint pair_lead_time[NUM_PHASES];
int pair_lead_step[NUM_PHASES];
int pair_off_m[NUM_PHASES];  // pulse of the newest high-side turn-off, or -1
longint pair_off_time[NUM_PHASES];  // its committed time
int pair_off_step[NUM_PHASES];  // taps above its rounded-down code
longint pair_off_edge[NUM_PHASES];  // its change edge
bit pair_off_carried[NUM_PHASES];
bit pair_ls_pending[NUM_PHASES];  // high side off, low side not yet on

longint pair_flag_from[NUM_PHASES];  // first edge that samples the forced OCP flag high
longint pair_flag_to[NUM_PHASES];  // last one

// counts of each kind of case, [dual]
longint pair_carries[2];  // high-side turn-offs carried to code 64
longint pair_carry_pairs[2][3];  // their low-side turn-ons by schedule: same edge, next, later
longint pair_code65[2];  // of those, rounded-up code 64 plus the extra tap
longint pair_hs_on64;  // dual-edge high-side turn-ons issued as code 0 one edge later
longint pair_lead_steps;  // dual-edge turn-ons that took a tap off with their low side
longint pair_code0_kept;  // dual-edge turn-ons at code 0 whose low side took a tap off
longint pair_ocp_override[2];  // low-side turn-ons under OCP off their scheduled time
longint pair_ocp_cases[2];  // low-side turn-ons under the flag after a carried turn-off
longint pair_ocp_held[2];  // of those, made while the synchronized flag acted
longint pair_spill[2];  // low-side turn-ons at code 63 plus a tap, by the code at the next edge
bit pair_trace = $test$plusargs("PAIR_TRACE");
longint pair_exact;  // scheduled edges checked against their code
int unsigned pair_errors_from;  // error count at the start of the segment
longint pair_dead_checks[2];  // [hs]
real pair_dead_margin[2];  // shortest dead time at the pins less the programmed one, cycles
real pair_carry_margin;  // the same for the low-side turn-ons after a carried turn-off
real pair_override_margin;

function automatic void pair_mon_clear();
  foreach (pair_carries[i]) begin
    pair_carries[i] = 0;
    pair_code65[i] = 0;
    pair_ocp_override[i] = 0;
    pair_ocp_cases[i] = 0;
    pair_ocp_held[i] = 0;
    pair_spill[i] = 0;
    for (int j = 0; j < 3; j++) pair_carry_pairs[i][j] = 0;
  end
  pair_hs_on64 = 0;
  pair_lead_steps = 0;
  pair_code0_kept = 0;
  pair_exact = 0;
  pair_dead_checks[0] = 0;
  pair_dead_checks[1] = 0;
  pair_dead_margin[0] = 1.0e9;
  pair_dead_margin[1] = 1.0e9;
  pair_carry_margin = 1.0e9;
  pair_override_margin = 1.0e9;
endfunction

function automatic void pair_mon_start(input bit dual, input int duty);
  for (int k = 0; k < NUM_PHASES; k++) begin
    pair_on[k][0] = ls_en[k];
    pair_on[k][1] = hs_en[k];
    pair_off_seen[k][0] = 0;
    pair_off_seen[k][1] = 0;
    pair_lead_m[k] = -1;
    pair_off_m[k] = -1;
    pair_ls_pending[k] = 0;
    pair_flag_from[k] = -1000;
    pair_flag_to[k] = -1000;
  end
  pair_dual = dual;
  pair_duty_old = duty;
  pair_duty_new = duty;
  pair_write_edge = -1000;
  pair_mon_on = 1;
endfunction

function automatic longint pair_scale(input int k);
  return longint'($floor(64.0 * dl_tpc[k]));
endfunction

function automatic longint pair_floor(input int k, input longint t);
  return ((t & 511) * pair_scale(k)) >>> 15;
endfunction

function automatic longint pair_ceil(input int k, input longint t);
  return ((t & 511) * pair_scale(k) + 32767) >>> 15;
endfunction

// Pulse of phase k that owns a change at edge c. Every edge of a pulse lies at or after its
// start and more than two clocks before the next start with the settings used here.
function automatic int pair_pulse(input int k, input longint c);
  int m;
  m = sys_period_at(c + 1);
  while (m > 0 && sys_start(m, k) > (c + 1) * 512) m--;
  if (m < 0 || k >= sys_periods[m].count) return -1;
  return m;
endfunction

function automatic longint pair_ton(input int m, input int duty);
  longint period;
  longint ton;
  period = sys_periods[m].period;
  ton = (longint'(duty) * period) >>> 12;
  if (ton < 16 * sys_periods[m].ton_min) ton = 16 * sys_periods[m].ton_min;
  if (ton > 16 * (period - sys_periods[m].toff_min)) ton = 16 * (period - sys_periods[m].toff_min);
  return ton;
endfunction

// Committed time of one edge of pulse m for a given duty, 1/16 fs.
function automatic longint pair_edge(input int k, input int m, input int kind, input int duty);
  longint start;
  longint ton;
  longint centre;
  start = sys_start(m, k);
  ton   = pair_ton(m, duty);
  if (!pair_dual) begin
    case (kind)
      PAIR_LS_OFF: return start;
      PAIR_HS_ON: return start + 16 * sys_periods[m].dt_rise;
      default: return start + 16 * sys_periods[m].dt_rise + ton;
    endcase
  end
  centre = start + 8 * sys_periods[m].period;
  case (kind)
    PAIR_LS_OFF: return centre - (ton >>> 1) - 16 * sys_periods[m].dt_rise;
    PAIR_HS_ON: return centre - (ton >>> 1);
    default: return centre + ton - (ton >>> 1);
  endcase
endfunction

// The edge as its own commit decision fixed it, around the newest DUTY_OL write: an edge
// committed before the new duty reaches the decisions keeps the old one. An edge that the new
// duty moves into the commit window is clamped there, which the monitor leaves unchecked (-1).
function automatic longint pair_decided(input int k, input int m, input int kind);
  longint first_new;
  longint old_time;
  longint new_time;
  first_new = pair_write_edge + 1 + longint'(ONTIME_LAT);
  old_time  = pair_edge(k, m, kind, pair_duty_old);
  if ((old_time >>> 9) - longint'(COMMIT_LEAD) < first_new) return old_time;
  new_time = pair_edge(k, m, kind, pair_duty_new);
  if ((new_time >>> 9) - longint'(COMMIT_LEAD) >= first_new) return new_time;
  return -1;
endfunction

function automatic bit pair_in_flag(input int k, input longint c);
  return c >= pair_flag_from[k] + 1 && c <= pair_flag_to[k] + 4;
endfunction

function automatic string pair_where(input int k, input longint c, input int tap);
  return $sformatf("edge %0d code %0d (%.4f)", c, tap, real'(c) + real'(tap) / dl_tpc[k]);
endfunction

function automatic void pair_take(input int k, input bit hs, input bit level, input longint c,
                                  input int tap);
  real t;
  int m;
  longint ideal;
  longint seen;
  longint base;
  int step;
  bit flagged;
  t = real'(c) + real'(tap) / dl_tpc[k];
  m = pair_pulse(k, c);
  flagged = pair_in_flag(k, c);

  // interlock and dead time at the pins, against the other switch's newest turn-off
  if (level) begin
    if (pair_on[k][!hs])
      tb_error($sformatf(
               "phase %0d %s on at %.4f with the %s on", k, hs ? "HS" : "LS", t, hs ? "LS" : "HS"));
    else if (pair_off_seen[k][!hs] && m >= 0) begin
      real dead;
      real margin;
      dead   = real'(hs ? sys_periods[m].dt_rise : sys_periods[m].dt_fall) / 32.0;
      margin = t - pair_off_pin[k][!hs] - dead;
      pair_dead_checks[hs]++;
      if (margin < pair_dead_margin[hs]) pair_dead_margin[hs] = margin;
      if (margin < -1.0e-9)
        tb_error($sformatf(
                 "dead time: phase %0d %s on at %.4f, %.4f cycles after the %s turned off at %.4f, %s is %.4f",
                 k,
                 hs ? "HS" : "LS",
                 t,
                 t - pair_off_pin[k][!hs],
                 hs ? "LS" : "HS",
                 pair_off_pin[k][!hs],
                 hs ? "DT_RISE" : "DT_FALL",
                 dead
                 ));
    end
  end
  pair_on[k][hs] = level;
  if (!level) begin
    pair_off_pin[k][hs]  = t;
    pair_off_seen[k][hs] = 1;
  end
  if (m < 0) return;

  // LEADING LOW-SIDE TURN-OFF
  if (!hs && !level) begin
    pair_lead_m[k] = -1;
    ideal = pair_decided(k, m, PAIR_LS_OFF);
    if (ideal < 0 || flagged) return;
    seen = (c - (ideal >>> 9)) * 64 + longint'(tap);
    base = pair_floor(k, ideal);
    step = int'(seen - base);
    pair_exact++;
    if (!(step == 0 || (pair_dual && step == -1 && base >= 1)))
      tb_error($sformatf(
               "phase %0d LS off at %s, committed %.4f with rounded-down code %0d",
               k,
               pair_where(
                   k, c, tap
               ),
               real'(ideal) / 512.0,
               base
               ));
    pair_lead_m[k] = m;
    pair_lead_time[k] = ideal;
    pair_lead_step[k] = step;
    return;
  end

  // HIGH-SIDE TURN-ON
  if (hs && level) begin
    if (pair_ls_pending[k] && !flagged)
      tb_error($sformatf("phase %0d HS on at %.4f, no LS turn-on since the HS turned off", k, t));
    pair_ls_pending[k] = 0;
    if (flagged) return;
    if (!pair_dual) ideal = pair_edge(k, m, PAIR_HS_ON, pair_duty_new);
    else if (pair_lead_m[k] == m) ideal = pair_lead_time[k] + 16 * sys_periods[m].dt_rise;
    else return;
    seen = (c - (ideal >>> 9)) * 64 + longint'(tap);
    base = pair_ceil(k, ideal);
    step = int'(seen - base);
    pair_exact++;

    // A dual-edge turn-on takes the same step as its leading low-side edge, except that one
    // whose rounded-up code is 0 keeps it while its low side keeps the tap it took off.
    if (pair_dual) begin
      if (base == 0 ? step != 0 : step != pair_lead_step[k] || (step != 0 && step != -1))
        tb_error($sformatf(
                 "phase %0d HS on at %s, committed %.4f with rounded-up code %0d, its LS off committed %.4f with rounded-down code %0d took %0d taps",
                 k,
                 pair_where(
                     k, c, tap
                 ),
                 real'(ideal) / 512.0,
                 base,
                 real'(pair_lead_time[k]) / 512.0,
                 pair_floor(
                     k, pair_lead_time[k]
                 ),
                 pair_lead_step[k]
                 ));
      if (step == -1) pair_lead_steps++;
      if (base == 0 && pair_lead_step[k] == -1) pair_code0_kept++;
      if (base == 64 && step == 0) pair_hs_on64++;
    end else if (step != 0)
      tb_error($sformatf(
               "phase %0d HS on at %s, committed %.4f with rounded-up code %0d",
               k,
               pair_where(
                   k, c, tap
               ),
               real'(ideal) / 512.0,
               base
               ));
    return;
  end

  // HIGH-SIDE TURN-OFF
  if (hs && !level) begin
    pair_off_m[k] = -1;
    pair_ls_pending[k] = 1;
    ideal = pair_decided(k, m, PAIR_HS_OFF);
    if (ideal < 0) return;
    seen = (c - (ideal >>> 9)) * 64 + longint'(tap);
    base = pair_floor(k, ideal);
    step = int'(seen - base);

    // A flag may cut the high side before its scheduled turn-off.
    if (flagged && !(step == 0 || step == 1)) return;
    pair_exact++;
    if (!(step == 0 || step == 1))
      tb_error($sformatf(
               "phase %0d HS off at %s, committed %.4f with rounded-down code %0d",
               k,
               pair_where(
                   k, c, tap
               ),
               real'(ideal) / 512.0,
               base
               ));
    pair_off_m[k] = m;
    pair_off_time[k] = ideal;
    pair_off_step[k] = step;
    pair_off_edge[k] = c;
    pair_off_carried[k] = base == 63 && step == 1;
    if (pair_off_carried[k]) pair_carries[pair_dual]++;
    return;
  end

  // LOW-SIDE TURN-ON paired with the high-side turn-off of its pulse
  pair_ls_pending[k] = 0;
  if (pair_off_m[k] != m) return;
  ideal = pair_off_time[k] + 16 * sys_periods[m].dt_fall;
  base  = pair_ceil(k, ideal) + longint'(pair_off_step[k]);
  seen  = (c - (ideal >>> 9)) * 64 + longint'(tap);
  if (flagged) begin
    real margin;
    if (!pair_off_carried[k]) return;
    margin = t - pair_off_pin[k][1] - real'(sys_periods[m].dt_fall) / 32.0;
    if (margin < pair_override_margin) pair_override_margin = margin;
    pair_ocp_cases[pair_dual]++;
    if (c >= pair_flag_from[k] + 2 && c <= pair_flag_to[k] + 2) pair_ocp_held[pair_dual]++;
    if (seen != base) pair_ocp_override[pair_dual]++;
    if (pair_trace)
      tb_info($sformatf(
              "pair: phase %0d HS off at %s, flag sampled high at edges %0d to %0d, LS on at %s, scheduled edge %0d code %0d",
              k,
              pair_where(
                  k, pair_off_edge[k], 0
              ),
              pair_flag_from[k],
              pair_flag_to[k],
              pair_where(
                  k, c, tap
              ),
              (ideal >>> 9) + base / 64,
              base % 64
              ));
    return;
  end
  pair_exact++;

  // A code of 63 that the extra tap takes to 64 is not covered by the rule for a rounded-up
  // code of 64. Both code 0 and code 1 at the next edge are accepted and counted.
  if (base == 64 && pair_ceil(k, ideal) == 63 && (seen == 64 || seen == 65)) begin
    pair_spill[seen-64]++;
    if (pair_trace)
      tb_info($sformatf(
              "pair: phase %0d LS on at %s, committed %.4f, %.4f taps plus one on a line of %.4f",
              k,
              pair_where(
                  k, c, tap
              ),
              real'(ideal) / 512.0,
              real'((ideal & 511) * pair_scale(
                  k
              )) / 32768.0,
              dl_tpc[k]
              ));
  end else if (seen != base)
    tb_error($sformatf(
             "phase %0d LS on at %s, expected edge %0d code %0d: committed %.4f, rounded-up code %0d and %0d extra taps after the HS off at %s",
             k,
             pair_where(
                 k, c, tap
             ),
             (ideal >>> 9) + base / 64,
             base % 64,
             real'(ideal) / 512.0,
             pair_ceil(
                 k, ideal
             ),
             pair_off_step[k],
             pair_where(
                 k, pair_off_edge[k], int'(pair_off_step[k] + pair_floor(k, pair_off_time[k])) % 64
             )
             ));
  if (t < real'(ideal) / 512.0 - 1.0e-9 || t > real'(ideal) / 512.0 + 2.0 / dl_tpc[k] + 1.0e-9)
    tb_error($sformatf(
             "phase %0d LS on at %s, more than two taps from its committed %.4f",
             k,
             pair_where(
                 k, c, tap
             ),
             real'(ideal) / 512.0
             ));
  if (pair_off_carried[k]) begin
    int  relation;
    real margin;
    relation = int'(c - pair_off_edge[k]);
    if (relation > 2) relation = 2;
    if (relation < 0) relation = 0;
    pair_carry_pairs[pair_dual][relation]++;
    if (base >= 65) pair_code65[pair_dual]++;
    margin = t - pair_off_pin[k][1] - real'(sys_periods[m].dt_fall) / 32.0;
    if (margin < pair_carry_margin) pair_carry_margin = margin;
  end
endfunction

// The change seen at edge n was made at edge n - 1 with the code held across it. Turn-offs
// are taken before turn-ons of the same edge, so each dead time sees its own turn-off.
always @(posedge clk) begin
  if (pair_mon_on && started && cycle > 0) begin
    for (int level = 0; level < 2; level++)
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (hs_en[k] !== pair_hs_q[k] && hs_en[k] == level)
        pair_take(k, 1, hs_en[k], longint'(cycle) - 1, int'(pair_hs_tap_q[k]));
      if (ls_en[k] !== pair_ls_q[k] && ls_en[k] == level)
        pair_take(k, 0, ls_en[k], longint'(cycle) - 1, int'(pair_ls_tap_q[k]));
    end
  end
  pair_hs_q <= hs_en;
  pair_ls_q <= ls_en;
  pair_hs_tap_q <= hs_tap;
  pair_ls_tap_q <= ls_tap;
end

// DUTY SELECTION
// With a whole-clock period every pulse of a phase puts its edges at the same fine positions.
// A duty scores one for each phase whose high-side turn-off rounds down to 63 with at least a
// quarter tap left over, or whose dual-edge turn-on rounds up to 64 from at least 63.5 taps.
function automatic int pair_score(input int duty, input int period, input int count, input bit dual,
                                  input int rise, input bit turn_on);
  int score;
  longint ton;
  longint position;
  longint taps;
  score = 0;
  ton   = (longint'(duty) * period) >>> 12;
  for (int k = 0; k < count; k++) begin
    position = tvr_ref_pkg::offset(k, period, count);
    if (!dual) position += 16 * longint'(rise) + ton;
    else if (turn_on) position += 8 * longint'(period) - (ton >>> 1);
    else position += 8 * longint'(period) + ton - (ton >>> 1);
    taps = (position & 511) * pair_scale(k);
    if (!turn_on && (taps >>> 15) == 63 && (taps & 32767) >= 8192) score++;
    if (turn_on && (taps >>> 15) == 63 && (taps & 32767) >= 16384) score++;
  end
  return score;
endfunction

// Best-scoring duty whose on-time lies between the minimum times, searched from `from` on.
function automatic int pair_pick(input int period, input int count, input bit dual, input int rise,
                                 input int ton_min, input int toff_min, input bit turn_on,
                                 input int from);
  int low;
  int high;
  int best;
  int best_duty;
  low  = int'((longint'(16 * ton_min + 64) << 12) / period);
  high = int'((longint'(16 * (period - toff_min) - 64) << 12) / period);
  if (high > 65535) high = 65535;
  best = -1;
  best_duty = low;
  for (int i = 0; i <= high - low; i++) begin
    int duty;
    int score;
    duty  = low + (from - low + i) % (high - low + 1);
    score = pair_score(duty, period, count, dual, rise, turn_on);
    if (score > best) begin
      best = score;
      best_duty = duty;
    end
  end
  return best_duty;
endfunction

task automatic pair_duty_write(input int duty);
  ref_wr(ADDR_DUTY_OL, duty);
  pair_duty_old   = pair_duty_new;
  pair_duty_new   = duty;
  pair_write_edge = longint'(u_apb.last_end);
endtask

// SEGMENT START
// Every segment starts from reset, so the lines are calibrated to their new counts. The
// lines spread over `low` to 4095.
task automatic pair_start(input bit dual, input int period, input int count, input int rise,
                          input int fall, input int ton_min, input int toff_min, input int seed,
                          input int low, input int duty);
  int lines[NUM_PHASES];
  string text;
  apply_reset(10);
  text = "";
  for (int k = 0; k < NUM_PHASES; k++) begin
    lines[k] = low + (seed * 11 + k * 23) % (4096 - low);
    dl_tpc[k] = real'(lines[k]) / 64.0;
    text = $sformatf("%s %0d", text, lines[k]);
  end
  ref_wr(ADDR_CAL_INTERVAL, 32);
  ref_wr(ADDR_TOFF_MIN, 1023);
  ref_wr(ADDR_DT_RISE, rise);
  ref_wr(ADDR_DT_FALL, fall);
  ref_wr(ADDR_TOFF_MIN, toff_min);
  ref_wr(ADDR_TON_MIN, ton_min);
  ref_wr(ADDR_PWM_MODE, (int'(dual) << MODE_DUAL_EDGE) | (1 << MODE_DITHER));
  ref_start_open_loop(period, count, duty);
  ref_after_commit();
  ref_after_commit();
  pair_mon_start(dual, duty);
  pair_errors_from = error_count;
  tb_info($sformatf(
          "pair: %s, PERIOD %0d, %0d phases, DT_RISE %0d, DT_FALL %0d, TON_MIN %0d, TOFF_MIN %0d, lines%s",
          dual ? "dual edge" : "trailing edge",
          period,
          count,
          rise,
          fall,
          ton_min,
          toff_min,
          text
          ));
endtask

task automatic pair_stop(input bit checked);
  pair_mon_on = 0;
  if (checked) ref_disarm(100);
  tb_info($sformatf("pair: segment ends with %0d errors", error_count - pair_errors_from));
endtask

// DUAL EDGE
// Duties alternate between turn-offs that carry and turn-ons that round up to 64, with
// normal dead times, and one segment runs a period that is not a whole number of clocks, so
// every phase walks its edges through the fine positions.
localparam int PAIR_DWELL = 8;  // periods per duty

task automatic pair_dual_segment(input int period, input int count, input int rise, input int fall,
                                 input int ton_min, input int toff_min, input int seed);
  int duty;
  pair_start(1, period, count, rise, fall, ton_min, toff_min, seed, 4040, 'h8000);
  ref_arm();
  for (int i = 0; i < 6; i++) begin
    if (period % 32 == 0)
      duty = pair_pick(
          period, count, 1, rise, ton_min, toff_min, i % 2 == 1, (seed * 7919 + i * 10007) % 65536
      );
    else duty = 'h2000 + (seed * 7919 + i * 10007) % 'h9000;
    pair_duty_write(duty);
    ref_cycles(PAIR_DWELL * ref_period_cycles(period));
  end
  pair_stop(1);
endtask

// SHORT DEAD TIMES
// DT_FALL from 0 to 40 puts the low-side turn-on after a carried turn-off on the edge of the
// moved turn-off or on the next one. PERIOD 13440 puts every phase start on a whole clock on
// both builds, so one duty makes every phase carry. PERIOD 13600 spreads the starts over the
// fine positions, which also gives low-side turn-ons at code 63 plus a tap.
localparam int PAIR_WHOLE_PERIOD = 13440;
localparam int PAIR_SHORT_DWELL = 3;  // periods per DT_FALL value

task automatic pair_short_segment(input bit dual, input int period, input int rise,
                                  input int ton_min, input int toff_min, input int seed,
                                  input int low);
  int duties[2];
  pair_start(dual, period, int'(NUM_PHASES), rise, 0, ton_min, toff_min, seed, low, 'h4000);
  for (int i = 0; i < 2; i++)
    duties[i] = pair_pick(
        period,
        int'(NUM_PHASES),
        dual,
        rise,
        ton_min,
        toff_min,
        0,
        (seed * 3571 + i * 21011) % 65536
    );
  pair_duty_write(duties[0]);
  ref_cycles(2 * ref_period_cycles(period));
  ref_arm();
  for (int fall = 0; fall <= 40; fall++) begin
    ref_wr(ADDR_DT_FALL, fall);
    if (fall % 8 == 4) pair_duty_write(duties[(fall/8)%2]);
    ref_cycles(PAIR_SHORT_DWELL * ref_period_cycles(period));
  end
  pair_stop(1);
endtask

// OCP AFTER A CARRIED TURN-OFF
// The comparator flag of each phase is first sampled high between the edge before the floor
// edge of a turn-off that rounds down to 63, so that the override can act on the moved edge,
// and five edges after it, and it stays high for 4 to 10 edges. The override then holds the
// phase when its low-side turn-on falls due, and that turn-on must keep DT_FALL from the real
// turn-off. The reference model knows nothing of the flags, so it is not armed here.
localparam int PAIR_OCP_ROUNDS = 21;

task automatic pair_ocp_segment(input bit dual, input int rise, input int ton_min,
                                input int toff_min, input int seed);
  int duty;
  int falls[3];
  longint step;
  falls = '{100, 150, 200};
  pair_start(dual, PAIR_WHOLE_PERIOD, int'(NUM_PHASES), rise, falls[0], ton_min, toff_min, seed,
             4056, 'h4000);
  duty =
      pair_pick(PAIR_WHOLE_PERIOD, int'(NUM_PHASES), dual, rise, ton_min, toff_min, 0, seed * 4099);
  pair_duty_write(duty);
  ref_cycles(3 * ref_period_cycles(PAIR_WHOLE_PERIOD));
  prot_flags_take();
  prot_flag_queue.delete();
  step = 16 * longint'(PAIR_WHOLE_PERIOD);
  for (int round = 0; round < PAIR_OCP_ROUNDS; round++) begin
    if (round % 7 == 0) begin
      ref_wr(ADDR_DT_FALL, falls[round/7]);
      ref_after_commit();
      ref_after_commit();
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      int m;
      int delay;
      int width;
      longint off;
      m   = sys_periods.size() - 1;
      off = pair_edge(k, m, PAIR_HS_OFF, duty);
      while ((off >>> 9) < longint'(cycle) + 40) off += step;
      delay = (round + k) % 7 - 2;
      width = 4 + (round + 2 * k) % 7;
      pair_flag_from[k] = (off >>> 9) + 1 + delay;
      pair_flag_to[k] = pair_flag_from[k] + width - 1;
      prot_flag_add(int'(pair_flag_from[k]), k, 1'b1);
      prot_flag_add(int'(pair_flag_to[k]) + 1, k, 1'b0);
    end
    prot_flag_drive();
    ref_cycles(ref_period_cycles(PAIR_WHOLE_PERIOD));
  end
  prot_flag = '0;
  ref_cycles(2 * ref_period_cycles(PAIR_WHOLE_PERIOD));
  pair_stop(0);
endtask

// TEST
localparam int PAIR_LEAST = 10;  // cases of each kind

function automatic void pair_least(input longint count, input string what);
  if (count < PAIR_LEAST)
    tb_error($sformatf("pair: %0d %s, at least %0d expected", count, what, PAIR_LEAST));
endfunction

task automatic dither_pair_test();
  int count;
  count = int'(NUM_PHASES);
  pair_mon_clear();
  pair_dual_segment(13600, count, 72, 118, 300, 420, 1);
  pair_dual_segment(9600, count, 40, 150, 200, 440, 2);
  pair_dual_segment(9466, (count > 8) ? 8 : count, 73, 119, 382, 406, 3);
  pair_dual_segment(12800, (count > 6) ? 6 : count, 96, 64, 160, 400, 4);
  pair_short_segment(0, PAIR_WHOLE_PERIOD, 100, 200, 300, 5, 4056);
  pair_short_segment(1, PAIR_WHOLE_PERIOD, 60, 200, 300, 6, 4056);
  pair_short_segment(0, 13600, 100, 200, 300, 9, 4040);
  pair_short_segment(1, 13600, 60, 200, 300, 10, 4040);
  pair_ocp_segment(0, 80, 200, 500, 7);
  pair_ocp_segment(1, 80, 200, 500, 8);

  $display("pair: %0d scheduled edges checked against their codes, %0d HS and %0d LS dead times",
           pair_exact, pair_dead_checks[1], pair_dead_checks[0]);
  $display("pair: shortest dead time over the programmed one %.5f cycles (HS on), %.5f (LS on)",
           pair_dead_margin[1], pair_dead_margin[0]);
  for (int dual = 0; dual < 2; dual++)
    $display(
        "pair: %s: %0d carried HS turn-offs, LS turn-ons on the moved edge %0d, the next %0d, later %0d, %0d of them at code 64 plus a tap",
        dual ? "dual edge" : "trailing edge",
        pair_carries[dual],
        pair_carry_pairs[dual][0],
        pair_carry_pairs[dual][1],
        pair_carry_pairs[dual][2],
        pair_code65[dual]
    );
  $display(
      "pair: dual edge: %0d HS turn-ons at code 64, %0d turn-ons a tap early with their LS, %0d at code 0 after an LS a tap early",
      pair_hs_on64, pair_lead_steps, pair_code0_kept);
  $display(
      "pair: LS turn-ons at code 63 plus a tap: %0d at code 0 and %0d at code 1 of the next edge",
      pair_spill[0], pair_spill[1]);
  for (int dual = 0; dual < 2; dual++)
    $display(
        "pair: OCP, %s: %0d LS turn-ons after a carried turn-off under the flag, %0d with the override acting, %0d off the scheduled time",
        dual ? "dual edge" : "trailing edge",
        pair_ocp_cases[dual],
        pair_ocp_held[dual],
        pair_ocp_override[dual]
    );
  $display("pair: shortest dead time after a carried turn-off %.5f cycles, under OCP %.5f",
           pair_carry_margin, pair_override_margin);

  // every kind of case must be there
  pair_least(pair_carry_pairs[1][2], "dual-edge LS turn-ons after a carried turn-off");
  pair_least(pair_hs_on64, "dual-edge HS turn-ons at code 64");
  for (int dual = 0; dual < 2; dual++) begin
    string mode;
    mode = dual ? "dual-edge" : "trailing-edge";
    pair_least(pair_carry_pairs[dual][0], {mode, " LS turn-ons on the moved edge"});
    pair_least(pair_carry_pairs[dual][1], {mode, " LS turn-ons on the edge after the moved one"});
    pair_least(pair_ocp_held[dual], {mode, " LS turn-ons under OCP after a carried turn-off"});
  end
endtask

// DISPATCH
task automatic run_dither_pair_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "dither_carry_pairs": dither_pair_test();
    default: found = 0;
  endcase
endtask
