// HELPERS
bit ref_failed;
string ref_reason;
logic signed [7:0] ref_eadc_force;

function automatic void ref_fail(string msg);
  if (!ref_failed) begin
    ref_failed = 1;
    ref_reason = msg;
  end
  tvr_tb_pkg::tb_error(msg);
endfunction

task automatic ref_wr(input logic [11:0] addr, input logic [31:0] data);
  bit err;
  u_apb.write(addr, data, err);
  if (err) ref_fail($sformatf("write of 0x%0h to 0x%03h refused", data, addr));
endtask

task automatic ref_rd(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  u_apb.read(addr, data, err);
  if (err) ref_fail($sformatf("read of 0x%03h refused", addr));
endtask

task automatic ref_cycles(input int count);
  repeat (count) @(negedge clk);
endtask

// Wait until the newest edge is at least the given one; checks run at the falling edge.
task automatic ref_until(input longint edge_index);
  while (tvr_ref_pkg::ref_cycle < edge_index) @(negedge clk);
endtask

task automatic ref_wait_rail(input int state, input int timeout);
  logic [31:0] status;
  int waited = 0;
  forever begin
    ref_rd(ADDR_STATUS, status);
    if (int'(status[2:0]) == state) break;
    if (waited > timeout) begin
      ref_fail($sformatf("rail state %0d, not %0d, after %0d cycles", status[2:0], state, waited));
      break;
    end
    ref_cycles(64);
    waited += 64;
  end
endtask

// Scales follow floor(64 * taps per clock) once calibration has visited every line.
task automatic ref_wait_scales(input int timeout);
  logic [31:0] scale;
  int waited = 0;
  for (int k = 0; k < NUM_PHASES; k++) begin
    forever begin
      ref_rd(ADDR_DL_SCALE_BASE + 12'(4 * k), scale);
      if (int'(scale[11:0]) == int'($floor(64.0 * tvr_tb_pkg::dl_tpc[k]))) break;
      if (waited > timeout) begin
        ref_fail($sformatf(
                 "line %0d scale %0d, expected %0d",
                 k,
                 scale[11:0],
                 int'($floor(
                     64.0 * tvr_tb_pkg::dl_tpc[k]
                 ))
                 ));
        return;
      end
      ref_cycles(50);
      waited += 50;
    end
  end
endtask

// Open-loop start with every protection off, so only the schedule moves the gates.
// The writes wait for the first master period to start, so that they land at the commit
// point of period 0 (see ref_first_period for writes before it).
task automatic ref_start_open_loop(input int period, input int phases, input int duty);
  ref_until(longint'(FIRST_START));
  force ocp_flag = '0;
  ref_wr(ADDR_PROT_EN, 0);
  ref_wr(ADDR_PERIOD, period);
  ref_wr(ADDR_PHASE_CNT, phases);
  ref_wr(ADDR_DUTY_OL, duty);
  ref_wr(ADDR_DUTY_MAX, 'hFFFF);
  ref_wr(ADDR_SS_SLEW, 424);
  ref_wait_scales(40000);
  ref_wr(ADDR_CTRL, (1 << CTRL_EN) | (1 << CTRL_OPEN_LOOP) | (1 << CTRL_CAL_EN));
  ref_wait_rail(int'(RAIL_RUN), 60000);
endtask

// Wait until a few cycles after the next commit point, far from the one after it.
task automatic ref_after_commit();
  longint point = tvr_ref_pkg::model.next_commit();
  ref_until(point + 2);
endtask

task automatic ref_arm();
  tvr_ref_pkg::chk_arm_cycle = tvr_ref_pkg::ref_cycle + 1;
  tvr_ref_pkg::chk_armed = 1;
endtask

task automatic ref_disarm(input longint min_edges);
  tvr_ref_pkg::chk_armed = 0;
  ref_cycles(2);
  $display(
      "ref: %0d edges checked, worst error %.3f fs, %0d spacing checks (worst %.3f fs), %0d dead-time checks",
      tvr_ref_pkg::chk_edges, tvr_ref_pkg::chk_worst_fs, tvr_ref_pkg::chk_spacing_checks,
      tvr_ref_pkg::chk_worst_spacing_fs, tvr_ref_pkg::chk_dead_checks);
  $display("ref: %0d commits, %0d skipped, %0d turn-offs at c + COMMIT_LEAD, %0d held by S'",
           tvr_ref_pkg::model.commits, tvr_ref_pkg::model.skipped,
           tvr_ref_pkg::model.clamped_to_lead, tvr_ref_pkg::model.clamped_to_next);
  if (tvr_ref_pkg::chk_errors != 0)
    ref_fail($sformatf(
             "%0d edge errors, first: %s", tvr_ref_pkg::chk_errors, tvr_ref_pkg::chk_first_error));
  if (tvr_ref_pkg::chk_edges < min_edges)
    ref_fail($sformatf(
             "only %0d edges checked, expected at least %0d", tvr_ref_pkg::chk_edges, min_edges));
  if (tvr_ref_pkg::model.ambiguous != 0) ref_fail("a commit fell within the table time");
endtask

// PERIOD IN CYCLES, rounded up
function automatic int ref_period_cycles(input int period);
  return (period + 31) / 32;
endfunction

// OPEN-LOOP EDGE PLACEMENT
task automatic ref_test_edge_ol(input real tpc_a, input real tpc_b, input real tpc_c);
  int periods = 40;
  int edges;
  for (int k = 0; k < NUM_PHASES; k++) begin
    case (k % 3)
      0: tvr_tb_pkg::dl_tpc[k] = tpc_a;
      1: tvr_tb_pkg::dl_tpc[k] = tpc_b;
      default: tvr_tb_pkg::dl_tpc[k] = tpc_c;
    endcase
  end
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_arm();
  ref_cycles(periods * ref_period_cycles(PERIOD_RESET));
  edges = 4 * int'(NUM_PHASES) * (periods - 3);
  ref_disarm(longint'(edges));
endtask

// DUTY STEPS ACROSS THE COMMIT WINDOW
task automatic ref_test_duty_steps();
  int duties[5] = '{'h0800, 'h4000, 'hFFFF, 'h1111, 'h0400};
  int steps = 120;
  longint begin_cycle;
  int periods;
  void'($urandom(32'h5EED_0001));
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_arm();
  begin_cycle = tvr_ref_pkg::ref_cycle;
  for (int i = 0; i < steps; i++) begin
    ref_cycles(20 + int'($urandom_range(0, 180)));
    ref_wr(ADDR_DUTY_OL, duties[$urandom_range(0, 4)]);
  end
  ref_cycles(2 * ref_period_cycles(PERIOD_RESET));
  periods = int'((tvr_ref_pkg::ref_cycle - begin_cycle) / 425) - 3;
  ref_disarm(longint'(4 * int'(NUM_PHASES) * periods));
  if (tvr_ref_pkg::model.clamped_to_lead == 0)
    ref_fail("no turn-off was moved into the commit window");
endtask

// PERIOD CHANGES WITH PULSES IN FLIGHT
task automatic ref_test_period_change();
  int periods[7] = '{13600, 54400, 6800, 13600, 6800, 54400, 13600};
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h6000);
  ref_arm();
  for (int i = 1; i < 7; i++) begin
    ref_after_commit();
    ref_wr(ADDR_PERIOD, periods[i]);
    repeat (4) ref_after_commit();
  end
  ref_cycles(ref_period_cycles(PERIOD_RESET));
  ref_disarm(longint'(4 * NUM_PHASES * 20));
  if (tvr_ref_pkg::model.clamped_to_next == 0)
    ref_fail("no turn-off was held by the next leading edge");
endtask

// DUAL-EDGE PLACEMENT
task automatic ref_test_edge_dual();
  int duties[4] = '{'h0800, 'h4000, 'h1111, 'h2800};
  int steps = 40;
  longint begin_cycle;
  int periods;
  void'($urandom(32'h5EED_0003));
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 44.0 : 58.61;
  ref_wr(ADDR_PWM_MODE, 1 << MODE_DUAL_EDGE);
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_arm();
  begin_cycle = tvr_ref_pkg::ref_cycle;
  ref_cycles(10 * ref_period_cycles(PERIOD_RESET));
  for (int i = 0; i < steps; i++) begin
    ref_cycles(100 + int'($urandom_range(0, 400)));
    ref_wr(ADDR_DUTY_OL, duties[$urandom_range(0, 3)]);
  end
  ref_cycles(2 * ref_period_cycles(PERIOD_RESET));
  periods = int'((tvr_ref_pkg::ref_cycle - begin_cycle) / 425) - 3;
  ref_disarm(longint'(4 * int'(NUM_PHASES) * periods));
