// UVP ARMING MONITOR
// The run entry is taken from the RAMP_DONE interrupt, the only one enabled, which lags the
// landing code by a cycle or two. UVP_RUN_SLACK covers that and the ramp pipeline.
localparam int UVP_RUN_SLACK = 6;
localparam int UVP_ARM_UNIT = 1024;  // cycles per UVP_ARM LSB

bit uvp_mon_on;
bit uvp_irq_q;
bit uvp_fault_q;
int uvp_run_edge;  // first edge with the interrupt seen high
int uvp_fault_edge;  // first edge with o_fault seen rising
int uvp_window_edge;  // first capture in run within +/-PG_WIN
int uvp_capture_edge[$];  // captures from the run entry on
int uvp_capture_value[$];
int uvp_pg_win = int'(PG_WIN_RESET);

always @(posedge clk) begin
  if (uvp_mon_on && started) begin
    if (irq === 1'b1 && !uvp_irq_q && uvp_run_edge < 0) uvp_run_edge = int'(cycle);
    if (uvp_run_edge >= 0 && eadc_valid === 1'b1) begin
      int value;
      value = int'(eadc_data);
      uvp_capture_edge.push_back(int'(cycle));
      uvp_capture_value.push_back(value);
      if (uvp_window_edge < 0 && value <= uvp_pg_win && value >= -uvp_pg_win)
        uvp_window_edge = int'(cycle);
    end
    if (fault === 1'b1 && !uvp_fault_q && uvp_fault_edge < 0) uvp_fault_edge = int'(cycle);
  end
  uvp_irq_q   = (irq === 1'b1);
  uvp_fault_q = (fault === 1'b1);
end

function automatic void uvp_mon_clear();
  uvp_run_edge = -1;
  uvp_fault_edge = -1;
  uvp_window_edge = -1;
  uvp_capture_edge.delete();
  uvp_capture_value.delete();
  uvp_mon_on = 1;
endfunction

// HELPERS
// Sample spacing in run, whole cycles: N samples per period of PERIOD / 32 cycles.
function automatic int uvp_gap_max(input int period, input int count);
  return (period + 32 * count - 1) / (32 * count) + 1;
endfunction

function automatic int uvp_gap_min(input int period, input int count);
  return period / (32 * count) - 1;
endfunction

// Capture edge of the count-th sample at or after edge from, -1 if not seen.
function automatic int uvp_nth_capture(input int from, input int count);
  int seen;
  seen = 0;
  foreach (uvp_capture_edge[i]) begin
    if (uvp_capture_edge[i] >= from) seen++;
    if (seen == count) return uvp_capture_edge[i];
  end
  return -1;
endfunction

// Newest capture before the edge at which o_fault was seen high, the qualifying edge.
function automatic int uvp_qualifying_edge();
  int q;
  q = -1;
  foreach (uvp_capture_edge[i]) if (uvp_capture_edge[i] < uvp_fault_edge) q = uvp_capture_edge[i];
  return q;
endfunction

// Waits for the RAMP_DONE interrupt edge by edge, so the run entry is exact.
task automatic uvp_wait_run(input int max_wait, output bit ok);
  ok = 0;
  for (int i = 0; i < max_wait; i++) begin
    @(posedge clk);
    if (uvp_run_edge >= 0) begin
      ok = 1;
      return;
    end
  end
  begin
    logic [31:0] status;
    logic [31:0] log_word;
    rd("STATUS", status);
    rd("FAULT_LOG", log_word);
    tb_error($sformatf(
             "RAMP_DONE not seen %0d cycles after the enable (vout %.1f mV, STATUS 0x%02h, FAULT_LOG 0x%05h)",
             max_wait,
             vout * 1000.0,
             status,
             log_word
             ));
  end
endtask

// Reset, plant and firmware set-up, then an enable in closed loop. A precharge of 0 starts
// from an empty output.
task automatic uvp_start(input int period, input int count, input real per_phase,
                         input real precharge, input int ss_slew, output bit ok);
  apply_reset(10);
  plant_precharge(precharge);
  load_set(per_phase * NUM_PHASES);
  stats_clear();
  u_apb.gap = 1;
  iadc_errors_set();
  iadc_correction_write();
  run_case(repo_path($sformatf("dv/tests/cases/main_comp_n%0d.txt", NUM_PHASES)));
  // below one sample per microsecond the 1 MHz banks are unstable
  if (count * int'(PERIOD_RESET) < period)
    run_case(repo_path(
             $sformatf("dv/tests/cases/uvp_comp_n%0d_%0d_%0d.txt", NUM_PHASES, period, count)));
  wr("PERIOD", period);
  wr("PHASE_CNT", count);
  wr("SS_SLEW", ss_slew);
  wr("IRQ_STATUS", 32'h1FF);
  wr("IRQ_ENABLE", 1 << IRQ_RAMP_DONE);
  uvp_pg_win = int'(PG_WIN_RESET);
  uvp_mon_clear();
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
  uvp_wait_run(600_000, ok);
endtask

task automatic uvp_expect_no_fault(input string what);
  logic [31:0] data;
  if (uvp_fault_edge >= 0) begin
    rd("FAULT_LOG", data);
    tb_error($sformatf(
             "%s: fault at edge %0d, %0d cycles into run (FAULT_LOG 0x%05h)",
             what,
             uvp_fault_edge,
             uvp_fault_edge - uvp_run_edge,
             data
             ));
  end
  expect_reg("FAULT_LOG", 0, 32'h1_0000);
endtask

// Checks a UVP trip against the expected qualifying edge range, the time stamp, the log and
// the gates. q_low and q_high bound the capture edge of the qualifying sample.
task automatic uvp_expect_trip(input int q_low, input int q_high, input string what);
  int q;
  logic [31:0] stamp;
  if (uvp_fault_edge < 0) begin
    logic [31:0] data;
    rd("FAULT_LOG", data);
    tb_error($sformatf("%s: no fault (FAULT_LOG 0x%05h)", what, data));
    return;
  end
  q = uvp_qualifying_edge();
  tb_info($sformatf(
          "%s: o_fault seen at edge %0d, qualifying capture %0d, expected %0d to %0d",
          what,
          uvp_fault_edge,
          q,
          q_low,
          q_high
          ));
  if (q < q_low || q > q_high)
    tb_error($sformatf(
             "%s: qualifying capture at edge %0d, expected from %0d to %0d", what, q, q_low, q_high
             ));
  prot_check_timing(q, 4, what);
  prot_expect_fault(int'(FLT_UVP), -1, what);
  rd("FAULT_TIME", stamp);
  tb_info($sformatf("%s: FAULT_TIME %0d", what, stamp));
  if (int'(stamp) < q - 1 || int'(stamp) > uvp_fault_edge + 1)
    tb_error($sformatf(
             "%s: FAULT_TIME %0d outside edges %0d to %0d", what, stamp, q - 1, uvp_fault_edge + 1
             ));
endtask

// START INTO AN OVERLOAD
// Every phase is held by its current limit (the OCP comparator) at 20 A against a sink of
// 40 A per phase, so the output stays near 0.1 V and never reaches the window. OCP_CNT is set
// to its top, 255 periods, so that the count fault comes later than the UVP timer.
task automatic test_uvp_arm_overload();
  localparam real LIMIT = 20.0;  // A per phase
  localparam real LOAD = 40.0;
  int arm;
  int deb;
  int bound;
  int q_low;
  int q_high;
  bit ok;
  logic [31:0] data;
  rd("UVP_ARM", data);
  if (data != UVP_ARM_RESET) tb_error($sformatf("UVP_ARM reads %0d after reset", data));
  arm = int'(UVP_ARM_RESET) * UVP_ARM_UNIT;
  deb = int'(UVP_CFG_RESET[15:8]);
  if (arm + 4 * PERIOD_RESET / 32 > 255 * PERIOD_RESET / 32)
    tb_error("UVP arming time longer than the OCP count");

  for (int k = 0; k < NUM_PHASES; k++) ocp_thr[k] = LIMIT;
  plant_precharge(0.0);
  load_set(LOAD * NUM_PHASES);
  stats_clear();
  u_apb.gap = 1;
  iadc_errors_set();
  iadc_correction_write();
  run_case(repo_path($sformatf("dv/tests/cases/main_comp_n%0d.txt", NUM_PHASES)));
  wr("OCP_CNT", 255);
  wr("SS_SLEW", 100);
  wr("IRQ_STATUS", 32'h1FF);
  wr("IRQ_ENABLE", 1 << IRQ_RAMP_DONE);
  uvp_pg_win = int'(PG_WIN_RESET);
  uvp_mon_clear();
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
  uvp_wait_run(600_000, ok);
  if (!ok) return;
  tb_info($sformatf(
          "overload: run at edge %0d, output %.1f mV, inductor current %.2f A",
          uvp_run_edge,
          vout * 1000.0,
          il[0]
          ));
  prot_mon_clear();

  // arming time, debounce samples at the sample interval, fault to gates
  bound = arm + deb * uvp_gap_max(PERIOD_RESET, NUM_PHASES) + 4;
  tb_info($sformatf(
          "overload: UVP_ARM %0d (%0d cycles), UVP_DEB %0d, gates low by %0d cycles into run",
          UVP_ARM_RESET,
          arm,
          deb,
          bound
          ));
  while (uvp_fault_edge < 0 && int'(cycle) < uvp_run_edge + UVP_RUN_SLACK + bound + 2000)
    @(posedge clk);
  wait_cycles(deb * uvp_gap_max(PERIOD_RESET, NUM_PHASES) + 20);
  if (uvp_window_edge >= 0)
    tb_error($sformatf("overload: a sample inside the window at edge %0d", uvp_window_edge));
  if (uvp_fault_edge >= 0 && uvp_fault_edge < uvp_run_edge - UVP_RUN_SLACK + arm)
    tb_error($sformatf(
             "overload: fault %0d cycles into run, before the arming time of %0d cycles",
             uvp_fault_edge - uvp_run_edge,
             arm
             ));
  q_low  = uvp_nth_capture(uvp_run_edge - UVP_RUN_SLACK + arm, deb);
  q_high = uvp_nth_capture(uvp_run_edge + UVP_RUN_SLACK + arm, deb);
  uvp_expect_trip(q_low, q_high, "overload");
  if (prot_off_since > uvp_run_edge + UVP_RUN_SLACK + bound)
    tb_error(
        $sformatf(
        "overload: gates low %0d cycles into run, bound %0d", prot_off_since - uvp_run_edge, bound
        ));
  for (int k = 0; k < NUM_PHASES; k++) ocp_thr[k] = 1.0e6;
endtask

// STARTS THAT MUST NOT TRIP
// 3 A per active phase at the reset SS_SLEW. Each start runs for twice the arming time after
// the run entry plus a margin. One phase cannot shed the charging current of the large
// build's bank at faster slews (60 A at SS_SLEW 40 falls at 5 A/us), and the output passes OVP.
task automatic uvp_start_clean(input int period, input int count, input real precharge);
  string what;
  bit ok;
  int span;
  int worst;
  what = $sformatf("start at PERIOD %0d, %0d of %0d phases, from %.2f V", period, count, NUM_PHASES,
                   precharge);
  uvp_start(period, count, 3.0 * count / NUM_PHASES, precharge, int'(SS_SLEW_RESET), ok);
  if (!ok) return;
  span = 2 * int'(UVP_ARM_RESET) * UVP_ARM_UNIT + 4 * period / 32;
  while (int'(cycle) < uvp_run_edge + span) @(posedge clk);
  worst = 0;
  foreach (uvp_capture_value[i]) if (uvp_capture_value[i] > worst) worst = uvp_capture_value[i];
  tb_info($sformatf(
          "%s: first sample in the window %0d cycles into run, highest error %0d mV, output %.1f mV",
          what,
          uvp_window_edge < 0 ? -1 : uvp_window_edge - uvp_run_edge,
          worst,
          vout * 1000.0
          ));
  uvp_expect_no_fault(what);
  expect_reg("STATUS", RAIL_RUN, 32'h7);
  expect_reg("ACTIVE_PERIOD", period, 32'hFFFF);
  expect_reg("ACTIVE_PH", count, 32'hF);
  if (pgood !== 1'b1) tb_error($sformatf("%s: o_pgood low at the end", what));
endtask

task automatic test_uvp_arm_start(input int period);
  uvp_start_clean(period, 1, 0.0);
  uvp_start_clean(period, NUM_PHASES, 0.0);
  uvp_start_clean(period, 1, 0.5);
  uvp_start_clean(period, NUM_PHASES, 0.5);
endtask

// FORCED SAMPLES
// Restarts in open loop at the closed-loop duty with every error sample forced to value,
// and returns once the rail has entered run.
task automatic uvp_forced_start(input int value, input int uvp_arm, input logic [31:0] ctrl_extra,
                                output bit ok);
  logic [31:0] data;
  prot_bring_up(0, 100, 0.3, 300_000, ok);
  if (!ok) return;
  prot_settle(20.0);
  rd("COMP_STATUS", data);
  wr("CTRL", 1 << CTRL_CAL_EN);
  wr("DUTY_OL", data[31:16]);
  wr("UVP_ARM", uvp_arm);
  wr("IRQ_STATUS", 32'h1FF);
  wr("IRQ_ENABLE", 1 << IRQ_RAMP_DONE);
  prot_err_value = 8'(value);
  force eadc_data = prot_err_value;
  uvp_pg_win = int'(PG_WIN_RESET);
  uvp_mon_clear();
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_OPEN_LOOP) | ctrl_extra);
  uvp_wait_run(300_000, ok);
  if (!ok) release eadc_data;
  prot_mon_clear();
endtask

// ARMING BY TIME
// Every sample lies at +110 mV, above UVP_THR and outside the window, from before the enable.
// UVP judges the samples captured after edge 1024 * UVP_ARM of run, so the trip comes at the
// UVP_DEB-th of them. With hiccup on, the restart has its own arming time.
task automatic uvp_forced_trip(input int arm, input string what, output int q);
  int deb;
  int q_low;
  int q_high;
  deb = int'(UVP_CFG_RESET[15:8]);
  while (uvp_fault_edge < 0 && int'(cycle) < uvp_run_edge + 3 * arm + 4 * PERIOD_RESET / 32)
    @(posedge clk);
  wait_cycles(deb * uvp_gap_max(PERIOD_RESET, NUM_PHASES) + 20);
  if (uvp_fault_edge >= 0 && uvp_fault_edge <= uvp_run_edge - UVP_RUN_SLACK + arm)
    tb_error($sformatf(
             "%s: fault %0d cycles into run, before the arming time of %0d cycles",
             what,
             uvp_fault_edge - uvp_run_edge,
             arm
             ));
  q_low = uvp_nth_capture(uvp_run_edge - UVP_RUN_SLACK + arm, deb);
  q_high = uvp_nth_capture(uvp_run_edge + UVP_RUN_SLACK + arm, deb);
  q = uvp_qualifying_edge();
  tb_info($sformatf(
          "%s: run at edge %0d, o_fault seen at edge %0d, qualifying capture %0d, expected %0d to %0d",
          what,
          uvp_run_edge,
          uvp_fault_edge,
          q,
          q_low,
          q_high
          ));
  if (uvp_fault_edge < 0) tb_error($sformatf("%s: no fault", what));
  else if (q < q_low || q > q_high)
    tb_error($sformatf(
             "%s: qualifying capture at edge %0d, expected from %0d to %0d", what, q, q_low, q_high
             ));
endtask

task automatic test_uvp_arm_timer();
  localparam int ARM = 4;
  localparam int HICCUP_WAIT = 8;  // units of 1024 cycles
  int q;
  bit ok;
  logic [31:0] stamp;
  logic [31:0] data;
  wr("HICCUP_CFG", (3 << 16) | HICCUP_WAIT);
  uvp_forced_start(110, ARM, 1 << CTRL_HICCUP_EN, ok);
  if (!ok) return;
  uvp_forced_trip(ARM * UVP_ARM_UNIT, $sformatf("UVP_ARM %0d", ARM), q);
  if (uvp_fault_edge < 0) begin
    release eadc_data;
    return;
  end
  prot_check_timing(q, 4, $sformatf("UVP_ARM %0d", ARM));
  prot_expect_fault(int'(FLT_UVP), -1, $sformatf("UVP_ARM %0d", ARM));
  rd("FAULT_TIME", stamp);
  if (int'(stamp) < q - 1 || int'(stamp) > uvp_fault_edge + 1)
    tb_error($sformatf(
             "timer: FAULT_TIME %0d outside edges %0d to %0d", stamp, q - 1, uvp_fault_edge + 1));

  // the hiccup restart arms on its own time
  wr("IRQ_STATUS", 32'h1FF);
  uvp_mon_clear();
  prot_mon_clear();
  uvp_wait_run(HICCUP_WAIT * UVP_ARM_UNIT + 100_000, ok);
  if (!ok) begin
    release eadc_data;
    return;
  end
  uvp_forced_trip(ARM * UVP_ARM_UNIT, "hiccup restart", q);
  release eadc_data;
  if (uvp_fault_edge < 0) return;
  prot_check_timing(q, 4, "hiccup restart");
  expect_reg("FAULT_LOG", 32'h1_0000 | 32'(FLT_UVP), 32'h1_000F);
  expect_reg("FAULT_TIME", stamp, '1);
  rd("PROT_STATUS", data);
  tb_info($sformatf("hiccup restart: PROT_STATUS 0x%03h", data));
endtask

// UVP_ARM OF 0
// Every sample after the run entry is judged, so the trip comes at the UVP_DEB-th sample of
// run, and none in soft start.
task automatic test_uvp_arm_zero();
  int q;
  bit ok;
  logic [31:0] stamp;
  uvp_forced_start(110, 0, 0, ok);
  if (!ok) return;
  uvp_forced_trip(0, "UVP_ARM 0", q);
  release eadc_data;
  if (uvp_fault_edge < 0) return;
  prot_check_timing(q, 4, "UVP_ARM 0");
  prot_expect_fault(int'(FLT_UVP), -1, "UVP_ARM 0");
  rd("FAULT_TIME", stamp);
  if (int'(stamp) < q - 1 || int'(stamp) > uvp_fault_edge + 1)
    tb_error($sformatf(
             "UVP_ARM 0: FAULT_TIME %0d outside edges %0d to %0d", stamp, q - 1, uvp_fault_edge + 1
             ));
endtask

// UVP_ARM WRITTEN WHILE THE TIME RUNS
// The arming time is counted from the run entry, so a smaller value written 2000 cycles into
// run arms UVP at edge 1024 * UVP_ARM of run with the new value.
task automatic test_uvp_arm_write();
  localparam int ARM = 4;
  int q;
  bit ok;
  uvp_forced_start(110, 4095, 0, ok);
  if (!ok) return;
  while (int'(cycle) < uvp_run_edge + 2000) @(posedge clk);
  if (uvp_fault_edge >= 0) tb_error("write: fault before the write");
  wr("UVP_ARM", ARM);
  uvp_forced_trip(ARM * UVP_ARM_UNIT, $sformatf("UVP_ARM 4095 then %0d", ARM), q);
  release eadc_data;
  if (uvp_fault_edge < 0) return;
  prot_check_timing(q, 4, "UVP_ARM written in run");
  prot_expect_fault(int'(FLT_UVP), -1, "UVP_ARM written in run");
endtask

// ARMING BY THE WINDOW
// A regulated start reaches the window long before the reset arming time, and UVP is armed
// from that sample. An undervoltage 20 us into run trips at the UVP_DEB-th sample.
task automatic test_uvp_arm_window();
  bit ok;
  int q;
  int first;
  int arm;
  arm = int'(UVP_ARM_RESET) * UVP_ARM_UNIT;
  uvp_start(PERIOD_RESET, NUM_PHASES, 3.0, 0.0, 100, ok);
  if (!ok) return;
  prot_mon_clear();
  wait_us(20.0);
  tb_info($sformatf(
          "window: first sample in the window %0d cycles into run", uvp_window_edge - uvp_run_edge
          ));
  if (uvp_window_edge < 0 || uvp_window_edge - uvp_run_edge > 20 * 425) begin
    tb_error("window: no sample inside the window in the first 20 us of run");
    return;
  end
  if (uvp_fault_edge >= 0) begin
    tb_error("window: fault before the undervoltage");
    return;
  end

  // one sample is below the debounce
  prot_inject(110, 1, first);
  wait_cycles(30);
  if (fault !== 1'b0) tb_error("window: fault after one sample with a debounce of 2");
  wait_us(5.0);
  prot_inject(110, int'(UVP_CFG_RESET[15:8]), q);
  wait_cycles(40);
  if (q - uvp_run_edge >= arm - UVP_RUN_SLACK)
    tb_error("window: undervoltage after the arming time");
  uvp_expect_trip(q, q, "window");
endtask

// DISPATCH
task automatic run_uvp_test(input string name, output bit found);
  found = 1;
  case (name)
    "uvp_arm_overload": test_uvp_arm_overload();
    "uvp_arm_start_250k": test_uvp_arm_start(54400);
    "uvp_arm_start_2m": test_uvp_arm_start(6800);
    "uvp_arm_timer": test_uvp_arm_timer();
    "uvp_arm_window": test_uvp_arm_window();
    "uvp_arm_zero": test_uvp_arm_zero();
    "uvp_arm_write": test_uvp_arm_write();
    default: found = 0;
  endcase
endtask
