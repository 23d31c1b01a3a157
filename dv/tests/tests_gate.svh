// HELPERS
// Writes a timing group under HOLD so that it lands at one commit. TOFF_MIN goes to its top
// first, so that every write in between keeps the three-way rule.
task automatic gate_timing(input int dt_rise, input int dt_fall, input int toff_min,
                           input int ton_min);
  logic [31:0] ctrl;
  ctrl = (1 << CTRL_EN) | (1 << CTRL_OPEN_LOOP) | (1 << CTRL_CAL_EN);
  while (tvr_ref_pkg::model.next_commit() - tvr_ref_pkg::ref_cycle < 40) @(posedge clk);
  ref_wr(ADDR_CTRL, ctrl | (1 << CTRL_HOLD));
  ref_wr(ADDR_TOFF_MIN, 1023);
  ref_wr(ADDR_DT_RISE, dt_rise);
  ref_wr(ADDR_DT_FALL, dt_fall);
  ref_wr(ADDR_TOFF_MIN, toff_min);
  ref_wr(ADDR_TON_MIN, ton_min);
  while (tvr_ref_pkg::model.next_commit() - tvr_ref_pkg::ref_cycle < 12) @(posedge clk);
  ref_wr(ADDR_CTRL, ctrl);
endtask

function automatic void gate_report(input string what);
  $display("gate: %s: %0d intervals, %0d against the schedule, %0d dead-time checks, %0d too short",
           what, tvr_ref_pkg::gate_spans, tvr_ref_pkg::gate_spans_plain,
           tvr_ref_pkg::gate_dead_checks, tvr_ref_pkg::gate_short);
  $display("gate: shortest HS on %.4f, HS off %.4f, LS on %.4f, LS off %.4f cycles (all intervals)",
           tvr_ref_pkg::gate_min_any[1][1], tvr_ref_pkg::gate_min_any[1][0],
           tvr_ref_pkg::gate_min_any[0][1], tvr_ref_pkg::gate_min_any[0][0]);
  $display("gate: shortest HS on %.4f, HS off %.4f, LS on %.4f, LS off %.4f cycles (no override)",
           tvr_ref_pkg::gate_min_plain[1][1], tvr_ref_pkg::gate_min_plain[1][0],
           tvr_ref_pkg::gate_min_plain[0][1], tvr_ref_pkg::gate_min_plain[0][0]);
endfunction

