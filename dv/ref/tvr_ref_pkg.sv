package tvr_ref_pkg;
  import tvr_pkg::*;
  import tvr_reg_pkg::*;

  // Model times count 1/16 fine step from edge 0, so one clock is 512 units.
  localparam longint UNITS_PER_CYCLE = 512;
  localparam longint HIST_DEPTH = 64;

  // signed copies of the package constants
  localparam longint LEAD = longint'(COMMIT_LEAD);
  localparam longint ADVANCE = longint'(COMMIT_ADVANCE);
  localparam longint LAT = longint'(ONTIME_LAT);
  localparam longint TABLE_TIME = longint'(NUM_PHASES) + 6;
  localparam int SLEW_STEP = int'(SLEW_DEN);

  // IDEAL GATE EVENTS
  typedef struct {
    int          phase;
    bit          hs;
    bit          level;
    longint      t;
    longint      start;      // leading edge of the owning pulse
    int unsigned index;      // master period of the owning pulse
    longint      period;     // fine steps
    int          active;     // active phase count
    longint      dead;       // programmed dead time before a turn-on
    longint      max_on;     // longest high-side on-time
    bit          dual_edge;
    bit          dither;
    bit          diode_emu;
    bit          dithered;   // placed by the sigma-delta or by the interlock after it
    longint      change;     // change edge of the enable
    longint      commit;     // edge that commits it
    int          order;      // place among the pulse's changes of this switch
    bit          tail;       // turn-off at S + 16P that parks a dropped phase
    bit          moved;      // made later than scheduled, by the two-edge rule or the interlock
    bit          blind;      // turn-off at a time the model does not know, kept as state only
  } ref_event_t;

  // PER-EDGE SAMPLE OF THE DUT INPUTS
  typedef struct {
    bit apb_write;
    logic [11:0] addr;
    logic [31:0] wdata;
    bit dvfs_accept;
    logic [11:0] dvfs_code;
    bit eadc_valid;
    logic signed [7:0] eadc_data;
    bit rail_run;  // rail in run, after the edge before
    bit fault;  // fault output, after the edge before
  } ref_sample_t;

  // One responder action, from its detecting capture to its end
  typedef struct {
    bit up;
    longint detect;  // capture edge E0
    int value;  // detecting sample
    longint bound;  // E0 + W
    bit timed;
    bit brake;
    bit from_rearm;  // started by a rule that was still re-armed
    bit auto_mode;
    int count;  // active count at E0
    longint stop;  // edge Ek of the end, -1 while the action runs
    bit by_rule;  // ended by the ending rule before its bound
    bit rearm;
    int captures;  // captures after E0 judged, the ending one included
    int extreme;  // peak or trough at the end
  } ref_action_t;

  typedef struct {
    longint period;
    int phase_cnt;
    bit dual_edge;
    bit dither;
    bit diode_emu;
    longint dt_rise;
    longint dt_fall;
    longint ton_min;
    longint toff_min;
    int loadline;
  } ref_cfg_t;

  typedef struct {
    int phase;
    int unsigned index;
    longint start;
    ref_cfg_t cfg;
    longint ton_raw;
    bit next_known;
    longint next_start;
    int stage;  // 0 leading edge, 1 HS on, 2 HS off pending
    longint ls_off;
    bit from_tri;  // the phase was tri-stated before this pulse
    longint ton_on;  // dual edge: on-time of the turn-on decision
    longint off_from;  // first edge that may decide the high-side turn-off
  } ref_pulse_t;

  // Active configuration from a commit edge on
  typedef struct {
    longint   edge_index;
    ref_cfg_t cfg;
  } ref_cfg_mark_t;

  // Outcome of one pulse's high-side turn-on decision.
  typedef struct {
    int phase;
    int unsigned index;
    longint start;
    longint period;
    bit diode_emu;  // by the mode or the soft start
    bit skipped;
  } ref_decision_t;

  // SHARED STATE
  ref_event_t events[$];  // committed ideal edges, drained by tvr_edge_checker
  longint ref_cycle;  // index of the newest edge, -1 in reset

  // edge checker control and results
  bit chk_armed;
  longint chk_arm_cycle;
  longint chk_edges;
  real chk_worst_fs;
  int chk_errors;
  string chk_first_error;
  longint chk_spacing_checks;
  real chk_worst_spacing_fs;
  longint chk_short_low;  // low-side pulses of at most one clock left out
  longint chk_dead_checks;
  // high-side turn-off error per phase, pin minus ideal in cycles, for the dither average
  real chk_off_sum[NUM_PHASES];
  real chk_off_worst[NUM_PHASES];
  longint chk_off_count[NUM_PHASES];
  // the same for the high-side turn-on
  real chk_on_sum[NUM_PHASES];
  real chk_on_worst[NUM_PHASES];
  longint chk_on_count[NUM_PHASES];
  // low-side turn-offs of diode emulation, pin times in cycles
  real chk_de_trips[NUM_PHASES][$];
  // switch intervals, checked in every test
  longint gate_spans;  // on and off intervals judged
  longint gate_spans_plain;  // of them, judged against the schedule bounds
  longint gate_short;  // intervals shorter than allowed
  longint gate_dead_checks;
  real gate_min_plain[2][2];  // shortest schedule interval, cycles, [hs][on]
  real gate_min_any[2][2];  // shortest interval of any kind

  function automatic longint recip(int n);
    return longint'(recip_of(ph_cnt_t'(n)));
  endfunction

  // Bound of an action in cycles, the same on every phase count
  function automatic int tr_bound(int width);
    return (width < 1) ? 1 : width;
  endfunction

  // Offset of phase k in 1/16 fs.
  function automatic longint offset(int k, longint period, int n);
    return (longint'(k) * period * recip(n) + (64'sd1 <<< 19)) >>> 20;
  endfunction

  class tvr_ref_model;

    // REGISTER COPIES
    ref_cfg_t shadow;
    ref_cfg_t active;
    bit en;
    bit hold;
    bit open_loop;
    int duty_ol;
    int vid_slew;
    int ss_slew;
    int boot_vid;
    int vid_max;
    bit auto_ph;

    // ACTIVE CONFIGURATION HISTORY
    ref_cfg_mark_t cfg_marks[$];

    // TRANSIENT RESPONDER SETTINGS AND CANDIDATE ACTIONS
    // Samples that meet the step-up or release rule, with the arming left out, so every
    // action that the responder can start follows one of them.
    int tr_up_lvl;
    int tr_up_slope;
    int tr_dn_lvl;
    int tr_dn_slope;
    int tr_ovl_width;  // register, the overlap bound
    int tr_blank_width;
    bit brake;
    bit timed;
    bit tr_en;
    longint tr_en_off;  // edge of the newest TR_EN clear
    longint tr_hits[$];  // samples that meet a rule, enabled or not
    int tr_values[$];
    longint tr_edges[$];
    longint tr_marks[$];  // capture edges of samples that meet a rule

    // RESPONDER
    // Rules, arming, level hold-off and the ending rule, edge by edge as the unit runs them.
    // The rail state comes with the sample. STATUS.RAMPING is not modelled, so a target write
    // or an accepted DVFS request is counted in rs_ramp_events, and a test that compares
    // actions against the model makes none in run.
    longint rs_acc[2][2];  // [release][spacings - 1], rate sums in 154 * mV/us per cycle
    int rs_last;  // e[n-1]
    int rs_older;  // e[n-2]
    int rs_up_slope_q;  // rates and levels before the write of this edge
    int rs_dn_slope_q;
    bit rs_live_q;  // run and no fault as they reach the rules
    bit rs_armed[2];  // [release]
    bit rs_rearmed[2];
    int rs_count[2];  // arming count, cycles
    bit rs_active;
    ref_action_t rs_now;  // the action under way
    longint rs_last_stop;  // edge of the newest end, for the level hold-off
    ref_action_t tr_actions[$];  // every action since reset, newest last
    int rs_ramp_events;
    longint rs_rule_edges[2][$];  // captures that meet each rule, levels included

    // TIME BASE
    longint n;
    int unsigned index;  // newest master period with known pulses
    longint t0_next;  // start of the period after it, fine steps
    longint commit_cycle;
    longint table_write;  // edge of the newest PERIOD or PHASE_CNT write
    int commits;
    int skipped;
    int ambiguous;
    longint commit_edges[$];

    // DUTY REGISTER, value after each edge
    int duty_after[int'(HIST_DEPTH)];
    longint open_since;  // first edge of the present open-loop stretch

    // PULSES WAITING FOR THEIR HIGH-SIDE TURN-OFF
    ref_pulse_t pending[$];
    ref_pulse_t last_pulse[NUM_PHASES];  // newest pulse of each phase
    bit last_valid[NUM_PHASES];
    int prev_cnt;  // active phases of the newest period
    int unsigned clamped_to_lead;  // turn-offs placed at c + LEAD
    int unsigned clamped_to_next;  // turn-offs held by the next leading edge
    int unsigned dual_split;  // dual-edge pulses whose two edges took different on-times
    int unsigned dual_dropped;  // dual-edge pulses left out, turn-on at or past the bound
    int unsigned at_ton_min;  // on-times raised to TON_MIN
    int unsigned at_ton_max;  // on-times cut to P - TOFF_MIN

    // PULSE SKIPPING
    // The rail state is not modelled, so a test that checks edges in soft start sets
    // soft_start. Trims are taken as zero, as everywhere in the model.
    bit soft_start;
    bit skip_tri[NUM_PHASES];  // tri-stated by a skipped pulse until the next leading edge
    int unsigned pulses_skipped;
    bit log_decisions;
    ref_decision_t decisions[$];  // turn-on decisions while log_decisions is set
    ref_pulse_t tails[$];  // dropped phases waiting for the low-side turn-off at S + 16P
    int unsigned tails_left_out;  // last low-side pulses of dropped phases left out

    // OUTPUT STAGE
    // Committed changes wait here, per phase and switch in schedule order, until every change
    // that could pair with them by the two-edge rule is committed as well.
    ref_event_t staged[NUM_PHASES][2][$];
    bit os_level[NUM_PHASES][2];  // enable after the newest change made
    longint os_edge[NUM_PHASES][2];  // change edge of that change
    longint os_off[NUM_PHASES][2];  // turn-off time held by the interlock
    bit os_drop_valid[NUM_PHASES];  // a high-side pulse was left out
    int unsigned os_drop_index[NUM_PHASES];  // period of that pulse
    int unsigned hs_left_out;  // high-side pulses of neighbouring change edges left out
    int unsigned ls_left_out;  // low-side pulses between two pulses left out
    int unsigned ls_follow_out;  // low-side turn-ons left out with their high-side pulse
    int unsigned held_changes;  // turn-ons and turn-offs held to the second edge
    int unsigned commit_waits;  // turn-ons committed one edge late behind an older turn-off
    int unsigned interlock_moves;  // turn-ons moved by the interlock

    // SETPOINT
    bit sp_valid;
    bit sp_soft;
    int sp_r;
    int sp_t;
    int sp_acc;
    longint sp_done_next;
    longint sp_done[$];  // edges at which RAMP_DONE is set
    int r_after[int'(HIST_DEPTH)];
    longint dvfs_conflicts;

    // ERROR SAMPLES
    longint capture_edges[$];
    int capture_values[$];

    function new();
      reset();
    endfunction

    function void reset();
      shadow.period = longint'(PERIOD_RESET);
      shadow.phase_cnt = int'(NUM_PHASES);
      shadow.dual_edge = 0;
      shadow.dither = 0;
      shadow.diode_emu = 0;
      shadow.dt_rise = longint'(DT_RISE_RESET);
      shadow.dt_fall = longint'(DT_FALL_RESET);
      shadow.ton_min = longint'(TON_MIN_RESET);
      shadow.toff_min = longint'(TOFF_MIN_RESET);
      shadow.loadline = int'(LOADLINE_RESET);
      active = shadow;
      en = CTRL_RESET[CTRL_EN];
      hold = CTRL_RESET[CTRL_HOLD];
      open_loop = CTRL_RESET[CTRL_OPEN_LOOP];
      duty_ol = int'(DUTY_OL_RESET);
      vid_slew = int'(VID_SLEW_RESET);
      ss_slew = int'(SS_SLEW_RESET);
      boot_vid = int'(BOOT_VID_RESET);
      vid_max = int'(VID_MAX_RESET);
      auto_ph = CTRL_RESET[CTRL_AUTO_PH];
      cfg_marks.delete();
      note_cfg(0);
      tr_up_lvl = int'(TR_UP_LVL_RESET);
      tr_up_slope = int'(TR_UP_SLOPE_RESET);
      tr_dn_lvl = int'(TR_DN_LVL_RESET);
      tr_dn_slope = int'(TR_DN_SLOPE_RESET);
      tr_ovl_width = int'(TR_OVL_WIDTH_RESET);
      tr_blank_width = int'(TR_BLANK_WIDTH_RESET);
      brake = TR_CTRL_RESET[TR_CTRL_BRAKE];
      timed = TR_CTRL_RESET[TR_CTRL_TIMED];
      tr_en = CTRL_RESET[CTRL_TR_EN];
      tr_en_off = -1000;
      tr_hits.delete();
      tr_values.delete();
      tr_edges.delete();
      tr_marks.delete();
      rs_reset();
      n = -1;
      index = 0;
      table_write = -1000;
      commits = 0;
      skipped = 0;
      ambiguous = 0;
      commit_edges.delete();
      foreach (duty_after[i]) duty_after[i] = 0;
      open_since = -1;
      pending.delete();
      foreach (last_valid[k]) last_valid[k] = 0;
      prev_cnt = 0;
      clamped_to_lead = 0;
      clamped_to_next = 0;
      dual_split = 0;
      dual_dropped = 0;
      at_ton_min = 0;
      at_ton_max = 0;
      soft_start = 0;
      foreach (skip_tri[k]) skip_tri[k] = 0;
      pulses_skipped = 0;
      log_decisions  = 0;
      decisions.delete();
      tails.delete();
      tails_left_out = 0;
      for (int k = 0; k < NUM_PHASES; k++) begin
        for (int hs = 0; hs < 2; hs++) begin
          staged[k][hs].delete();
          os_level[k][hs] = 0;
          os_edge[k][hs]  = -1000;
          os_off[k][hs]   = -1000 * UNITS_PER_CYCLE;
        end
        os_drop_valid[k] = 0;
        os_drop_index[k] = 0;
      end
      hs_left_out = 0;
      ls_left_out = 0;
      ls_follow_out = 0;
      held_changes = 0;
      commit_waits = 0;
      interlock_moves = 0;
      sp_valid = 0;
      sp_soft = 0;
      sp_done.delete();
      sp_done_next   = -1;
      dvfs_conflicts = 0;
      capture_edges.delete();
      capture_values.delete();
      events.delete();
    endfunction

    // PERIOD 0, set up at edge 0
    function void start();
      longint t0 = longint'(FIRST_START) * 32;
      add_pulses(0, t0);
      t0_next = t0 + active.period;
      commit_cycle = (t0_next >>> 5) - ADVANCE;
    endfunction

    // The on-time at decision edge c is known only in open loop.
    function bit duty_known(longint c);
      return open_since >= 0 && c - LAT >= open_since;
    endfunction

    function int duty_used(longint c);
      if (c - LAT < 0) return 0;
      return duty_after[int'((c-LAT)%HIST_DEPTH)];
    endfunction

    function longint ton_raw_of(longint c, longint period);
      return (longint'(duty_used(c)) * period) >>> 12;
    endfunction

    function ref_event_t make_event(ref_pulse_t p, bit hs, bit level, longint t, longint dead);
      ref_event_t e;
      e.phase = p.phase;
      e.hs = hs;
      e.level = level;
      e.t = t;
      e.start = p.start;
      e.index = p.index;
      e.period = p.cfg.period;
      e.active = p.cfg.phase_cnt;
      e.dead = dead;
      e.max_on = 16 * (p.cfg.period - p.cfg.toff_min);
      e.dual_edge = p.cfg.dual_edge;
      e.dither = p.cfg.dither;
      e.diode_emu = p.cfg.diode_emu;
      e.dithered = p.cfg.dither && ((hs && !level) || (!hs && level) || (p.cfg.dual_edge && hs));
      e.change = change_edge(p.phase, t, level);
      e.commit = n;
      // a dual-edge turn-on is committed COMMIT_LEAD ahead of its own edge
      if (hs && level && p.cfg.dual_edge && (t >>> 9) - LEAD > n) e.commit = (t >>> 9) - LEAD;
      e.order = hs ? (level ? 0 : 1) : (level ? 1 : 0);
      e.tail  = 0;
      e.moved = 0;
      e.blind = 0;
      return e;
    endfunction

    function void push_event(ref_pulse_t p, bit hs, bit level, longint t, longint dead);
      stage(make_event(p, hs, level, t, dead));
    endfunction

    // The on-time was not known when the high-side turn-off was due, so the output stage
    // takes the high side as off and the low side as on, with no edge to pair against.
    function void push_blind(ref_pulse_t p);
      ref_event_t e;
      e = make_event(p, 1, 0, (n + LEAD) * UNITS_PER_CYCLE, 0);
      e.blind = 1;
      stage(e);
      e = make_event(p, 0, 1, (n + LEAD) * UNITS_PER_CYCLE, 0);
      e.blind = 1;
      stage(e);
    endfunction

    // Clock edge at which a gate event changes its enable: the next one when its rounded tap
    // code is 64. The line scale is that of a calibrated line.
    function longint change_edge(int k, longint t, bit level);
      longint scale = longint'($floor(64.0 * tvr_tb_pkg::dl_tpc[k]));
      longint fine = t & 511;
      longint tap = level ? (fine * scale + (64'sd1 <<< 15) - 1) >>> 15 : (fine * scale) >>> 15;
      return (t >>> 9) + (tap >= 64 ? 1 : 0);
    endfunction

    // Unscheduled change at edge c with tap code 0
    function void move_to_edge(ref ref_event_t e, input longint c);
      e.change = c;
      e.t = c * UNITS_PER_CYCLE;
      e.moved = 1;
      e.dithered = 0;
    endfunction

    // COMMIT OF ONE SWITCH
    // A switch takes one committed edge per cycle. Where an older pulse's high-side turn-off
    // and the next pulse's turn-on are committed at one edge, the turn-on waits for the next
    // edge with fine code 0. The same case on the low side is a runt pair, which the output
    // stage leaves out.
    function void stage(ref_event_t e);
      int k = e.phase;
      int pos;
      if (e.hs && !e.blind) begin
        foreach (staged[k][1][i]) begin
          if (staged[k][1][i].blind || staged[k][1][i].level == e.level ||
              staged[k][1][i].commit != e.commit)
            continue;
          if (e.level && staged[k][1][i].index < e.index) begin
            e.commit++;
            move_to_edge(e, e.commit + LEAD);
            commit_waits++;
          end else if (!e.level && staged[k][1][i].index > e.index) begin
            staged[k][1][i].commit++;
            move_to_edge(staged[k][1][i], staged[k][1][i].commit + LEAD);
            commit_waits++;
          end
        end
      end
      pos = staged[k][e.hs].size();
      while (pos > 0 && (staged[k][e.hs][pos-1].index > e.index ||
                         (staged[k][e.hs][pos-1].index == e.index &&
                          staged[k][e.hs][pos-1].order > e.order)))
      pos--;
      staged[k][e.hs].insert(pos, e);
    endfunction

    // OUTPUT STAGE, applied to changes whose pairing is settled
    // A change committed at edge c changes its enable at c + COMMIT_LEAD or later, so after
    // edge n every change up to edge n + COMMIT_LEAD is known.
    function void output_stage(longint c);
      longint settled = c + LEAD - 1;
      for (int k = 0; k < NUM_PHASES; k++) begin
        forever begin
          bit ready[2];
          bit hs;
          for (int s = 0; s < 2; s++)
          ready[s] = staged[k][s].size() > 0 && staged[k][s][0].change <= settled;
          if (!ready[0] && !ready[1]) break;
          if (ready[0] && ready[1]) begin
            ref_event_t a = staged[k][0][0];
            ref_event_t b = staged[k][1][0];
            // turn-offs first, so that the interlock sees them
            if (a.change != b.change) hs = a.change < b.change ? 0 : 1;
            else if (a.level != b.level) hs = a.level ? 1 : 0;
            else hs = 0;
          end else begin
            hs = ready[1] ? 1 : 0;
          end
          make_change(k, hs, staged[k][hs].pop_front());
        end
      end
    endfunction

    // Next scheduled turn-off of a switch after its head, or none.
    function bit next_off(int k, bit hs, output ref_event_t f);
      foreach (staged[k][hs][i]) begin
        if (!staged[k][hs][i].level) begin
          f = staged[k][hs][i];
          return !f.blind;
        end
      end
      return 0;
    endfunction

    // A refused turn-on, with the counts. A high-side one takes its low-side turn-on along.
    function void leave_out(int k, bit hs, ref_event_t e, bit tail);
      if (hs) begin
        os_drop_valid[k] = 1;
        os_drop_index[k] = e.index;
        hs_left_out++;
      end else if (tail) begin
        tails_left_out++;
      end else begin
        ls_left_out++;
        chk_short_low++;
      end
    endfunction

    function void make_change(int k, bit hs, ref_event_t e);
      ref_event_t f;
      bit have_next;
      bit refused;
      if (e.blind) begin
        os_level[k][hs] = e.level;
        os_edge[k][hs]  = -1000;
        if (hs) os_drop_valid[k] = 0;
        return;
      end

      // TURN-OFF: one that finds the switch off changes nothing
      if (!e.level) begin
        if (!os_level[k][hs]) return;
        if (e.change <= os_edge[k][hs] + 1) begin
          move_to_edge(e, os_edge[k][hs] + 2);
          held_changes++;
          os_off[k][hs] = (e.change + 1) * UNITS_PER_CYCLE;
        end else begin
          os_off[k][hs] = e.t;
        end
        os_level[k][hs] = 0;
        os_edge[k][hs]  = e.change;
        events.push_back(e);
        return;
      end

      // TURN-ON
      // the low-side turn-on of a high-side pulse left out
      if (!hs && os_drop_valid[k] && os_drop_index[k] == e.index) begin
        os_drop_valid[k] = 0;
        ls_follow_out++;
        return;
      end
      // runt pair: a turn-on at or before the change edge of the turn-off before it, or one
      // whose own turn-off follows at the same or the next edge
      have_next = next_off(k, hs, f);
      refused   = !os_level[k][hs] && os_edge[k][hs] >= e.change;
      if (!refused && !os_level[k][hs] && os_edge[k][hs] + 1 == e.change) begin
        move_to_edge(e, os_edge[k][hs] + 2);
        held_changes++;
      end
      if (!refused && have_next) refused = f.change <= e.change + 1;
      if (refused) begin
        leave_out(k, hs, e, have_next && f.tail);
        return;
      end
      // interlock, after both rules
      if (e.t < os_off[k][!hs] + e.dead) begin
        e.t = os_off[k][!hs] + e.dead;
        e.change = change_edge(k, e.t, 1);
        e.moved = 1;
        interlock_moves++;
      end
      // A turn-on that the interlock moves onto or next to its own turn-off is not made either.
      if (e.moved && have_next && f.change <= e.change + 1) begin
        leave_out(k, hs, e, f.tail);
        return;
      end
      os_level[k][hs] = 1;
      os_edge[k][hs]  = e.change;
      events.push_back(e);
    endfunction

    // New pulses of period m starting at t0 (fine steps), with the active configuration.
    // A phase that was tri-stated has no low side to turn off at its leading edge, and a
    // phase dropped by this commit turns its low side off where its next leading edge
    // would have been.
    function void add_pulses(int unsigned m, longint t0);
      for (int k = 0; k < NUM_PHASES; k++) begin
        ref_pulse_t p;
        if (k >= active.phase_cnt) begin
          if (k < prev_cnt && last_valid[k] && last_pulse[k].index + 1 == m) begin
            tails.push_back(last_pulse[k]);
            last_valid[k] = 0;
          end
          continue;
        end
        p.phase = k;
        p.index = m;
        p.start = 16 * t0 + offset(k, active.period, active.phase_cnt);
        p.cfg = active;
        p.ton_raw = ton_raw_of(n + 1, active.period);
        p.next_known = 0;
        p.next_start = 0;
        p.stage = 0;
        p.ls_off = 0;
        p.off_from = 0;
        p.from_tri = k >= prev_cnt;
        // added back no later than the cycle of its dropped pulse's S + 16P: that pulse takes
        // this one as its next, and this leading edge turns the low side off instead
        foreach (tails[i]) begin
          if (tails[i].phase == k &&
              (p.start >>> 9) <= ((tails[i].start + 16 * tails[i].cfg.period) >>> 9)) begin
            foreach (pending[j]) begin
              if (pending[j].phase == k && pending[j].index == tails[i].index &&
                  p.start < pending[j].next_start)
                pending[j].next_start = p.start;
            end
            tails.delete(i);
            p.from_tri = 0;
            break;
          end
        end
        foreach (pending[i]) begin
          if (pending[i].phase == k && pending[i].index + 1 == m) begin
            pending[i].next_known = 1;
            pending[i].next_start = p.start;
          end
        end
        pending.push_back(p);
        last_pulse[k] = p;
        last_valid[k] = 1;
      end
      // a phase dropped by this commit keeps S + 16P as its bound
      foreach (pending[i]) begin
        if (pending[i].index + 1 == m && pending[i].phase >= active.phase_cnt) begin
          pending[i].next_known = 1;
          pending[i].next_start = pending[i].start + 16 * pending[i].cfg.period;
        end
      end
      prev_cnt = active.phase_cnt;
    endfunction

    // A pulse in diode emulation whose on-time before the minimum-on clamp is below TON_MIN
    // at its turn-on decision is skipped. An unknown on-time skips nothing.
    function bit skip_at(longint c, ref_pulse_t p);
      if (!(p.cfg.diode_emu || soft_start) || !duty_known(c)) return 0;
      return p.ton_raw < 16 * p.cfg.ton_min;
    endfunction

    // Turn-on decision: a skipped pulse leaves the phase tri-stated until its next leading
    // edge, so that edge has no low side to turn off.
    function void decide_on(ref_pulse_t p, bit skipped);
      ref_decision_t d;
      d.phase = p.phase;
      d.index = p.index;
      d.start = p.start;
      d.period = p.cfg.period;
      d.diode_emu = p.cfg.diode_emu || soft_start;
      d.skipped = skipped;
      if (log_decisions) decisions.push_back(d);
      skip_tri[p.phase] = skipped;
      if (skipped) pulses_skipped++;
    endfunction

    // Low-side turn-offs of dropped phases, unless a skipped pulse left the phase off.
    function void decide_tails(longint c);
      int i = 0;
      while (i < tails.size()) begin
        ref_pulse_t p = tails[i];
        longint t = p.start + 16 * p.cfg.period;
        if ((t >>> 9) > c + LEAD) begin
          i++;
          continue;
        end
        if (!skip_tri[p.phase]) begin
          ref_event_t e = make_event(p, 0, 0, t, 0);
          e.tail  = 1;
          e.order = 2;
          stage(e);
        end
        tails.delete(i);
      end
    endfunction

    // Whether the turn-off of a trailing-edge pulse is decided at edge c, for the clamp counts.
    function bit e_pending_decision(longint c, ref_pulse_t p, longint ton);
      if (p.cfg.dual_edge) return 0;
      return ((p.start + 16 * p.cfg.dt_rise + ton) >>> 9) <= c + LEAD;
    endfunction

    // COMMIT RULE, trailing-edge mode
    function void decide(longint c);
      int i = 0;
      while (i < pending.size()) begin
        ref_pulse_t p = pending[i];
        longint ton;
        longint e;
        longint bound;
        longint h;
        if (active.period == p.cfg.period) p.ton_raw = ton_raw_of(c, p.cfg.period);
        pending[i].ton_raw = p.ton_raw;
        ton = p.ton_raw;
        if (ton > 16 * (p.cfg.period - p.cfg.toff_min)) ton = 16 * (p.cfg.period - p.cfg.toff_min);
        if (ton < 16 * p.cfg.ton_min) ton = 16 * p.cfg.ton_min;
        if (ton > 16 * (p.cfg.period - p.cfg.toff_min)) ton = 16 * (p.cfg.period - p.cfg.toff_min);
        if (ton != p.ton_raw && (e_pending_decision(c, p, ton))) begin
          if (ton > p.ton_raw) at_ton_min++;
          else at_ton_max++;
        end
        e = p.start + 16 * p.cfg.dt_rise + ton;
        bound = p.start + 16 * p.cfg.period;
        if (p.next_known && p.next_start < bound) bound = p.next_start;
        bound += 16 * (p.cfg.dt_rise - p.cfg.toff_min);
        if (e > bound) e = bound;
        if (p.cfg.dual_edge) begin
          if (decide_dual(c, i, ton)) pending.delete(i);
          else i++;
          continue;
        end
        // leading edge at S and turn-on DT_RISE later, each decided at its commit point
        if (p.stage == 0 && (p.start >>> 9) <= c + LEAD) begin
          if (!p.from_tri && !skip_tri[p.phase]) push_event(p, 0, 0, p.start, 0);
          p.stage = 1;
          pending[i].stage = 1;
        end
        if (p.stage == 1 && ((p.start + 16 * p.cfg.dt_rise) >>> 9) <= c + LEAD) begin
          if (skip_at(c, p)) begin
            decide_on(p, 1);
            pending.delete(i);
            continue;
          end
          decide_on(p, 0);
          push_event(p, 1, 1, p.start + 16 * p.cfg.dt_rise, 16 * p.cfg.dt_rise);
          p.stage = 2;
          pending[i].stage = 2;
          pending[i].off_from = c + 1;
          i++;
          continue;
        end
        if (p.stage != 2) begin
          i++;
          continue;
        end
        if (c < p.off_from) begin
          i++;
          continue;
        end
        if ((e >>> 9) <= c + LEAD && duty_known(c)) begin
          h = e;
          if (h == bound && p.next_known && p.next_start < p.start + 16 * p.cfg.period)
            clamped_to_next++;
          if (h < (c + LEAD) * UNITS_PER_CYCLE) begin
            h = (c + LEAD) * UNITS_PER_CYCLE;
            clamped_to_lead++;
          end
          push_event(p, 1, 0, h, 0);
          push_event(p, 0, 1, h + 16 * p.cfg.dt_fall, 16 * p.cfg.dt_fall);
          pending.delete(i);
        end else if ((e >>> 9) <= c + LEAD) begin
          push_blind(p);
          pending.delete(i);
        end else begin
          i++;
        end
      end
      // low-side turn-offs that park dropped phases
      decide_tails(c);
    endfunction

    // Dual edge: the low-side turn-off and the high-side turn-on DT_RISE after it are one
    // decision, taken when the low-side edge enters the commit window, and the high-side
    // turn-off is decided on its own with the newest on-time.
    function bit decide_dual(longint c, int i, longint ton);
      ref_pulse_t p = pending[i];
      longint half = ton >>> 1;
      longint centre = p.start + 8 * p.cfg.period;
      longint e;
      longint bound;
      longint floor_time = (c + LEAD) * UNITS_PER_CYCLE;
      bound = p.start + 16 * p.cfg.period;
      if (p.next_known && p.next_start < bound) bound = p.next_start;
      bound -= 8 * p.cfg.toff_min;
      // with the on-time unknown the pulse ends unseen once its bound, or for the leading edge
      // the centre, is in the commit window
      if (!duty_known(c)) begin
        if (((p.stage == 0 && centre < bound ? centre : bound) >>> 9) > c + LEAD) return 0;
        push_blind(p);
        return 1;
      end
      if (p.stage == 0) begin
        // A pulse whose turn-on would fall at or after its turn-off bound is left out, and the
        // low side stays on for the next leading edge. A bound that enters the commit window
        // before the leading edge lies before the turn-on.
        e = centre - half - 16 * p.cfg.dt_rise;
        if ((e >>> 9) > c + LEAD) begin
          if ((bound >>> 9) > c + LEAD) return 0;
          dual_dropped++;
          return 1;
        end
        if (e < floor_time) begin
          if (floor_time + 16 * p.cfg.dt_rise < bound) clamped_to_lead++;
          e = floor_time;
        end
        if (e + 16 * p.cfg.dt_rise >= bound) begin
          dual_dropped++;
          return 1;
        end
        pending[i].ls_off = e;
        pending[i].ton_on = ton;
        pending[i].stage  = 2;
        // From tri-state the low side is already off. A dithered turn-on takes its low-side
        // turn-off with it, one tap early. A skipped pulse keeps its leading edge.
        if (!p.from_tri && !skip_tri[p.phase]) begin
          ref_event_t lead = make_event(p, 0, 0, e, 0);
          lead.dithered = p.cfg.dither;
          stage(lead);
        end
        if (skip_at(c, p)) begin
          decide_on(p, 1);
          return 1;
        end
        decide_on(p, 0);
        push_event(p, 1, 1, e + 16 * p.cfg.dt_rise, 16 * p.cfg.dt_rise);
        pending[i].off_from = ((e + 16 * p.cfg.dt_rise) >>> 9) - LEAD + 1;
        if (pending[i].off_from <= c) pending[i].off_from = c + 1;
        return 0;
      end
      if (c < p.off_from) return 0;
      e = centre + ton - half;
      if (e > bound) e = bound;
      if ((e >>> 9) > c + LEAD) return 0;
      if (e == bound && p.next_known && p.next_start < p.start + 16 * p.cfg.period)
        clamped_to_next++;
      if (ton != p.ton_on) dual_split++;
      if (e < floor_time) begin
        e = floor_time;
        clamped_to_lead++;
      end
      push_event(p, 1, 0, e, 0);
      push_event(p, 0, 1, e + 16 * p.cfg.dt_fall, 16 * p.cfg.dt_fall);
      return 1;
    endfunction

    function bit cfg_same(ref_cfg_t a, ref_cfg_t b);
      return a.period == b.period && a.phase_cnt == b.phase_cnt && a.dual_edge == b.dual_edge &&
             a.dither == b.dither && a.diode_emu == b.diode_emu && a.dt_rise == b.dt_rise &&
             a.dt_fall == b.dt_fall && a.ton_min == b.ton_min && a.toff_min == b.toff_min &&
             a.loadline == b.loadline;
    endfunction

    // The history goes back far enough for the longest pulse in flight.
    function void note_cfg(longint c);
      ref_cfg_mark_t mark;
      mark.edge_index = c;
      mark.cfg = active;
      cfg_marks.push_back(mark);
      while (cfg_marks.size() > 2 && cfg_marks[1].edge_index < c - 4 * longint'(PERIOD_MAX) / 32)
      void'(cfg_marks.pop_front());
    endfunction

    function void commit(longint c);
      bit busy;
      busy = 0;
      if (c > table_write && c <= table_write + TABLE_TIME + 2) begin
        ambiguous++;
        $display(
            "tvr_ref_model: commit at edge %0d lies within the table time of a write at edge %0d",
            c, table_write);
      end
      if (hold || busy) begin
        skipped++;
      end else begin
        if (!cfg_same(active, shadow)) begin
          active = shadow;
          note_cfg(c);
        end
        commits++;
        commit_edges.push_back(c);
      end
      index++;
      add_pulses(index, t0_next);
      t0_next += active.period;
      commit_cycle = (t0_next >>> 5) - ADVANCE;
    endfunction

    // REGISTER WRITES, effective after the edge at which the access ends
    function void write(longint c, logic [11:0] addr, logic [31:0] data);
      case (addr)
        ADDR_CTRL: begin
          en = data[CTRL_EN];
          hold = data[CTRL_HOLD];
          open_loop = data[CTRL_OPEN_LOOP];
          auto_ph = data[CTRL_AUTO_PH];
          // a sample just before the enable may still start an action
          if (data[CTRL_TR_EN] && !tr_en)
            foreach (tr_hits[i]) if (tr_hits[i] >= c - 4) tr_marks.push_back(tr_hits[i]);
          if (!data[CTRL_TR_EN] && tr_en) tr_en_off = c;
          tr_en = data[CTRL_TR_EN];
        end
        ADDR_PERIOD: begin
          shadow.period = longint'(data[15:0]);
          table_write   = c;
        end
        ADDR_PHASE_CNT: begin
          shadow.phase_cnt = int'(data[3:0]);
          table_write = c;
        end
        ADDR_PWM_MODE: begin
          shadow.dual_edge = data[MODE_DUAL_EDGE];
          shadow.dither = data[MODE_DITHER];
          shadow.diode_emu = data[MODE_DIODE_EMU];
        end
        ADDR_DT_RISE: shadow.dt_rise = longint'(data[8:0]);
        ADDR_DT_FALL: shadow.dt_fall = longint'(data[8:0]);
        ADDR_TON_MIN: shadow.ton_min = longint'(data[9:0]);
        ADDR_TOFF_MIN: shadow.toff_min = longint'(data[9:0]);
        ADDR_LOADLINE: shadow.loadline = int'(data[9:0]);
        ADDR_DUTY_OL: duty_ol = int'(data[15:0]);
        ADDR_VID_SLEW: vid_slew = int'(data[8:0]);
        ADDR_SS_SLEW: ss_slew = int'(data[8:0]);
        ADDR_BOOT_VID: boot_vid = int'(data[11:0]);
        ADDR_VID_MAX: vid_max = int'(data[11:0]);
        ADDR_TR_UP_LVL: tr_up_lvl = int'(data[6:0]);
        ADDR_TR_UP_SLOPE: tr_up_slope = int'(data[7:0]);
        ADDR_TR_DN_LVL: tr_dn_lvl = int'(data[6:0]);
        ADDR_TR_DN_SLOPE: tr_dn_slope = int'(data[7:0]);
        ADDR_TR_OVL_WIDTH: tr_ovl_width = int'(data[11:0]);
        ADDR_TR_BLANK_WIDTH: tr_blank_width = int'(data[11:0]);
        ADDR_TR_CTRL: begin
          brake = data[TR_CTRL_BRAKE];
          timed = data[TR_CTRL_TIMED];
        end
        default: ;
      endcase
    endfunction

    // SETPOINT RAMP, from a synchronised rest point
    function void sp_sync(int code, bit in_soft_start);
      sp_valid = 1;
      sp_soft = in_soft_start;
      sp_r = code;
      sp_t = code;
      sp_acc = 0;
      sp_done.delete();
      sp_done_next = -1;
      foreach (r_after[i]) r_after[i] = code;
    endfunction

    function void sp_step(longint c, ref_sample_t s);
      int r_pre = sp_r;
      int t_pre = sp_t;
      bit target_write = 0;
      bit stepped = 0;
      int target = 0;
      if (!sp_valid) return;
      if (sp_r != sp_t) begin
        int sum = sp_acc + (sp_soft ? ss_slew : vid_slew);
        if (sum >= SLEW_STEP) begin
          sp_r += (sp_t > sp_r) ? 1 : -1;
          sp_acc  = sum - SLEW_STEP;
          stepped = 1;
        end else begin
          sp_acc = sum;
        end
      end
      if (sp_done_next == c) sp_done.push_back(c);
      if (s.apb_write && s.addr == ADDR_VID_TARGET) begin
        target_write = 1;
        target = int'(s.wdata[11:0]);
      end
      if (s.dvfs_accept) begin
        if (target_write) dvfs_conflicts++;
        target_write = 1;
        target = int'(s.dvfs_code);
      end
      if (target > vid_max) target = vid_max;
      if (target_write) begin
        if (r_pre == t_pre) sp_acc = 0;
        sp_t = target;
        if (sp_t == sp_r && !stepped) sp_done_next = c + 1;
      end
      // A step lands on the target that stands after this edge. A write at the same edge that
      // moves the target away keeps the ramp going, so that step ends no ramp.
      if (stepped && sp_r == sp_t) begin
        sp_done.push_back(c);
        sp_soft = 0;
      end
      r_after[int'(c%HIST_DEPTH)] = sp_r;
    endfunction

    // R after edge c
    function int sp_code(longint c);
      return r_after[int'(c%HIST_DEPTH)];
    endfunction

    // TRANSIENT RULES
    // Overlap bound in force
    function int tr_overlap_cycles();
      return tr_bound(tr_ovl_width);
    endfunction

    function longint tr_limit(int rate, longint span);
      longint raw = longint'(rate) * 154 * span;
      if (raw > (64'sd1 <<< 24)) raw = 64'sd1 <<< 24;
      return (raw + (64'sd1 <<< 16) - 1) >>> 16;
    endfunction

    // A missing older sample counts as 0 taken one edge back, which meets the rule at least
    // as often as the real history would.
    function void tr_step(longint c, int value);
      int older = 0;
      int last = 0;
      longint span = 1;
      longint span_last = 1;
      bit hit;
      if (tr_values.size() >= 2) begin
        older = tr_values[$-1];
        span  = c - tr_edges[$-1];
      end
      if (tr_values.size() >= 1) begin
        last = tr_values[$];
        span_last = c - tr_edges[$];
      end
      hit = value >= tr_up_lvl || value <= -tr_dn_lvl ||
            longint'(value - (older > 0 ? older : 0)) >= tr_limit(tr_up_slope, span) ||
          longint'((older < 0 ? older : 0) - value) >= tr_limit(tr_dn_slope, span) ||
          longint'(value - (last > 0 ? last : 0)) >= tr_limit(tr_up_slope, span_last) + 1 ||
          longint'((last < 0 ? last : 0) - value) >= tr_limit(tr_dn_slope, span_last) + 1;
      if (hit && (tr_en || tr_en_off >= c - 4)) tr_marks.push_back(c);
      if (hit) tr_hits.push_back(c);
      while (tr_hits.size() > 0 && tr_hits[0] < c - 8) void'(tr_hits.pop_front());
      tr_values.push_back(value);
      tr_edges.push_back(c);
      while (tr_values.size() > 3) begin
        void'(tr_values.pop_front());
        void'(tr_edges.pop_front());
      end
      while (tr_marks.size() > 0 && tr_marks[0] < c - 20000) void'(tr_marks.pop_front());
    endfunction


    // RESPONDER RULES AND ENDING
    function void rs_reset();
      foreach (rs_acc[i, j]) rs_acc[i][j] = 64'sd1 <<< 24;
      rs_last = 0;
      rs_older = 0;
      rs_up_slope_q = int'(TR_UP_SLOPE_RESET);
      rs_dn_slope_q = int'(TR_DN_SLOPE_RESET);
      rs_live_q = 0;
      rs_armed = '{0, 0};
      rs_rearmed = '{0, 0};
      rs_count = '{0, 0};
      rs_active = 0;
      rs_last_stop = -100_000;
      tr_actions.delete();
      rs_ramp_events = 0;
      rs_rule_edges[0].delete();
      rs_rule_edges[1].delete();
    endfunction

    function longint rs_limit(longint acc);
      return (acc + (64'sd1 <<< 16) - 1) >>> 16;
    endfunction

    // Ends the action under way at edge c.
    function void rs_end(longint c, bit by_rule, bit live, bit enabled);
      int rule = rs_now.up ? 0 : 1;
      rs_now.stop = c;
      rs_now.by_rule = by_rule;
      rs_now.rearm = by_rule && live && enabled && !rs_now.timed && !rs_now.from_rearm;
      tr_actions[$] = rs_now;
      rs_active = 0;
      rs_last_stop = c;
      if (rs_now.rearm) begin
        rs_armed[rule]   = 1;
        rs_rearmed[rule] = 1;
      end
    endfunction

    // Edge c with the levels and TR_EN in force before its write, and the widths and the
    // control bits after it.
    function void rs_step(longint c, ref_sample_t s, int up_lvl, int dn_lvl, bit enabled);
      bit capture = s.eadc_valid;
      int e = int'(s.eadc_data);
      bit live = rs_live_q;
      bit ended = 0;
      bit rule_met[2];
      bit rate_met[2];
      bit level_met[2];
      bit in_band[2];

      // rate sums from one and two captures back
      foreach (rs_acc[i, j]) begin
        rs_acc[i][j] += 154 * longint'(i == 0 ? rs_up_slope_q : rs_dn_slope_q);
        if (rs_acc[i][j] > (64'sd1 <<< 24)) rs_acc[i][j] = 64'sd1 <<< 24;
      end

      // rules of this capture
      rule_met  = '{0, 0};
      rate_met  = '{0, 0};
      level_met = '{0, 0};
      in_band   = '{1, 1};
      if (capture) begin
        int rise1 = e - (rs_last > 0 ? rs_last : 0);
        int rise2 = e - (rs_older > 0 ? rs_older : 0);
        int fall1 = (rs_last < 0 ? rs_last : 0) - e;
        int fall2 = (rs_older < 0 ? rs_older : 0) - e;
        rate_met[0] = longint'(rise1) >= rs_limit(rs_acc[0][0]) + 1 ||
            longint'(rise2) >= rs_limit(rs_acc[0][1]);
        rate_met[1] = longint'(fall1) >= rs_limit(rs_acc[1][0]) + 1 ||
            longint'(fall2) >= rs_limit(rs_acc[1][1]);
        level_met[0] = e >= up_lvl;
        level_met[1] = e <= -dn_lvl;
        rule_met[0] = rate_met[0] || level_met[0];
        rule_met[1] = (rate_met[1] || level_met[1]) && !rule_met[0];
        in_band[0] = 2 * e < up_lvl && !rule_met[0];
        in_band[1] = 2 * e > -dn_lvl && !(rate_met[1] || level_met[1]);
        for (int i = 0; i < 2; i++) begin
          if (rule_met[i]) rs_rule_edges[i].push_back(c);
          while (rs_rule_edges[i].size() > 256) void'(rs_rule_edges[i].pop_front());
        end
      end

      // ending rule and bound of the action under way
      if (rs_active && capture && c <= rs_now.bound) begin
        bit meets;
        rs_now.captures++;
        meets = rs_now.up ? e <= rs_now.extreme - 2 : e >= rs_now.extreme + 2;
        if (rs_now.up && e > rs_now.extreme) rs_now.extreme = e;
        if (!rs_now.up && e < rs_now.extreme) rs_now.extreme = e;
        tr_actions[$] = rs_now;
        if (meets && !rs_now.timed) begin
          rs_end(c, c < rs_now.bound, live, enabled);
          ended = 1;
        end
      end
      if (rs_active && c == rs_now.bound) begin
        rs_end(c, 0, live, enabled);
        ended = 1;
      end

      // start, levels held off for 8500 cycles after the end of every action
      if (!rs_active && !ended && capture && live && enabled) begin
        bit holdoff = c - rs_last_stop <= 8500;
        bit go[2];
        for (int i = 0; i < 2; i++)
        go[i] = rs_armed[i] && rule_met[i] && (rate_met[i] || (level_met[i] && !holdoff));
        if (go[1] && rule_met[0]) go[1] = 0;
        if (go[0] || go[1]) begin
          int rule = go[0] ? 0 : 1;
          rs_now.up = go[0];
          rs_now.detect = c;
          rs_now.value = e;
          rs_now.bound = c + longint'(tr_bound(go[0] ? tr_ovl_width : tr_blank_width));
          rs_now.timed = timed;
          rs_now.brake = brake;
          rs_now.from_rearm = rs_rearmed[rule];
          rs_now.auto_mode = auto_ph;
          rs_now.count = active.phase_cnt;
          rs_now.stop = -1;
          rs_now.by_rule = 0;
          rs_now.rearm = 0;
          rs_now.captures = 0;
          rs_now.extreme = e;
          tr_actions.push_back(rs_now);
          rs_active = 1;
        end
      end

      // arming, the re-arm of an action that ended here excepted
      for (int i = 0; i < 2; i++) begin
        if (!live || rs_active || (ended && !(rs_rearmed[i] && tr_actions[$].rearm))) begin
          rs_armed[i]   = 0;
          rs_rearmed[i] = 0;
          rs_count[i]   = 0;
        end else if (ended) begin
          rs_count[i] = 0;
        end else if (capture && !in_band[i]) begin
          rs_count[i] = 0;
        end else if (rs_count[i] < 425) begin
          rs_count[i]++;
          if (rs_count[i] == 425) begin
            rs_armed[i]   = 1;
            rs_rearmed[i] = 0;
          end
        end
      end
      while (tr_actions.size() > 64) void'(tr_actions.pop_front());

      // history and rate sums
      if (capture) begin
        rs_older = rs_last;
        rs_last  = e;
        for (int i = 0; i < 2; i++) begin
          rs_acc[i][1] = rs_acc[i][0];
          rs_acc[i][0] = 0;
        end
      end
      rs_live_q = s.rail_run && !s.fault;
    endfunction

    // Newest action detected at capture edge e0, -1 if none.
    function int tr_action_at(longint e0);
      for (int i = tr_actions.size() - 1; i >= 0; i--) if (tr_actions[i].detect == e0) return i;
      return -1;
    endfunction

    // ONE CLOCK EDGE
    function void step(ref_sample_t s);
      int up_lvl = tr_up_lvl;
      int dn_lvl = tr_dn_lvl;
      bit enabled = tr_en;
      n++;
      if (n == 0) start();

      // duty register, open loop
      duty_after[int'(n%HIST_DEPTH)] = open_loop ? duty_ol : duty_after[int'((n+HIST_DEPTH-1)%HIST_DEPTH)];
      if (!open_loop) open_since = -1;
      else if (open_since < 0) open_since = n;

      decide(n);
      output_stage(n);
      if (n == commit_cycle) commit(n);

      // setpoint uses the slews of the previous edge
      sp_step(n, s);

      if (s.apb_write && s.addr == ADDR_VID_TARGET) rs_ramp_events++;
      if (s.dvfs_accept) rs_ramp_events++;
      if (s.apb_write) write(n, s.addr, s.wdata);
      rs_step(n, s, up_lvl, dn_lvl, enabled);
      rs_up_slope_q = tr_up_slope;
      rs_dn_slope_q = tr_dn_slope;
      if (s.eadc_valid) begin
        tr_step(n, int'(s.eadc_data));
        capture_edges.push_back(n);
        capture_values.push_back(int'(s.eadc_data));
      end
    endfunction

    // Edge at which the next commit point falls.
    function longint next_commit();
      return commit_cycle;
    endfunction

  endclass

  tvr_ref_model model;

endpackage
