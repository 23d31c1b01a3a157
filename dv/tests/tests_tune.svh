// COMPENSATOR TUNING
// A run starts from a settled rail and goes until DONE. The testbench measures |U|, |D| and
// the margin itself from the compensator's u and d outputs, numbering the outputs and timing
// the windows as the specification gives, and checks d - u against the injected sine.
localparam real TUNE_STEP = 5.0;  // A per phase
localparam real TUNE_SETTLE_US = 150.0;
localparam int TUNE_IRQ_LAG = 8;  // cycles from the end of a run to the interrupt, at most
localparam int TUNE_MAG_TOL = 2;  // LSB on top of 2^-12 of the magnitude
localparam int TUNE_ANGLE_TOL = 9;  // angle LSB

// CASE FILES
// As run_case, and the coefficients written are kept, so the expected numerator comes from the
// file and not from a read-back.
longint tune_coef[16];
int tune_period;
int tune_active;
int tune_freq;
int tune_amp;
real tune_load;

task automatic tune_case(input string file);
  int fd;
  string line;
  string verb;
  string name;
  string value_text;
  logic [31:0] value;
  int fields;
  int index;
  fd = $fopen(file, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open case file %s", file));
    return;
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    for (int i = 0; i < line.len(); i++)
    if (line[i] == "#") begin
      line = (i == 0) ? "" : line.substr(0, i - 1);
      break;
    end
    verb   = "";
    fields = $sscanf(line, "%s %s %s", verb, name, value_text);
    if (fields <= 0 || verb == "") continue;
    // testbench settings: "set LOAD <A per active phase>"
    if (verb == "set" && fields == 3 && name == "LOAD") begin
      tune_load = value_text.atoreal();
      continue;
    end
    if (verb != "wr" || fields != 3) begin
      tb_error($sformatf("%s: cannot parse '%s'", file, line));
      continue;
    end
    if (value_text.len() > 1 && value_text.substr(0, 0) == "-")
      value = -value_text.substr(1, value_text.len() - 1).atoi();
    else value = value_text.atoi();
    if (name.len() > 6 && name.substr(0, 4) == "COEF[") begin
      index = name.substr(5, name.len() - 2).atoi();
      tune_coef[index] = (index % 8 < 3) ? longint'(signed'(value[23:0])) : longint'(signed'(value));
    end
    case (name)
      "PERIOD": tune_period = int'(value);
      "PHASE_CNT": tune_active = int'(value);
      "TUNE_FREQ": tune_freq = int'(value);
      "TUNE_AMP": tune_amp = int'(value);
      default: ;
    endcase
    wr(name, value);
    // the compensator moves to the new bank between two samples
    if (name == "COEF_SEL") wait_cycles(64);
  end
  $fclose(fd);
endtask

// SINE TABLE
int tune_sine[1024];

function automatic void tune_table_build();
  for (int k = 0; k < 1024; k++)
  tune_sine[k] = int'(16384.0 * $sin(2.0 * 3.14159265358979 * (real'(k) + 0.5) / 1024.0));
endfunction