endtask

// WRITES BEFORE THE FIRST PERIOD
// PHASE_CNT and PERIOD written in the first few edges after reset, so the offset table is
// ready well before T0(0). The first commit point is that of period 0, so period 0 runs
// with the reset values and every later start is T0(0) + P_RESET + m * P.
task automatic ref_test_first_period();
  int count;
  count = (NUM_PHASES >= 3) ? 3 : int'(NUM_PHASES);
  ref_until(1);
  force ocp_flag = '0;
  ref_wr(ADDR_PHASE_CNT, count);
  ref_wr(ADDR_PERIOD, 10001);
  ref_wr(ADDR_PROT_EN, 0);
  ref_wr(ADDR_DUTY_OL, 'h1111);
  ref_wr(ADDR_SS_SLEW, 424);
  ref_wait_scales(40000);
  ref_wr(ADDR_CTRL, (1 << CTRL_EN) | (1 << CTRL_OPEN_LOOP) | (1 << CTRL_CAL_EN));
  ref_wait_rail(int'(RAIL_RUN), 60000);
  ref_arm();
  ref_cycles(20 * 10001 / 32);
  ref_disarm(longint'(17 * 4 * count));
endtask

// EDGE MATRIX
// Every count of the build at 250 kHz, 1 MHz and 2 MHz in one run, with the checker armed
// through the changes between the points. With drift the lines move while calibration
// follows them.
task automatic ref_test_edge_matrix(input real tpc_even, input real tpc_odd, input real drift);
  int all[7] = '{1, 2, 3, 4, 6, 8, 12};
  int periods[3] = '{13600, 54400, 6800};
  int duties[4] = '{'h1111, 'h0800, 'h5000, 'hB000};
  int counts[$];
  int points = 0;
  longint expected = 0;
  foreach (all[i]) if (all[i] <= int'(NUM_PHASES)) counts.push_back(all[i]);
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? tpc_even : tpc_odd;
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_drift[k] = (k % 2 == 0) ? drift : -drift;
  ref_arm();
  foreach (periods[i]) begin
    foreach (counts[j]) begin
      ref_after_commit();
      ref_wr(ADDR_PERIOD, periods[i]);
      ref_wr(ADDR_PHASE_CNT, counts[j]);
      ref_wr(ADDR_DUTY_OL, duties[points%4]);
      repeat (4) ref_after_commit();
      expected += longint'(3 * 3 * counts[j]);
      points++;
    end
  end
  ref_cycles(ref_period_cycles(PERIOD_RESET));
  ref_disarm(expected);
  $display("ref: %0d points, lines now at %.2f and %.2f taps per clock", points,
           tvr_tb_pkg::dl_tpc[0], tvr_tb_pkg::dl_tpc[NUM_PHASES-1]);
endtask

// DUAL EDGE, ON-TIME CHANGE BETWEEN THE TWO EDGES
// The duty is written so that it changes at the centre of phase 0's pulse, after the
// turn-on was decided and before the turn-off is, in every other period.
task automatic ref_test_dual_commit();
  int pairs[4][2] = '{'{'h4000, 'h2000}, '{'h1111, 'h5000}, '{'h6000, 'h0800}, '{'h0800, 'h3000}};
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 47.37 : 55.5;
  ref_wr(ADDR_PWM_MODE, 1 << MODE_DUAL_EDGE);
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_arm();
  for (int i = 0; i < 32; i++) begin
    longint t0;
    longint centre;
    ref_after_commit();
    ref_wr(ADDR_DUTY_OL, pairs[i%4][0]);
    t0 = tvr_ref_pkg::model.t0_next - tvr_ref_pkg::model.active.period;
    centre = (t0 + tvr_ref_pkg::model.active.period / 2) >>> 5;
    // in use from the centre on, after the write edge, one edge to the register and ONTIME_LAT
    ref_until(centre - 7);
    ref_wr(ADDR_DUTY_OL, pairs[i%4][1]);
  end
  ref_cycles(2 * ref_period_cycles(PERIOD_RESET));
  ref_disarm(longint'(32 * 3 * NUM_PHASES));
  $display("ref: %0d dual-edge pulses took a new on-time between their edges",
           tvr_ref_pkg::model.dual_split);
  if (tvr_ref_pkg::model.dual_split < 32)
    ref_fail($sformatf(
             "only %0d pulses changed on-time between their edges", tvr_ref_pkg::model.dual_split));
endtask

// DITHER
// P = 13601 moves T0 by one fine step a period, so every edge walks through every fine
// code. Without dither the rounded-down turn-off lands half a tap early on average; with
// dither the average over many periods is the unrounded time and each edge is within one
// tap. In dual-edge mode the turn-on is modulated as well.
task automatic ref_dither_means(input bit on, output real worst_mean, output real worst_edge,
                                output longint count);
  worst_mean = 0.0;
  worst_edge = 0.0;
  count = 0;
  for (int k = 0; k < NUM_PHASES; k++) begin
    real sum;
    real single;
    longint n;
    real mean;
    sum  = on ? tvr_ref_pkg::chk_on_sum[k] : tvr_ref_pkg::chk_off_sum[k];
    n    = on ? tvr_ref_pkg::chk_on_count[k] : tvr_ref_pkg::chk_off_count[k];
    single = on ? tvr_ref_pkg::chk_on_worst[k] : tvr_ref_pkg::chk_off_worst[k];
    if (n == 0) continue;
    count += n;
    mean = sum / real'(n) * tvr_tb_pkg::dl_tpc[k];
    if ((mean < 0 ? -mean : mean) > (worst_mean < 0 ? -worst_mean : worst_mean)) worst_mean = mean;
    if (single * tvr_tb_pkg::dl_tpc[k] > worst_edge) worst_edge = single * tvr_tb_pkg::dl_tpc[k];
  end
endtask

task automatic ref_test_dither(input bit dual);
  localparam int PERIODS = 192;
  real mean_off;
  real mean_on;
  real edge_off;
  real edge_on;
  longint n_off;
  longint n_on;
  int mode;
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 47.37 : 58.61;
  mode = dual ? (1 << MODE_DUAL_EDGE) : 0;
  ref_wr(ADDR_PWM_MODE, mode);
  ref_start_open_loop(13601, NUM_PHASES, 'h1234);

  // rounded codes
  ref_after_commit();
  ref_after_commit();
  ref_arm();
  ref_cycles(40 * 425);
  ref_disarm(longint'(40 * 3 * NUM_PHASES));
  ref_dither_means(0, mean_off, edge_off, n_off);
  ref_dither_means(1, mean_on, edge_on, n_on);
  $display("ref: no dither, HS off mean %.3f taps (worst single %.3f), HS on mean %.3f taps",
           mean_off, edge_off, mean_on);
  if (mean_off > -0.3)
    ref_fail($sformatf(
             "rounded turn-offs average %.3f taps, the test cannot see the dither", mean_off));

  // dithered
  ref_wr(ADDR_PWM_MODE, mode | (1 << MODE_DITHER));
  ref_after_commit();
  ref_after_commit();
  for (int k = 0; k < NUM_PHASES; k++) begin
    tvr_ref_pkg::chk_off_sum[k] = 0.0;
    tvr_ref_pkg::chk_off_worst[k] = 0.0;
    tvr_ref_pkg::chk_off_count[k] = 0;
    tvr_ref_pkg::chk_on_sum[k] = 0.0;
    tvr_ref_pkg::chk_on_worst[k] = 0.0;
    tvr_ref_pkg::chk_on_count[k] = 0;
  end
  ref_arm();
  ref_cycles(PERIODS * 425);
  ref_disarm(longint'(PERIODS * 3 * NUM_PHASES));
  ref_dither_means(0, mean_off, edge_off, n_off);
  ref_dither_means(1, mean_on, edge_on, n_on);
  $display("ref: dither, %0d HS off edges, worst phase mean %.3f taps, worst single %.3f taps",
           n_off, mean_off, edge_off);
  $display("ref: dither, %0d HS on edges, worst phase mean %.3f taps, worst single %.3f taps",
           n_on, mean_on, edge_on);
  if (mean_off > 0.1 || mean_off < -0.1)
    ref_fail($sformatf("dithered turn-offs average %.3f taps from the unrounded time", mean_off));
  if (dual && (mean_on > 0.1 || mean_on < -0.1))
    ref_fail($sformatf(
             "dithered dual-edge turn-ons average %.3f taps from the unrounded time", mean_on));
endtask

// ON-TIME CLAMPS
// Duties below TON_MIN and above P - TOFF_MIN at every period, with the reset clamps and
// with wider ones.
task automatic ref_test_clamps();
  int periods [3] = '{6800, 13600, 54400};
  int duties  [4] = '{'h0000, 'h0100, 'hFFFF, 'hFC00};
  int ton_min [2] = '{272, 1000};
  int toff_min[2] = '{544, 1010};
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 41.3 : 62.2;
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_arm();
  foreach (periods[i]) begin
    foreach (ton_min[j]) begin
      ref_after_commit();
      ref_wr(ADDR_PERIOD, periods[i]);
      ref_wr(ADDR_TON_MIN, ton_min[j]);
      ref_wr(ADDR_TOFF_MIN, toff_min[j]);
      foreach (duties[d]) begin
        ref_wr(ADDR_DUTY_OL, duties[d]);
        repeat (3) ref_after_commit();
      end
    end
  end
  ref_cycles(ref_period_cycles(PERIOD_RESET));
  ref_disarm(longint'(3 * 2 * 4 * 2 * 3 * NUM_PHASES));
  $display("ref: %0d on-times raised to TON_MIN, %0d cut to P - TOFF_MIN",
           tvr_ref_pkg::model.at_ton_min, tvr_ref_pkg::model.at_ton_max);
  if (tvr_ref_pkg::model.at_ton_min < 100 || tvr_ref_pkg::model.at_ton_max < 100)
    ref_fail("too few clamped on-times");
endtask

// SHORT LOW-SIDE PULSES
// At the on-time bound the low side is on for TOFF_MIN - DT_RISE - DT_FALL before the next
// leading edge, which runs from nothing to four clocks here.
task automatic ref_test_short_low();
  int toff_min[8] = '{272, 280, 288, 304, 320, 336, 360, 400};
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'hFFFF);
  ref_arm();
  foreach (toff_min[i]) begin
    ref_after_commit();
    ref_wr(ADDR_TOFF_MIN, toff_min[i]);
    repeat (3) ref_after_commit();
  end
  ref_cycles(ref_period_cycles(PERIOD_RESET));
  ref_disarm(longint'(8 * 2 * 4 * NUM_PHASES));
  $display("ref: %0d low-side pulses of at most one clock left out", tvr_ref_pkg::chk_short_low);
  if (tvr_ref_pkg::chk_short_low == 0) ref_fail("no low-side pulse was short enough to leave out");
endtask

// FINE CODES AT THE CLOCK BOUNDARY
// P = 13601 walks every edge through every fine code, with odd dead times, so fine code
// plus dead time carries every edge kind into the next clock. A line above 63.02 taps per
// clock rounds a late turn-on up to code 64, which is issued as code 0 one edge later.
task automatic ref_test_edge_wrap();
  for (int k = 0; k < NUM_PHASES; k++)
    tvr_tb_pkg::dl_tpc[k] = (k % 3 == 0) ? 63.9 : ((k % 3 == 1) ? 40.0 : 63.0);
  ref_start_open_loop(13601, (NUM_PHASES >= 3) ? 3 : NUM_PHASES, 'h2345);
  ref_wr(ADDR_DT_RISE, 141);
  ref_wr(ADDR_DT_FALL, 157);
  ref_wr(ADDR_TOFF_MIN, 330);
  ref_after_commit();
  ref_after_commit();
  ref_arm();
  ref_cycles(66 * 425);
  ref_disarm(longint'(64 * 4 * ((NUM_PHASES >= 3) ? 3 : NUM_PHASES)));
endtask

// PULSE SKIPPING
// In diode emulation a pulse whose on-time before the minimum-on clamp is below TON_MIN at its
// turn-on decision is skipped, and the phase stays tri-stated until its next leading edge. In
// synchronous switching the clamp applies. At P = 13600 and TON_MIN = 272 the threshold is duty
// 1311 (ton_raw exactly 16*TON_MIN), so the duty steps straddle it by one LSB as well as by
// more. The turn-ons are seen at the gate enables, apart from the edge checker.
longint ref_hs_rise[NUM_PHASES][$];
bit ref_hs_watch;
bit ref_hs_prev[NUM_PHASES];

always @(posedge clk) begin
  for (int k = 0; k < NUM_PHASES; k++) begin
    // the enable seen at edge n was set at edge n - 1
    if (ref_hs_watch && hs_en[k] === 1'b1 && !ref_hs_prev[k])
      ref_hs_rise[k].push_back(longint'(cycle) - 1);
    ref_hs_prev[k] = (hs_en[k] === 1'b1);
  end
end

task automatic ref_test_pulse_skip();
  int duties[8] = '{'h0000, 'h0100, 'h0400, 'h051E, 'h051F, 'h0540, 'h0800, 'h1111};
  int modes[5] = '{
      0,
      1 << MODE_DIODE_EMU,
      (1 << MODE_DIODE_EMU) | (1 << MODE_DUAL_EDGE),
      1 << MODE_DUAL_EDGE,
      1 << MODE_DIODE_EMU
  };
  int steps = 14;
  longint first;
  longint last;
  int pulsed;
  int model_skips;
  int dut_skips;
  int differ;
  int de_pulsed;
  int de_skips;
  void'($urandom(32'h5EED_0005));
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 44.0 : 61.3;
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h0800);
  ref_wr(ADDR_DE_THR, 'h8000);  // no current sample is below it, so only skipping stops a pulse
  ref_after_commit();
  ref_after_commit();
  for (int k = 0; k < NUM_PHASES; k++) ref_hs_rise[k].delete();
  tvr_ref_pkg::model.decisions.delete();
  tvr_ref_pkg::model.log_decisions = 1;
  ref_hs_watch = 1;
  first = tvr_ref_pkg::ref_cycle + 1;
  ref_arm();
  foreach (modes[m]) begin
    ref_after_commit();
    ref_wr(ADDR_PWM_MODE, modes[m]);
    for (int i = 0; i < steps; i++) begin
      ref_cycles(60 + int'($urandom_range(0, 440)));
      ref_wr(ADDR_DUTY_OL, duties[$urandom_range(0, 7)]);
    end
  end
  ref_cycles(2 * ref_period_cycles(PERIOD_RESET));
  last = tvr_ref_pkg::ref_cycle - 8;
  tvr_ref_pkg::model.log_decisions = 0;
  ref_hs_watch = 0;

  // every decided pulse of the window against the turn-ons seen in its period
  pulsed = 0;
  model_skips = 0;
  dut_skips = 0;
  differ = 0;
  de_pulsed = 0;
  de_skips = 0;
  foreach (tvr_ref_pkg::model.decisions[i]) begin
    tvr_ref_pkg::ref_decision_t d;
    longint from;
    longint upto;
    bit seen;
    d = tvr_ref_pkg::model.decisions[i];
    from = d.start >>> 9;
    upto = (d.start + 16 * d.period) >>> 9;
    if (from < first || upto > last) continue;
    seen = 0;
    for (int j = 0; j < ref_hs_rise[d.phase].size(); j++)
    if (ref_hs_rise[d.phase][j] >= from && ref_hs_rise[d.phase][j] < upto) seen = 1;
    if (d.skipped) model_skips++;
    else pulsed++;
    if (d.diode_emu && d.skipped) de_skips++;
    if (d.diode_emu && !d.skipped) de_pulsed++;
    if (!seen) dut_skips++;
    if (seen == d.skipped) begin
      differ++;
      if (differ <= 5)
        $display(
            "ref: phase %0d period %0d starting at %.4f: model %s, gates %s",
            d.phase,
            d.index,
            real'(d.start) / 512.0,
            d.skipped ? "skips" : "pulses",
            seen ? "pulse" : "skip"
        );
    end
  end
  ref_disarm(longint'(3 * pulsed));
  $display("ref: %0d pulses decided, %0d skipped by the model, %0d without a turn-on at the gates",
           pulsed + model_skips, model_skips, dut_skips);
  $display("ref: in diode emulation %0d pulses and %0d skips, %0d on-times raised to TON_MIN",
           de_pulsed, de_skips, tvr_ref_pkg::model.at_ton_min);
  if (differ != 0)
    ref_fail($sformatf(
             "%0d pulses differ from the model, %0d skipped against %0d expected",
             differ,
             dut_skips,
             model_skips
             ));
  if (model_skips != de_skips) ref_fail("the model skipped a pulse in synchronous switching");
  if (de_skips < 4 * int'(NUM_PHASES) || de_pulsed < 4 * int'(NUM_PHASES))
    ref_fail($sformatf(
             "%0d skips and %0d pulses in diode emulation, the threshold is not crossed enough",
             de_skips,
             de_pulsed
             ));
  if (tvr_ref_pkg::model.at_ton_min == 0)
    ref_fail("no on-time was raised to TON_MIN in synchronous switching");
endtask

// DUTY LATENCY
// The compensator is made memoryless (b0 only) and the forced error samples step
// through 127 values, one per cycle, so every duty names the sample it came from.
int ref_duty_seen[longint];
bit ref_mon_run;
bit ref_adc_jitter;  // random ADC latency, so that samples also arrive close together
int ref_adc_latency_max;
int ref_start_cycles;

task automatic ref_latency_monitor();
  while (ref_mon_run) begin
    @(negedge clk);
    ref_duty_seen[tvr_ref_pkg::ref_cycle] = int'(dut.u_dpwm.u_ontime.duty_r);
    ref_eadc_force = 8'(1 + tvr_ref_pkg::ref_cycle % 127);
    if (dut.u_adc_fe.i_en && (|dut.u_adc_fe.i_phase_start)) ref_start_cycles++;
    tvr_tb_pkg::eadc_latency = ref_adc_jitter ? $urandom_range(4, ref_adc_latency_max) : 4;
  end
endtask

task automatic ref_test_latency();
  localparam int B0 = 64 * 65536;  // 64 duty LSB per mV
  localparam int SEARCH = 64;  // edges searched for the duty of a sample
  localparam int HOLD_PERIODS = 16;
  int counts[$];
  int used = 0;
  int unused = 0;
  int worst = 0;
  int first_capture;
  int last_capture;
  int auto_periods = 0;
  longint window_begin;
  longint window_end;
  logic [31:0] value;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int period_cycles;
  int strobes_before;
  int starts_before;
  void'($urandom(32'h5EED_0002));
  period_cycles = ref_period_cycles(PERIOD_MIN);
  ref_adc_latency_max = 4 + 2 * period_cycles / int'(NUM_PHASES);  // two start spacings
  ref_start_open_loop(PERIOD_MIN, NUM_PHASES, 'h1111);
  for (int i = 0; i < NUM_COEF; i++) ref_wr(ADDR_COEF_BASE + 12'(COEF_BANK_STRIDE + 4 * i), 0);
  ref_wr(ADDR_COEF_BASE + 12'(COEF_BANK_STRIDE + 4 * COEF_B0), B0);
  ref_wr(ADDR_COEF_SEL, 1);
  ref_wr(ADDR_PH_ADD_THR, 32'hFFFF);  // always above, so auto mode adds
  ref_wr(ADDR_PH_DROP_THR, 32'h8000);  // never below
  ref_wr(ADDR_PH_DWELL, 1);

  ref_eadc_force = 8'sd10;
  force eadc_data = ref_eadc_force;
  ref_duty_seen.delete();
  ref_adc_jitter = 0;
  ref_start_cycles = 0;
  ref_mon_run = 1;
  fork
    ref_latency_monitor();
  join_none
  ref_wr(ADDR_CTRL, (1 << CTRL_EN) | (1 << CTRL_CAL_EN));
  ref_cycles(4 * period_cycles);
  ref_wr(ADDR_IRQ_STATUS, 1 << IRQ_SAMPLE_DROP);
  ref_rd(ADDR_SAMPLE_DROP_CNT, drops_before);
  window_begin   = tvr_ref_pkg::ref_cycle;
  first_capture  = tvr_ref_pkg::model.capture_edges.size();
  strobes_before = int'(tvr_tb_pkg::eadc_strobes);
  starts_before  = ref_start_cycles;

  // manual count changes at 2 MHz, then auto-mode adds from one phase
  if (NUM_PHASES >= 12) counts = '{6, 12};
  counts = {counts, '{4, 3, 4, 1}};
  ref_cycles(HOLD_PERIODS * period_cycles);
  foreach (counts[i]) begin
    if (counts[i] > int'(NUM_PHASES)) continue;
    ref_wr(ADDR_PHASE_CNT, counts[i]);
    ref_cycles(HOLD_PERIODS * period_cycles);
  end
  ref_wr(ADDR_CTRL, (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_AUTO_PH));
  do begin
    ref_cycles(period_cycles);
    ref_rd(ADDR_ACTIVE_PH, value);
    auto_periods++;
  end while (int'(value[PH_CNT_W-1:0]) != int'(NUM_PHASES) && auto_periods < 200);
  if (int'(value[PH_CNT_W-1:0]) != int'(NUM_PHASES))
    ref_fail($sformatf("auto mode reached %0d phases, not %0d", value[PH_CNT_W-1:0], NUM_PHASES));
  ref_cycles(HOLD_PERIODS * period_cycles);
  ref_adc_jitter = 1;
  ref_cycles(HOLD_PERIODS * period_cycles);
  ref_adc_jitter = 0;
  ref_cycles(HOLD_PERIODS * period_cycles);

  window_end = tvr_ref_pkg::ref_cycle;
  ref_rd(ADDR_SAMPLE_DROP_CNT, drops_after);
  last_capture = tvr_ref_pkg::model.capture_edges.size();
  ref_cycles(SEARCH + 8);
  ref_mon_run = 0;
  @(negedge clk);
  release eadc_data;

  // each capture of the window against the duty register
  for (int i = first_capture; i < last_capture; i++) begin
    longint e0 = tvr_ref_pkg::model.capture_edges[i];
    int x = tvr_ref_pkg::model.capture_values[i];
    int expected = 64 * x;
    int landed = -1;
    if (e0 < window_begin || e0 > window_end) continue;
    if (!ref_duty_seen.exists(e0 - 1) || !ref_duty_seen.exists(e0 + longint'(SEARCH))) begin
      ref_fail($sformatf("no duty record around the capture at edge %0d", e0));
      break;
    end
    if (x < 1 || x > 127 || ref_duty_seen[e0-1] == expected) begin
      ref_fail($sformatf("sample %0d captured at edge %0d cannot be told apart", x, e0));
      break;
    end
    for (int l = 0; l <= SEARCH; l++) begin
      if (ref_duty_seen[e0+longint'(l)] == expected) begin
        landed = l;
        break;
      end
    end
    if (landed < 0) begin
      unused++;
      continue;
    end
    used++;
    if (landed > worst) worst = landed;
    if (landed > int'(DUTY_LAT_MAX))
      ref_fail($sformatf(
               "sample %0d captured at edge %0d: duty latched after %0d edges", x, e0, landed));
  end
  $display(
      "ref: %0d samples used, %0d unused, SAMPLE_DROP_CNT %0d to %0d, %0d periods of auto adds",
      used, unused, drops_before, drops_after, auto_periods);
  $display("ref: %0d cycles with period starts, %0d strobes", ref_start_cycles - starts_before,
           int'(tvr_tb_pkg::eadc_strobes) - strobes_before);
  $display("ref: maximum latency %0d edges", worst);
  if (drops_before != 0) ref_fail($sformatf("SAMPLE_DROP_CNT %0d after its clear", drops_before));
  if (int'(drops_after - drops_before) != unused)
    ref_fail(
        $sformatf(
        "SAMPLE_DROP_CNT counted %0d drops, %0d samples unused", drops_after - drops_before, unused
        ));
  if (unused == 0) ref_fail("no sample was dropped while the ADC latency varied");
  if (used < 400) ref_fail($sformatf("only %0d samples timed", used));
endtask

// SETPOINT RAMP IN RUN
task automatic ref_test_ramp();
  bit delay_ok[5] = '{1, 1, 1, 1, 1};
  logic [31:0] value;
  longint checked = 0;
  longint done_edge;
  longint irq_edge;
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_wait_ramp_rest(value);
  ref_wr(ADDR_IRQ_STATUS, 32'h1FF);
  ref_wr(ADDR_IRQ_ENABLE, 1 << IRQ_RAMP_DONE);
  ref_cycles(4);
  tvr_ref_pkg::model.sp_sync(int'(value[11:0]), 0);
  if (irq) ref_fail("interrupt pending previous the ramp");

  // up at VID_SLEW 20, then a DVFS retarget during the ramp
  fork
    begin
      ref_wr(ADDR_VID_TARGET, 'h708);
      ref_wr(ADDR_VID_SLEW, 20);
      ref_cycles(1500);
      u_dvfs.request('h6A0);
    end
    ref_track_ramp(delay_ok, checked, 40000, done_edge, irq_edge);
  join
  if (irq_edge < 0) ref_fail("RAMP_DONE never raised the interrupt");
  else if (irq_edge < done_edge + 1 || irq_edge > done_edge + 2)
    ref_fail($sformatf("interrupt at edge %0d, last code landed at edge %0d", irq_edge, done_edge));

  // down at VID_SLEW 424, then a target equal to the ramp code
  ref_wr(ADDR_IRQ_STATUS, 32'h1FF);
  ref_cycles(4);
  fork
    begin
      ref_wr(ADDR_VID_SLEW, 424);
      ref_wr(ADDR_VID_TARGET, 'h500);
    end
    ref_track_ramp(delay_ok, checked, 20000, done_edge, irq_edge);
  join
  ref_wr(ADDR_IRQ_STATUS, 32'h1FF);
  ref_cycles(4);
  fork
    ref_wr(ADDR_VID_TARGET, 'h500);
    ref_track_ramp(delay_ok, checked, 200, done_edge, irq_edge);
  join
  if (irq_edge < 0) ref_fail("a target equal to the ramp code raised no RAMP_DONE");

  begin
    int delay = -1;
    for (int d = 4; d >= 0; d--) if (delay_ok[d]) delay = d;
    $display("ref: %0d ramp cycles checked, reference delay %0d", checked, delay);
    if (delay < 0) ref_fail("o_ref_code follows the ramp model at no fixed delay of 0 to 4");
  end
  ref_rd(ADDR_VID_STATUS, value);
  if (value[11:0] != 12'h500 || value[27:16] != 'h500)
    ref_fail($sformatf("VID_STATUS 0x%08h after the ramps", value));
endtask

task automatic ref_wait_ramp_rest(output logic [31:0] value);
  int waited = 0;
  forever begin
    ref_rd(ADDR_VID_STATUS, value);
    if (value[11:0] == 12'(BOOT_VID_RESET) && value[27:16] == 12'(BOOT_VID_RESET)) break;
    if (waited > 20000) begin
      ref_fail($sformatf("VID_STATUS 0x%08h, soft start not finished", value));
      break;
    end
    ref_cycles(64);
    waited += 64;
  end
endtask

// Compare o_ref_code with the model at every delay from 0 to 4 until the ramp has been
// at rest for 16 cycles; a delay stays a candidate only while every cycle matches.
task automatic ref_track_ramp(inout bit delay_ok[5], inout longint checked, input int timeout,
                              output longint done_edge, output longint irq_edge);
  int rest = 0;
  int waited = 0;
  bit started = 0;
  int done_seen = tvr_ref_pkg::model.sp_done.size();
  done_edge = -1;
  irq_edge  = -1;
  while (waited < timeout) begin
    longint c;
    @(negedge clk);
    c = tvr_ref_pkg::ref_cycle;
    waited++;
    for (int d = 0; d < 5; d++)
    if (int'(ref_code) != tvr_ref_pkg::model.sp_code(c - longint'(d))) delay_ok[d] = 0;
    checked++;
    if (irq && irq_edge < 0) irq_edge = c;
    if (tvr_ref_pkg::model.sp_done.size() > done_seen) begin
      done_edge = tvr_ref_pkg::model.sp_done[done_seen];
      done_seen++;
    end
    if (tvr_ref_pkg::model.sp_r != tvr_ref_pkg::model.sp_t) started = 1;
    if (tvr_ref_pkg::model.sp_r == tvr_ref_pkg::model.sp_t && started) rest++;
    if (rest > 16 || (!started && waited > 100 && done_edge >= 0)) break;
  end
  if (waited >= timeout) ref_fail("ramp did not settle in the model");
  if (!delay_ok[0] && !delay_ok[1] && !delay_ok[2] && !delay_ok[3] && !delay_ok[4])
    ref_fail($sformatf(
             "o_ref_code %0d at edge %0d, model ramp code %0d",
             ref_code,
             tvr_ref_pkg::ref_cycle,
             tvr_ref_pkg::model.sp_r
             ));
endtask

// OVP RESPONSE, LOG AND HICCUP
task automatic ref_test_fault_ovp();
  localparam int HICCUP = 2;  // units of 1024 cycles
  longint qualify = -1;
  longint gates_low = -1;
  longint fault_rise = -1;
  longint fault_fall = -1;
  int bad_count = 0;
  int first = 0;
  logic [31:0] value;
  ref_eadc_force = 8'sd0;
  force eadc_data = ref_eadc_force;
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1111);
  ref_wr(ADDR_HICCUP_CFG, (3 << 16) | HICCUP);
  ref_wr(ADDR_OVP_CFG, (2 << 8) | 100);
  ref_wr(ADDR_CTRL,
         (1 << CTRL_EN) | (1 << CTRL_OPEN_LOOP) | (1 << CTRL_CAL_EN) | (1 << CTRL_HICCUP_EN));
  ref_wr(ADDR_PROT_EN, 1 << PROT_OVP);
  ref_cycles(200);
  if (fault) ref_fail("fault latch set before the overvoltage");

  // two samples at -110 mV qualify on the second capture
  first = tvr_ref_pkg::model.capture_edges.size();
  ref_eadc_force = -8'sd110;
  while (qualify < 0) begin
    @(negedge clk);
    if (tvr_ref_pkg::model.capture_edges.size() >= first + 2)
      qualify = tvr_ref_pkg::model.capture_edges[first+1];
  end
  ref_eadc_force = 8'sd0;

  // gates, latch and the hiccup wait
  while (tvr_ref_pkg::ref_cycle < qualify + HICCUP * 1024 + 200) begin
    longint c;
    @(negedge clk);
    c = tvr_ref_pkg::ref_cycle;
    if (gates_low < 0 && hs_en == '0 && ls_en == '0) gates_low = c;
    if (gates_low >= 0 && (hs_en != '0 || ls_en != '0) && fault) bad_count++;
    if (fault_rise < 0 && fault) fault_rise = c;
    if (fault_rise >= 0 && fault_fall < 0 && !fault) fault_fall = c;
  end
  $display("ref: qualifying capture at edge %0d, gates low at %0d, latch %0d to %0d", qualify,
           gates_low, fault_rise, fault_fall);
  if (gates_low < 0 || gates_low > qualify + 3)
    ref_fail($sformatf("gates low at edge %0d, qualifying capture at edge %0d", gates_low, qualify
             ));
  if (bad_count != 0) ref_fail("a gate switched while the latch was set");
  if (fault_rise < 0 || fault_rise > qualify + 3)
    ref_fail($sformatf("latch set at edge %0d, qualifying capture at edge %0d", fault_rise, qualify
             ));
  if (fault_fall < 0) ref_fail("the hiccup never cleared the latch");
  else if (fault_fall - fault_rise < HICCUP * 1024 - 1 || fault_fall - fault_rise > HICCUP * 1024 + 1)
    ref_fail($sformatf(
             "latch held %0d cycles, hiccup time is %0d", fault_fall - fault_rise, HICCUP * 1024));

  // log
  ref_rd(ADDR_FAULT_LOG, value);
  if (value[3:0] != 4'(FLT_OVP) || !value[16])
    ref_fail($sformatf("FAULT_LOG 0x%08h after an OVP", value));
  ref_rd(ADDR_FAULT_TIME, value);
  $display("ref: FAULT_TIME %0d", value);
  if (longint'(value) < qualify - 1 || longint'(value) > fault_rise + 1)
    ref_fail($sformatf(
             "FAULT_TIME %0d, qualifying capture at edge %0d, latch seen at %0d",
             value,
             qualify,
             fault_rise
             ));

  // restart and retry count
  ref_rd(ADDR_PROT_STATUS, value);
  if (value[7:0] != 1) ref_fail($sformatf("PROT_STATUS 0x%08h after one hiccup", value));
  ref_wait_rail(int'(RAIL_RUN), 60000);
  ref_rd(ADDR_PROT_STATUS, value);
  if (value[7:0] != 0) ref_fail($sformatf("PROT_STATUS 0x%08h back in run", value));
  release eadc_data;
endtask

// PHASE RE-ADDED UNDER ITS OWN LAST PULSE
// A 250 kHz pulse of a dropped phase can run past the starts of several 2 MHz or 1 MHz
// periods. Phases are dropped and added back at the next commit, with the short period in
// force from the drop or only from the add, so a re-added pulse starts before or after
// S + 16*P of the dropped one, and the arming after it comes while that pulse is live.
task automatic ref_test_readd_short();
  int shorts[2] = '{6800, 13600};
  int duties[2] = '{'h6000, 'hA000};
  int fewer[2];
  longint expected = 0;
  fewer[0] = int'(NUM_PHASES) - 1;
  fewer[1] = 1;
  ref_start_open_loop(54400, NUM_PHASES, duties[0]);
  ref_arm();
  foreach (shorts[j]) begin
    for (int i = 0; i < 4; i++) begin
      bit period_first;
      period_first = (i < 2);
      ref_after_commit();
      ref_wr(ADDR_DUTY_OL, duties[i%2]);
      ref_after_commit();
      if (period_first) ref_wr(ADDR_PERIOD, shorts[j]);
      ref_wr(ADDR_PHASE_CNT, fewer[i%2]);
      ref_after_commit();
      if (!period_first) ref_wr(ADDR_PERIOD, shorts[j]);
      ref_wr(ADDR_PHASE_CNT, NUM_PHASES);
      repeat (8) ref_after_commit();
      ref_wr(ADDR_PERIOD, 54400);
      repeat (2) ref_after_commit();
      expected += longint'(4 * 8 * NUM_PHASES);
    end
  end
  ref_cycles(ref_period_cycles(54400));
  ref_disarm(expected);
endtask

// DISPATCH
task automatic run_ref_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "ref_edge_ol_40": ref_test_edge_ol(40.0, 40.0, 40.0);
    "ref_edge_ol_63": ref_test_edge_ol(63.0, 63.0, 63.0);
    "ref_edge_ol_frac": ref_test_edge_ol(47.37, 47.37, 47.37);
    "ref_edge_ol_mixed": ref_test_edge_ol(40.0, 63.0, 51.73);
    "ref_duty_steps": ref_test_duty_steps();
    "ref_edge_dual": ref_test_edge_dual();
    "ref_period_change": ref_test_period_change();
    "ref_latency": ref_test_latency();
    "ref_ramp": ref_test_ramp();
    "ref_fault_ovp": ref_test_fault_ovp();
    "ref_edge_matrix_40": ref_test_edge_matrix(40.0, 40.0, 0.0);
    "ref_edge_matrix_63": ref_test_edge_matrix(63.0, 63.0, 0.0);
    "ref_edge_matrix_drift": ref_test_edge_matrix(47.37, 56.21, 20.0);
    "ref_dual_commit": ref_test_dual_commit();
    "ref_dither": ref_test_dither(0);
    "ref_dither_dual": ref_test_dither(1);
    "ref_clamps": ref_test_clamps();
    "ref_edge_wrap": ref_test_edge_wrap();
    "ref_first_period": ref_test_first_period();
    "ref_short_low": ref_test_short_low();
    "ref_pulse_skip": ref_test_pulse_skip();
    "ref_sample_replace": ref_test_sample_replace();
    "ref_readd_short": ref_test_readd_short();
    default: found = 0;
  endcase
endtask

// SAMPLE REPLACEMENT
// Strobes at least 17 cycles apart and converter latencies of 2 to 12 cycles leave captures
// at least 7 edges apart, which never queues two samples behind a third. So the ADC model
// here holds the first strobe of a group until the next ones have converted, and they arrive
// on consecutive edges. That is outside the converter's latency range and is done only to
// reach the compensator's rules for waiting samples.
int ref_replace_strobes;  // strobes to give the pattern
int ref_replace_index;
int ref_replace_spacing;  // cycles between strobes
longint ref_arrivals[$];  // cycles with a sample into the compensator
longint ref_outputs[$];  // cycles with a compensator output

// Groups of four strobes alternate between queueing the next two and the next one.
task automatic ref_replace_monitor();
  while (ref_mon_run) begin
    @(negedge clk);
    ref_duty_seen[tvr_ref_pkg::ref_cycle] = int'(dut.u_dpwm.u_ontime.duty_r);
    ref_eadc_force = 8'(1 + tvr_ref_pkg::ref_cycle % 127);
    if (dut.err_valid === 1'b1) ref_arrivals.push_back(tvr_ref_pkg::ref_cycle);
    if (dut.duty_valid === 1'b1) ref_outputs.push_back(tvr_ref_pkg::ref_cycle);
    if (eadc_strobe === 1'b1) begin
      int queued;
      queued = (ref_replace_index % 8 < 4) ? 2 : 1;
      if (ref_replace_index < ref_replace_strobes && ref_replace_index % 4 == 0)
        tvr_tb_pkg::eadc_latency = queued * ref_replace_spacing + 8;
      else tvr_tb_pkg::eadc_latency = 4;
      if (ref_replace_index < ref_replace_strobes) ref_replace_index++;
    end
  end
endtask

task automatic ref_test_sample_replace();
  localparam int B0 = 64 * 65536;  // 64 duty LSB per mV
  localparam int SEARCH = 64;
  localparam int GROUPS = 16;
  localparam int NEXT_OUTPUT = 13;  // cycles from an output to the next one at the earliest
  // A used sample latches its duty within 16 edges and the next partial sum takes 13 cycles,
  // so a capture this long after the previous one finds the compensator idle.
  localparam int ISOLATED = 32;
  int period_cycles;
  int first_capture;
  int last_capture;
  int first_in = -1;
  int landed[$];
  longint captures[$];
  longint arrivals[$];
  int delay;
  int runs = 0;
  int replaced = 0;
  int expired = 0;
  int waited_used = 0;
  int unused = 0;
  int worst = 0;
  int waited = 0;
  int next_arrival;
  int next_output;
  int progress;  // sample in progress, or -1
  int waiting;  // waiting sample, or -1
  longint last_output;
  bit expect_used[$];
  longint window_begin;
  longint window_end;
  longint record_end;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  logic [31:0] status;
  period_cycles = ref_period_cycles(PERIOD_MIN);
  ref_replace_spacing = (period_cycles + 3) / 4;
  ref_start_open_loop(PERIOD_MIN, 4, 'h1111);
  for (int i = 0; i < NUM_COEF; i++) ref_wr(ADDR_COEF_BASE + 12'(COEF_BANK_STRIDE + 4 * i), 0);
  ref_wr(ADDR_COEF_BASE + 12'(COEF_BANK_STRIDE + 4 * COEF_B0), B0);
  ref_wr(ADDR_COEF_SEL, 1);

  ref_eadc_force = 8'sd10;
  force eadc_data = ref_eadc_force;
  ref_duty_seen.delete();
  ref_arrivals.delete();
  ref_outputs.delete();
  ref_replace_strobes = 0;
  ref_replace_index = 0;
  tvr_tb_pkg::eadc_latency = 4;
  ref_mon_run = 1;
  fork
    ref_replace_monitor();
  join_none
  ref_wr(ADDR_CTRL, (1 << CTRL_EN) | (1 << CTRL_CAL_EN));
  ref_cycles(4 * period_cycles);
  ref_wr(ADDR_IRQ_STATUS, 1 << IRQ_SAMPLE_DROP);
  ref_rd(ADDR_SAMPLE_DROP_CNT, drops_before);
  window_begin  = tvr_ref_pkg::ref_cycle;
  first_capture = tvr_ref_pkg::model.capture_edges.size();

  // the latency pattern, then two periods at a fixed latency
  ref_cycles(2 * period_cycles);
  ref_replace_strobes = 4 * GROUPS;
  while (ref_replace_index < ref_replace_strobes && waited < (GROUPS + 4) * period_cycles) begin
    ref_cycles(1);
    waited++;
  end
  if (ref_replace_index < ref_replace_strobes)
    ref_fail($sformatf("only %0d strobes in %0d cycles", ref_replace_index, waited));
  ref_cycles(2 * period_cycles);
  window_end = tvr_ref_pkg::ref_cycle;
  ref_rd(ADDR_SAMPLE_DROP_CNT, drops_after);
  ref_rd(ADDR_IRQ_STATUS, status);
  last_capture = tvr_ref_pkg::model.capture_edges.size();
  ref_cycles(SEARCH + 8);
  ref_mon_run = 0;
  @(negedge clk);
  record_end = tvr_ref_pkg::ref_cycle - 2;
  release eadc_data;
  tvr_tb_pkg::eadc_latency = 4;

  // where each capture of the window reached the duty register
  for (int i = first_capture; i < last_capture; i++) begin
    longint e0 = tvr_ref_pkg::model.capture_edges[i];
    int x = tvr_ref_pkg::model.capture_values[i];
    int expected = 64 * x;
    int found = -1;
    if (e0 < window_begin || e0 > window_end) continue;
    if (!ref_duty_seen.exists(e0 - 1) || !ref_duty_seen.exists(e0 + longint'(SEARCH))) begin
      ref_fail($sformatf("no duty record around the capture at edge %0d", e0));
      return;
    end
    if (x < 1 || x > 127 || ref_duty_seen[e0-1] == expected) begin
      ref_fail($sformatf("sample %0d captured at edge %0d cannot be told apart", x, e0));
      return;
    end
    for (int l = 0; l <= SEARCH; l++) begin
      if (ref_duty_seen[e0+longint'(l)] == expected) begin
        found = l;
        break;
      end
    end
    if (first_in < 0) first_in = i;
    captures.push_back(e0);
    landed.push_back(found);
    if (found < 0) unused++;
    else if (found > worst) worst = found;
    if (found > int'(DUTY_LAT_MAX))
      ref_fail($sformatf("sample captured at edge %0d: duty latched after %0d edges", e0, found));
  end
  if (first_in <= 0 || captures[0] - tvr_ref_pkg::model.capture_edges[first_in-1] < longint'(ISOLATED)) begin
    ref_fail("the window does not open with the compensator idle");
    return;
  end

  // every capture reaches the compensator after the same number of edges
  foreach (ref_arrivals[i]) if (ref_arrivals[i] >= captures[0]) arrivals.push_back(ref_arrivals[i]);
  if (arrivals.size() < captures.size()) begin
    ref_fail($sformatf(
             "%0d captures but %0d samples into the compensator", captures.size(), arrivals.size()
             ));
    return;
  end
  delay = int'(arrivals[0] - captures[0]);
  foreach (captures[i])
    if (arrivals[i] - captures[i] != longint'(delay)) begin
      ref_fail($sformatf(
               "capture at edge %0d reaches the compensator after %0d edges, not %0d",
               captures[i],
               arrivals[i] - captures[i],
               delay
               ));
      return;
    end

  // The rules of the compensator, run over its inputs and outputs. A sample that arrives
  // while another is in progress waits, and a newer one replaces it. At an output the waiting
  // sample is used only if it arrived in the cycle before, and the other one expires.
  next_arrival = 0;
  next_output  = 0;
  while (next_output < ref_outputs.size() && ref_outputs[next_output] < arrivals[0]) next_output++;
  progress = -1;
  waiting = -1;
  last_output = -1000;
  foreach (arrivals[i]) expect_used.push_back(0);
  for (longint c = arrivals[0]; c <= record_end; c++) begin
    bit arrives;
    bit outputs;
    arrives = next_arrival < arrivals.size() && arrivals[next_arrival] == c;
    outputs = next_output < ref_outputs.size() && ref_outputs[next_output] == c;
    if (arrives && outputs) begin
      ref_fail($sformatf("sample arrives at the output in cycle %0d", c));
      return;
    end
    if (outputs) begin
      if (progress < 0) begin
        ref_fail($sformatf("compensator output in cycle %0d with no sample in progress", c));
        return;
      end
      progress = -1;
      if (waiting >= 0 && arrivals[waiting] == c - 1) begin
        progress = waiting;
        expect_used[waiting] = 1;
        waited_used++;
      end else if (waiting >= 0 && waiting < captures.size()) begin
        expired++;
      end
      waiting = -1;
      if (c - last_output < longint'(NEXT_OUTPUT))
        ref_fail($sformatf("outputs in cycles %0d and %0d", last_output, c));
      last_output = c;
      next_output++;
    end
    if (arrives) begin
      if (progress < 0) begin
        progress = next_arrival;
        expect_used[next_arrival] = 1;
        runs++;
      end else begin
        if (waiting >= 0 && waiting < captures.size()) replaced++;
        waiting = next_arrival;
      end
      next_arrival++;
    end
  end
  foreach (captures[i])
    if (expect_used[i] != (landed[i] >= 0))
      ref_fail($sformatf(
               "sample captured at edge %0d: %s, but the duty %s",
               captures[i],
               expect_used[i] ? "used" : "dropped",
               (landed[i] >= 0) ? $sformatf(
                   "took it after %0d edges", landed[i]
               ) : "never took it"
               ));

  $display(
      "ref: %0d captures, %0d edges to the compensator, %0d replaced, %0d expired, %0d waiting samples used",
      captures.size(), delay, replaced, expired, waited_used);
  $display("ref: SAMPLE_DROP_CNT %0d to %0d, maximum latency %0d edges", drops_before, drops_after,
           worst);
  if (drops_before != 0) ref_fail($sformatf("SAMPLE_DROP_CNT %0d after its clear", drops_before));
  if (replaced < GROUPS / 2)
    ref_fail($sformatf("%0d waiting samples replaced, expected at least %0d", replaced, GROUPS / 2
             ));
  if (unused != replaced + expired)
    ref_fail($sformatf(
             "%0d samples unused, %0d replaced and %0d expired expected", unused, replaced, expired
             ));
  if (int'(drops_after - drops_before) != replaced + expired)
    ref_fail($sformatf(
             "SAMPLE_DROP_CNT counted %0d drops, expected %0d",
             drops_after - drops_before,
             replaced + expired
             ));
  if (!status[IRQ_SAMPLE_DROP]) ref_fail("IRQ_STATUS.SAMPLE_DROP clear after the drops");
endtask