// DROPPED PHASE IN DUAL-EDGE MODE
// At full duty the turn-off of every pulse sits on its bound S + 16*P - 8*TOFF_MIN, so the
// last low-side pulse of a dropped phase runs from DT_FALL after it to S + 16*P. DT_FALL walks
// from below TOFF_MIN/2 to above it, across the change edges of the runt-pair rule, and each
// phase is dropped alone, then all but phase 0, and added back. The model checks every edge.
task automatic gate_test_dual_drop(input bit diode);
  int dt_fall[9] = '{150, 168, 184, 192, 200, 208, 216, 232, 300};
  int count = int'(NUM_PHASES);
  logic [31:0] mode;
  longint expected = 0;
  mode = (1 << MODE_DUAL_EDGE) | (32'(diode) << MODE_DIODE_EMU);
  ref_wr(ADDR_PWM_MODE, mode);
  ref_start_open_loop(PERIOD_RESET, count, 'hFFFF);
  if (ref_failed) return;
  gate_timing(40, dt_fall[0], 400, 272);
  repeat (2) ref_after_commit();
  ref_arm();
  foreach (dt_fall[i]) begin
    gate_timing(40, dt_fall[i], 400, 272);
    ref_after_commit();
    ref_wr(ADDR_PHASE_CNT, count - 1);
    repeat (3) ref_after_commit();
    ref_wr(ADDR_PHASE_CNT, (i % 2 == 0) ? 1 : count);
    repeat (3) ref_after_commit();
    ref_wr(ADDR_PHASE_CNT, count);
    repeat (3) ref_after_commit();
    expected += longint'(6 * count);
  end
  ref_cycles(ref_period_cycles(PERIOD_RESET));
  ref_disarm(expected);
  $display("gate: %0d last low-side pulses of dropped phases left out",
           tvr_ref_pkg::model.tails_left_out);
  if (tvr_ref_pkg::model.tails_left_out == 0)
    ref_fail("no last low-side pulse of a dropped phase met the runt-pair rule");
  gate_report("dual-edge drops");
endtask

// REGISTER LIMITS
// Dead times and minimum times at the edges of the legal range, in each switching mode, at
// full, zero and middle duty, with a phase drop and add-back for each. The interval check
// judges every pulse, and the model checks every edge, with the pulses that the two-edge rule
// leaves out or holds.
typedef struct {
  int dt_rise;
  int dt_fall;
  int toff_min;
  int ton_min;
} gate_limit_t;

task automatic gate_test_limits(input bit dual);
  gate_limit_t limits[$];
  int duties[3] = '{'hFFFF, 'h0000, 'h0800};
  int modes[3];
  int count = int'(NUM_PHASES);
  int only_limit;
  int only_mode;
  longint expected = 0;
  // +GATE_LIMIT and +GATE_MODE pick one combination to reproduce a failure
  if (!$value$plusargs("GATE_LIMIT=%d", only_limit)) only_limit = -1;
  if (!$value$plusargs("GATE_MODE=%d", only_mode)) only_mode = -1;
  limits.push_back('{8, 8, 16, 0});
  limits.push_back('{8, 500, 508, 16});
  limits.push_back('{500, 8, 508, 64});
  limits.push_back('{511, 511, 1022, 1023});
  limits.push_back('{100, 100, 265, 65});
  limits.push_back('{60, 200, 530, 65});
  limits.push_back('{60, 201, 530, 33});
  limits.push_back('{136, 136, 272, 300});
  limits.push_back('{8, 255, 263, 1});
  modes[0] = 32'(dual) << MODE_DUAL_EDGE;
  modes[1] = modes[0] | (1 << MODE_DIODE_EMU);
  modes[2] = modes[0] | (1 << MODE_DITHER);
  ref_start_open_loop(6800, count, 'h0800);
  if (ref_failed) return;
  ref_arm();
  foreach (modes[m]) begin
    if (only_mode >= 0 && m != only_mode) continue;
    ref_wr(ADDR_PWM_MODE, modes[m]);
    foreach (limits[i]) begin
      if (only_limit >= 0 && i != only_limit) continue;
      tb_info($sformatf(
              "gate: PWM_MODE %0d, PERIOD %0d, DT_RISE %0d, DT_FALL %0d, TOFF_MIN %0d, TON_MIN %0d",
              modes[m],
              (i % 2 == 0) ? 6800 : 13600,
              limits[i].dt_rise,
              limits[i].dt_fall,
              limits[i].toff_min,
              limits[i].ton_min
              ));
      ref_wr(ADDR_PERIOD, (i % 2 == 0) ? 6800 : 13600);
      gate_timing(limits[i].dt_rise, limits[i].dt_fall, limits[i].toff_min, limits[i].ton_min);
      foreach (duties[d]) begin
        ref_wr(ADDR_DUTY_OL, duties[d]);
        repeat (2) ref_after_commit();
        ref_wr(ADDR_PHASE_CNT, (d == 1) ? 1 : count - 1);
        repeat (2) ref_after_commit();
        ref_wr(ADDR_PHASE_CNT, count);
        repeat (2) ref_after_commit();
      end
      expected += longint'(8 * count);
    end
  end
  ref_cycles(2 * ref_period_cycles(13600));
  ref_disarm(expected);
  $display(
      "gate: left out %0d high-side pulses, %0d low-side pulses between pulses, %0d tails; %0d changes held, %0d turn-ons committed late, %0d moved by the interlock",
      tvr_ref_pkg::model.hs_left_out, tvr_ref_pkg::model.ls_left_out,
      tvr_ref_pkg::model.tails_left_out, tvr_ref_pkg::model.held_changes,
      tvr_ref_pkg::model.commit_waits, tvr_ref_pkg::model.interlock_moves);
  gate_report(dual ? "dual-edge limits" : "trailing-edge limits");
  if (only_limit < 0 && only_mode < 0 && tvr_ref_pkg::gate_spans_plain < longint'(1000 * count))
    tb_error($sformatf(
             "only %0d intervals judged against the schedule", tvr_ref_pkg::gate_spans_plain));
endtask

// OVERRIDE RELEASES
// From a regulated rail with the duty frozen, OCP flag pulses, blanks with and without
// braking and overlaps start and end at random points of the pulses, and then faults are
// cleared by FAULT_CLR with hiccup off at random points.
task automatic gate_wait_random(input int span);
  wait_cycles(1 + int'($urandom_range(span)));
endtask

task automatic gate_test_release();
  bit ok;
  int e0;
  int period_cycles = int'(PERIOD_RESET) / 32;
  int ocp_pulses = 0;
  int blanks[2] = '{0, 0};
  int overlaps = 0;
  int restarts = 0;
  logic [31:0] ctrl_extra;
  ctrl_extra = 1 << CTRL_TR_EN;
  prot_bring_up(ctrl_extra, 100, 2.0, 300_000, ok);
  if (!ok) return;
  prot_settle(5.0);
  prot_open_loop(ctrl_extra);
  prot_flags_take();
  wr("OCP_CNT", 255);
  wr("TR_UP_SLOPE", 255);
  wr("TR_DN_SLOPE", 255);
  wr("TR_UP_LVL", 127);
  wr("TR_DN_LVL", 60);
  prot_settle(2.0);

  for (int i = 0; i < 36; i++) begin
    int kind = int'($urandom_range(3));
    gate_wait_random(period_cycles);
    case (kind)
      0: begin
        int k = int'($urandom_range(NUM_PHASES - 1));
        prot_flag_set(k, 1);
        wait_cycles(int'($urandom_range(12)));
        prot_flag_set(k, 0);
        ocp_pulses++;
      end
      1, 2: begin
        int width = 1 + int'($urandom_range(200));
        wr("TR_CTRL", (kind == 1) ? 1 : 0);
        wr("TR_BLANK_WIDTH", width);
        gate_wait_random(period_cycles);
        prot_inject(-65, 1, e0);
        wait_cycles(width + period_cycles);
        blanks[kind-1]++;
      end
      default: begin
        int width = 1 + int'($urandom_range(40));
        wr("TR_OVL_WIDTH", width);
        wr("TR_UP_LVL", 60);
        gate_wait_random(period_cycles);
        prot_inject(65, 1, e0);
        wr("TR_UP_LVL", 127);
        wait_cycles(width + period_cycles);
        overlaps++;
      end
    endcase
    // the rules arm again after 1 us of quiet samples
    prot_settle(1.5);
  end

  // back to closed loop, which restarts from the soft start without an overvoltage
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | ctrl_extra);
  prot_settle(5.0);
  wr("HICCUP_CFG", (3 << 16) | 2);
  for (int i = 0; i < 4; i++) begin
    gate_wait_random(period_cycles);
    prot_inject(-110, 2, e0);
    wait_cycles(200 + int'($urandom_range(2000)));
    if (fault !== 1'b1) tb_error("release: no fault after the overvoltage samples");
    gate_wait_random(period_cycles);
    wr("FAULT_CLR", 1 << FAULT_CLR_LATCH);
    wait_rail(RAIL_RUN, 200_000, ok);
    if (!ok) begin
      tb_error("release: no restart after FAULT_CLR.LATCH");
      break;
    end
    restarts++;
    prot_settle(3.0);
  end
  wait_cycles(4 * period_cycles);
  tb_info($sformatf(
          "gate: %0d OCP pulses, %0d blanks with BRAKE, %0d without, %0d overlaps, %0d restarts",
          ocp_pulses,
          blanks[0],
          blanks[1],
          overlaps,
          restarts
          ));
  gate_report("override releases");
endtask

task automatic run_gate_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "gate_dual_drop_de": gate_test_dual_drop(1);
    "gate_dual_drop_sync": gate_test_dual_drop(0);
    "gate_limits_te": gate_test_limits(0);
    "gate_limits_dual": gate_test_limits(1);
    "gate_release": gate_test_release();
    default: found = 0;
  endcase
endtask
