// Unit testbench for tvr_dpwm against an edge model written from the specification.
module tb_dpwm;
  import tvr_pkg::*;

  // verdict and exit handling shared with the top-level testbench
  import "DPI-C" function void tvr_tb_exit(input int code);
  import "DPI-C" function void tvr_tb_quiet();

  localparam int NP = NUM_PHASES;
  localparam longint CYC = 512;  // 1/16 fs per clock
  localparam real EPS = 1.0e-9;

  // DUT SIGNALS
  logic                           clk;
  logic                           rst_n;
  pwm_cfg_t                       cfg;
  logic                           commit;
  ph_mask_t                       active;
  logic     [NP-1:0][ SPAN_W-1:0] offset;
  logic     [NP-1:0][ TRIM_W-1:0] trim;
  logic                           duty_valid;
  duty_t                          duty;
  logic                           open_loop;
  duty_t                          duty_ol;
  logic                           run;
  logic                           pre_bias;
  logic                           fault;
  ph_mask_t                       ocp;
  logic                           blank;
  ph_mask_t                       overlap_mask;
  ph_mask_t                       iph_valid;
  logic     [NP-1:0][  CUR_W-1:0] iph;
  logic     [NP-1:0][SCALE_W-1:0] scale;
  ph_mask_t                       hs_en;
  ph_mask_t                       ls_en;
  logic     [NP-1:0][  TAP_W-1:0] hs_tap;
  logic     [NP-1:0][  TAP_W-1:0] ls_tap;
  logic                           commit_point;
  logic                           period_tick;
  ph_mask_t                       phase_start;
  ph_mask_t                       isample_req;
  ph_mask_t                       edge_evt;
  ph_mask_t                       ocp_trunc_evt;

  tvr_dpwm dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_commit       (commit),
      .i_active       (active),
      .i_offset       (offset),
      .i_trim         (trim),
      .i_duty_valid   (duty_valid),
      .i_duty         (duty),
      .i_open_loop    (open_loop),
      .i_duty_ol      (duty_ol),
      .i_run          (run),
      .i_pre_bias     (pre_bias),
      .i_fault        (fault),
      .i_ocp          (ocp),
      .i_blank        (blank),
      .i_brake        (1'b0),
      .i_overlap_mask (overlap_mask),
      .i_iph_valid    (iph_valid),
      .i_iph          (iph),
      .i_scale        (scale),
      .o_hs_en        (hs_en),
      .o_ls_en        (ls_en),
      .o_hs_tap       (hs_tap),
      .o_ls_tap       (ls_tap),
      .o_commit_point (commit_point),
      .o_period_tick  (period_tick),
      .o_phase_start  (phase_start),
      .o_isample_req  (isample_req),
      .o_edge_evt     (edge_evt),
      .o_ocp_trunc_evt(ocp_trunc_evt)
  );

  // the testbench stands in for the register block and commits at every commit point
  assign commit = commit_point;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST STATE
  int errors = 0;
  int checked_edges = 0;
  real worst_err = 0.0;  // fine steps
  real off_err_sum[NP];  // high-side turn-off error in taps, summed over a section
  int off_err_cnt;
  bit strict = 1'b0;
  longint n = -1;  // edges since edge 0
  string phase_name = "reset";

  string first_error = "";

  task automatic fail(input string msg);
    if (errors == 0) first_error = $sformatf("[%s] edge %0d: %s", phase_name, n, msg);
    errors++;
    if (errors <= 20) $display("ERROR [%s] edge %0d: %s", phase_name, n, msg);
  endtask

  // SETTINGS, pending until the next commit point
  typedef struct {
    int period;
    int cnt;
    int dt_rise;
    int dt_fall;
    int ton_min;
    int toff_min;
    bit diode_emu;
    bit dual;
    bit dither;
    int de_thr;
    int trim[NP];
  } set_t;

  set_t act;
  set_t pend;
  set_t prev;  // settings before the last commit, still used by pulses in flight

  function automatic longint recip(input int cnt);
    return ((64'd1 << 24) + cnt / 2) / cnt;
  endfunction

  function automatic longint off_of(input int k, input int p, input int cnt);
    return (longint'(k) * p * recip(cnt) + (64'd1 << 19)) >>> 20;
  endfunction

  task automatic drive_settings(input set_t s);
    cfg = '0;
    cfg.period = period_t'(s.period);
    cfg.phase_cnt = ph_cnt_t'(s.cnt);
    cfg.diode_emu = s.diode_emu;
    cfg.dual_edge = s.dual;
    cfg.dither = s.dither;
    cfg.dt_rise = dt_t'(s.dt_rise);
    cfg.dt_fall = dt_t'(s.dt_fall);
    cfg.ton_min = TON_MIN_W'(s.ton_min);
    cfg.toff_min = TOFF_MIN_W'(s.toff_min);
    cfg.de_thr = cur_t'(s.de_thr);
    for (int k = 0; k < NP; k++) begin
      active[k] = k < s.cnt;
      offset[k] = (k < s.cnt) ? SPAN_W'(off_of(k, s.period, s.cnt)) : '0;
      trim[k]   = (k < s.cnt) ? TRIM_W'(s.trim[k]) : '0;
    end
  endtask

  // EDGE MODEL
  typedef struct {
    longint s;
    int p;
    int dtr;
    int dtf;
    int tonmin;
    int toffmin;
    int trim;
    bit dual;
    bit lead_done;
    bit succ_known;
    bit succ_active;
    bit succ_dual;
    longint sp;
    bit h_done;
    longint h;
    longint hold;
    bit hold_ok;
    bit lson_pend;
    longint lson;
    bit de;  // diode emulation in the pulse's own settings
    bit on_decided;  // high-side turn-on decision taken
    longint on_n;  // edge that commits the high-side turn-on; the turn-off is decided after it
  } mpulse_t;

  typedef struct {
    longint t;
    bit level;
  } xev_t;

  mpulse_t pulses[NP][$];
  xev_t xq[NP][2][$];  // expected transitions, [phase][0 low side, 1 high side]
  bit sched_lvl[NP][2];  // schedule level applied up to the current edge
  longint ps_edges[NP][$];
  set_t ps_set[NP][$];  // settings of each started pulse
  set_t cur_set[NP];
  longint iso_edges[NP][$];
  longint dual_leads[NP][$];  // edges of committed dual-edge leading edges
  longint t0_next;
  longint cp_edge;
  // The arming edge before period 0 is no commit point.
  localparam longint ARM_ONLY_EDGE = longint'(FIRST_START) - longint'(COMMIT_ADVANCE);
  int p_hist[16];
  int duty_hist[16];

  function automatic longint cyc_of(input longint t);
    return t >>> 9;
  endfunction

  function automatic void xq_insert(input int k, input int side, input longint t, input bit level);
    xev_t e;
    int   i;
    e.t = t;
    e.level = level;
    i = xq[k][side].size();
    while (i > 0 && xq[k][side][i-1].t > t) i--;
    xq[k][side].insert(i, e);
  endfunction

  function automatic void xq_remove(input int k, input int side, input longint t, input bit level);
    for (int i = 0; i < xq[k][side].size(); i++) begin
      if (xq[k][side][i].t == t && xq[k][side][i].level == level) begin
        xq[k][side].delete(i);
        return;
      end
    end
  endfunction

  int tails_left_out = 0;  // last low-side pulses of dropped phases left out
  int late_ls_left_out = 0;  // older low-side turn-ons after the younger leading edge
  longint tail_t[NP][$];  // turn-offs at S + 16*P still to come
  longint tail_s[NP][$];  // and the start S of their pulses

  // A younger leading edge committed at change edge c leaves out every older low-side turn-on at
  // c or later, and the turn-off at S + 16*P of a dropped phase after c.
  function automatic void yield_to_lead(input int k, input longint s, input longint e);
    for (int i = xq[k][0].size() - 1; i >= 0; i--) begin
      if (xq[k][0][i].level && cyc_of(xq[k][0][i].t) >= cyc_of(e)) begin
        if (cyc_of(xq[k][0][i].t) > cyc_of(e)) late_ls_left_out++;
        xq[k][0].delete(i);
      end
    end
    for (int i = tail_t[k].size() - 1; i >= 0; i--) begin
      if (tail_s[k][i] >= s) continue;
      if (cyc_of(tail_t[k][i]) > cyc_of(e)) xq_remove(k, 0, tail_t[k][i], 1'b0);
      if (cyc_of(tail_t[k][i]) != cyc_of(e)) begin
        tail_t[k].delete(i);
        tail_s[k].delete(i);
      end
    end
    for (int i = 0; i < pulses[k].size(); i++) begin
      if (pulses[k][i].lson_pend && cyc_of(pulses[k][i].lson) >= cyc_of(e))
        pulses[k][i].lson_pend = 1'b0;
    end
  endfunction

  // arm every phase for the period starting at t0_next with the settings just committed
  function automatic void model_arm();
    for (int k = 0; k < NP; k++) begin
      bit active = (k < act.cnt);
      longint s = t0_next + (active ? off_of(k, act.period, act.cnt) : 0);
      int last = pulses[k].size() - 1;
      if (last >= 0 && !pulses[k][last].succ_known) begin
        pulses[k][last].succ_known = 1'b1;
        pulses[k][last].succ_active = active;
        pulses[k][last].succ_dual = act.dual;
        pulses[k][last].sp = s;
        if (active && !act.dual && pulses[k][last].lson_pend && (cyc_of(
                s
            ) <= cyc_of(
                pulses[k][last].lson
            ) + 1)) begin
          xq_remove(k, 0, pulses[k][last].lson, 1'b1);
          pulses[k][last].lson_pend = 1'b0;
        end
        if (!active) begin
          xq_insert(k, 0, pulses[k][last].s + 16 * pulses[k][last].p, 1'b0);
          tail_t[k].push_back(pulses[k][last].s + 16 * pulses[k][last].p);
          tail_s[k].push_back(pulses[k][last].s);
          // a low-side turn-on at, after or one edge before the turn-off at S + 16*P goes
          if (pulses[k][last].lson_pend && (cyc_of(
                  pulses[k][last].s + 16 * pulses[k][last].p
              ) <= cyc_of(
                  pulses[k][last].lson
              ) + 1)) begin
            xq_remove(k, 0, pulses[k][last].lson, 1'b1);
            pulses[k][last].lson_pend = 1'b0;
            tails_left_out++;
          end
        end
      end
      iso_edges[k].push_back(cyc_of(s + 8 * act.period));
      if (active) begin
        mpulse_t mp;
        mp = '{default: 0};
        mp.s = s;
        mp.p = act.period;
        mp.dtr = act.dt_rise;
        mp.dtf = act.dt_fall;
        mp.tonmin = act.ton_min;
        mp.toffmin = act.toff_min;
        mp.trim = act.trim[k];
        mp.dual = act.dual;
        mp.de = act.diode_emu;
        pulses[k].push_back(mp);
        if (!act.dual) begin
          xq_insert(k, 0, s, 1'b0);
          xq_insert(k, 1, s + 16 * act.dt_rise, 1'b1);
        end
        ps_edges[k].push_back(cyc_of(s));
        ps_set[k].push_back(act);
      end
    end
  endfunction

  // commit rule at edge n for every pulse still waiting for its trailing edge
  function automatic void model_decide();
    int pa = p_hist[(n-4)&15];
    int d = duty_hist[(n-4)&15];
    for (int k = 0; k < NP; k++) begin
      for (int i = 0; i < pulses[k].size(); i++) begin
        longint tr, ton, e, l;
        bit skip;
        if (pulses[k][i].h_done) continue;
        if (pa == pulses[k][i].p) begin
          pulses[k][i].hold = (longint'(d) * pa) >>> 12;
          pulses[k][i].hold_ok = 1'b1;
        end
        if (!pulses[k][i].hold_ok) continue;
        tr  = pulses[k][i].hold;
        ton = tr + pulses[k][i].trim;
        if (ton < 16 * pulses[k][i].tonmin) ton = 16 * pulses[k][i].tonmin;
        if (ton > 16 * (pulses[k][i].p - pulses[k][i].toffmin))
          ton = 16 * (pulses[k][i].p - pulses[k][i].toffmin);
        // in diode emulation a pulse short of TON_MIN at its turn-on decision is skipped
        skip = (pulses[k][i].de || pb_at_edge) && (tr + pulses[k][i].trim < 16 * pulses[k][i].tonmin);
        if (pulses[k][i].dual) begin
          // dual edge: centred on S + 8P, low side off DT_RISE ahead of the high side
          longint c = pulses[k][i].s + 8 * pulses[k][i].p;
          longint hh = ton >>> 1;
          longint bnd = pulses[k][i].s + 16 * pulses[k][i].p;
          if (!pulses[k][i].lead_done) begin
            e = c - hh - 16 * pulses[k][i].dtr;
            if (cyc_of(e) <= n + 4) begin
              if (e < (n + 4) * CYC) e = (n + 4) * CYC;
              yield_to_lead(k, pulses[k][i].s, e);
              pulses[k][i].lead_done = 1'b1;
              dual_leads[k].push_back(cyc_of(e));
              pulses[k][i].on_n = n + cyc_of(e + 16 * pulses[k][i].dtr) - cyc_of(e);
              xq_insert(k, 0, e, 1'b0);
              if (skip) begin
                pulses[k][i].h_done = 1'b1;
                skips_seen++;
              end else begin
                xq_insert(k, 1, e + 16 * pulses[k][i].dtr, 1'b1);
              end
            end
            continue;
          end
          if (pulses[k][i].succ_known && pulses[k][i].succ_active && pulses[k][i].sp < bnd)
            bnd = pulses[k][i].sp;
          bnd = bnd - 8 * pulses[k][i].toffmin;
          if (n <= pulses[k][i].on_n) continue;
          e = c + ton - hh;
          if (e > bnd) e = bnd;
        end else begin
          if (!pulses[k][i].on_decided) begin
            if (cyc_of(pulses[k][i].s + 16 * pulses[k][i].dtr) > n + 4) continue;
            pulses[k][i].on_decided = 1'b1;
            pulses[k][i].on_n = n;
            if (skip) begin
              xq_remove(k, 1, pulses[k][i].s + 16 * pulses[k][i].dtr, 1'b1);
              pulses[k][i].h_done = 1'b1;
              skips_seen++;
              continue;
            end
          end
          if (n <= pulses[k][i].on_n) continue;
          e = pulses[k][i].s + 16 * pulses[k][i].dtr + ton;
          if (pulses[k][i].succ_known && pulses[k][i].succ_active &&
              e > pulses[k][i].sp + 16 * (pulses[k][i].dtr - pulses[k][i].toffmin))
            e = pulses[k][i].sp + 16 * (pulses[k][i].dtr - pulses[k][i].toffmin);
        end
        if (cyc_of(e) <= n + 4) begin
          if (e < (n + 4) * CYC) e = (n + 4) * CYC;
          pulses[k][i].h_done = 1'b1;
          pulses[k][i].h = e;
          xq_insert(k, 1, e, 1'b0);
          l = e + 16 * pulses[k][i].dtf;
          if (!(pulses[k][i].succ_known && pulses[k][i].succ_active && !pulses[k][i].succ_dual &&
                cyc_of(
                  pulses[k][i].sp
              ) <= cyc_of(
                  l
              ) + 1) && !(pulses[k][i].succ_known && !pulses[k][i].succ_active && cyc_of(
                  pulses[k][i].s + 16 * pulses[k][i].p
              ) <= cyc_of(
                  l
              ) + 1 &&
              ++tails_left_out
              > 0) && !(i + 1 < pulses[k].size() && pulses[k][i+1].lead_done)) begin
            xq_insert(k, 0, l, 1'b1);
            pulses[k][i].lson_pend = 1'b1;
            pulses[k][i].lson = l;
          end
        end
      end
      // retire pulses that need nothing more
      while (pulses[k].size() > 1 && pulses[k][0].h_done && pulses[k][0].succ_known)
      void'(pulses[k].pop_front());
    end
  endfunction

  // TWO-EDGE RULE
  // Edge at which an expected transition changes its enable: a turn-on whose rounded-up code
  // reaches 64 moves to the next edge.
  function automatic longint ceil_tap(input int k, input longint t);
    return (((t & 511) * longint'(scale[k])) + 32767) >>> 15;
  endfunction

  function automatic longint eff_cyc(input int k, input xev_t e);
    longint c = cyc_of(e.t);
    if (e.level && ceil_tap(k, e.t) >= 64) c++;
    return c;
  endfunction

  // A turn-on at this edge whose next change is a turn-off at the next edge is left out with
  // it; a high-side pulse left out takes the low-side turn-on of its pulse with it.
  int runts_seen = 0;
  function automatic void prune_runts(input int k);
    for (int side = 0; side < 2; side++) begin
      bit lvl = sched_lvl[k][side];
      for (int i = 0; i < xq[k][side].size(); i++) begin
        if (xq[k][side][i].level == lvl) continue;
        if (xq[k][side][i].level && eff_cyc(k, xq[k][side][i]) == n) begin
          for (int j = i + 1; j < xq[k][side].size(); j++) begin
            if (xq[k][side][j].level) continue;
            if (eff_cyc(k, xq[k][side][j]) <= n + 1) begin
              longint toff = xq[k][side][j].t;
              xq[k][side].delete(j);
              xq[k][side].delete(i);
              runts_seen++;
              if (side == 1) begin
                for (int m = 0; m < xq[k][0].size(); m++) begin
                  if (xq[k][0][m].level && xq[k][0][m].t >= toff && xq[k][0][m].t < toff + 16 * 512) begin
                    xq[k][0].delete(m);
                    break;
                  end
                end
              end
            end
            break;
          end
        end
        break;
      end
    end
  endfunction

  // DITHER CODES
  // Exact codes of the dithered edges under the model's committed times. A high-side turn-off
  // takes its rounded-down code or one tap more, and the low-side turn-on after it takes its
  // rounded-up code plus the same step. A code past 63 moves the turn-on to the next edge, with
  // the smallest code there whose pin is not before the unrounded time plus that step. In
  // dual-edge mode a turn-on takes one tap off exactly when the leading low-side turn-off
  // before it did, unless its own code is 0.
  int hs_off_step[NP];  // step of the last high-side turn-off, -1 unknown
  int ls_off_step[NP];  // step taken off the last low-side turn-off, -1 unknown
  bit hs_off_moved[NP];  // and that turn-off went out at the next edge as code 0
  int code64_offs = 0;  // high-side turn-offs moved so
  int code64_pairs = 0;  // low-side turn-ons checked after one
  int dither_codes = 0;  // transitions checked
  int dither_code_errors = 0;
  real code64_margin = 1.0e9;  // least pin dead time over DT_FALL after one, fine steps

  function automatic longint floor_tap(input int k, input longint t);
    return ((t & 511) * longint'(scale[k])) >>> 15;
  endfunction

  task automatic code_error(input int k, input string what, input longint t,
                            input longint want_edge, input longint want_tap, input int tap);
    dither_code_errors++;
    fail($sformatf(
         "phase %0d %s committed at %0d + %0d/512: edge %0d code %0d, expected edge %0d code %0d",
         k,
         what,
         cyc_of(
             t
         ),
         t & 511,
         n,
         tap,
         want_edge,
         want_tap
         ));
  endtask

  task automatic check_dither_code(input int k, input int side, input bit en, input int tap,
                                   input longint t, input real pin);
    longint c = cyc_of(t);
    longint up = ceil_tap(k, t);
    longint down = floor_tap(k, t);
    dither_codes++;

    // high-side turn-off
    if (side == 1 && !en) begin
      hs_off_moved[k] = 1'b0;
      if (n == c && tap == down) hs_off_step[k] = 0;
      else if (n == c && tap == down + 1 && down < 63) hs_off_step[k] = 1;
      else if (n == c + 1 && tap == 0 && down == 63) begin
        hs_off_step[k]  = 1;
        hs_off_moved[k] = 1'b1;
        code64_offs++;
      end else begin
        hs_off_step[k] = -1;
        code_error(k, "high-side turn-off", t, c, down, tap);
      end
    end

    // low-side turn-on after it
    if (side == 0 && en && hs_off_step[k] >= 0) begin
      longint want_edge = c;
      longint want_tap = up + hs_off_step[k];
      if (want_tap >= 64) begin
        longint rest = (t & 511) * longint'(scale[k]) + (longint'(hs_off_step[k]) << 15) -
            512 * longint'(scale[k]);
        want_edge = c + 1;
        want_tap  = (rest > 0) ? (rest + 32767) >>> 15 : 0;
      end
      if (n != want_edge || tap != want_tap)
        code_error(k, "low-side turn-on", t, want_edge, want_tap, tap);
      if (hs_off_moved[k]) begin
        real margin = (pin - last_fall[k][1]) * 32.0 - real'(cur_set[k].dt_fall);
        code64_pairs++;
        if (margin < code64_margin) code64_margin = margin;
      end
      hs_off_step[k]  = -1;
      hs_off_moved[k] = 1'b0;
    end

    // dual-edge turn-on step
    if (side == 0 && !en) begin
      ls_off_step[k] = -1;
      if (n == c && tap == down) ls_off_step[k] = 0;
      else if (n == c && tap == down - 1 && down >= 1 && cur_set[k].dual) ls_off_step[k] = 1;
      else code_error(k, "low-side turn-off", t, c, down, tap);
    end
    if (side == 1 && en && cur_set[k].dual) begin
      int step = -1;
      if (n == c && tap == up) step = 0;
      else if (n == c && tap == up - 1 && up >= 1) step = 1;
      else if (n == c + 1 && tap == 0 && up == 64) step = 0;
      if (step < 0 || (ls_off_step[k] >= 0 && step != ((ls_off_step[k] == 1 && up != 0) ? 1 : 0)))
        code_error(k, "high-side turn-on", t, c, up - ((ls_off_step[k] == 1 && up != 0) ? 1 : 0),
                   tap);
      ls_off_step[k] = -1;
    end
  endtask

  // OBSERVATION
  bit prev_en[NP][2];
  longint chg_edge[NP][2];  // edge of the last change of each enable
  int prev_tap[NP][2];
  real last_fall[NP][2];
  real last_rise[NP][2];
  bit ovr_cut[NP];  // high side turned off by an override
  bit ovl_in_pulse[NP];
  bit tb_lock[NP];
  int trunc_cnt[NP];

  // override inputs applied for the next edge
  bit ovr_hs_off_nxt[NP];

  function automatic real tpc(input int k);
    return real'(scale[k]) / 64.0;
  endfunction

  function automatic int min3(input int a, input int b, input int c);
    int m = (a < b) ? a : b;
    return (m < c) ? m : c;
  endfunction

  function automatic int max3(input int a, input int b, input int c);
    int m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  bit prev_sched_hs[NP];
  bit lead_now[NP];

  task automatic observe();
    bit changed[NP];
    bit ls_chg_before[NP];
    bit code_due[2];  // dithered transition at this edge, matched to the model
    int code_tap[2];
    longint code_t[2];
    real code_pin[2];
    for (int k = 0; k < NP; k++) begin
      changed[k] = 1'b0;
      code_due   = '{default: 1'b0};
      // A turn-on at the edge of the other switch's turn-off lies after it, so the turn-offs are
      // recorded first.
      for (int side = 0; side < 2; side++) begin
        if (prev_en[k][side] && !(side ? hs_en[k] : ls_en[k]))
          last_fall[k][side] = real'(n) + real'(side ? hs_tap[k] : ls_tap[k]) / tpc(k);
      end
      ls_chg_before[k] = (chg_edge[k][0] == n - 1);
      prune_runts(k);
      lead_now[k] = lead_next[k];
      // an override lock ends at the leading edge, which a dual-edge pulse has after its start
      while (dual_leads[k].size() > 0 && dual_leads[k][0] < n) void'(dual_leads[k].pop_front());
      if (dual_leads[k].size() > 0 && dual_leads[k][0] == n) begin
        tb_lock[k] = 1'b0;
        void'(dual_leads[k].pop_front());
      end
      if (lead_next[k]) begin
        if (!next_set[k].dual) tb_lock[k] = 1'b0;
        tb_de_win[k] = 1'b0;
        tb_de_lock[k] = 1'b0;
        cur_set[k] = next_set[k];
      end
      lead_next[k] = 1'b0;
      for (int side = 0; side < 2; side++) begin
        bit en = side ? hs_en[k] : ls_en[k];
        int tap = side ? int'(hs_tap[k]) : int'(ls_tap[k]);
        // expected transitions whose edge has passed and that change nothing
        while (xq[k][side].size() > 0 && cyc_of(
            xq[k][side][0].t
        ) <= n && xq[k][side][0].level == sched_lvl[k][side])
        void'(xq[k][side].pop_front());
        if (!strict) begin
          while (xq[k][side].size() > 0 && cyc_of(
              xq[k][side][0].t
          ) <= n) begin
            sched_lvl[k][side] = xq[k][side][0].level;
            void'(xq[k][side].pop_front());
          end
        end
        // every override holds the high side off until the next leading edge
        if (side == 1 && hs_off_at_edge[k]) begin
          if (!tb_lock[k] && sched_lvl[k][1]) locks_seen++;
          tb_lock[k] = 1'b1;
        end
        if (side == 1 && !strict && prev_sched_hs[k] && !sched_lvl[k][1] && !lead_now[k])
          tb_de_win[k] = 1'b1;
        if (side == 1) prev_sched_hs[k] = sched_lvl[k][1];
        if (side == 1 && tb_de_win[k] && de_at_edge[k]) begin
          if (!tb_de_lock[k]) de_trips++;
          tb_de_lock[k] = 1'b1;
          // a low side that turned on at the edge before is held on for one more edge
          if (ls_en[k] && !ls_chg_before[k])
            fail($sformatf("phase %0d low side still on after a current below DE_THR", k));
        end
        if (side == 1 && ovl_at_edge[k]) ovl_in_pulse[k] = 1'b1;
        if (en != prev_en[k][side]) begin
          real pin = real'(n) + real'(tap) / tpc(k);
          changed[k] = 1'b1;
          // two-edge rule: only a fault, a stop, OCP or a blank turns an enable off at the edge
          // after its last change
          if (chg_edge[k][side] == n - 1 && !(!en && hs_off_at_edge[k]))
            fail($sformatf("phase %0d side %0d changed at two edges in a row", k, side));
          chg_edge[k][side] = n;
          if (tap != prev_tap[k][side])
            fail($sformatf("phase %0d side %0d tap moved at its own edge", k, side));
          if (en) last_rise[k][side] = pin;
          else last_fall[k][side] = pin;
          if (side == 1 && en) ovr_cut[k] = 1'b0;
          if (side == 1 && !en && hs_off_at_edge[k]) ovr_cut[k] = 1'b1;
          // pin-level checks in every mode
          if (side == 1 && en) begin
            if (ls_en[k]) fail($sformatf("phase %0d both enables high", k));
            if (pin < last_fall[k][0] + real'(cur_set[k].dt_rise) / 32.0 - EPS)
              fail($sformatf(
                   "phase %0d rise dead time %f < %0d fs",
                   k,
                   (pin - last_fall[k][0]) * 32.0,
                   cur_set[k].dt_rise
                   ));
            if (tb_lock[k] && !ovl_at_edge[k])
              fail($sformatf(
                   "phase %0d high side on before its next leading edge after an override", k));
          end
          if (side == 0 && en && tb_de_lock[k])
            fail($sformatf(
                 "phase %0d low side back on before the next leading edge in diode emulation", k));
          if (side == 0 && en) begin
            int dtf = cur_set[k].dt_fall;
            if (pin < last_fall[k][1] + real'(dtf) / 32.0 - EPS)
              fail($sformatf(
                   "phase %0d fall dead time %f < %0d fs", k, (pin - last_fall[k][1]) * 32.0, dtf));
          end
          if (side == 1 && !en) begin
            real width = (pin - last_rise[k][1]) * 32.0;
            int  pmax = cur_set[k].period - cur_set[k].toff_min;
            int  tmin = cur_set[k].ton_min;
            if (!ovl_in_pulse[k] && width > real'(pmax) + 2.0)
              fail($sformatf("phase %0d high side on %f fs, past the maximum on-time", k, width));
            if (!ovr_cut[k] && !ovl_in_pulse[k] && width < real'(tmin) - 2.0)
              fail($sformatf(
                   "phase %0d runt high-side pulse of %f fs (ton_min %0d p %0d toff %0d dtr %0d)",
                   k,
                   width,
                   tmin,
                   cur_set[k].period,
                   cur_set[k].toff_min,
                   cur_set[k].dt_rise
                   ));
            ovl_in_pulse[k] = ovl_at_edge[k];
          end
          // exact placement
          if (strict) begin
            if (xq[k][side].size() == 0 || cyc_of(xq[k][side][0].t) > n + 1) begin
              fail($sformatf("phase %0d side %0d unexpected transition to %0d", k, side, en));
            end else if (xq[k][side][0].level != en) begin
              fail($sformatf(
                   "phase %0d side %0d transition to %0d, model expects %0d",
                   k,
                   side,
                   en,
                   xq[k][side][0].level
                   ));
            end else begin
              real ideal = real'(xq[k][side][0].t) / real'(CYC);
              real err = (pin - ideal) * 32.0;
              // A low-side turn-on after a dithered turn-off carries the extra tap. In dual-edge
              // mode a dithered turn-on and the low-side turn-off before it may both take one tap
              // off their codes.
              bit on_step = cur_set[k].dither && cur_set[k].dual && side == 1 && en;
              real tol = (side == 0 && cur_set[k].dither && (en || cur_set[k].dual)) ? 64.0 / tpc(
                  k
              ) : 1.0;
              if (err < 0) err = -err;
              if (err > worst_err && tol == 1.0) worst_err = err;
              if (err > tol + EPS)
                fail($sformatf(
                     "phase %0d side %0d edge off by %f fs (pin %f, ideal %f)",
                     k,
                     side,
                     err,
                     pin,
                     ideal
                     ));
              // a dithered high-side turn-off may land up to one tap late
              if (en ? (pin < ideal - (on_step ? 1.0 / tpc(
                      k
                  ) : 0.0) - EPS) : (pin > ideal + ((side == 1 && cur_set[k].dither) ? 1.0 / tpc(
                      k
                  ) : 0.0) + EPS))
                fail($sformatf(
                     "phase %0d side %0d edge on the unsafe side of its ideal time", k, side));
              if (cur_set[k].dither) begin
                code_due[side] = 1'b1;
                code_tap[side] = tap;
                code_t[side]   = xq[k][side][0].t;
                code_pin[side] = pin;
              end
              // turn-ons moved to the next edge by a code of 64
              if (en && n == cyc_of(xq[k][side][0].t) + 1) begin
                if (side == 1) hs_moved_ons++;
                else if (cur_set[k].dither && ceil_tap(k, xq[k][side][0].t) == 63) ls_spills++;
              end
              if (side == 1 && !en) begin
                off_err_sum[k] += (pin - ideal) * tpc(k);
                off_err_cnt++;
              end
              checked_edges++;
              sched_lvl[k][side] = en;
              void'(xq[k][side].pop_front());
            end
          end
        end else if (strict) begin
          if (xq[k][side].size() > 0 && cyc_of(
                  xq[k][side][0].t
              ) < n - 1 && xq[k][side][0].level != sched_lvl[k][side]) begin
            fail($sformatf(
                 "phase %0d side %0d missed transition to %0d at cycle %0d",
                 k,
                 side,
                 xq[k][side][0].level,
                 cyc_of(
                     xq[k][side][0].t
                 )
                 ));
            sched_lvl[k][side] = xq[k][side][0].level;
            void'(xq[k][side].pop_front());
          end
        end
        prev_en[k][side]  = en;
        prev_tap[k][side] = tap;
      end
      // turn-offs before turn-ons, as at the pins
      for (int level = 0; level < 2; level++) begin
        for (int side = 1; side >= 0; side--) begin
          if (code_due[side] && prev_en[k][side] == level[0])
            check_dither_code(k, side, level[0], code_tap[side], code_t[side], code_pin[side]);
        end
      end
      if (edge_evt[k] != changed[k])
        fail($sformatf("phase %0d edge event %0d, enable change %0d", k, edge_evt[k], changed[k]));
      // overrides act at the output register
      if (hs_off_at_edge[k] && hs_en[k])
        fail($sformatf("phase %0d high side on through an override", k));
      if (tri_at_edge && ls_en[k])
        fail($sformatf("phase %0d low side on through a fault or stop", k));
      // after a stop the phase waits for its next leading edge
      if (tri_at_edge) tb_tri[k] = 1'b1;
      else if (lead_now[k]) tb_tri[k] = 1'b0;
      if (!tb_tri[k] && hs_off_at_edge[k]) force_edges[k]++;
      else force_edges[k] = 0;
      // one more edge for the two-edge rule
      if (force_edges[k] >= 3 + (cur_set[k].dt_fall + 31) / 32 && !ls_en[k])
        fail($sformatf("phase %0d low side not on %0d edges into OCP or blank", k, force_edges[k]));
      if (!tb_tri[k] && !hs_off_at_edge[k] && ovl_at_edge[k]) ovl_edges[k]++;
      else ovl_edges[k] = 0;
      if (ovl_edges[k] >= 4 + (cur_set[k].dt_rise + 31) / 32 && !hs_en[k])
        fail($sformatf("phase %0d high side not on %0d edges into an overlap", k, ovl_edges[k]));
      if (lead_now[k]) trunc_in_pulse[k] = 0;
      if (ocp_trunc_evt[k]) begin
        truncs_seen++;
        trunc_in_pulse[k]++;
        if (!ocp_at_edge[k]) fail($sformatf("phase %0d truncation reported without OCP", k));
        if (trunc_in_pulse[k] > 1)
          fail($sformatf("phase %0d truncation reported twice in one pulse", k));
      end
    end
  endtask


  // STROBES
  task automatic check_strobes();
    bit exp_tick = ((n + 1) == cyc_of(t0_next));
    bit exp_cp = ((n + 1) == cp_edge) && (cp_edge != ARM_ONLY_EDGE);
    if (period_tick != exp_tick)
      fail($sformatf("period tick %0d, expected %0d", period_tick, exp_tick));
    if (commit_point != exp_cp)
      fail($sformatf("commit point %0d, expected %0d", commit_point, exp_cp));
    for (int k = 0; k < NP; k++) begin
      bit exp_ps = 1'b0;
      bit exp_iso = 1'b0;
      while (ps_edges[k].size() > 0 && ps_edges[k][0] < n + 1) begin
        fail($sformatf("phase %0d start strobe missing for edge %0d", k, ps_edges[k][0]));
        void'(ps_edges[k].pop_front());
        void'(ps_set[k].pop_front());
      end
      if (ps_edges[k].size() > 0 && ps_edges[k][0] == n + 1) begin
        exp_ps = 1'b1;
        lead_next[k] = 1'b1;
        void'(ps_edges[k].pop_front());
        next_set[k] = ps_set[k].pop_front();
      end
      if (phase_start[k] != exp_ps)
        fail($sformatf("phase %0d start strobe %0d, expected %0d", k, phase_start[k], exp_ps));
      // two requests that fall on one edge give one strobe
      for (int i = iso_edges[k].size() - 1; i >= 0; i--) begin
        if (iso_edges[k][i] == n + 1) begin
          exp_iso = 1'b1;
          iso_edges[k].delete(i);
        end
      end
      for (int i = 0; i < iso_edges[k].size(); i++) begin
        if (iso_edges[k][i] < n + 1) begin
          fail($sformatf("phase %0d current sample request missing for edge %0d", k, iso_edges[k][i]
               ));
          iso_edges[k].delete(i);
          break;
        end
      end
      if (isample_req[k] != exp_iso)
        fail($sformatf("phase %0d sample request %0d, expected %0d", k, isample_req[k], exp_iso));
    end
  endtask

  bit lead_next[NP];
  bit de_at_edge[NP];  // a current sample below DE_THR with diode emulation on
  bit pb_at_edge;  // soft start forcing diode emulation
  int skips_seen = 0;
  bit tb_de_win[NP];
  bit tb_de_lock[NP];
  set_t next_set[NP];
  bit hs_off_at_edge[NP];  // an override forced the high side off at this edge
  bit tri_at_edge;
  bit ocp_at_edge[NP];
  int force_edges[NP];  // consecutive edges of OCP or blank
  int ovl_edges[NP];  // consecutive edges of overlap alone
  int trunc_in_pulse[NP];
  bit tb_tri[NP];
  int locks_seen = 0;
  int de_trips = 0;
  int truncs_seen = 0;
  int hs_moved_ons = 0;
  int ls_spills = 0;  // dithered low-side turn-ons whose extra tap made code 64
  bit model_on = 1'b1;
  bit ovl_at_edge[NP];
  int duty_cur_latched;  // duty register after the current edge

  // inputs as sampled by the DUT
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NP; k++) begin
        hs_off_at_edge[k] <= fault || !run || blank || ocp[k];
        ocp_at_edge[k] <= ocp[k];
        ovl_at_edge[k] <= overlap_mask[k];
        de_at_edge[k] <= (cur_set[k].diode_emu || pre_bias) && iph_valid[k] && (int'($signed(
            iph[k]
        )) < cur_set[k].de_thr);
      end
      tri_at_edge <= fault || !run;
      pb_at_edge  <= pre_bias;
      if (open_loop) duty_cur_latched <= int'(duty_ol);
      else if (duty_valid) duty_cur_latched <= int'(duty);
    end
  end

  // model and checks, at the falling edge after each edge
  longint edge_cnt = -1;
  always @(posedge clk) begin
    if (rst_n) edge_cnt <= edge_cnt + 1;
  end

  always @(negedge clk) begin
    if (model_on && edge_cnt > n) begin
      n = edge_cnt;
      if (n == cp_edge && cp_edge != ARM_ONLY_EDGE) begin
        prev = act;
        act  = pend;
        drive_settings(act);
      end
      p_hist[n&15] = act.period;
      duty_hist[n&15] = duty_cur_latched;
      if (n == cp_edge) model_arm();
      if (n == cyc_of(t0_next)) begin
        t0_next = t0_next + 16 * act.period;
        cp_edge = cyc_of(t0_next) - COMMIT_ADVANCE;
      end
      model_decide();
      observe();
      check_strobes();
    end
  end

  // RE-ADDED PHASES
  // From the commit that adds a parked phase back until its first high-side turn-on, its low
  // side must stay off, also across a first pulse left out for lack of room.
  bit readd_watch[NP];
  longint readd_first_on[NP];  // edge of the first high-side turn-on after the add

  always @(negedge clk) begin
    for (int k = 0; k < NP; k++) begin
      if (readd_watch[k] && rst_n) begin
        if (hs_en[k]) begin
          readd_watch[k] = 1'b0;
          readd_first_on[k] = n;
        end else if (ls_en[k]) begin
          fail($sformatf("phase %0d low side on before its first pulse after the add", k));
          readd_watch[k] = 1'b0;
        end
      end
    end
  end

  // STIMULUS
  // some phase turns one switch off at the next edge with a nonzero tap code
  function automatic bit turn_off_due(input bit high_side);
    for (int k = 0; k < NP; k++) begin
      if (high_side ? (hs_en[k] && hs_tap[k] != '0) : (ls_en[k] && ls_tap[k] != '0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic step(input int c);
    repeat (c) @(posedge clk);
    #1;
  endtask

  task automatic periods(input int m);
    for (int i = 0; i < m; i++) begin
      @(posedge period_tick);
    end
    @(negedge period_tick);
    #1;
  endtask

  function automatic int duty_of(input real d);
    return int'(d * 65536.0);
  endfunction

  function automatic set_t defaults();
    set_t s;
    s.period = 13600;
    s.cnt = NP;
    s.dt_rise = 136;
    s.dt_fall = 136;
    s.ton_min = 272;
    s.toff_min = 544;
    s.diode_emu = 1'b0;
    s.dual = 1'b0;
    s.dither = 1'b0;
    s.de_thr = 0;
    for (int k = 0; k < NP; k++) s.trim[k] = 0;
    return s;
  endfunction

  task automatic set_scale(input int sc);
    for (int k = 0; k < NP; k++) scale[k] = SCALE_W'(sc);
  endtask

  task automatic clear_overrides();
    fault = 1'b0;
    run = 1'b1;
    blank = 1'b0;
    ocp = '0;
    overlap_mask = '0;
  endtask

  // back to exact checking once every phase has restarted and matches the schedule
  // The match is taken after the checks of an edge, so that a change at that edge (a turn-on
  // moved one edge by a code of 64) is seen by them.
  task automatic resync();
    bit same;
    periods(2);
    do begin
      @(negedge clk);
      #1;
      same = 1'b1;
      for (int k = 0; k < NP; k++) begin
        if (hs_en[k] != sched_lvl[k][1] || ls_en[k] != sched_lvl[k][0]) same = 1'b0;
        for (int side = 0; side < 2; side++) begin
          if (xq[k][side].size() > 0 && cyc_of(xq[k][side][0].t) <= n + 6) same = 1'b0;
        end
      end
    end while (!same);
    strict = 1'b1;
  endtask

  task automatic loose();
    strict = 1'b0;
    for (int k = 0; k < NP; k++) begin
      hs_off_step[k]  = -1;
      ls_off_step[k]  = -1;
      hs_off_moved[k] = 1'b0;
    end
  endtask

  // A line that jumps speed under codes already loaded would break the dead time, so the
  // phases are stopped across the change.
  task automatic restart_at_scale(input int sc);
    loose();
    run = 1'b0;
    step(8);
    set_scale(sc);
    step(8);
    run = 1'b1;
  endtask

  // random duty steps around the commit windows
  task automatic duty_walk(input int cycles, input real lo, input real hi);
    int left = cycles;
    while (left > 0) begin
      int hold = 1 + ($urandom % 40);
      duty_ol = duty_t'(duty_of(lo + (hi - lo) * real'($urandom % 1000) / 1000.0));
      step(hold);
      left -= hold;
    end
  endtask

  // An open-loop duty from 0x0800 to 0x3000 that places the low-side turn-on of phase 0 at
  // position x of its clock (1/16 fs), in trailing-edge mode with no trim, or -1. The period
  // must be a whole number of clocks.
  function automatic int duty_for_ls_on(input set_t s, input int x);
    longint base = t0_next + 16 * (s.dt_rise + s.dt_fall);
    for (int d = 16'h0800; d <= 16'h3000; d++) begin
      if (((base + ((longint'(d) * s.period) >>> 12)) & 511) == x) return d;
    end
    return -1;
  endfunction

  // The same for the high-side turn-off of phase 0, in either edge mode, within the on-time
  // bounds.
  function automatic int duty_for_hs_off(input set_t s, input int x);
    for (int d = 16'h0800; d <= 16'h3000; d++) begin
      longint ton = (longint'(d) * s.period) >>> 12;
      longint t;
      if (ton < 16 * s.ton_min || ton > 16 * (s.period - s.toff_min)) continue;
      t = s.dual ? t0_next + 8 * s.period + ton - (ton >>> 1) : t0_next + 16 * s.dt_rise + ton;
      if ((t & 511) == x) return d;
    end
    return -1;
  endfunction

  // duty steps with the high-side turn-off errors summed afresh
  task automatic summed_error_walk();
    for (int k = 0; k < NP; k++) off_err_sum[k] = 0.0;
    off_err_cnt = 0;
    duty_walk(20 * 425, 0.05, 0.95);
  endtask

  task automatic new_settings(input set_t s);
    pend = s;
    @(posedge commit_point);
    step(2);
  endtask

  // drop to cnt phases, then add the rest back
  task automatic drop_and_add(input set_t s, input int cnt, input int drop_periods,
                              input int add_periods);
    s.cnt = cnt;
    new_settings(s);
    periods(drop_periods);
    s.cnt = NP;
    new_settings(s);
    periods(add_periods);
  endtask

  task automatic resume_defaults();
    new_settings(defaults());
    resync();
  endtask

  int seed;
  int unsigned max_edges;

  initial begin
    set_t s;
    tvr_tb_quiet();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    act   = defaults();
    pend  = act;
    prev  = act;
    drive_settings(act);
    duty_valid = 1'b0;
    duty = '0;
    open_loop = 1'b1;
    duty_ol = duty_t'(duty_of(0.3));
    pre_bias = 1'b0;
    iph_valid = '0;
    iph = '0;
    clear_overrides();
    set_scale(2560);
    t0_next = longint'(FIRST_START) * CYC;
    cp_edge = FIRST_START - COMMIT_ADVANCE;
    for (int i = 0; i < 16; i++) begin
      p_hist[i] = act.period;
      duty_hist[i] = 0;
    end
    duty_cur_latched = 0;
    for (int k = 0; k < NP; k++) begin
      for (int side = 0; side < 2; side++) begin
        prev_en[k][side]   = 1'b0;
        prev_tap[k][side]  = 0;
        chg_edge[k][side]  = -10;
        sched_lvl[k][side] = 1'b0;
        last_fall[k][side] = -1000.0;
        last_rise[k][side] = -1000.0;
      end
      tb_lock[k] = 1'b0;
      ovr_cut[k] = 1'b0;
      ovl_in_pulse[k] = 1'b0;
      lead_next[k] = 1'b0;
      lead_now[k] = 1'b0;
      prev_sched_hs[k] = 1'b0;
      tb_de_win[k] = 1'b0;
      tb_de_lock[k] = 1'b0;
      trunc_cnt[k] = 0;
      force_edges[k] = 0;
      ovl_edges[k] = 0;
      trunc_in_pulse[k] = 0;
      tb_tri[k] = 1'b1;
      readd_watch[k] = 1'b0;
      readd_first_on[k] = -1;
      off_err_sum[k] = 0.0;
      off_err_cnt = 0;
      hs_off_step[k] = -1;
      ls_off_step[k] = -1;
      hs_off_moved[k] = 1'b0;
      cur_set[k] = act;
    end
    strict = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    phase_name = "steady 1 MHz";
    periods(4);

    phase_name = "duty steps 1 MHz";
    duty_walk(6 * 425, 0.0, 0.97);

    phase_name = "2 MHz";
    s = defaults();
    s.period = 6800;
    new_settings(s);
    duty_walk(6 * 213, 0.0, 0.97);

    phase_name = "period change in flight";
    duty_ol = duty_t'(duty_of(0.85));
    s.period = 13600;
    new_settings(s);
    periods(2);
    s.period = 6800;
    new_settings(s);
    periods(2);
    s.period = 54400;
    new_settings(s);
    duty_walk(2 * 1700, 0.5, 0.95);
    s.period = 6800;
    new_settings(s);
    periods(10);

    phase_name = "phase drop and add";
    s = defaults();
    duty_ol = duty_t'(duty_of(0.9));
    drop_and_add(s, (NP > 4) ? 4 : 2, 2, 3);
    s.period = 6800;
    drop_and_add(s, (NP > 4) ? 6 : 3, 2, 3);
    s.cnt = 1;
    new_settings(s);
    periods(2);
    s.cnt = NP;
    new_settings(s);
    duty_walk(4 * 213, 0.6, 0.99);

    phase_name = "trims";
    s = defaults();
    for (int k = 0; k < NP; k++) s.trim[k] = int'($urandom % 4001) - 2000;
    new_settings(s);
    duty_walk(4 * 425, 0.05, 0.95);

    phase_name = "scale 63.0";
    restart_at_scale(4032);
    resync();
    duty_walk(4 * 425, 0.0, 0.97);

    phase_name = "scale 50.375";
    restart_at_scale(3224);
    resync();
    duty_walk(4 * 425, 0.0, 0.97);

    phase_name = "dead times";
    for (int i = 0; i < 6; i++) begin
      s = defaults();
      s.period = ($urandom % 2) ? 6800 : 13600;
      s.dt_rise = $urandom % 512;
      s.dt_fall = $urandom % 512;
      s.toff_min = s.dt_rise + s.dt_fall + ($urandom % (1024 - s.dt_rise - s.dt_fall));
      s.ton_min = 64 + ($urandom % 900);
      new_settings(s);
      duty_walk(2 * 425, 0.0, 0.97);
    end

    phase_name = "closed loop";
    s = defaults();
    new_settings(s);
    open_loop = 1'b0;
    for (int i = 0; i < 60; i++) begin
      duty = duty_t'(duty_of(real'($urandom % 900) / 1000.0));
      duty_valid = 1'b1;
      step(1);
      duty_valid = 1'b0;
      step(17 + ($urandom % 40));
    end
    open_loop = 1'b1;

    phase_name = "dual edge";
    s = defaults();
    s.dual = 1'b1;
    new_settings(s);
    duty_walk(6 * 425, 0.0, 0.97);
    s.period = 6800;
    new_settings(s);
    duty_walk(6 * 213, 0.0, 0.97);
    phase_name = "dual edge period and count changes";
    duty_ol = duty_t'(duty_of(0.85));
    s.period = 13600;
    new_settings(s);
    periods(2);
    s.cnt = (NP > 4) ? 5 : 2;
    new_settings(s);
    periods(2);
    s.cnt = NP;
    s.period = 6800;
    new_settings(s);
    periods(2);
    for (int k = 0; k < NP; k++) s.trim[k] = int'($urandom % 4001) - 2000;
    new_settings(s);
    duty_walk(4 * 213, 0.0, 0.99);
    phase_name = "mode changes";
    s = defaults();
    for (int i = 0; i < 3; i++) begin
      s.dual = i[0];
      new_settings(s);
      duty_walk(2 * 425, 0.3, 0.9);
    end
    s.dual = 1'b1;
    s.dt_rise = 60;
    s.dt_fall = 200;
    s.toff_min = 300;
    s.ton_min = 100;
    new_settings(s);
    duty_walk(3 * 425, 0.0, 0.99);

    phase_name = "dither";
    begin
      real worst_plain;
      real worst_dither;
      s = defaults();
      new_settings(s);
      periods(1);
      summed_error_walk();
      worst_plain = 0.0;
      for (int k = 0; k < NP; k++) if (-off_err_sum[k] > worst_plain) worst_plain = -off_err_sum[k];
      s.dither = 1'b1;
      new_settings(s);
      periods(2);
      summed_error_walk();
      // the sigma-delta keeps every phase's summed turn-off error within one tap
      worst_dither = 0.0;
      for (int k = 0; k < NP; k++) begin
        if (off_err_sum[k] > worst_dither) worst_dither = off_err_sum[k];
        if (-off_err_sum[k] > worst_dither) worst_dither = -off_err_sum[k];
      end
      $display(
          "high-side turn-off error summed per phase: up to %f taps plain, %f taps dithered (%0d edges)",
          worst_plain, worst_dither, off_err_cnt);
      if (off_err_cnt < 15 * NP) fail("too few dithered edges");
      if (worst_dither > 1.0 + EPS)
        fail($sformatf("dithered turn-off error sums to %f taps", worst_dither));
      if (worst_plain < 2.0) fail("plain rounding shows no bias, the dither check is blind");
      s.dual = 1'b1;
      new_settings(s);
      duty_walk(4 * 425, 0.05, 0.95);
      // a full-scale line, so that a dithered turn-off can roll over to the next edge
      s.dual = 1'b0;
      new_settings(s);
      restart_at_scale(4095);
      resync();
      duty_walk(6 * 425, 0.05, 0.95);
      restart_at_scale(3224);
      resync();
      s = defaults();
      new_settings(s);
      periods(2);
    end

    // Dithered trailing edge on lines of 62.5 to 63 taps per clock, with the low-side turn-on of
    // phase 0 in the last taps of a clock, where it rounds up to code 63. A turn-on whose extra
    // tap makes code 64 goes out at the next edge and still keeps DT_FALL at the pins.
    phase_name = "dither, lines below 64 taps";
    begin
      int spills_before;
      int d;
      spills_before = ls_spills;
      for (int i = 0; i < 3; i++) begin
        restart_at_scale(4000 + 15 * i);
        for (int j = 0; j < 6; j++) begin
          s = defaults();
          s.dither = 1'b1;
          s.dt_fall = 60 + 28 * j;
          new_settings(s);
          d = duty_for_ls_on(s, 511 - j % 3);
          if (d < 0) fail("no duty places the low-side turn-on");
          duty_ol = duty_t'(d);
          if (j == 0) resync();
          periods(6);
        end
      end
      restart_at_scale(3224);
      resume_defaults();
      $display("dithered low-side turn-ons moved to the next edge: %0d", ls_spills - spills_before);
      if (ls_spills - spills_before < 10) fail("too few dithered low-side turn-ons at code 64");
    end

    // Dithered pulses in both edge modes on lines of 63.3 to 64 taps per clock, with the
    // high-side turn-off of phase 0 where its rounded-down code is 63. A turn-off that takes the
    // extra tap goes out as code 0 at the next edge, and its low-side turn-on must still come at
    // its own edge with the extra tap. DT_FALL 0 and 8 put that turn-on on the edge of the moved
    // turn-off, and 0 and 96 take its code past 64, to the next edge.
    phase_name = "dither, turn-off at code 64";
    begin
      int lines[3];
      int falls[6];
      int offs_before;
      int pairs_before;
      int code_errors_before;
      int d;
      lines = '{4050, 4086, 4095};
      falls = '{119, 73, 0, 8, 96, 200};
      offs_before = code64_offs;
      pairs_before = code64_pairs;
      code_errors_before = dither_code_errors;
      code64_margin = 1.0e9;
      for (int i = 0; i < 3; i++) begin
        int low;  // first position at code 63
        low = (63 * 32768 + lines[i] - 1) / lines[i];
        restart_at_scale(lines[i]);
        for (int j = 0; j < 12; j++) begin
          s = defaults();
          s.dither = 1'b1;
          s.dual = j[0];
          s.dt_rise = 73;
          s.dt_fall = falls[j/2];
          new_settings(s);
          d = duty_for_hs_off(s, (j % 4 < 2) ? 511 : ((low > 507) ? low : 507));
          if (d < 0) fail("no duty places the high-side turn-off");
          duty_ol = duty_t'(d);
          if (j == 0) resync();
          periods(4);
        end
      end
      restart_at_scale(3224);
      resume_defaults();
      $display(
          "high-side turn-offs moved to the next edge as code 0: %0d, low-side turn-ons after them %0d, least dead time over DT_FALL %f fs, code errors %0d",
          code64_offs - offs_before, code64_pairs - pairs_before, code64_margin,
          dither_code_errors - code_errors_before);
      if (code64_pairs - pairs_before < 40)
        fail("too few low-side turn-ons after a high-side turn-off at code 64");
    end

    // Every pulse at TON_MIN on a line of almost 64 taps, with DT_RISE chosen so that the
    // turn-on of one phase rounds up to code 64 and goes out at the next edge. The interval
    // checks take its committed time.
    phase_name = "turn-on at code 64";
    begin
      int moved_before;
      int dtr;
      moved_before = hs_moved_ons;
      dtr = -1;
      s = defaults();
      s.cnt = 3;
      s.toff_min = 1000;
      duty_ol = '0;
      new_settings(s);
      for (int d = 60; d < 400 && dtr < 0; d++) begin
        for (int k = 0; k < 3; k++) begin
          if (((t0_next + off_of(k, s.period, s.cnt) + 16 * d) & 511) >= 505) dtr = d;
        end
      end
      s.dt_rise = dtr;
      restart_at_scale(4095);
      new_settings(s);
      resync();
      periods(6);
      restart_at_scale(3224);
      resume_defaults();
      $display("high-side turn-ons moved to the next edge: %0d", hs_moved_ons - moved_before);
      if (hs_moved_ons - moved_before < 4) fail("too few high-side turn-ons at code 64");
    end

    // Duties around TON_MIN with small trims, in diode emulation in both edge modes, then
    // forced by soft start, then in synchronous switching where the clamp applies.
    phase_name = "pulse skipping";
    for (int mode = 0; mode < 4; mode++) begin
      int skips_before;
      s = defaults();
      s.dual = (mode == 1);
      s.diode_emu = (mode < 2);
      for (int k = 0; k < NP; k++) s.trim[k] = int'($urandom % 1025) - 512;
      pre_bias = (mode == 2);
      // counted from a few edges after the soft-start input changes, so that a pulse decided
      // under the last mode's input is left out
      step(4);
      skips_before = skips_seen;
      new_settings(s);
      periods(1);
      duty_walk(8 * 425, 0.0, 0.045);
      if (mode < 3 && skips_seen - skips_before < 2 * NP)
        fail($sformatf(
             "only %0d pulses skipped in pulse-skipping mode %0d", skips_seen - skips_before, mode
             ));
      if (mode == 3 && skips_seen != skips_before) fail("pulses skipped in synchronous switching");
    end
    pre_bias = 1'b0;
    s = defaults();
    new_settings(s);
    periods(2);

    phase_name = "diode emulation";
    s = defaults();
    s.diode_emu = 1'b1;
    s.de_thr = 40;
    new_settings(s);
    periods(1);
    loose();
    for (int i = 0; i < 3000; i++) begin
      for (int k = 0; k < NP; k++) begin
        iph_valid[k] = (($urandom % 8) == 0);
        iph[k] = cur_t'(int'($urandom % 200) - 60);
      end
      if (i == 1500) begin
        s.diode_emu = 1'b0;
        pend = s;
        pre_bias = 1'b1;
      end
      if ((i % 100) == 0) duty_ol = duty_t'(duty_of(0.05 + real'($urandom % 500) / 1000.0));
      step(1);
    end
    iph_valid = '0;
    pre_bias  = 1'b0;
    for (int k = 0; k < NP; k++) begin
      tb_de_win[k]  = 1'b0;
      tb_de_lock[k] = 1'b0;
    end
    resume_defaults();

    // The last low-side pulse of a dropped phase whose turn-on falls at, after or one edge
    // before its turn-off at S + 16*P: dual edge with DT_FALL above TOFF_MIN/2, and trailing
    // edge with TOFF_MIN just above DT_RISE + DT_FALL. Phases are dropped and added back
    // after S + 16*P (the add-back before it is left to the top-level reference tests).
    phase_name = "dropped phase, long DT_FALL";
    begin
      int tails_before;
      tails_before = tails_left_out;
      for (int mode = 0; mode < 4; mode++) begin
        s = defaults();
        s.dual = (mode < 2);
        s.diode_emu = mode[0];
        s.dt_rise = s.dual ? 60 : 200;
        s.dt_fall = s.dual ? 400 : 300;
        s.toff_min = s.dual ? 500 : 505;
        duty_ol = duty_t'(duty_of(0.99));
        new_settings(s);
        periods(2);
        drop_and_add(s, (NP > 4) ? 5 : 2, 3, 3);
        s.period = 6800;
        new_settings(s);
        periods(2);
        drop_and_add(s, 1, 3, 3);
        s.period = 13600;
        new_settings(s);
        periods(2);
      end
      $display("dropped-phase low-side pulses left out: %0d", tails_left_out - tails_before);
      if (tails_left_out - tails_before < 2 * NP)
        fail($sformatf(
             "only %0d dropped-phase low-side pulses left out", tails_left_out - tails_before));
    end

    // Minimum times below two clocks: runt pairs of both switches are left out.
    phase_name = "short minimum times";
    begin
      int runts_before;
      runts_before = runts_seen;
      for (int i = 0; i < 8; i++) begin
        if (i == 4) begin
          // a full-scale line, where a turn-on code of 64 moves its edge
          restart_at_scale(4095);
          resync();
        end
        s = defaults();
        s.dual = i[0];
        s.period = i[1] ? 6800 : 13600;
        s.dt_rise = $urandom % 24;
        s.dt_fall = $urandom % 24;
        s.toff_min = ((s.dt_rise + s.dt_fall > 65) ? s.dt_rise + s.dt_fall : 65) + ($urandom % 8);
        s.ton_min = $urandom % 60;
        // The two-edge rule also holds changes that follow a change of mode or period with
        // intervals this short, which the model leaves out, so each setting starts loose.
        loose();
        new_settings(s);
        periods(2);
        resync();
        duty_walk(3 * 425, 0.0, 0.02);
        duty_walk(3 * 425, 0.97, 0.999);
      end
      // Register limits: TOFF_MIN at the sum of small dead times and TON_MIN 0 at full duty,
      // where the high-side turn-off and the next pulse's turn-on meet within a clock. The
      // model does not hold changes, so this runs loose, under the pin checks and the
      // assertions.
      for (int i = 0; i < 8; i++) begin
        s = defaults();
        s.dual = i[0];
        s.period = 6800;
        s.dt_rise = 8;
        s.dt_fall = 8;
        s.toff_min = i[1] ? 16 : 20;
        s.ton_min = 0;
        // TOFF_MIN at the sum of one long and one short dead time
        if (i[2]) begin
          s.period   = i[1] ? 6800 : 13600;
          s.dt_rise  = i[1] ? 500 : 8;
          s.dt_fall  = i[1] ? 8 : 500;
          s.toff_min = 508;
          s.ton_min  = i[1] ? 64 : 16;
        end
        loose();
        new_settings(s);
        duty_walk(3 * 213, 0.99, 0.9999);
        // a phase dropped and added back at full duty
        duty_ol = duty_t'(16'hFFFF);
        periods(2);
        drop_and_add(s, NP - 1, 2, 2);
        // Overrides at random points of full-duty pulses, in trailing-edge mode with TOFF_MIN
        // of two clocks or more. Elsewhere the next pulse's leading edge and turn-on can move by
        // an edge against the model's times, by which this testbench judges the release of an
        // override and counts truncations per pulse.
        for (int j = 0; j < ((!s.dual && s.toff_min >= 65) ? 12 : 0); j++) begin
          int which;
          which = $urandom % 4;
          step($urandom % 200);
          case (which)
            0: ocp[$urandom%NP] = 1'b1;
            1: blank = 1'b1;
            2: overlap_mask = ph_mask_t'($urandom);
            default: ocp = ph_mask_t'($urandom);
          endcase
          step(1 + ($urandom % 40));
          clear_overrides();
        end
        duty_walk(3 * 213, 0.0, 0.01);
      end
      restart_at_scale(3224);
      resume_defaults();
      $display("runt pairs left out: %0d", runts_seen - runts_before);
      if (runts_seen - runts_before < 4 * NP)
        fail($sformatf("only %0d runt pairs left out", runts_seen - runts_before));
    end

    // The register-limit sequence of the top-level gate tests: a dual-edge PERIOD shrink with
    // one long dead time, and the dead times swapped a commit later at full duty.
    phase_name = "limit sequence";
    for (int r = 0; r < 6; r++) begin
      loose();
      s = defaults();
      s.dual = 1'b1;
      s.period = 13600;
      s.dt_rise = 8;
      s.dt_fall = 500;
      s.toff_min = 508;
      s.ton_min = 16;
      duty_ol = duty_t'(16'h0800);
      new_settings(s);
      periods(2);
      step($urandom % 425);
      s.period = 6800;
      new_settings(s);
      step(1 + ($urandom % 300));
      s.dt_rise = 500;
      s.dt_fall = 8;
      s.ton_min = 64;
      duty_ol   = duty_t'(16'hFFFF);
      new_settings(s);
      periods(4);
    end
    resume_defaults();

    // A parked dual-edge phase added back at a long period, with PERIOD cut at the next commit:
    // the late phases' first pulse has its centre past the next start and is left out, so they
    // stay tri-stated until the leading edge of the pulse after it.
    phase_name = "add before a period shrink";
    begin
      int low = NP / 2;
      int left_out = 0;
      longint shrink_tick;
      loose();
      s = defaults();
      s.dual = 1'b1;
      s.period = 54400;
      s.cnt = low;
      duty_ol = duty_t'(duty_of(0.05));
      new_settings(s);
      periods(3);
      for (int k = low; k < NP; k++) begin
        if (ls_en[k] || hs_en[k]) fail($sformatf("phase %0d not parked before the add", k));
        readd_watch[k] = 1'b1;
        readd_first_on[k] = -1;
      end
      s.cnt = NP;
      new_settings(s);
      s.period = 6800;
      new_settings(s);
      periods(1);
      shrink_tick = n;
      periods(3);
      for (int k = low; k < NP; k++) begin
        if (readd_watch[k]) fail($sformatf("phase %0d never switched after the add", k));
        // the pulse after a left-out one turns on after its own start in the short period
        if (readd_first_on[k] > shrink_tick + longint'(k * 6800 / (32 * NP)) + 1) left_out++;
        readd_watch[k] = 1'b0;
      end
      $display("re-added phases whose first pulse was left out: %0d", left_out);
      if (left_out == 0) fail("no re-added phase had its first pulse left out");
      resume_defaults();
    end

    // Trailing edge with diode emulation to dual edge with dither on one phase, the on-time at
    // its bound. The last trailing-edge low-side turn-on falls on or after the first dual-edge
    // leading edge and must be left out, so the low side stays off until the high side turns on.
    phase_name = "trailing to dual edge";
    begin
      int late_before;
      late_before = late_ls_left_out;
      duty_ol = duty_t'(16'hF5F8);
      s = defaults();
      s.cnt = 1;
      s.period = 6942;
      s.dt_rise = 289;
      s.dt_fall = 136;
      s.ton_min = 679;
      s.toff_min = 459;
      for (int i = 0; i < 8; i++) begin
        int edges;
        bit ls_on_seen;
        s.dual = 1'b0;
        s.dither = 1'b0;
        s.diode_emu = 1'b1;
        new_settings(s);
        periods(2);
        s.dual = 1'b1;
        s.dither = 1'b1;
        s.diode_emu = 1'b0;
        new_settings(s);

        // last trailing-edge pulse
        edges = 0;
        while (!hs_en[0] && edges < 48) begin
          step(1);
          edges++;
        end
        while (hs_en[0] && edges < 96) begin
          step(1);
          edges++;
        end
        if (hs_en[0]) fail("phase 0 high side still on after the mode change");

        // gap up to the first dual-edge turn-on
        edges = 0;
        ls_on_seen = 1'b0;
        while (!hs_en[0] && edges < 6942 / 32 + 8) begin
          if (ls_en[0]) ls_on_seen = 1'b1;
          step(1);
          edges++;
        end
        if (ls_on_seen)
          fail("phase 0 low side on between the last trailing-edge pulse and the next");
        if (!hs_en[0]) fail("phase 0 lost its high-side pulse after the change to dual edge");
        periods(1);
      end
      $display("low-side turn-ons left out after a dual-edge leading edge: %0d",
               late_ls_left_out - late_before);
      if (late_ls_left_out == late_before)
        fail("no low-side turn-on fell after the first dual-edge leading edge");
      resume_defaults();
    end

    // An OCP flag or a blank over a phase's leading edge, or between it and the scheduled
    // turn-on, keeps the high side off until the next leading edge. Every pulse is at TON_MIN,
    // so a late turn-on would end as a runt. An override that ends at the edge before the
    // leading edge leaves the pulse whole.
    phase_name = "override across a leading edge";
    begin
      int clocks;
      s = defaults();
      clocks = s.period / 32;
      duty_ol = '0;
      new_settings(s);
      periods(2);
      loose();
      for (int i = 0; i < 4 * NP; i++) begin
        int k;
        int round;
        bit use_blank;
        int early;  // override edges before the leading edge
        int late;  // and from it on, all before the scheduled turn-on
        bit on_seen;
        k = i % NP;
        round = i / NP;
        use_blank = (round == 1) || (round == 3 && k[0]);
        on_seen = 1'b0;
        case (round)
          0, 1: begin
            early = 1 + ($urandom % 8);
            late  = 1 + ($urandom % 4);
          end
          2: begin
            early = -int'($urandom % 3);
            late  = 3 + ($urandom % 2);
          end
          default: begin
            early = 1 + ($urandom % 8);
            late  = 0;
          end
        endcase

        // the leading edge is at the next edge, and again a period later
        do step(1); while (!phase_start[k]);
        step(clocks - early);
        if (use_blank) blank = 1'b1;
        else ocp[k] = 1'b1;
        step(early + late);
        clear_overrides();

        // up to and including the next leading edge
        for (int j = 0; j <= clocks - late; j++) begin
          step(1);
          if (hs_en[k]) on_seen = 1'b1;
        end
        if (late > 0 && on_seen)
          fail($sformatf(
               "phase %0d high side on after an override over its leading edge (%0d, %0d)",
               k,
               early,
               late
               ));
        if (late == 0 && !on_seen)
          fail($sformatf("phase %0d pulse lost after an override that ended before it", k));
      end
      resume_defaults();
    end

    phase_name = "overrides";
    loose();
    for (int i = 0; i < 40; i++) begin
      int which;
      int width;
      which   = $urandom % 6;
      width   = 3 + ($urandom % 200);
      duty_ol = duty_t'(duty_of(0.1 + real'($urandom % 800) / 1000.0));
      step($urandom % 300);
      case (which)
        0: blank = 1'b1;
        1: ocp[$urandom%NP] = 1'b1;
        2: overlap_mask = ph_mask_t'($urandom);
        3: fault = 1'b1;
        4: run = 1'b0;
        default: ocp = ph_mask_t'($urandom);
      endcase
      step(width);
      clear_overrides();
    end
    resync();
    phase_name = "after overrides";
    periods(3);

    // Resets of one and two edges while the phases switch, some under OCP. Half of them come at
    // the edge of a turn-off whose tap code is loaded. The model does not follow a reset, so the
    // design's own assertions judge this part.
    phase_name = "short resets";
    model_on   = 1'b0;
    for (int i = 0; i < 16; i++) begin
      duty_ol = duty_t'(duty_of(0.1 + 0.05 * real'(i)));
      step(200 + ($urandom % 700));
      if (i % 3 == 2) ocp = ph_mask_t'($urandom);
      step($urandom % 8);
      for (int j = 0; j < 2000 && i % 2 == 0 && !turn_off_due(i % 4 == 0); j++) step(1);
      rst_n = 1'b0;
      step(1 + (i / 4) % 2);
      rst_n = 1'b1;
      step($urandom % 8);
      clear_overrides();
    end
    step(1000);

    if (checked_edges < 1000) fail($sformatf("only %0d edges checked", checked_edges));
    if (locks_seen < 5) fail($sformatf("only %0d override releases inside a pulse", locks_seen));
    if (de_trips < 5) fail($sformatf("only %0d diode-emulation turn-offs", de_trips));
    if (truncs_seen < 2) fail($sformatf("only %0d OCP truncations", truncs_seen));
    $display(
        "override releases inside a pulse %0d, OCP truncations %0d, diode-emulation turn-offs %0d",
        locks_seen, truncs_seen, de_trips);
    $display(
        "edges checked %0d, worst edge error %f fine steps, pulses skipped %0d, dithered codes checked %0d",
        checked_edges, worst_err, skips_seen, dither_codes);
    if (errors == 0) begin
      $display("TEST PASSED");
      tvr_tb_exit(0);
    end else begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
      tvr_tb_exit(1);
    end
  end

  initial begin
    if (!$value$plusargs("MAX_EDGES=%d", max_edges)) max_edges = 600000;
    #(longint'(max_edges) * 10);
    $display("TEST FAILED: watchdog");
    tvr_tb_exit(1);
  end

endmodule
