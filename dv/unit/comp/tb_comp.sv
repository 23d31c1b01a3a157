// Unit testbench for the voltage compensator.
/* verilator lint_off UNUSEDSIGNAL */  // integers read from files are wider than their fields
module tb_comp;
  import tvr_pkg::*;

  localparam int unsigned MAX_RUNS = 32;
  localparam int unsigned LAT_EDGES_EXTRA = 2;  // capture edge and duty latch edge
  localparam int unsigned CLEAR_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 40;
  localparam int unsigned STEP_TRIALS = 64;
  // An output follows the previous one by at least this many cycles when a sample waits.
  localparam int unsigned RESTART_CYCLES = 13;
  localparam int unsigned WAIT_AGE_MAX = DUTY_LAT_MAX - LAT_EDGES_EXTRA - RESTART_CYCLES;
  localparam int unsigned X_FRAC = 4;  // input history in 1/16 mV
  localparam longint X_Q_MAX = 4095;

  // DUT SIGNALS
  logic       clk;
  logic       rst_n;
  comp_cfg_t  cfg;
  coef_bank_t bank0;
  coef_bank_t bank1;
  logic       err_valid;
  err_t       err;
  logic       hold;
  logic       clear;
  duty_t      preload;
  logic       duty_valid;
  duty_t      duty;
  logic       bank_active;
  logic       drop_evt;

  tvr_comp u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_bank0      (bank0),
      .i_bank1      (bank1),
      .i_err_valid  (err_valid),
      .i_err        (err),
      .i_hold       (hold),
      .i_clear      (clear),
      .i_preload    (preload),
      .o_duty_valid (duty_valid),
      .o_duty       (duty),
      .o_bank_active(bank_active),
      .o_drop_evt   (drop_evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RUN TABLE
  string      run_name              [MAX_RUNS];
  int         run_count             [MAX_RUNS];
  int         run_duty_min          [MAX_RUNS];
  int         run_duty_max          [MAX_RUNS];
  int         run_tol               [MAX_RUNS];
  coef_bank_t run_bank              [MAX_RUNS];
  int         num_runs;
  int         vec_x                 [      ];
  real        vec_y                 [      ];

  // REFERENCE MODEL
  // Exact per-sample formula with the clamp, plus the queue and bank rule.
  longint     m_y1;
  longint     m_y2;
  longint     m_y3;
  longint     m_x1;
  longint     m_x2;
  longint     m_x3;
  longint     m_resid;
  logic       m_bank;
  logic       m_proc_vld;
  int         m_proc_x;
  logic       m_proc_bank;
  longint     m_proc_t;
  int         m_proc_idx;
  logic       m_wait_vld;
  int         m_wait_x;
  longint     m_wait_t;
  int         m_wait_idx;
  logic       m_drop_due;
  logic       m_clear_prev;
  duty_t      m_lim_lo_prev;
  duty_t      m_preload_prev;
  duty_t      m_lim_hi_prev;
  int         outputs_expected_idx;

  // RESULTS
  longint     cycle;
  int         errors;
  int         outputs;
  int         drops_seen;
  int         lat_max_all;
  int         lat_min_all;
  real        run_err_max;
  int         run_err_idx;
  int         cov_same_cycle_switch;
  int         cov_hold_switch;
  int         cov_clear_in_flight;
  int         cov_sat_lo;
  int         cov_sat_hi;
  int         cov_wait_promote;
  int         cov_wait_stale;
  int         cov_backcalc;
  int         cov_backcalc_sat;
  int         cov_preload;
  int         cov_windup_steps;

  // ANTI-WINDUP CHECK
  // Same rule as the vector generator, applied to the duty of the design.
  localparam int unsigned WINDUP_SETTLE = 100;
  localparam int unsigned KICK_TOL = 1;
  int   aw_zeros;
  logic aw_armed;
  int   aw_level;
  int   aw_exc_level;
  int   aw_exc_first;
  logic aw_exc_clamped;
  int   aw_prev_x;
  int   aw_prev_duty;

  function automatic void fail(input string msg);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic void windup_reset();
    aw_zeros = 0;
    aw_armed = 1'b0;
    aw_exc_clamped = 1'b0;
    aw_prev_x = 0;
    aw_prev_duty = 0;
  endfunction

  // After a step whose first sample put the duty at the limit, the duty stays on the
  // limit's side of its level before the step while the error keeps the step's sign.
  function automatic void windup_check(input int x, input int d, input int lo, input int hi);
    int limit;
    int past;
    if (!aw_armed) begin
      aw_zeros = (x == 0) ? aw_zeros + 1 : 0;
      aw_armed = (aw_zeros >= WINDUP_SETTLE);
      aw_level = d;
    end else if (x != 0) begin
      limit = (x < 0) ? lo : hi;
      if (aw_prev_x == 0) begin
        aw_exc_level   = aw_level;
        aw_exc_first   = x;
        aw_exc_clamped = (d == limit);
        if (aw_exc_clamped) cov_windup_steps++;
      end
      past = (aw_exc_first < 0) ? d - aw_exc_level : aw_exc_level - d;
      if (aw_exc_clamped && ((x < 0) == (aw_exc_first < 0)) && past > int'(KICK_TOL))
        fail($sformatf("duty %0d past the level %0d before a clamped step", d, aw_exc_level));
    end else begin
      aw_level = d;
    end
    aw_prev_x = x;
    aw_prev_duty = d;
  endfunction

  // Input history entry of a clamped sample, 1/16 mV, truncated toward zero.
  function automatic longint back_calc(input longint y, input longint partial, input longint b0);
    longint d;
    longint q;
    d = y - partial;
    if (b0 == 0) begin
      q = X_Q_MAX;
    end else begin
      q = ((d < 0 ? -d : d) <<< X_FRAC) / (b0 < 0 ? -b0 : b0);
      if (q > X_Q_MAX) q = X_Q_MAX;
    end
    if (q == X_Q_MAX) cov_backcalc_sat++;
    return ((d < 0) != (b0 < 0)) ? -q : q;
  endfunction

  function automatic longint model_step(input coef_bank_t b, input longint x, input longint lo,
                                        input longint hi);
    longint acc;
    longint r;
    longint y;
    acc = (longint'(b.b0) * (x <<< X_FRAC) + longint'(b.b1) * m_x1 + longint'(b.b2) * m_x2 +
           longint'(b.b3) * m_x3) * (64'sd1 <<< (COEF_A_FRAC - X_FRAC));
    acc = acc - (longint'(b.a1) * m_y1 + longint'(b.a2) * m_y2 + longint'(b.a3) * m_y3);
    acc = acc + m_resid;
    r = (acc + (64'sd1 <<< (COEF_A_FRAC - 1))) >>> COEF_A_FRAC;
    y = r;
    if (y < lo) y = lo;
    else if (y > hi) y = hi;

    m_y3 = m_y2;
    m_y2 = m_y1;
    m_y1 = y;
    m_x3 = m_x2;
    m_x2 = m_x1;
    if (y != r) begin
      // clamped: the input that gives exactly y from the same history
      cov_backcalc++;
      m_x1 = back_calc(y, r - longint'(b.b0) * x, longint'(b.b0));
      m_resid = 0;
    end else begin
      m_x1 = x <<< X_FRAC;
      m_resid = acc - (r <<< COEF_A_FRAC);
    end
    return y;
  endfunction

  // Duty is the history rounded to nearest, held at the upper limit.
  function automatic duty_t model_duty(input longint y);
    longint rounded;
    rounded = (y + (64'sd1 <<< (COMP_FRAC - 1))) >>> COMP_FRAC;
    if (rounded > longint'(m_lim_hi_prev)) rounded = longint'(m_lim_hi_prev);
    return duty_t'(rounded);
  endfunction

  // Output history at the start-up duty, clamped to the limits, all of the cycle before.
  function automatic void model_reset(input logic bank);
    longint start;
    start = longint'(m_preload_prev) <<< COMP_FRAC;
    if (start < longint'(m_lim_lo_prev) <<< COMP_FRAC)
      start = longint'(m_lim_lo_prev) <<< COMP_FRAC;
    if (start > (longint'(m_lim_hi_prev) <<< COMP_FRAC) + 255)
      start = (longint'(m_lim_hi_prev) <<< COMP_FRAC) + 255;
    m_y1 = start;
    m_y2 = start;
    m_y3 = start;
    m_x1 = 0;
    m_x2 = 0;
    m_x3 = 0;
    m_resid = 0;
    m_bank = bank;
    m_proc_vld = 1'b0;
    m_wait_vld = 1'b0;
    m_drop_due = 1'b0;
  endfunction

  // Called once per cycle after the inputs of that cycle are applied.
  function automatic void model_cycle(input int run);
    longint y;
    longint lo;
    longint hi;
    int lat;
    real diff;
    logic accept;

    if (bank_active !== m_bank) fail($sformatf("bank %0d, model %0d", bank_active, m_bank));
    if (drop_evt !== m_drop_due) fail($sformatf("drop event %0d, model %0d", drop_evt, m_drop_due));
    if (drop_evt) drops_seen++;
    m_drop_due = 1'b0;
    if (m_clear_prev && (duty_valid || duty != '0)) fail("output while clear");

    // output of the sample in progress
    if (duty_valid) begin
      if (!m_proc_vld) begin
        fail("output without a sample");
      end else begin
        lo = longint'(m_lim_lo_prev) <<< COMP_FRAC;
        hi = (longint'(m_lim_hi_prev) <<< COMP_FRAC) + (64'sd1 <<< COMP_FRAC) - 1;
        y  = model_step(m_proc_bank ? bank1 : bank0, longint'(m_proc_x), lo, hi);
        if (y == lo) cov_sat_lo++;
        if (y == hi) cov_sat_hi++;
        if (duty !== model_duty(y))
          fail($sformatf(
               "duty %0d, model %0d (x %0d bank %0d)", duty, model_duty(y), m_proc_x, m_proc_bank));
        lat = int'(cycle - m_proc_t) + LAT_EDGES_EXTRA;
        if (lat > lat_max_all) lat_max_all = lat;
        if (lat < lat_min_all) lat_min_all = lat;
        if (lat > DUTY_LAT_MAX) fail($sformatf("latency %0d edges", lat));
        if (m_proc_idx >= 0 && run >= 0) begin
          if (run_name[run].len() > 7 && run_name[run].substr(
                  run_name[run].len() - 7, run_name[run].len() - 1
              ) == "_windup")
            windup_check(m_proc_x, int'(duty), run_duty_min[run], run_duty_max[run]);
          diff = real'(duty) - vec_y[m_proc_idx];
          if (diff < 0.0) diff = -diff;
          if (diff > run_err_max) begin
            run_err_max = diff;
            run_err_idx = m_proc_idx;
          end
          if (diff > real'(run_tol[run]))
            fail($sformatf(
                 "%s sample %0d: duty %0d, reference %f",
                 run_name[run],
                 m_proc_idx,
                 duty,
                 vec_y[m_proc_idx]
                 ));
        end
        outputs++;
      end
      m_proc_vld = 1'b0;
      m_bank = cfg.coef_sel;
      if (m_wait_vld && cycle - m_wait_t <= longint'(WAIT_AGE_MAX)) begin
        cov_wait_promote++;
        m_proc_vld = 1'b1;
        m_proc_x = m_wait_x;
        m_proc_bank = m_bank;
        m_proc_t = m_wait_t;
        m_proc_idx = m_wait_idx;
        m_wait_vld = 1'b0;
      end
    end

    // a waiting sample that can no longer meet the latency bound is dropped
    if (m_wait_vld && cycle - m_wait_t > longint'(WAIT_AGE_MAX)) begin
      cov_wait_stale++;
      m_drop_due = 1'b1;
      m_wait_vld = 1'b0;
    end

    // new sample or bank restart
    if (clear) begin
      if (m_proc_vld || m_wait_vld) cov_clear_in_flight++;
      model_reset(cfg.coef_sel);
    end else begin
      // the partial sum of the start-up history starts in the first cycle after a clear
      if (m_clear_prev) m_bank = cfg.coef_sel;
      accept = err_valid && !hold;
      if (accept) begin
        if (!m_proc_vld) begin
          m_proc_vld = 1'b1;
          m_proc_x = int'(err);
          m_proc_bank = m_bank;
          m_proc_t = cycle;
          m_proc_idx = run >= 0 ? outputs_expected_idx : -1;
        end else begin
          if (m_wait_vld) m_drop_due = 1'b1;
          m_wait_vld = 1'b1;
          m_wait_x   = int'(err);
          m_wait_t   = cycle;
          m_wait_idx = run >= 0 ? outputs_expected_idx : -1;
        end
      end else if (!m_proc_vld && !m_wait_vld && !duty_valid && cfg.coef_sel != m_bank) begin
        m_bank = cfg.coef_sel;
      end
    end

    m_clear_prev   = clear;
    m_lim_lo_prev  = cfg.duty_min;
    m_preload_prev = preload;
    m_lim_hi_prev  = cfg.duty_max;
  endfunction

  // STIMULUS
  task automatic tick(input int run);
    model_cycle(run);
    @(negedge clk);
    cycle++;
    err_valid = 1'b0;
  endtask

  task automatic sample (input int x, input int run);
    err_valid = 1'b1;
    err = err_t'(x);
    tick(run);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick(-1);
  endtask

  task automatic clear_pulse(input int cycles);
    clear = 1'b1;
    idle(cycles);
    clear = 1'b0;
  endtask

  function automatic int rand_err(input int span);
    return int'($urandom_range(2 * span)) - span;
  endfunction

  // MANIFEST AND VECTORS
  task automatic read_manifest(input string dir);
    int fd;
    int n;
    int a1;
    int a2;
    int a3;
    int b0;
    int b1;
    int b2;
    int b3;
    string name;
    fd = $fopen({dir, "/manifest.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/manifest.txt", dir);
      $finish;
    end
    num_runs = 0;
    while (!$feof(
        fd
    ) && num_runs < MAX_RUNS) begin
      n = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d\n",
          name,
          run_count[num_runs],
          run_duty_min[num_runs],
          run_duty_max[num_runs],
          run_tol[num_runs],
          a1,
          a2,
          a3,
          b0,
          b1,
          b2,
          b3
      );
      if (n == 12) begin
        run_name[num_runs] = name;
        run_bank[num_runs].a1 = coef_t'(a1);
        run_bank[num_runs].a2 = coef_t'(a2);
        run_bank[num_runs].a3 = coef_t'(a3);
        run_bank[num_runs].b0 = coef_t'(b0);
        run_bank[num_runs].b1 = coef_t'(b1);
        run_bank[num_runs].b2 = coef_t'(b2);
        run_bank[num_runs].b3 = coef_t'(b3);
        num_runs++;
      end
    end
    $fclose(fd);
  endtask

  task automatic read_vectors(input string dir, input int run);
    int  fd;
    int  n;
    int  x;
    real y;
    fd = $fopen({dir, "/", run_name[run], ".vec"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open vectors of %s", run_name[run]);
      $finish;
    end
    vec_x = new[run_count[run]];
    vec_y = new[run_count[run]];
    for (int i = 0; i < run_count[run]; i++) begin
      n = $fscanf(fd, "%d %f\n", x, y);
      if (n != 2) begin
        $display("TEST FAILED: short vector file for %s", run_name[run]);
        $finish;
      end
      vec_x[i] = x;
      vec_y[i] = y;
    end
    $fclose(fd);
  endtask

  // RUNS
  task automatic vector_run(input string dir, input int run);
    int errors_before;
    read_vectors(dir, run);
    errors_before = errors;
    bank0 = run_bank[run];
    bank1 = run_bank[(run+3)%num_runs];
    cfg.coef_sel = 1'b0;
    cfg.duty_min = duty_t'(run_duty_min[run]);
    cfg.duty_max = duty_t'(run_duty_max[run]);
    clear_pulse(CLEAR_CYCLES);
    windup_reset();
    run_err_max = 0.0;
    run_err_idx = 0;
    for (int i = 0; i < run_count[run]; i++) begin
      outputs_expected_idx = i;
      sample (vec_x[i], run);
      repeat (COMP_INTERVAL - 1 + $urandom_range(3)) tick(run);
    end
    repeat (DRAIN_CYCLES) tick(run);
    $display("%-20s %6d samples  max |duty - ref| %.3f at sample %0d (limit %0d)  %s",
             run_name[run], run_count[run], run_err_max, run_err_idx, run_tol[run],
             errors == errors_before ? "ok" : "FAILED");
  endtask

  // Samples closer than COMP_INTERVAL: waits, replacements and arrivals at an output.
  task automatic busy_cases();
    int drops_before;
    drops_before = drops_seen;
    clear_pulse(CLEAR_CYCLES);
    for (int gap = 1; gap <= 20; gap++) begin
      sample (rand_err(40), -1);
      idle(gap - 1);
      sample (rand_err(40), -1);
      sample (rand_err(40), -1);
      idle(DRAIN_CYCLES);
    end
    for (int i = 0; i < 4000; i++) begin
      if ($urandom_range(5) == 0) sample (rand_err(60), -1);
      else idle(1);
    end
    idle(DRAIN_CYCLES);
    $display("busy: %0d drops seen", drops_seen - drops_before);
    if (drops_seen == drops_before) fail("busy cases dropped no sample");
  endtask

  // COEF_SEL switches against samples, holds and partial sums in flight.
  task automatic bank_cases();
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < STEP_TRIALS; i++) begin
      // switch in the cycle a sample arrives
      cfg.coef_sel = ~cfg.coef_sel;
      cov_same_cycle_switch++;
      sample (rand_err(30), -1);
      idle(COMP_INTERVAL + 2);
      sample (rand_err(30), -1);
      idle(COMP_INTERVAL + 2);

      // switch one cycle before a sample, so the sample waits for a full partial sum
      cfg.coef_sel = ~cfg.coef_sel;
      idle(1);
      sample (rand_err(30), -1);
      idle(COMP_INTERVAL + 2);

      // switch at a random point of the partial sum
      sample (rand_err(30), -1);
      idle($urandom_range(16));
      cfg.coef_sel = ~cfg.coef_sel;
      idle(COMP_INTERVAL + 2);
    end
  endtask

  task automatic hold_cases();
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < STEP_TRIALS; i++) begin
      // hold and switch one cycle after the detecting sample
      sample (rand_err(30), -1);
      hold = 1'b1;
      cfg.coef_sel = ~cfg.coef_sel;
      cov_hold_switch++;
      idle(3);
      for (int k = 0; k < 6; k++) begin
        sample (rand_err(30), -1);
        idle(5 + $urandom_range(20));
      end
      hold = 1'b0;
      idle($urandom_range(3));
      sample (rand_err(30), -1);
      idle(COMP_INTERVAL + 2);

      // hold and switch in the cycle of a sample, which is ignored
      hold = 1'b1;
      cfg.coef_sel = ~cfg.coef_sel;
      cov_hold_switch++;
      sample (rand_err(30), -1);
      idle(30 + $urandom_range(30));
      hold = 1'b0;
      sample (rand_err(30), -1);
      idle(COMP_INTERVAL + 2);
    end
  endtask

  task automatic clear_cases();
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < STEP_TRIALS; i++) begin
      for (int k = 0; k < 5; k++) begin
        sample (rand_err(50), -1);
        idle(COMP_INTERVAL);
      end
      sample (rand_err(50), -1);
      idle($urandom_range(1));
      sample (rand_err(50), -1);
      idle($urandom_range(16));
      preload = duty_t'($urandom_range(32'hFFFF));
      if (preload != '0) cov_preload++;
      clear_pulse(1 + $urandom_range(4));
    end
    preload = '0;
    idle(DRAIN_CYCLES);
  endtask

  // Narrow limits and limits that move between samples.
  task automatic limit_cases();
    cfg.duty_min = 16'h1000;
    cfg.duty_max = 16'h1800;
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < 2000; i++) begin
      sample (i % 400 < 200 ? 100 + rand_err(20) : -100 + rand_err(20), -1);
      idle(COMP_INTERVAL - 1);
      if (i % 97 == 0) begin
        cfg.duty_min = duty_t'($urandom_range(32'h2000));
        cfg.duty_max = cfg.duty_min + duty_t'($urandom_range(32'h2000));
      end
    end
    idle(DRAIN_CYCLES);
  endtask

  // MAIN
  initial begin
    string dir;
    if (!$value$plusargs("vecdir=%s", dir)) begin
      $display("TEST FAILED: no +vecdir");
      $finish;
    end
    void'($urandom(32'd17));

    rst_n = 1'b0;
    cfg = '0;
    cfg.duty_max = 16'hE000;
    bank0 = '0;
    bank1 = '0;
    err_valid = 1'b0;
    err = '0;
    hold = 1'b0;
    clear = 1'b0;
    preload = '0;
    cycle = 0;
    errors = 0;
    outputs = 0;
    drops_seen = 0;
    lat_max_all = 0;
    lat_min_all = 1000;
    cov_same_cycle_switch = 0;
    cov_hold_switch = 0;
    cov_clear_in_flight = 0;
    cov_sat_lo = 0;
    cov_sat_hi = 0;
    cov_wait_promote = 0;
    cov_wait_stale = 0;
    cov_backcalc = 0;
    cov_backcalc_sat = 0;
    cov_preload = 0;
    cov_windup_steps = 0;
    outputs_expected_idx = -1;
    m_clear_prev = 1'b0;
    m_lim_lo_prev = '0;
    m_preload_prev = '0;
    m_lim_hi_prev = 16'hE000;
    model_reset(1'b0);

    read_manifest(dir);
    if (num_runs < 2) begin
      $display("TEST FAILED: manifest has %0d runs", num_runs);
      $finish;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int r = 0; r < num_runs; r++) vector_run(dir, r);

    bank0 = run_bank[0];
    bank1 = run_bank[3%num_runs];
    cfg.duty_min = '0;
    cfg.duty_max = 16'hFFFF;
    busy_cases();
    bank_cases();
    hold_cases();
    clear_cases();
    limit_cases();

    $display("outputs %0d, drops %0d, waits promoted %0d, waits expired %0d", outputs, drops_seen,
             cov_wait_promote, cov_wait_stale);
    $display("latency, capture to duty latch: min %0d, max %0d edges", lat_min_all, lat_max_all);
    $display("coverage: switch %0d, switch at hold %0d, clear in flight %0d, limits %0d %0d",
             cov_same_cycle_switch, cov_hold_switch, cov_clear_in_flight, cov_sat_lo, cov_sat_hi);
    $display(
        "anti-windup: %0d clamped samples back-calculated, %0d of them at the limit of the input history, %0d error steps checked",
        cov_backcalc, cov_backcalc_sat, cov_windup_steps);
    $display("start-up state: %0d clears with a nonzero start-up duty", cov_preload);
    if (cov_backcalc == 0) fail("no clamped sample");
    if (cov_backcalc_sat == 0) fail("no back-calculated input at the limit of the history");
    if (cov_preload == 0) fail("no clear with a start-up duty");
    if (cov_windup_steps == 0) fail("no windup run");
    if (cov_clear_in_flight == 0) fail("no clear with a sample in flight");
    if (cov_sat_lo == 0 || cov_sat_hi == 0) fail("limits never reached");
    if (cov_wait_promote == 0) fail("no waiting sample");
    if (cov_wait_stale == 0) fail("no waiting sample expired");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $stop;
    end
    $finish;
  end

endmodule
