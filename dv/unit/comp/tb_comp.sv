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
  coef_bank_t tuned;
  logic       tuned_new;
  logic       tuned_sel;
  logic       coef_sel_due;
  tune_inj_t  inj;
  logic       duty_valid;
  duty_t      duty;
  duty_t      duty_u;
  logic       duty_clamp;
  coef_set_e  set_active;
  logic       tuned_taken;
  logic       drop_evt;

  tvr_comp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_bank0       (bank0),
      .i_bank1       (bank1),
      .i_err_valid   (err_valid),
      .i_err         (err),
      .i_hold        (hold),
      .i_clear       (clear),
      .i_preload     (preload),
      .i_tuned       (tuned),
      .i_tuned_new   (tuned_new),
      .i_tuned_sel   (tuned_sel),
      .i_coef_sel_due(coef_sel_due),
      .i_inj         (inj),
      .o_duty_valid  (duty_valid),
      .o_duty        (duty),
      .o_duty_u      (duty_u),
      .o_duty_clamp  (duty_clamp),
      .o_set_active  (set_active),
      .o_tuned_taken (tuned_taken),
      .o_drop_evt    (drop_evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RUN TABLE
  string      run_name                                            [MAX_RUNS];
  int         run_count                                           [MAX_RUNS];
  int         run_duty_min                                        [MAX_RUNS];
  int         run_duty_max                                        [MAX_RUNS];
  int         run_tol                                             [MAX_RUNS];
  int         run_copies                                          [MAX_RUNS];
  coef_bank_t run_bank                                            [MAX_RUNS];
  coef_bank_t run_bank1                                           [MAX_RUNS];
  int         num_runs;
  int         vec_x                                               [      ];
  int         vec_set                                             [      ];
  int         vec_copy                                            [      ];
  int         vec_when                                            [      ];
  int         vec_p                                               [      ];
  real        vec_u                                               [      ];
  real        vec_d                                               [      ];
  int         vec_clamp                                           [      ];
  coef_bank_t copies                                              [      ];

  // TUNER
  // Pending copy and selection as the tuner drives them. The copy is dropped from pending in
  // the cycle after the take pulse.
  int         tb_pending_copy;
  int         tb_taken_copy;

  // REFERENCE MODEL
  // Exact per-sample formula with the clamp, plus the queue and bank rule.
  longint     m_y1;
  longint     m_y2;
  longint     m_y3;
  longint     m_x1;
  longint     m_x2;
  longint     m_x3;
  longint     m_resid;
  coef_set_e  m_set;
  coef_bank_t m_tuned;
  coef_bank_t m_cur;  // copy that the last partial sum start took
  logic       m_taken_due;
  tune_inj_t  m_inj_prev;
  tune_inj_t  m_inj_prev2;
  logic       m_proc_vld;
  int         m_proc_x;
  coef_set_e  m_proc_set;
  coef_bank_t m_proc_coef;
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
  real        run_err_d_max;
  int         run_err_d_idx;
  real        err_all_max;
  int         cov_takes;
  int         cov_access_refused;
  int         cov_access_taken;
  int         cov_tuned_outputs;
  int         cov_inj_clamp;
  int         cov_tuned_sat;
  int         cov_top_inj;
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

  // Input history entry of a clamped sample, 1/16 mV, truncated toward zero. The history sum
  // is in 2^-16 duty LSB and y in 2^-8.
  function automatic longint back_calc(input longint y, input longint partial, input longint b0);
    longint d;
    longint q;
    d = (y <<< (COEF_B_FRAC - COMP_FRAC)) - partial;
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
                                        input longint hi, output logic saturated);
    longint acc;
    longint r;
    longint y;
    acc = (longint'(b.b0) * (x <<< X_FRAC) + longint'(b.b1) * m_x1 + longint'(b.b2) * m_x2 +
           longint'(b.b3) * m_x3) * (64'sd1 <<< (COEF_A_FRAC + COMP_FRAC - COEF_B_FRAC - X_FRAC));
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
      m_x1 = back_calc(
          y,
          ((acc + (64'sd1 <<< (COEF_A_FRAC - 1))) >>> (COEF_A_FRAC + COMP_FRAC - COEF_B_FRAC)) -
          longint'(b.b0) * x,
          longint'(b.b0)
      );
      m_resid = 0;
    end else begin
      m_x1 = x <<< X_FRAC;
      m_resid = acc - (r <<< COEF_A_FRAC);
    end
    saturated = (y != r);
    return y;
  endfunction

  // Duty with the injected term, clamped to the limits of the output cycle.
  function automatic duty_t model_inject(input duty_t u, input tune_inj_t p);
    longint d;
    d = longint'(u) + longint'(p);
    if (d < longint'(m_lim_lo_prev)) d = longint'(m_lim_lo_prev);
    if (d > longint'(m_lim_hi_prev)) d = longint'(m_lim_hi_prev);
    return duty_t'(d);
  endfunction

  // A pending copy is refused while a COEF_SEL write is in its access phase.
  function automatic logic copy_waiting(input logic taken_now);
    return tuned_sel && tuned_new && !coef_sel_due && !taken_now;
  endfunction

  // The tuned set comes into use only with a take.
  function automatic coef_set_e selection(input logic take_now);
    if (tuned_sel && (m_set == SET_TUNED || take_now)) return SET_TUNED;
    return cfg.coef_sel ? SET_BANK1 : SET_BANK0;
  endfunction

  // Partial sum start: the selection is sampled and a pending tuned copy taken.
  function automatic void model_start(input logic taken_now);
    logic take_now;
    take_now = copy_waiting(taken_now);
    if (take_now) begin
      m_tuned = tuned;
      m_taken_due = 1'b1;
      cov_takes++;
    end
    m_set = selection(take_now);
    unique case (m_set)
      SET_BANK1: m_cur = bank1;
      SET_TUNED: m_cur = m_tuned;
      default:   m_cur = bank0;
    endcase
  endfunction

  // Duty is the history rounded to nearest, held at the upper limit.
  function automatic duty_t model_duty(input longint y);
    longint rounded;
    rounded = (y + (64'sd1 <<< (COMP_FRAC - 1))) >>> COMP_FRAC;
    if (rounded > longint'(m_lim_hi_prev)) rounded = longint'(m_lim_hi_prev);
    return duty_t'(rounded);
  endfunction

  // Output history at the start-up duty, clamped to the limits, all of the cycle before.
  function automatic void model_reset(input coef_set_e set);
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
    m_set = set;
    m_taken_due = 1'b0;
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
    logic saturated;
    logic taken_now;
    duty_t u_model;
    duty_t d_model;
    logic clamp_model;

    if (set_active !== m_set) fail($sformatf("set %0d, model %0d", set_active, m_set));
    if (tuned_taken !== m_taken_due)
      fail($sformatf("take pulse %0d, model %0d", tuned_taken, m_taken_due));
    taken_now   = m_taken_due;
    m_taken_due = 1'b0;
    if (drop_evt !== m_drop_due) fail($sformatf("drop event %0d, model %0d", drop_evt, m_drop_due));
    if (drop_evt) drops_seen++;
    m_drop_due = 1'b0;
    if (m_clear_prev && (duty_valid || duty != '0 || duty_u != '0)) fail("output while clear");

    // output of the sample in progress, p from its sum stage two cycles back
    if (duty_valid) begin
      if (!m_proc_vld) begin
        fail("output without a sample");
      end else begin
        lo = longint'(m_lim_lo_prev) <<< COMP_FRAC;
        hi = (longint'(m_lim_hi_prev) <<< COMP_FRAC) + (64'sd1 <<< COMP_FRAC) - 1;
        y  = model_step(m_proc_coef, longint'(m_proc_x), lo, hi, saturated);
        if (y == lo) cov_sat_lo++;
        if (y == hi) cov_sat_hi++;
        u_model = model_duty(y);
        d_model = model_inject(u_model, m_inj_prev2);
        clamp_model = saturated || (longint'(d_model) != longint'(u_model) + longint'(m_inj_prev2));
        if (m_proc_set == SET_TUNED) begin
          cov_tuned_outputs++;
          if (saturated) cov_tuned_sat++;
        end
        if (clamp_model && !saturated) cov_inj_clamp++;
        if (!saturated && u_model == m_lim_hi_prev && m_inj_prev2 != '0) cov_top_inj++;
        if (duty_u !== u_model || duty !== d_model || duty_clamp !== clamp_model)
          fail($sformatf(
               "u %0d d %0d clamp %0d, model %0d %0d %0d (x %0d set %0d p %0d)",
               duty_u,
               duty,
               duty_clamp,
               u_model,
               d_model,
               clamp_model,
               m_proc_x,
               m_proc_set,
               m_inj_prev2
               ));
        lat = int'(cycle - m_proc_t) + LAT_EDGES_EXTRA;
        if (lat > lat_max_all) lat_max_all = lat;
        if (lat < lat_min_all) lat_min_all = lat;
        if (lat > DUTY_LAT_MAX) fail($sformatf("latency %0d edges", lat));
        if (m_proc_idx >= 0 && run >= 0) begin
          if (run_name[run].len() > 7 && run_name[run].substr(
                  run_name[run].len() - 7, run_name[run].len() - 1
              ) == "_windup")
            windup_check(m_proc_x, int'(duty), run_duty_min[run], run_duty_max[run]);
          if (m_proc_x != vec_x[m_proc_idx])
            fail($sformatf(
                 "%s sample %0d: x %0d, vector %0d",
                 run_name[run],
                 m_proc_idx,
                 m_proc_x,
                 vec_x[m_proc_idx]
                 ));
          diff = real'(duty_u) - vec_u[m_proc_idx];
          if (diff < 0.0) diff = -diff;
          if (diff > run_err_max) begin
            run_err_max = diff;
            run_err_idx = m_proc_idx;
          end
          if (diff > real'(run_tol[run]))
            fail($sformatf(
                 "%s sample %0d: u %0d, reference %f",
                 run_name[run],
                 m_proc_idx,
                 duty_u,
                 vec_u[m_proc_idx]
                 ));
          diff = real'(duty) - vec_d[m_proc_idx];
          if (diff < 0.0) diff = -diff;
          if (diff > run_err_d_max) begin
            run_err_d_max = diff;
            run_err_d_idx = m_proc_idx;
          end
          if (diff > real'(run_tol[run]))
            fail($sformatf(
                 "%s sample %0d: d %0d, reference %f",
                 run_name[run],
                 m_proc_idx,
                 duty,
                 vec_d[m_proc_idx]
                 ));
          if (vec_clamp[m_proc_idx] >= 0 && int'(duty_clamp) != vec_clamp[m_proc_idx])
            fail($sformatf(
                 "%s sample %0d: clamp %0d, reference %0d",
                 run_name[run],
                 m_proc_idx,
                 duty_clamp,
                 vec_clamp[m_proc_idx]
                 ));
        end
        outputs++;
      end
      m_proc_vld = 1'b0;
      if (!clear) model_start(taken_now);
      if (m_wait_vld && cycle - m_wait_t <= longint'(WAIT_AGE_MAX)) begin
        cov_wait_promote++;
        m_proc_vld  = 1'b1;
        m_proc_x    = m_wait_x;
        m_proc_set  = m_set;
        m_proc_coef = m_cur;
        m_proc_t    = m_wait_t;
        m_proc_idx  = m_wait_idx;
        m_wait_vld  = 1'b0;
      end
    end

    // a waiting sample that can no longer meet the latency bound is dropped
    if (m_wait_vld && cycle - m_wait_t > longint'(WAIT_AGE_MAX)) begin
      cov_wait_stale++;
      m_drop_due = 1'b1;
      m_wait_vld = 1'b0;
    end

    // new sample or set restart
    if (clear) begin
      if (m_proc_vld || m_wait_vld) cov_clear_in_flight++;
      model_reset(selection(1'b0));
    end else begin
      // the partial sum of the start-up history starts in the first cycle after a clear
      if (m_clear_prev) model_start(taken_now);
      accept = err_valid && !hold;
      if (accept) begin
        if (!m_proc_vld) begin
          m_proc_vld  = 1'b1;
          m_proc_x    = int'(err);
          m_proc_set  = m_set;
          m_proc_coef = m_cur;
          m_proc_t    = cycle;
          m_proc_idx  = run >= 0 ? outputs_expected_idx : -1;
        end else begin
          if (m_wait_vld) m_drop_due = 1'b1;
          m_wait_vld = 1'b1;
          m_wait_x   = int'(err);
          m_wait_t   = cycle;
          m_wait_idx = run >= 0 ? outputs_expected_idx : -1;
        end
      end else if (!m_proc_vld && !m_wait_vld && !duty_valid && (selection(
              copy_waiting(taken_now)
          ) != m_set || copy_waiting(
              taken_now
          ))) begin
        model_start(taken_now);
      end
    end

    m_clear_prev   = clear;
    m_lim_lo_prev  = cfg.duty_min;
    m_preload_prev = preload;
    m_lim_hi_prev  = cfg.duty_max;
    m_inj_prev2    = m_inj_prev;
    m_inj_prev     = inj;
  endfunction

  // STIMULUS
  task automatic tick(input int run);
    logic taken_seen;
    model_cycle(run);
    taken_seen = tuned_taken;
    @(negedge clk);
    cycle++;
    err_valid = 1'b0;
    coef_sel_due = 1'b0;
    if (taken_seen) begin
      tuned_new = 1'b0;
      tb_taken_copy = tb_pending_copy;
    end
  endtask

  // Selection request of a tuned run: a bank, or a tuned copy that is pending until taken.
  // As from the tuner, a selection always comes with an offer, even of the copy taken before.
  task automatic request(input int set, input int copy);
    if (set == 2) begin
      if (copy != tb_taken_copy || !tuned_sel) begin
        tuned = copies[copy];
        tuned_new = 1'b1;
        tb_pending_copy = copy;
      end
      tuned_sel = 1'b1;
    end else begin
      tuned_sel = 1'b0;
      tuned_new = 1'b0;
      cfg.coef_sel = (set == 1);
    end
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
  function automatic coef_bank_t bank_of(input int v[7]);
    coef_bank_t b;
    b.a1 = coef_a_t'(v[0]);
    b.a2 = coef_a_t'(v[1]);
    b.a3 = coef_a_t'(v[2]);
    b.b0 = coef_b_t'(v[3]);
    b.b1 = coef_b_t'(v[4]);
    b.b2 = coef_b_t'(v[5]);
    b.b3 = coef_b_t'(v[6]);
    return b;
  endfunction

  task automatic read_manifest(input string dir);
    int fd;
    int n;
    int v0[7];
    int v1[7];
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
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          name,
          run_count[num_runs],
          run_duty_min[num_runs],
          run_duty_max[num_runs],
          run_tol[num_runs],
          run_copies[num_runs],
          v0[0],
          v0[1],
          v0[2],
          v0[3],
          v0[4],
          v0[5],
          v0[6],
          v1[0],
          v1[1],
          v1[2],
          v1[3],
          v1[4],
          v1[5],
          v1[6]
      );
      if (n == 20) begin
        run_name[num_runs]  = name;
        run_bank[num_runs]  = bank_of(v0);
        run_bank1[num_runs] = bank_of(v1);
        num_runs++;
      end
    end
    $fclose(fd);
  endtask

  task automatic read_vectors(input string dir, input int run);
    int fd;
    int n;
    int v[7];
    int x;
    int set;
    int copy;
    int when;
    int p;
    int clamp;
    real u;
    real d;
    fd = $fopen({dir, "/", run_name[run], ".vec"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open vectors of %s", run_name[run]);
      $finish;
    end
    vec_x = new[run_count[run]];
    vec_set = new[run_count[run]];
    vec_copy = new[run_count[run]];
    vec_when = new[run_count[run]];
    vec_p = new[run_count[run]];
    vec_u = new[run_count[run]];
    vec_d = new[run_count[run]];
    vec_clamp = new[run_count[run]];
    for (int i = 0; i < run_count[run]; i++) begin
      n = $fscanf(fd, "%d %d %d %d %d %f %f %d\n", x, set, copy, when, p, u, d, clamp);
      if (n != 8) begin
        $display("TEST FAILED: short vector file for %s", run_name[run]);
        $finish;
      end
      vec_x[i] = x;
      vec_set[i] = set;
      vec_copy[i] = copy;
      vec_when[i] = when;
      vec_p[i] = p;
      vec_u[i] = u;
      vec_d[i] = d;
      vec_clamp[i] = clamp;
    end
    $fclose(fd);

    copies = new[run_copies[run]];
    if (run_copies[run] > 0) begin
      fd = $fopen({dir, "/", run_name[run], ".copies"}, "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open tuned copies of %s", run_name[run]);
        $finish;
      end
      for (int i = 0; i < run_copies[run]; i++) begin
        n = $fscanf(fd, "%d %d %d %d %d %d %d\n", v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
        if (n != 7) begin
          $display("TEST FAILED: short copy file for %s", run_name[run]);
          $finish;
        end
        copies[i] = bank_of(v);
      end
      $fclose(fd);
    end
  endtask

  // RUNS
  task automatic vector_run(input string dir, input int run);
    int errors_before;
    read_vectors(dir, run);
    errors_before = errors;
    bank0 = run_bank[run];
    bank1 = run_bank1[run];
    cfg.coef_sel = 1'b0;
    tuned_sel = 1'b0;
    tuned_new = 1'b0;
    tb_taken_copy = -1;
    inj = '0;
    cfg.duty_min = duty_t'(run_duty_min[run]);
    cfg.duty_max = duty_t'(run_duty_max[run]);
    clear_pulse(CLEAR_CYCLES);
    windup_reset();
    run_err_max   = 0.0;
    run_err_idx   = 0;
    run_err_d_max = 0.0;
    run_err_d_idx = 0;
    for (int i = 0; i < run_count[run]; i++) begin
      int hold_cycles;
      outputs_expected_idx = i;
      hold_cycles = $urandom_range(2);
      if (vec_set[i] >= 0 && vec_when[i] == 0) begin
        request(vec_set[i], vec_copy[i]);
        repeat (1 + $urandom_range(2)) tick(run);
      end
      if (vec_set[i] >= 0 && vec_when[i] == 1) request(vec_set[i], vec_copy[i]);
      inj = tune_inj_t'(vec_p[i]);
      sample (vec_x[i], run);
      if (vec_set[i] >= 0 && vec_when[i] == 2) begin
        repeat (hold_cycles) tick(run);
        request(vec_set[i], vec_copy[i]);
      end
      repeat (COMP_INTERVAL - 1 + $urandom_range(3)) tick(run);
    end
    repeat (DRAIN_CYCLES) tick(run);
    if (run_err_max > err_all_max) err_all_max = run_err_max;
    if (run_err_d_max > err_all_max) err_all_max = run_err_d_max;
    $display("%-20s %6d samples  max |u - ref| %.3f at %0d, |d - ref| %.3f at %0d (limit %0d)  %s",
             run_name[run], run_count[run], run_err_max, run_err_idx, run_err_d_max, run_err_d_idx,
             run_tol[run], errors == errors_before ? "ok" : "FAILED");
    tuned_sel = 1'b0;
    tuned_new = 1'b0;
    inj = '0;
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

  // A bank with every numerator moved by up to 1/16 duty LSB per mV.
  function automatic coef_bank_t random_copy();
    coef_bank_t b;
    b = $urandom_range(1) ? bank1 : bank0;
    b.b0 = b.b0 + coef_b_t'(rand_err(4096));
    b.b1 = b.b1 + coef_b_t'(rand_err(4096));
    b.b2 = b.b2 + coef_b_t'(rand_err(4096));
    b.b3 = b.b3 + coef_b_t'(rand_err(4096));
    return b;
  endfunction

  // Tuned copies, selections and injected terms that change at random points against
  // samples, waits and partial sums in flight. The pending copy is held while it waits.
  task automatic tuned_cases();
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < 20000; i++) begin
      if ($urandom_range(7) == 0) inj = tune_inj_t'($urandom_range(32'hFFF));
      if (!tuned_new && $urandom_range(15) == 0) begin
        tuned = random_copy();
        tuned_new = 1'b1;
        tb_pending_copy = -2 - i;
      end
      if ($urandom_range(19) == 0) begin
        tuned_sel = ~tuned_sel;
        if (!tuned_sel) tuned_new = 1'b0;
      end
      if ($urandom_range(31) == 0) cfg.coef_sel = ~cfg.coef_sel;
      if ($urandom_range(23) == 0) coef_sel_due = 1'b1;
      if ($urandom_range(i % 3000 < 1500 ? 6 : 20) == 0) sample (rand_err(60), -1);
      else idle(1);
    end
    tuned_sel = 1'b0;
    tuned_new = 1'b0;
    inj = '0;
    idle(DRAIN_CYCLES);
  endtask

  // New copy offered during an access phase of 1 to 3 cycles. No take may follow an edge of
  // the access phase, and the copy is taken at the first edge after it.
  task automatic access_offer(input int cycles);
    tuned = random_copy();
    tuned_new = 1'b1;
    tb_pending_copy = -2;
    for (int k = 0; k < cycles; k++) begin
      coef_sel_due = 1'b1;
      tick(-1);
      if (tuned_taken) fail($sformatf("take at edge %0d of a COEF_SEL access phase", k + 1));
    end
    cov_access_refused++;
    tick(-1);
    if (tuned_taken) cov_access_taken++;
    else fail("copy not taken at the first edge after the access phase");
  endtask

  // Takes refused while a COEF_SEL write is in its access phase, with no sample in progress
  // and at an output, where the partial sum of the next sample starts.
  task automatic access_cases();
    clear_pulse(CLEAR_CYCLES);
    tuned_sel = 1'b1;
    idle(COMP_INTERVAL + 2);
    for (int i = 0; i < STEP_TRIALS; i++) begin
      access_offer(1 + $urandom_range(2));
      idle(COMP_INTERVAL + 2);

      sample (rand_err(30), -1);
      while (duty_valid !== 1'b1) idle(1);
      access_offer(1 + $urandom_range(2));
      idle(COMP_INTERVAL + 2);
    end
    tuned_sel = 1'b0;
    tuned_new = 1'b0;
    idle(DRAIN_CYCLES);
  endtask

  // A pure gain of 100.5 duty LSB per mV puts u at the upper limit without saturation, by
  // the rounding for odd errors, when DUTY_MAX is the integer part of the output.
  task automatic cap_cases();
    bank0 = '0;
    bank0.b0 = coef_b_t'(201 <<< (COEF_B_FRAC - 1));
    bank1 = bank0;
    cfg.coef_sel = 1'b0;
    cfg.duty_min = '0;
    clear_pulse(CLEAR_CYCLES);
    for (int i = 0; i < 2000; i++) begin
      int x;
      x = 1 + $urandom_range(126);
      cfg.duty_max = duty_t'((201 * x) / 2 + rand_err(1));
      inj = tune_inj_t'(rand_err(300));
      sample (x, -1);
      idle(COMP_INTERVAL);
    end
    inj = '0;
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
    tuned = '0;
    tuned_new = 1'b0;
    tuned_sel = 1'b0;
    coef_sel_due = 1'b0;
    inj = '0;
    tb_pending_copy = -1;
    tb_taken_copy = -1;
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
    cov_takes = 0;
    cov_access_refused = 0;
    cov_access_taken = 0;
    cov_tuned_outputs = 0;
    cov_inj_clamp = 0;
    cov_tuned_sat = 0;
    cov_top_inj = 0;
    err_all_max = 0.0;
    outputs_expected_idx = -1;
    m_tuned = '0;
    m_cur = '0;
    m_inj_prev = '0;
    m_inj_prev2 = '0;
    m_clear_prev = 1'b0;
    m_lim_lo_prev = '0;
    m_preload_prev = '0;
    m_lim_hi_prev = 16'hE000;
    model_reset(SET_BANK0);
    m_cur = bank0;

    read_manifest(dir);
    if (num_runs < 2) begin
      $display("TEST FAILED: manifest has %0d runs", num_runs);
      $finish;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int r = 0; r < num_runs; r++) vector_run(dir, r);

    bank0 = run_bank[0];
    bank1 = run_bank1[0];
    cfg.duty_min = '0;
    cfg.duty_max = 16'hFFFF;
    busy_cases();
    bank_cases();
    hold_cases();
    clear_cases();
    limit_cases();
    cfg.duty_min = 16'h0800;
    cfg.duty_max = 16'hA000;
    tuned_cases();
    access_cases();
    cap_cases();

    $display("outputs %0d, drops %0d, waits promoted %0d, waits expired %0d", outputs, drops_seen,
             cov_wait_promote, cov_wait_stale);
    $display("latency, capture to duty latch: min %0d, max %0d edges", lat_min_all, lat_max_all);
    $display("coverage: switch %0d, switch at hold %0d, clear in flight %0d, limits %0d %0d",
             cov_same_cycle_switch, cov_hold_switch, cov_clear_in_flight, cov_sat_lo, cov_sat_hi);
    $display(
        "anti-windup: %0d clamped samples back-calculated, %0d of them at the limit of the input history, %0d error steps checked",
        cov_backcalc, cov_backcalc_sat, cov_windup_steps);
    $display("start-up state: %0d clears with a nonzero start-up duty", cov_preload);
    $display(
        "tuned set: %0d copies taken, %0d outputs on the tuned set, %0d of them saturated, %0d outputs clamped by the injection alone",
        cov_takes, cov_tuned_outputs, cov_tuned_sat, cov_inj_clamp);
    $display("COEF_SEL access: %0d copies refused, %0d of them taken at the next edge",
             cov_access_refused, cov_access_taken);
    $display("injection: %0d outputs at the upper limit without saturation and with a nonzero p",
             cov_top_inj);
    $display("worst |duty - reference| over the vector runs: %.3f LSB", err_all_max);
    if (cov_takes == 0) fail("no tuned copy taken");
    if (cov_access_refused == 0) fail("no copy offered during a COEF_SEL access phase");
    if (cov_tuned_sat == 0) fail("no saturated output on the tuned set");
    if (cov_inj_clamp == 0) fail("no duty clamped by the injection");
    if (cov_top_inj == 0) fail("no injection on an output held at the limit by the rounding");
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