function automatic int tune_sin(input int phase);
  return tune_sine[(phase&16'hFFFF)>>6];
endfunction

function automatic int tune_cos(input int phase);
  return tune_sin(phase + 16384);
endfunction

function automatic longint tune_sat16(input longint value);
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return value;
endfunction

// TESTBENCH MEASUREMENT
// The restart follows the pulse that marks a newly taken copy, and the first output after it
// is the first one computed with that copy.
typedef struct {
  real u_sin;
  real u_cos;
  real d_sin;
  real d_cos;
  int  end_cycle;
} tune_window_t;

bit tm_on;
bit tm_started;
bit tm_restart;
bit tm_in_window;
int tm_settle;
int tm_avg;
int tm_phase;
int tm_boundaries;
int tm_prev_u;
int tm_prev_d;
real tm_sums[4];
tune_window_t tm_windows[$];
int tm_outputs;
int tm_inj_checked;
int tm_inj_errors;
int tm_inj_error_cycles[$];
int tm_last_e0;
int tm_latency[32];

function automatic void tune_monitor_clear(input int settle, input int avg);
  tm_started = 0;
  tm_restart = 0;
  tm_in_window = 0;
  tm_settle = settle;
  tm_avg = avg;
  tm_phase = 0;
  tm_boundaries = 0;
  tm_windows.delete();
  tm_outputs = 0;
  tm_inj_checked = 0;
  tm_inj_errors = 0;
  tm_inj_error_cycles.delete();
  foreach (tm_latency[i]) tm_latency[i] = 0;
endfunction

function automatic void tune_output(input int u, input int d, input bit clamp);
  longint du;
  longint dd;
  int injected;
  if (tm_restart) begin
    if (!tm_started) tm_phase = 0;
    tm_started = 1;
    tm_restart = 0;
    tm_boundaries = 0;
    tm_in_window = 0;
    foreach (tm_sums[i]) tm_sums[i] = 0.0;
  end
  if (!tm_started) return;
  tm_outputs++;

  // injected term
  injected = (tune_amp * tune_sin(tm_phase) + 8192) >>> 14;
  if (!clamp) begin
    tm_inj_checked++;
    if (d - u != injected) begin
      tm_inj_errors++;
      tm_inj_error_cycles.push_back(int'(cycle));
      if (tm_inj_errors <= 5)
        tb_info($sformatf(
                "output %0d: u %0d, d %0d, phase %0d, expected injection %0d",
                tm_outputs - 1,
                u,
                d,
                tm_phase,
                injected
                ));
    end
  end

  // correlation
  if (tm_in_window) begin
    du = tune_sat16(longint'(u) - longint'(tm_prev_u));
    dd = tune_sat16(longint'(d) - longint'(tm_prev_d));
    tm_sums[0] += real'(du * tune_sin(tm_phase));
    tm_sums[1] += real'(du * tune_cos(tm_phase));
    tm_sums[2] += real'(dd * tune_sin(tm_phase));
    tm_sums[3] += real'(dd * tune_cos(tm_phase));
  end

  // period boundaries
  if (tm_phase + tune_freq >= 65536) begin
    tm_boundaries++;
    if (tm_boundaries == tm_settle + 1) begin
      tm_in_window = 1;
      foreach (tm_sums[i]) tm_sums[i] = 0.0;
    end else if (tm_boundaries == tm_settle + 1 + (1 << tm_avg)) begin
      tune_window_t window;
      window.u_sin = tm_sums[0];
      window.u_cos = tm_sums[1];
      window.d_sin = tm_sums[2];
      window.d_cos = tm_sums[3];
      window.end_cycle = int'(cycle);
      tm_windows.push_back(window);
      tm_boundaries = tm_settle + 1;
      foreach (tm_sums[i]) tm_sums[i] = 0.0;
    end
  end
  tm_phase = (tm_phase + tune_freq) % 65536;
endfunction

always @(posedge clk) begin
  if (started && tm_on) begin
    if (eadc_valid === 1'b1) tm_last_e0 = int'(cycle);
    if (dut.u_comp.o_duty_valid === 1'b1) begin
      if (int'(cycle) - tm_last_e0 < 32) tm_latency[int'(cycle)-tm_last_e0]++;
      tune_output(int'(dut.u_comp.o_duty_u), int'(dut.u_comp.o_duty), dut.u_comp.o_duty_clamp);
      tm_prev_u = int'(dut.u_comp.o_duty_u);
      tm_prev_d = int'(dut.u_comp.o_duty);
    end
    // A take in the cycle of an output belongs to the output after it.
    if (dut.u_comp.o_tuned_taken === 1'b1) tm_restart = 1;
  end
end

function automatic int tune_latency_mode();
  int best;
  best = 0;
  foreach (tm_latency[i]) if (tm_latency[i] > tm_latency[best]) best = i;
  return best;
endfunction

function automatic real tune_angle(input real y, input real x);
  return $atan2(y, x) / (2.0 * 3.14159265358979) * 65536.0;
endfunction

// RAIL UP WITH A CASE
task automatic tune_bring_up(input string case_name, input int bank, output int duty,
                             output bit ok);
  logic [31:0] data;
  tune_table_build();
  tune_load = 5.0;
  tune_case(repo_path($sformatf("dv/tests/cases/tune_n%0d_%s.txt", NUM_PHASES, case_name)));
  wr("COEF_SEL", bank);
  load_set(tune_load * tune_active);
  wr("IRQ_STATUS", 32'h7FF);
  wr("IRQ_ENABLE", (1 << IRQ_TUNE_DONE) | (1 << IRQ_TUNE_ABORT));
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN));
  wait_rail(RAIL_RUN, 1_000_000, ok);
  if (!ok) begin
    tb_error($sformatf("rail not in run (vout %.1f mV)", vout * 1000.0));
    return;
  end
  wait_us(TUNE_SETTLE_US);
  rd("STATUS", data);
  if (data[STATUS_FAULT] || data[2:0] != RAIL_RUN) begin
    tb_error($sformatf(
             "rail left run before the tuning run (STATUS 0x%02h, vout %.1f mV)",
             data[7:0],
             vout * 1000.0
             ));
    ok = 0;
    return;
  end
  rd("COMP_STATUS", data);
  duty = int'(data[31:16]);
  tb_info($sformatf(
          "%s: PERIOD %0d, %0d phases at %.1f A each, bank %0d, duty %0d, output %.2f mV",
          case_name,
          tune_period,
          tune_active,
          tune_load,
          bank,
          duty,
          vout * 1000.0
          ));
endtask

// RUN AND CHECKS
// Starts a run, waits for DONE and checks the result. The line starting TUNE_RESULT carries
// what the loop model needs for its own check of the run.
task automatic tune_run(input bit phase_mode, input int mix, input int duty, output bit converged);
  logic [31:0] data;
  logic [31:0] status;
  int start_cycle;
  int done_cycle;
  int settle;
  int avg;
  int k;
  int mix_read;
  int margin;
  int target;
  int gtol;
  int ptol;
  longint mag_u;
  longint mag_d;
  longint expect_b[4];
  longint tuned_b[4];
  real tb_mag_u;
  real tb_mag_d;
  real tb_margin;
  real tol;
  int bank;
  tune_window_t window;

  converged = 0;
  rd("TUNE_SETTLE", data);
  settle = int'(data[7:0]);
  rd("TUNE_AVG", data);
  avg = int'(data[2:0]);
  rd("TUNE_PM_TARGET", data);
  target = int'(signed'(data[15:0]));
  rd("TUNE_GTOL", data);
  gtol = int'(data[3:0]);
  rd("TUNE_PTOL", data);
  ptol = int'(data[15:0]);
  rd("COEF_SEL", data);
  bank = int'(data[0]);
  tune_monitor_clear(settle, avg);
  tm_on = 1;
  start_cycle = int'(cycle);
  wr("TUNE_CTRL",
     (1 << TUNE_CTRL_START) | (int'(phase_mode) << TUNE_CTRL_MODE) | (mix << TUNE_CTRL_MIX_LSB));
  while (irq !== 1'b1 && int'(cycle) - start_cycle < 8_000_000) @(posedge clk);
  done_cycle = int'(cycle);
  tm_on = 0;
  rd("TUNE_STATUS", status);

  rd("TUNE_K", data);
  k = int'(data[15:0]);
  rd("TUNE_MIX", data);
  mix_read = int'(data[8:0]);
  rd("TUNE_MAG_U", data);
  mag_u = longint'(data);
  rd("TUNE_MAG_D", data);
  mag_d = longint'(data);
  rd("TUNE_MARGIN", data);
  margin = int'(signed'(data[15:0]));
  for (int i = 0; i < 4; i++) begin
    rd($sformatf("TUNE_B[%0d]", i), data);
    tuned_b[i] = longint'(signed'(data));
  end
  tb_info($sformatf(
          "TUNE_STATUS 0x%04h after %0d cycles: ITER %0d, CAUSE %0d, K %0d, MIX %0d, |U| %0d, |D| %0d, margin %0d (%.2f degrees)",
          status[15:0],
          done_cycle - start_cycle,
          status[15:8],
          status[7:4],
          k,
          mix_read,
          mag_u,
          mag_d,
          margin,
          real'(margin) * 360.0 / 65536.0
          ));
  if (!status[TUNE_STATUS_DONE]) begin
    tb_error("run not done after 8 M cycles");
    return;
  end
  if (!status[TUNE_STATUS_CONVERGED] || status[7:4] != 0) begin
    tb_error($sformatf("run ended without convergence, cause %0d", status[7:4]));
    return;
  end
  converged = 1;
  if (status[TUNE_STATUS_BUSY] || !status[TUNE_STATUS_TUNED])
    tb_error($sformatf(
             "BUSY %0d and TUNED %0d after convergence",
             status[TUNE_STATUS_BUSY],
             status[TUNE_STATUS_TUNED]
             ));
  rd("COMP_STATUS", data);
  if (data[1:0] != SET_TUNED)
    tb_error($sformatf("COMP_STATUS set %0d, expected the tuned set", data[1:0]));
  rd("IRQ_STATUS", data);
  if (!data[IRQ_TUNE_DONE] || data[IRQ_TUNE_ABORT])
    tb_error($sformatf("IRQ_STATUS 0x%03h after convergence", data[10:0]));

  // numerator from the knobs and the banks of the case file
  if (!phase_mode && mix_read != 256 * bank)
    tb_error($sformatf("gain mode from bank %0d reports MIX %0d", bank, mix_read));
  for (int i = 0; i < 4; i++) begin
    longint m;
    longint value;
    m = longint'(256 - mix_read) * tune_coef[3+i] + longint'(mix_read) * tune_coef[11+i];
    value = (longint'(k) * m + (64'sd1 <<< 19)) >>> 20;
    if (value > 64'sd2147483647) value = 64'sd2147483647;
    if (value < -64'sd2147483648) value = -64'sd2147483648;
    expect_b[i] = value;
    if (tuned_b[i] != expect_b[i])
      tb_error($sformatf(
               "TUNE_B%0d %0d, expected %0d from K %0d and MIX %0d",
               i,
               tuned_b[i],
               expect_b[i],
               k,
               mix_read
               ));
  end

  // the window against the testbench's own
  // The run ends an edge or two before the interrupt, and the output of that gap has no
  // injection.
  while (tm_inj_error_cycles.size() > 0 && done_cycle - tm_inj_error_cycles[$] <= TUNE_IRQ_LAG)
  begin
    void'(tm_inj_error_cycles.pop_back());
    tm_inj_errors--;
  end
  if (tm_inj_checked == 0 || tm_inj_errors != 0)
    tb_error($sformatf(
             "injection: %0d of %0d outputs differ from the sine", tm_inj_errors, tm_inj_checked));
  if (tm_windows.size() == 0) begin
    tb_error("testbench measured no window");
    return;
  end
  window = tm_windows[$];
  tb_mag_u = $sqrt(window.u_sin * window.u_sin + window.u_cos * window.u_cos) / real'(1 << avg);
  tb_mag_d = $sqrt(window.d_sin * window.d_sin + window.d_cos * window.d_cos) / real'(1 << avg);
  tb_margin = tune_angle(window.u_cos, window.u_sin) - tune_angle(window.d_cos, window.d_sin);
  if (tb_margin >= 32768.0) tb_margin -= 65536.0;
  if (tb_margin < -32768.0) tb_margin += 65536.0;
  tb_info($sformatf(
          "testbench: %0d windows, last ends %0d cycles before DONE was read, |U| %.2f, |D| %.2f, margin %.2f (%.3f degrees), |T| %.3f dB, %0d outputs, latency %0d",
          tm_windows.size(),
          done_cycle - window.end_cycle,
          tb_mag_u,
          tb_mag_d,
          tb_margin,
          tb_margin * 360.0 / 65536.0,
          20.0 * $log10(
              tb_mag_u / tb_mag_d
          ),
          tm_outputs,
          tune_latency_mode()
          ));
  tol = tb_mag_u / 4096.0 + TUNE_MAG_TOL;
  if (real'(mag_u) < tb_mag_u - tol || real'(mag_u) > tb_mag_u + tol)
    tb_error($sformatf("TUNE_MAG_U %0d against %.2f measured", mag_u, tb_mag_u));
  tol = tb_mag_d / 4096.0 + TUNE_MAG_TOL;
  if (real'(mag_d) < tb_mag_d - tol || real'(mag_d) > tb_mag_d + tol)
    tb_error($sformatf("TUNE_MAG_D %0d against %.2f measured", mag_d, tb_mag_d));
  if (real'(margin) < tb_margin - TUNE_ANGLE_TOL || real'(margin) > tb_margin + TUNE_ANGLE_TOL)
    tb_error($sformatf("TUNE_MARGIN %0d against %.2f measured", margin, tb_margin));

  // convergence rule on the reported window
  if ((mag_u > mag_d ? mag_u - mag_d : mag_d - mag_u) > (mag_d >> gtol))
    tb_error("reported |U| and |D| do not meet the gain test");
  if (phase_mode && (margin - target > ptol || target - margin > ptol))
    tb_error($sformatf("margin %0d outside %0d +/- %0d", margin, target, ptol));

  $display(
      "TUNE_RESULT built=%0d active=%0d period=%0d duty=%0d latency=%0d tune_freq=%0d mode=%0d target=%0d k=%0d mix=%0d a=%0d,%0d,%0d b=%0d,%0d,%0d,%0d mag_u=%.3f mag_d=%.3f margin=%.3f iter=%0d cycles=%0d",
      NUM_PHASES, tune_active, tune_period, duty, tune_latency_mode(), tune_freq, phase_mode,
      target, k, mix_read, tune_coef[8*bank], tune_coef[8*bank+1], tune_coef[8*bank+2], tuned_b[0],
      tuned_b[1], tuned_b[2], tuned_b[3], tb_mag_u, tb_mag_d, tb_margin, int'(status[15:8]),
      done_cycle - start_cycle);
endtask

task automatic test_tune_gain(input string case_name, input int bank);
  bit ok;
  int duty;
  tune_bring_up(case_name, bank, duty, ok);
  if (!ok) return;
  tune_run(0, 0, duty, ok);
endtask

task automatic test_tune_phase(input int mix);
  bit ok;
  int duty;
  tune_bring_up("phase", 0, duty, ok);
  if (!ok) return;
  tune_run(1, mix, duty, ok);
endtask

// LOAD STEP BEFORE AND AFTER TUNING
// A step of TUNE_STEP per phase in 200 cycles with the responder off (CTRL.TR_EN clear). The
// deviation is taken from the mean output before the step.
task automatic tune_step(input string what, output real dip);
  real mean_level;
  real low;
  mean_level = 0.0;
  for (int i = 0; i < 4250; i++) begin
    @(posedge clk);
    mean_level += vout;
  end
  mean_level = mean_level / 4250.0;
  low = 1.0e9;
  load_ramp((tune_load + TUNE_STEP) * NUM_PHASES, 200);
  for (int i = 0; i < int'(100.0 * 425.0); i++) begin
    @(posedge clk);
    if (vout < low) low = vout;
  end
  dip = (mean_level - low) * 1000.0;
  tb_info($sformatf("load step %s: %.2f mV below %.2f mV", what, dip, mean_level * 1000.0));
  load_ramp(tune_load * NUM_PHASES, 200);
  wait_us(TUNE_SETTLE_US);
endtask

task automatic test_tune_load_step();
  bit  ok;
  int  duty;
  real untuned;
  real tuned;
  tune_bring_up("all", 0, duty, ok);
  if (!ok) return;
  tune_step("at half the crossover gain", untuned);
  tune_run(0, 0, duty, ok);
  if (!ok) return;
  wait_us(TUNE_SETTLE_US);
  tune_step("after tuning", tuned);
  $display("TUNE_STEP built=%0d untuned=%.2f tuned=%.2f", NUM_PHASES, untuned, tuned);
endtask

// DISPATCH
task automatic run_tune_test(input string name, output bit found);
  found = 1;
  case (name)
    "tune_gain_half": test_tune_gain("all", 0);
    "tune_gain_twice": test_tune_gain("all", 1);
    "tune_gain_half_one": test_tune_gain("one", 0);
    "tune_gain_twice_one": test_tune_gain("one", 1);
    "tune_gain_half_half": test_tune_gain("half", 0);
    "tune_gain_twice_half": test_tune_gain("half", 1);
    "tune_gain_half_2m": test_tune_gain("2m", 0);
    "tune_gain_twice_2m": test_tune_gain("2m", 1);
    "tune_gain_half_250k": test_tune_gain("250k", 0);
    "tune_gain_twice_250k": test_tune_gain("250k", 1);
    "tune_phase_mix0": test_tune_phase(0);
    "tune_phase_mix256": test_tune_phase(256);
    "tune_load_step": test_tune_load_step();
    default: found = 0;
  endcase
endtask
