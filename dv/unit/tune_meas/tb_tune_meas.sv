// Unit testbench for the tuning measurement.
module tb_tune_meas;
  import tvr_pkg::*;

  localparam int PHASE_TURN = 1 << TUNE_PHASE_W;
  localparam real PI = 3.14159265358979;
  localparam real MAG_REL_TOL = 1.0 / 4096.0;
  localparam int MAG_ABS_TOL = 1;
  localparam int MARGIN_TOL = 8;  // two angles of 4 LSB each
  localparam real ANGLE_MIN_MAG = 65536.0;  // raw |U| and |D| below this leave MARGIN unchecked
  localparam int INJ_DELAY = 4;  // o_inj follows an output within this many cycles
  localparam int GAP_MIN = 32;  // cycles between outputs
  localparam int GAP_MAX = 48;
  localparam longint ACC_MAX = (longint'(1) << (TUNE_ACC_W - 1)) - 1;

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic run;
  logic restart;
  tune_phase_t freq;
  logic [TUNE_AMP_W-1:0] amp;
  logic [2:0] avg;
  logic [7:0] settle;
  logic duty_valid;
  duty_t duty;
  duty_t duty_u;
  logic duty_clamp;
  tune_inj_t inj;
  logic clamp_evt;
  logic result_valid;
  tune_mag_t mag_u;
  tune_mag_t mag_d;
  tune_angle_t margin;

  tvr_tune_meas u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_run         (run),
      .i_restart     (restart),
      .i_freq        (freq),
      .i_amp         (amp),
      .i_avg         (avg),
      .i_settle      (settle),
      .i_duty_valid  (duty_valid),
      .i_duty        (duty),
      .i_duty_u      (duty_u),
      .i_duty_clamp  (duty_clamp),
      .o_inj         (inj),
      .o_clamp_evt   (clamp_evt),
      .o_result_valid(result_valid),
      .o_mag_u       (mag_u),
      .o_mag_d       (mag_d),
      .o_margin      (margin)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // VERDICT
  int  errors;
  int  checked_results;
  int  checked_margins;
  int  checked_inj;
  real worst_mag_err;  // in units of the tolerance
  int  worst_margin_err;

  function automatic void error(input string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  // REFERENCE MODEL
  // The window rules and formulas of the measurement, in integer sums and real angles.
  typedef enum {
    M_IDLE,
    M_SETTLE,
    M_WINDOW
  } m_state_e;

  typedef struct {
    real mag_u;
    real mag_d;
    real margin;  // 2^16 per turn
    bit angle_checked;
  } result_t;

  int sine[1024];
  m_state_e m_state;
  int m_phi;
  int m_bounds;
  int m_u_prev;
  int m_d_prev;
  bit m_prev_valid;
  longint m_us, m_uc, m_ds, m_dc;
  int m_window_outputs;
  int m_clamps_expected;
  int m_windows_done;
  result_t m_expected[$];

  function automatic int table_sin(input int phi);
    return sine[phi>>6];
  endfunction

  function automatic int table_cos(input int phi);
    return sine[((phi+16384)%PHASE_TURN)>>6];
  endfunction

  function automatic int inj_of(input int phi);
    return (int'(amp) * table_sin(phi) + 8192) >>> 14;
  endfunction

  function automatic int sat16(input int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic longint acc_add(input longint acc, input longint term);
    longint sum;
    sum = acc + term;
    if (sum > ACC_MAX) return ACC_MAX;
    if (sum < -ACC_MAX - 1) return -ACC_MAX - 1;
    return sum;
  endfunction

  function automatic real angle_of(input longint re, input longint im);
    return $atan2(real'(im), real'(re)) * real'(PHASE_TURN) / (2.0 * PI);
  endfunction

  function automatic real wrap_turn(input real value);
    real v;
    v = value;
    while (v >= real'(PHASE_TURN / 2)) v -= real'(PHASE_TURN);
    while (v < -real'(PHASE_TURN / 2)) v += real'(PHASE_TURN);
    return v;
  endfunction

  function automatic void model_restart();
    m_state = M_SETTLE;
    m_bounds = 0;
    m_us = 0;
    m_uc = 0;
    m_ds = 0;
    m_dc = 0;
    m_window_outputs = 0;
  endfunction

  function automatic void model_output(input int u, input int d, input bit clamp);
    bit boundary;
    int du;
    int dd;
    du = sat16(u - m_u_prev);
    dd = sat16(d - m_d_prev);
    if (m_state == M_WINDOW) begin
      if (!m_prev_valid) error("window output with no output before it");
      m_us = acc_add(m_us, longint'(du) * table_sin(m_phi));
      m_uc = acc_add(m_uc, longint'(du) * table_cos(m_phi));
      m_ds = acc_add(m_ds, longint'(dd) * table_sin(m_phi));
      m_dc = acc_add(m_dc, longint'(dd) * table_cos(m_phi));
      m_window_outputs++;
      if (clamp) m_clamps_expected++;
    end
    boundary = m_phi + int'(freq) >= PHASE_TURN;
    if (boundary && m_state == M_SETTLE) begin
      m_bounds++;
      if (m_bounds == int'(settle) + 1) begin
        m_state  = M_WINDOW;
        m_bounds = 0;
      end
    end else if (boundary && m_state == M_WINDOW) begin
      m_bounds++;
      if (m_bounds == (1 << avg)) begin
        result_t r;
        real raw_u;
        real raw_d;
        raw_u = $sqrt(real'(m_us) * real'(m_us) + real'(m_uc) * real'(m_uc));
        raw_d = $sqrt(real'(m_ds) * real'(m_ds) + real'(m_dc) * real'(m_dc));
        r.mag_u = raw_u / real'(1 << avg);
        r.mag_d = raw_d / real'(1 << avg);
        r.margin = wrap_turn(angle_of(m_us, m_uc) - angle_of(m_ds, m_dc));
        r.angle_checked = raw_u >= ANGLE_MIN_MAG && raw_d >= ANGLE_MIN_MAG;
        m_expected.push_back(r);
        m_windows_done++;
        m_bounds = 0;
        m_us = 0;
        m_uc = 0;
        m_ds = 0;
        m_dc = 0;
        m_window_outputs = 0;
      end
    end
    m_phi = (m_phi + int'(freq)) % PHASE_TURN;
    m_u_prev = u;
    m_d_prev = d;
    m_prev_valid = 1;
  endfunction

  // RESULT AND EVENT CHECKS
  int clamp_events;

  always @(posedge clk) begin
    if (rst_n && clamp_evt === 1'b1) clamp_events++;
    if (rst_n && result_valid === 1'b1) begin
      if (m_expected.size() == 0) error("result with no window ended");
      else begin
        result_t r;
        real tol_u;
        real tol_d;
        real err_u;
        real err_d;
        int err_m;
        r = m_expected.pop_front();
        tol_u = r.mag_u * MAG_REL_TOL + real'(MAG_ABS_TOL);
        tol_d = r.mag_d * MAG_REL_TOL + real'(MAG_ABS_TOL);
        err_u = real'(mag_u) - r.mag_u;
        err_d = real'(mag_d) - r.mag_d;
        if (err_u < 0.0) err_u = -err_u;
        if (err_d < 0.0) err_d = -err_d;
        if (err_u / tol_u > worst_mag_err) worst_mag_err = err_u / tol_u;
        if (err_d / tol_d > worst_mag_err) worst_mag_err = err_d / tol_d;
        if (err_u > tol_u)
          error($sformatf("MAG_U %0d, expected %.2f +/- %.2f", mag_u, r.mag_u, tol_u));
        if (err_d > tol_d)
          error($sformatf("MAG_D %0d, expected %.2f +/- %.2f", mag_d, r.mag_d, tol_d));
        if (r.angle_checked) begin
          err_m = int'(wrap_turn(real'(margin) - r.margin));
          if (err_m < 0) err_m = -err_m;
          if (err_m > worst_margin_err) worst_margin_err = err_m;
          if (err_m > MARGIN_TOL)
            error($sformatf("MARGIN %0d, expected %.2f +/- %0d", margin, r.margin, MARGIN_TOL));
          checked_margins++;
        end
        checked_results++;
      end
    end
  end

  // The injected term is 0 from INJ_DELAY cycles after the run falls.
  int run_low_cycles;
  always @(posedge clk) begin
    if (!rst_n || run) run_low_cycles = 0;
    else run_low_cycles++;
    if (rst_n && !run && run_low_cycles > INJ_DELAY && inj !== '0)
      error($sformatf("o_inj %0d with i_run low", inj));
    if (rst_n && !run && run_low_cycles > INJ_DELAY && result_valid === 1'b1)
      error("result with i_run low");
  end

  // STIMULUS
  // The testbench plays the compensator: u carries a tone at the injection frequency with an
  // offset and noise, d is u plus the unit's own injected term, clamped.
  int  duty_min;
  int  duty_max;
  real tone_amp;
  real tone_phase;  // radians
  int  tone_offset;
  int  noise;
  int  clamp_rate;  // 1 in clamp_rate outputs flags a saturated u, 0 for none
  int  out_n;  // outputs since the run rose

  task automatic output_one(input int step);
    int u;
    int p;
    int d;
    bit clamp;
    @(negedge clk);
    p = int'(inj);
    if (run) begin
      if (p != inj_of(m_phi))
        error($sformatf("o_inj %0d at phase %0d, expected %0d", p, m_phi, inj_of(m_phi)));
      checked_inj++;
    end
    u = tone_offset + step + int
        '(tone_amp * $sin(2.0 * PI * real'(freq) * real'(out_n) / real'(PHASE_TURN) + tone_phase));
    if (noise > 0) u += $urandom_range(2 * noise) - noise;
    if (u < 0) u = 0;
    if (u > 65535) u = 65535;
    d = u + p;
    clamp = 0;
    if (d < duty_min) begin
      d = duty_min;
      clamp = 1;
    end
    if (d > duty_max) begin
      d = duty_max;
      clamp = 1;
    end
    if (clamp_rate > 0 && $urandom_range(clamp_rate - 1) == 0) clamp = 1;
    duty_valid = 1;
    duty = duty_t'(d);
    duty_u = duty_t'(u);
    duty_clamp = clamp;
    @(negedge clk);
    duty_valid = 0;
    duty = duty_t'($urandom);
    duty_u = duty_t'($urandom);
    duty_clamp = 1'($urandom);
    if (run) model_output(u, d, clamp);
    out_n++;
    repeat ($urandom_range(GAP_MAX, GAP_MIN) - 2) @(negedge clk);
  endtask

  task automatic run_rise();
    @(negedge clk);
    run = 1;
    restart = 1;
    m_phi = 0;
    out_n = 0;
    m_prev_valid = 0;
    model_restart();
    @(negedge clk);
    restart = 0;
    repeat (2 * INJ_DELAY) @(negedge clk);
  endtask

  task automatic run_fall();
    @(negedge clk);
    run = 0;
    m_state = M_IDLE;
    repeat (2 * INJ_DELAY) @(negedge clk);
  endtask

  // A restart between two outputs, as a take does.
  task automatic restart_pulse();
    @(negedge clk);
    restart = 1;
    model_restart();
    @(negedge clk);
    restart = 0;
  endtask

  // Outputs until the model has ended the given number of windows more.
  task automatic windows(input int count, input int step_at);
    int target;
    int n;
    target = m_windows_done + count;
    n = 0;
    while (m_windows_done < target) begin
      output_one((step_at >= 0 && n >= step_at) ? 50000 - tone_offset : 0);
      n++;
    end
  endtask

  // Outputs into the next window until half of it has passed.
  task automatic into_window();
    int length;
    length = ((1 << avg) * PHASE_TURN) / int'(freq);
    while (m_state != M_WINDOW) output_one(0);
    while (m_window_outputs < length / 2) output_one(0);
  endtask

  task automatic drain(input string what);
    int clamps_seen;
    repeat (400) @(negedge clk);
    if (m_expected.size() != 0)
      error($sformatf("%s: %0d window results missing", what, m_expected.size()));
    m_expected.delete();
    clamps_seen = clamp_events;
    if (clamps_seen != m_clamps_expected)
      error($sformatf("%s: %0d clamp events, expected %0d", what, clamps_seen, m_clamps_expected));
    $display("%s: %0d results checked, %0d clamp events", what, checked_results, clamps_seen);
    clamp_events = 0;
    m_clamps_expected = 0;
  endtask

  task automatic configure(input int f, input int a, input int w, input int s, input real u_amp,
                           input real u_phase_deg, input int offset);
    freq = tune_phase_t'(f);
    amp = TUNE_AMP_W'(a);
    avg = 3'(w);
    settle = 8'(s);
    tone_amp = u_amp;
    tone_phase = u_phase_deg * PI / 180.0;
    tone_offset = offset;
    duty_min = 0;
    duty_max = 65535;
    noise = 2;
    clamp_rate = 0;
  endtask

  // CASES
  initial begin
    for (int k = 0; k < 1024; k++) begin
      real v;
      v = 16384.0 * $sin(2.0 * PI * (real'(k) + 0.5) / 1024.0);
      sine[k] = (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
    end
    errors = 0;
    worst_mag_err = 0.0;
    worst_margin_err = 0;
    rst_n = 0;
    run = 0;
    restart = 0;
    duty_valid = 0;
    duty = '0;
    duty_u = '0;
    duty_clamp = 0;
    m_state = M_IDLE;
    m_u_prev = 0;
    m_d_prev = 0;
    configure(819, 64, 2, 4, 100.0, 30.0, 20000);
    repeat (10) @(negedge clk);
    rst_n = 1;
    repeat (10) @(negedge clk);

    // reset values and defaults
    run_rise();
    windows(3, -1);
    drain("TUNE_FREQ 819, AVG 2, SETTLE 4");
    run_fall();

    // a restart in mid-window drops that window
    configure(2458, 200, 1, 0, 300.0, -120.0, 12000);
    run_rise();
    windows(1, -1);
    into_window();
    restart_pulse();
    windows(2, -1);
    into_window();
    restart_pulse();
    into_window();
    restart_pulse();
    windows(1, -1);
    drain("TUNE_FREQ 2458, AVG 1, SETTLE 0, restarts");
    run_fall();

    // d clamped at DUTY_MAX and DUTY_MIN by a large injection, in settling and in windows
    configure(4096, 1000, 0, 2, 50.0, 170.0, 30000);
    duty_max = 30600;
    duty_min = 29300;
    run_rise();
    windows(4, -1);
    drain("TUNE_FREQ 4096, AVG 0, SETTLE 2, clamps");
    run_fall();

    // near half the sample rate at full amplitude
    configure(32767, 2047, 3, 1, 2000.0, 90.0, 30000);
    run_rise();
    windows(3, -1);
    drain("TUNE_FREQ 32767, AVG 3, SETTLE 1");
    run_fall();

    // a slow tone
    configure(150, 64, 0, 0, 40.0, -45.0, 8000);
    run_rise();
    windows(2, -1);
    drain("TUNE_FREQ 150, AVG 0, SETTLE 0");
    run_fall();

    // i_run falls in mid-window, and the next run starts from phase 0
    configure(12000, 500, 4, 3, 500.0, 10.0, 25000);
    run_rise();
    windows(1, -1);
    into_window();
    run_fall();
    repeat (100) @(negedge clk);
    run_rise();
    windows(2, -1);
    drain("TUNE_FREQ 12000, AVG 4, SETTLE 3, run falling");
    run_fall();

    // u saturation flags and a step past the 16-bit difference
    configure(1000, 300, 1, 1, 200.0, -170.0, 10000);
    clamp_rate = 50;
    run_rise();
    windows(1, -1);
    windows(1, 30);
    windows(1, -1);
    drain("TUNE_FREQ 1000, AVG 1, SETTLE 1, saturation flags and a step");
    run_fall();

    // no tone in u, only the injection in d
    configure(3000, 400, 2, 0, 0.0, 0.0, 15000);
    noise = 0;
    run_rise();
    windows(2, -1);
    drain("TUNE_FREQ 3000, no tone in u");
    run_fall();

    // settings changed between runs, with the longest settle
    configure(6000, 120, 7, 255, 150.0, 60.0, 20000);
    run_rise();
    repeat (20) output_one(0);
    run_fall();
    configure(5000, 120, 2, 8, 150.0, 60.0, 20000);
    run_rise();
    windows(2, -1);
    drain("TUNE_FREQ 5000 after a run at 6000");
    run_fall();

    // random settings, each with a restart in mid-window
    for (int trial = 0; trial < 16; trial++) begin
      int f;
      int w;
      int s;
      f = $urandom_range(32767, 200);
      w = $urandom_range(3, 0);
      s = $urandom_range(5, 0);
      while (w > 0 && ((1 << w) * PHASE_TURN) / f > 800) w--;
      configure(f, $urandom_range(2047, 16), w, s, real'($urandom_range(1000, 20)),
                real'($urandom_range(359)) - 180.0, $urandom_range(50000, 5000));
      clamp_rate = (trial % 3 == 0) ? 40 : 0;
      run_rise();
      windows(1, -1);
      into_window();
      restart_pulse();
      windows(2, -1);
      drain($sformatf("random %0d: TUNE_FREQ %0d, AVG %0d, SETTLE %0d", trial, f, w, s));
      run_fall();
    end

    $display("%0d results, %0d margins and %0d injected terms checked", checked_results,
             checked_margins, checked_inj);
    $display("worst magnitude error %.3f of its tolerance, worst MARGIN error %0d LSB",
             worst_mag_err, worst_margin_err);
    if (checked_results == 0) error("no result checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2 * 40_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
