// ENDING RULE TEST STATE
localparam int RESP_END_REAL = 1000;  // a sequence entry that lets the real sample through
localparam int RESP_END_BOUND = 0;
localparam int RESP_END_RULE = 1;

int resp_end_edges[$];  // capture edges of the sequence in progress
int resp_end_spacing;  // capture spacing at the active count, rounded up
int resp_end_rule_width;  // bound that the rule beats at the second capture after detection
int resp_end_long_width;  // bound past five captures

// Forces one value on each of the next captures and keeps their edges.
task automatic resp_end_seq(input int values[$]);
  resp_end_edges.delete();
  foreach (values[i]) begin
    int e;
    bit armed[2];
    bit under_way;
    armed = tvr_ref_pkg::model.rs_armed;
    under_way = tvr_ref_pkg::model.rs_active;
    if (values[i] == RESP_END_REAL) begin
      do @(posedge clk); while (eadc_valid !== 1'b1);
      e = int'(cycle);
      @(negedge clk);
    end else begin
      prot_inject(values[i], 1, e);
    end
    resp_end_edges.push_back(e);
    tb_info($sformatf(
            "resp: sample %0d mV at edge %0d after %0d mV, TR_EN %0b, before it the model had rules armed %0b%0b and an action %s",
            tvr_ref_pkg::model.rs_last,
            e,
            tvr_ref_pkg::model.rs_older,
            tvr_ref_pkg::model.tr_en,
            armed[0],
            armed[1],
            resp_pick(
                under_way, "under way", "idle"
            )
            ));
  end
endtask

// Waits until the model has had no action under way for a capture spacing and 100 edges.
task automatic resp_end_settle_model();
  int quiet;
  quiet = 0;
  while (quiet < resp_end_spacing + 100) begin
    @(negedge clk);
    quiet = tvr_ref_pkg::model.rs_active ? 0 : quiet + 1;
  end
endtask

// Waits 30 us and then until the model has both rules armed by their count and the newest
// error lies within 16 mV, so every case starts from the same state. On the small build an
// overlap of two spacings at 1 A per phase adds about 170 A, and with OVP and UVP masked the
// output then swings 300 mV and more for up to about 500 us before the loop takes it back.
task automatic resp_end_wait_armed(input string what);
  int waited;
  int from;
  int actions;
  int rearms;
  from = int'(cycle);
  wait_us(30.0);
  waited = 0;
  while (!(tvr_ref_pkg::model.rs_armed[0] && tvr_ref_pkg::model.rs_armed[1] &&
           !tvr_ref_pkg::model.rs_rearmed[0] && !tvr_ref_pkg::model.rs_rearmed[1] &&
           tvr_ref_pkg::model.rs_last <= 16 && tvr_ref_pkg::model.rs_last >= -16)) begin
    @(negedge clk);
    if (++waited > 1000 * 425) begin
      tb_error($sformatf(
               "%s: the rules of the reference model are not armed 1 ms on (armed %0b%0b, re-armed %0b%0b, counts %0d %0d, last samples %0d %0d)",
               what,
               tvr_ref_pkg::model.rs_armed[0],
               tvr_ref_pkg::model.rs_armed[1],
               tvr_ref_pkg::model.rs_rearmed[0],
               tvr_ref_pkg::model.rs_rearmed[1],
               tvr_ref_pkg::model.rs_count[0],
               tvr_ref_pkg::model.rs_count[1],
               tvr_ref_pkg::model.rs_older,
               tvr_ref_pkg::model.rs_last
               ));
      break;
    end
  end

  // actions on the recovery of the case before, against the model as well
  resp_end_settle_model();
  resp_end_check(from, '0, $sformatf("recovery before %s", what), actions, rearms);
  if (actions > 0)
    tb_info(
        $sformatf(
        "resp: recovery before %s: %0d actions in %0d us", what, actions, (int'(cycle) - from) / 425
        ));
endtask

// OVP and UVP are masked unless keep_prot is set, because a forced step-up sample draws an
// overlap that the output does not need, and its charge lifts the output through the ESR.
task automatic resp_end_bring_up(input real amps, input int count, input bit keep_prot,
                                 output bit ok);
  prot_bring_up(1 << CTRL_TR_EN, 100, amps, 300_000, ok);
  if (!ok) return;
  if (!keep_prot) wr("PROT_EN", PROT_EN_RESET & ~((32'h1 << PROT_OVP) | (32'h1 << PROT_UVP)));
  if (count != NUM_PHASES) begin
    wr("PHASE_CNT", count);
    resp_wait_count(count, 200, ok);
    if (!ok) begin
      tb_error($sformatf("ACTIVE_PH not %0d", count));
      return;
    end
  end
  resp_end_spacing = prot_ceil_div(int'(PERIOD_RESET) / 32, count);
  resp_end_rule_width = 2 * resp_end_spacing + 20;
  if (resp_end_rule_width < int'(TR_OVL_WIDTH_RESET))
    resp_end_rule_width = int'(TR_OVL_WIDTH_RESET);
  resp_end_long_width = 6 * resp_end_spacing;
  prot_mon_clear();
  resp_sig_clear();
  wait_us(20.0);
endtask

// One forced sequence, every action it brings checked against the model, and the first
// action's end against the kind the sequence is built for.
task automatic resp_end_case(input int values[$], input int end_kind, input int expect_actions,
                             input string what, input bit wait_first = 1);
  int actions;
  int rearms;
  int at;
  if (wait_first) resp_end_wait_armed(what);
  resp_end_seq(values);
  resp_end_settle_model();
  resp_end_check(resp_end_edges[0], '0, what, actions, rearms);
  at = tvr_ref_pkg::model.tr_action_at(resp_end_edges[0]);
  if (at < 0) tb_error($sformatf("%s: the reference model starts no action on the sequence", what));
  else if (tvr_ref_pkg::model.tr_actions[at].by_rule != (end_kind == RESP_END_RULE) &&
           !tvr_ref_pkg::model.tr_actions[at].timed)
    tb_error($sformatf(
             "%s: the reference model ends the first action by its %s, the sequence is built for its %s",
             what,
             resp_pick(
                 tvr_ref_pkg::model.tr_actions[at].by_rule, "rule", "bound"
             ),
             resp_pick(
                 end_kind == RESP_END_RULE, "rule", "bound"
             )
             ));
  if (actions != expect_actions)
    tb_error($sformatf("%s: %0d actions, %0d expected", what, actions, expect_actions));
  if (fault !== 1'b0) begin
    logic [31:0] data;
    rd("FAULT_LOG", data);
    tb_error($sformatf("%s: fault (FAULT_LOG 0x%05h)", what, data));
  end
endtask

// Waits for a capture after which the next two captures lie exactly `spacing` apart. At a
// fixed count the spacings repeat with the active count, so the pattern of the last captures
// gives the next ones.
task automatic resp_end_wait_spacing(input int count, input int spacing);
  for (int tries = 0; tries < 4 * count + 4; tries++) begin
    int n;
    do @(posedge clk); while (eadc_valid !== 1'b1);
    @(negedge clk);
    n = resp_cap_edge.size();
    if (n > count + 2 && resp_cap_edge[n+1-count] - resp_cap_edge[n-count] == spacing) return;
  end
  tb_error($sformatf("no pair of captures %0d edges apart", spacing));
endtask

// FORCED SEQUENCES
// Overlaps and blanks that end on the first capture after the detecting one, that reach
// their bound through a growing, flat or saturated error or through TR_CTRL.TIMED, a capture
// that meets the rule in the last cycle of the bound, the re-arm once per step, and a TR_EN
// clear during an overlap.
task automatic test_resp_end_forced();
  bit ok;
  int q[$];
  int blank_captures;
  int count;
  int spacing;
  int n;
  logic [31:0] data;
  count = NUM_PHASES;
  resp_end_bring_up(1.0, count, 0, ok);
  if (!ok) return;

  // overlaps at the reset bound
  q = '{70, 0};
  resp_end_case(q, (resp_end_spacing < int'(TR_OVL_WIDTH_RESET)) ? RESP_END_RULE : RESP_END_BOUND,
                1, "overlap at the reset bound");

  // overlaps with room for two captures
  wr("TR_OVL_WIDTH", resp_end_rule_width);
  q = '{70, 0, 70, 0, 70};
  resp_end_case(q, RESP_END_RULE, 2, "overlap ended on the next capture, re-arm once");
  q = '{70, 80, 90};
  resp_end_case(q, RESP_END_BOUND, 1, "overlap on a growing error");
  q = '{70, 69, 70};
  resp_end_case(q, RESP_END_BOUND, 1, "overlap on a flat error");
  q = '{70, 127, 127};
  resp_end_case(q, RESP_END_BOUND, 1, "overlap on a saturated error");
  wr("TR_CTRL", TR_CTRL_RESET | (1 << TR_CTRL_TIMED));
  q = '{70, 0, 70};
  resp_end_case(q, RESP_END_BOUND, 1, "timed overlap");
  wr("TR_CTRL", TR_CTRL_RESET);

  // TR_EN cleared after the detection and set again before the third capture
  resp_end_wait_armed("TR_EN cleared during an overlap");
  fork
    begin
      q = '{70, 0, 70};
      resp_end_seq(q);
    end
    begin
      resp_end_edges.delete();
      while (resp_end_edges.size() < 1) @(negedge clk);
      wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
      while (resp_end_edges.size() < 2) @(negedge clk);
      wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | (1 << CTRL_TR_EN));
    end
  join
  begin
    int actions;
    int rearms;
    resp_end_settle_model();
    resp_end_check(resp_end_edges[0], '0, "TR_EN cleared during an overlap", actions, rearms);
    if (actions != 1 || rearms != 0)
      tb_error($sformatf(
               "TR_EN cleared during an overlap: %0d actions and %0d re-arms, one action and none expected",
               actions,
               rearms
               ));
  end

  // a capture that meets the rule in the last cycle of the bound ends it at the bound
  resp_end_wait_armed("overlap with a capture at its bound");
  n = resp_cap_edge.size();
  spacing = resp_cap_edge[n-count+1] - resp_cap_edge[n-count];
  wr("TR_OVL_WIDTH", spacing);
  resp_end_wait_spacing(count, spacing);
  q = '{70, 0, 70};
  resp_end_case(q, RESP_END_BOUND, 1, $sformatf(
                "overlap with a capture at its bound of %0d", spacing), 0);

  // blanks at the reset bound
  wr("TR_OVL_WIDTH", TR_OVL_WIDTH_RESET);
  rd("TR_BLANK_WIDTH", data);
  q = '{-70, 0, -70, 0, -70};
  resp_end_case(q, RESP_END_RULE, 2, "blank ended on the next capture, re-arm once");
  blank_captures = int'(data[11:0]) / resp_end_spacing;
  q = '{-70};
  for (int i = 0; i < blank_captures; i++) q.push_back(-128);
  resp_end_case(q, RESP_END_BOUND, 1, "blank on a saturated error");
  q = '{-70};
  for (int i = 0; i < blank_captures; i++) q.push_back(-70 - 3 * i);
  resp_end_case(q, RESP_END_BOUND, 1, "blank on a falling error");
  wr("TR_CTRL", TR_CTRL_RESET & ~(32'h1 << TR_CTRL_BRAKE));
  q = '{-70, 0, -70};
  resp_end_case(q, RESP_END_RULE, 2, "blank without braking, ended on the next capture");
endtask

// FAULT DURING AN OVERLAP
// An average OCP fault qualifies after the first capture of a long overlap, and the error
// ends the overlap by the rule three captures later. The overlap keeps its timing at the
// unit port, every gate is off from the fault on, and the fault leaves no re-arm.
task automatic test_resp_end_fault();
  bit ok;
  int q[$];
  int actions;
  int rearms;
  int at;
  int fault_at;
  int bad;
  resp_end_bring_up(3.0, NUM_PHASES, 0, ok);
  if (!ok) return;
  wr("TR_OVL_WIDTH", resp_end_long_width);
  wr("AOCP_DEB", 1);
  wait_us(2.0);
  fork
    begin
      q = '{70, 74, 78, 82, 0};
      resp_end_seq(q);
    end
    begin
      resp_end_edges.delete();
      while (resp_end_edges.size() < 2) @(negedge clk);
      wait_cycles(10);
      wr("AOCP_THR", 64);
    end
  join
  resp_end_settle_model();
  wait_cycles(40);
  fault_at = (prot_fault_rise.size() > 0) ? prot_fault_rise[0] : -1;
  resp_end_check(resp_end_edges[0], '0, "fault during an overlap", actions, rearms);
  at = tvr_ref_pkg::model.tr_action_at(resp_end_edges[0]);
  if (fault_at < 0) begin
    tb_error("fault during an overlap: no fault");
    return;
  end
  if (at < 0) begin
    tb_error("fault during an overlap: no action in the reference model");
    return;
  end
  tb_info($sformatf(
          "resp: fault during an overlap: detected at %0d, fault at %0d, model end at %0d",
          resp_end_edges[0],
          fault_at,
          tvr_ref_pkg::model.tr_actions[at].stop
          ));
  if (fault_at <= resp_end_edges[0] || fault_at >= tvr_ref_pkg::model.tr_actions[at].stop)
    tb_error("fault during an overlap: the fault does not fall inside the overlap");
  if (!tvr_ref_pkg::model.tr_actions[at].by_rule || tvr_ref_pkg::model.tr_actions[at].rearm)
    tb_error("fault during an overlap: the model does not end it by the rule without a re-arm");
  if (actions != 1) tb_error($sformatf("fault during an overlap: %0d actions", actions));
  bad = 0;
  for (int c = fault_at + 4; c <= int'(tvr_ref_pkg::model.tr_actions[at].stop) + 8; c++)
    if ((resp_hs_ring[c%RESP_RING] | resp_ls_ring[c%RESP_RING]) != '0 && bad++ == 0)
      tb_error($sformatf(
               "fault during an overlap: HS %h LS %h at edge %0d after the fault at %0d",
               resp_hs_ring[c%RESP_RING],
               resp_ls_ring[c%RESP_RING],
               c,
               fault_at
               ));
  prot_expect_fault(int'(FLT_AOCP), -1, "fault during an overlap");
endtask

// OCP DURING AN OVERLAP
// The comparator of phase 1 trips inside a long overlap and stays high past its end. The
// overlap ends by the rule on the other phases, and phase 1 keeps its high side off while
// the flag is high.
task automatic test_resp_end_ocp();
  bit ok;
  int q[$];
  int actions;
  int rearms;
  int at;
  int flag_on;
  int flag_off;
  int bad;
  ph_mask_t skip;
  resp_end_bring_up(1.0, NUM_PHASES, 0, ok);
  if (!ok) return;
  wr("TR_OVL_WIDTH", resp_end_long_width);
  prot_flags_take();
  skip = '0;
  skip[1] = 1'b1;
  flag_on = -1;
  flag_off = -1;
  fork
    begin
      q = '{70, 74, 78, 0};
      resp_end_seq(q);
    end
    begin
      resp_end_edges.delete();
      while (resp_end_edges.size() < 1) @(negedge clk);
      wait_cycles(RESP_LEAD_EDGES + 8);
      prot_flag_set(1, 1);
      flag_on = int'(cycle);
      while (resp_end_edges.size() < 4) @(negedge clk);
      wait_cycles(20);
      prot_flag_set(1, 0);
      flag_off = int'(cycle);
    end
  join
  resp_end_settle_model();
  wait_cycles(40);
  resp_end_check(resp_end_edges[0], skip, "OCP during an overlap", actions, rearms);
  at = tvr_ref_pkg::model.tr_action_at(resp_end_edges[0]);
  if (at < 0) begin
    tb_error("OCP during an overlap: no action in the reference model");
  end else begin
    if (!tvr_ref_pkg::model.tr_actions[at].by_rule)
      tb_error("OCP during an overlap: the model does not end it by the rule");
    if (flag_on >= tvr_ref_pkg::model.tr_actions[at].stop ||
        flag_off <= tvr_ref_pkg::model.tr_actions[at].stop)
      tb_error("OCP during an overlap: the flag is not high across the end of the overlap");
  end
  bad = 0;
  for (int c = flag_on + 4; c <= flag_off; c++)
    if (resp_hs_ring[c%RESP_RING][1] && bad++ == 0)
      tb_error($sformatf(
               "OCP during an overlap: phase 1 HS on at edge %0d, flag high from %0d to %0d",
               c,
               flag_on,
               flag_off
               ));
  tb_info($sformatf(
          "resp: OCP during an overlap: flag of phase 1 from edge %0d to %0d, %0d actions",
          flag_on,
          flag_off,
          actions
          ));
  if (actions < 1) tb_error("OCP during an overlap: no action");
  if (fault !== 1'b0) tb_error("OCP during an overlap: fault");
  release ocp_flag;
  prot_flag_forced = 0;
endtask

// PHASE-COUNT COMMIT DURING AN OVERLAP
// The commit of a PHASE_CNT write to half the built phases lands between the detecting
// capture and the one that ends the overlap. The overlap keeps every phase of its detecting
// capture on to its end, and the next overlap covers the new count alone.
task automatic test_resp_end_commit();
  bit ok;
  int q[$];
  int actions;
  int rearms;
  int at;
  int commit;
  int half;
  int bad;
  half = NUM_PHASES / 2;
  resp_end_bring_up(1.0, NUM_PHASES, 0, ok);
  if (!ok) return;
  wr("TR_OVL_WIDTH", resp_end_long_width);
  wr("PHASE_CNT", half);
  commit = int'(tvr_ref_pkg::model.next_commit());
  while (commit - int'(cycle) < resp_end_spacing + 20) begin
    while (int'(cycle) <= commit) @(negedge clk);
    commit = int'(tvr_ref_pkg::model.next_commit());
  end
  while (int'(cycle) < commit - resp_end_spacing - 10) @(negedge clk);
  q = '{70, 74, 0};
  resp_end_seq(q);
  resp_end_settle_model();
  wait_cycles(40);
  resp_end_check(resp_end_edges[0], '0, "commit during an overlap", actions, rearms);
  at = tvr_ref_pkg::model.tr_action_at(resp_end_edges[0]);
  if (at < 0) begin
    tb_error("commit during an overlap: no action in the reference model");
    return;
  end
  tb_info($sformatf(
          "resp: commit during an overlap: detected at %0d on %0d phases, commit at %0d, captures at %0d and %0d, model end at %0d",
          resp_end_edges[0],
          tvr_ref_pkg::model.tr_actions[at].count,
          commit,
          resp_end_edges[1],
          resp_end_edges[2],
          tvr_ref_pkg::model.tr_actions[at].stop
          ));
  if (commit <= resp_end_edges[0] || commit > tvr_ref_pkg::model.tr_actions[at].stop)
    tb_error("commit during an overlap: the commit does not fall inside the overlap");
  if (tvr_ref_pkg::model.tr_actions[at].count != NUM_PHASES)
    tb_error("commit during an overlap: the model takes the new count for the overlap");
  if (!tvr_ref_pkg::model.tr_actions[at].by_rule)
    tb_error("commit during an overlap: the model does not end it by the rule");
  if (actions != 1) tb_error($sformatf("commit during an overlap: %0d actions", actions));

  // the next overlap on the new count, with the dropped phases left parked
  resp_end_spacing = prot_ceil_div(int'(PERIOD_RESET) / 32, half);
  resp_end_wait_armed("overlap after the commit");
  q = '{70, 0};
  resp_end_seq(q);
  resp_end_settle_model();
  resp_end_check(resp_end_edges[0], '0, "overlap after the commit", actions, rearms);
  at = tvr_ref_pkg::model.tr_action_at(resp_end_edges[0]);
  if (at < 0) tb_error("overlap after the commit: no action in the reference model");
  else if (tvr_ref_pkg::model.tr_actions[at].count != half)
    tb_error($sformatf(
             "overlap after the commit: the model takes %0d phases, not the new count",
             tvr_ref_pkg::model.tr_actions[at].count
             ));
  bad = 0;
  if (at >= 0)
    for (int c = resp_end_edges[0]; c <= int'(tvr_ref_pkg::model.tr_actions[at].stop) + 4; c++)
      if ((resp_hs_ring[c%RESP_RING] & ~prot_mask(half)) != '0 && bad++ == 0)
        tb_error($sformatf(
                 "overlap after the commit: HS %h of a dropped phase at edge %0d",
                 resp_hs_ring[c%RESP_RING],
                 c
                 ));
  if (fault !== 1'b0) tb_error("commit during an overlap: fault");
endtask

// FULL-LOAD RAMPS
// A full-load step and release in 2 us at the reset settings, then again with an overlap
// bound that the rule beats at the first capture on every build. Every action is checked
// against the model, and the step-ups must show an overlap ended by the rule whose re-armed
// rule starts the next one.
task automatic resp_end_ramp(input real amps, input int ramp_cycles, input string what,
                             inout int rearms, inout int from_rearm);
  int  from;
  int  actions;
  int  step_rearms;
  int  step_from_rearm;
  real v_min;
  real v_max;
  from  = int'(cycle);
  v_min = 1.0e9;
  v_max = -1.0e9;
  load_ramp(amps * NUM_PHASES, ramp_cycles);
  for (int i = 0; i < 60 * 425; i++) begin
    @(negedge clk);
    if (vout < v_min) v_min = vout;
    if (vout > v_max) v_max = vout;
  end
  resp_end_check(from, '0, what, actions, step_rearms);
  step_from_rearm = 0;
  foreach (tvr_ref_pkg::model.tr_actions[j])
    if (tvr_ref_pkg::model.tr_actions[j].detect >= from && tvr_ref_pkg::model.tr_actions[j].from_rearm)
      step_from_rearm++;
  tb_info($sformatf(
          "resp: %s on %0d phases: %0d actions, %0d re-arms, %0d started by a re-armed rule, output %.1f to %.1f mV",
          what,
          NUM_PHASES,
          actions,
          step_rearms,
          step_from_rearm,
          v_min * 1000.0,
          v_max * 1000.0
          ));
  if (actions < 1) tb_error($sformatf("%s: no action", what));
  rearms += step_rearms;
  from_rearm += step_from_rearm;
endtask

task automatic test_resp_end_ramp();
  bit ok;
  int rearms;
  int from_rearm;
  int unused_rearms;
  int unused_from;
  logic [31:0] data;
  rearms = 0;
  from_rearm = 0;
  unused_rearms = 0;
  unused_from = 0;
  resp_end_bring_up(5.0, NUM_PHASES, 1, ok);
  if (!ok) return;
  resp_end_ramp(30.0, 850, "full-load step in 2 us", rearms, from_rearm);
  resp_end_ramp(5.0, 850, "full-load release in 2 us", unused_rearms, unused_from);
  if (fault !== 1'b0) begin
    rd("FAULT_LOG", data);
    tb_error($sformatf("full-load ramps in 2 us: fault (FAULT_LOG 0x%05h)", data));
    return;
  end
  wait_us(20.0);

  wr("PROT_EN", PROT_EN_RESET & ~((32'h1 << PROT_OVP) | (32'h1 << PROT_UVP)));
  wr("TR_OVL_WIDTH", resp_end_rule_width);
  resp_end_ramp(30.0, 850, $sformatf("full-load step in 2 us, bound %0d", resp_end_rule_width),
                rearms, from_rearm);
  resp_end_ramp(5.0, 850, $sformatf("full-load release in 2 us, bound %0d", resp_end_rule_width),
                unused_rearms, unused_from);
  if (rearms < 1 || from_rearm < 1)
    tb_error($sformatf(
             "full-load steps: %0d re-arms and %0d overlaps from a re-armed rule, the steps must show both",
             rearms,
             from_rearm
             ));
  if (fault !== 1'b0) tb_error("full-load ramps with the wider bound: fault");
  wr("PROT_EN", PROT_EN_RESET);
endtask

// DISPATCH
task automatic run_resp_end_test(input string name, output bit found);
  found = 1;
  resp_sig_on = 0;
  resp_sync_on = 0;
  resp_stats_on = 0;
  resp_phys_on = 0;
  resp_trace_on = 0;
  resp_port_trace_on = 0;
  case (name)
    "resp_end_forced": test_resp_end_forced();
    "resp_end_fault": test_resp_end_fault();
    "resp_end_ocp": test_resp_end_ocp();
    "resp_end_commit": test_resp_end_commit();
    "resp_end_ramp": test_resp_end_ramp();
    default: found = 0;
  endcase
endtask
