// Interlock proof harness for one gate output stage.
module tvr_formal_phase
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input coarse_t    i_now,
    input gate_evt_t  i_hs_evt,
    input gate_evt_t  i_ls_evt,
    input pulse_cfg_t i_cfg,
    input scale_t     i_scale,
    input logic       i_run,
    input logic       i_pre_bias,
    input logic       i_fault,
    input logic       i_ocp,
    input logic       i_blank,
    input logic       i_brake,
    input logic       i_overlap,
    input logic       i_iph_valid,
    input cur_t       i_iph
);

  // Times are kept as a cycle age against the present edge plus a position, so the
  // proof does not carry the absolute coarse time. The age saturates far beyond the
  // longest dead time.
  localparam int unsigned AGE_W = 6;
  localparam int unsigned GAP_W = AGE_W + POS_W + 2;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic signed [GAP_W-1:0] gap_t;

  // Distance in 1/16 fs from an earlier edge (age cycles back, position earlier_pos)
  // to the present edge at position later_pos.
  function automatic gap_t distance(input age_t age, input pos_t earlier_pos,
                                    input pos_t later_pos);
    distance = (gap_t'(age) <<< POS_W) + gap_t'(later_pos) - gap_t'(earlier_pos);
  endfunction

  function automatic logic covers(input gap_t gap, input dt_t dead);
    covers = gap >= gap_t'({dead, {SUB_W{1'b0}}});
  endfunction

  function automatic age_t older(input age_t age);
    older = (age == AGE_MAX) ? age : age + age_t'(1);
  endfunction

  logic hs_en;
  logic ls_en;
  tap_t hs_tap;
  tap_t ls_tap;
  logic phase_start;
  logic edge_evt;
  logic ocp_trunc_evt;

  tvr_dpwm_phase u_phase (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (i_now),
      .i_hs_evt       (i_hs_evt),
      .i_ls_evt       (i_ls_evt),
      .i_cfg          (i_cfg),
      .i_scale        (i_scale),
      .i_run          (i_run),
      .i_pre_bias     (i_pre_bias),
      .i_fault        (i_fault),
      .i_ocp          (i_ocp),
      .i_blank        (i_blank),
      .i_brake        (i_brake),
      .i_overlap      (i_overlap),
      .i_iph_valid    (i_iph_valid),
      .i_iph          (i_iph),
      .o_hs_en        (hs_en),
      .o_ls_en        (ls_en),
      .o_hs_tap       (hs_tap),
      .o_ls_tap       (ls_tap),
      .o_phase_start  (phase_start),
      .o_edge_evt     (edge_evt),
      .o_ocp_trunc_evt(ocp_trunc_evt)
  );

  // INPUT GUARANTEES
  logic init_r = 1'b1;
  logic [TOFF_MIN_W:0] dead_sum;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign dead_sum = (TOFF_MIN_W + 1)'(i_cfg.dt_rise) + (TOFF_MIN_W + 1)'(i_cfg.dt_fall);

  // register range rules
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ((TOFF_MIN_W + 1)'(i_cfg.toff_min) >= dead_sum);
    assume (i_cfg.period >= period_t'(PERIOD_MIN));
    assume (i_cfg.period <= period_t'(PERIOD_MAX));
    assume ((i_scale == SCALE_DEFAULT) || (i_scale >= SCALE_MIN));
  end

`ifdef TVR_FORMAL_SCHEDULE
  // The edge schedule, stated on the events where they reach the output register: a leading
  // edge turns the low side off, each pulse keeps the order lead, high side on, high side off,
  // low side on, an edge moved by a rounded-up tap has its next edge free, and a scheduled
  // turn-on lies at least the pulse's dead time after the scheduled complementary turn-off.
  gate_evt_t hs_evt;
  gate_evt_t ls_evt;
  age_t hs_evt_off_age_r;
  age_t ls_evt_off_age_r;
  pos_t hs_evt_off_pos_r;
  pos_t ls_evt_off_pos_r;
  logic hs_evt_off_seen_r;
  logic ls_evt_off_seen_r;
  logic hs_evt_off;
  logic ls_evt_off;
  logic ls_evt_lead;
  logic hs_evt_on;
  logic ls_evt_on;
  logic [1:0] pulse_step_r;  // 0 led, 1 high side on, 2 high side off, 3 low side on
  gap_t hs_evt_gap;
  gap_t ls_evt_gap;

  assign hs_evt = u_phase.hs3_r;
  assign ls_evt = u_phase.ls3_r;
  assign hs_evt_off = hs_evt.valid && !hs_evt.on;
  assign ls_evt_off = ls_evt.valid && !ls_evt.on;
  assign ls_evt_lead = ls_evt.valid && ls_evt.lead;
  assign hs_evt_on = hs_evt.valid && hs_evt.on;
  assign ls_evt_on = ls_evt.valid && ls_evt.on;
  assign hs_evt_gap = ls_evt_off ? distance(
      age_t'(0), ls_evt.pos, hs_evt.pos
  ) : distance(
      ls_evt_off_age_r, ls_evt_off_pos_r, hs_evt.pos
  );
  assign ls_evt_gap = hs_evt_off ? distance(
      age_t'(0), hs_evt.pos, ls_evt.pos
  ) : distance(
      hs_evt_off_age_r, hs_evt_off_pos_r, ls_evt.pos
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_evt_off_age_r  <= '0;
      ls_evt_off_age_r  <= '0;
      hs_evt_off_pos_r  <= '0;
      ls_evt_off_pos_r  <= '0;
      hs_evt_off_seen_r <= 1'b0;
      ls_evt_off_seen_r <= 1'b0;
      pulse_step_r      <= 2'd3;
    end else begin
      if (ls_evt_on) begin
        pulse_step_r <= 2'd3;
      end else if (hs_evt_off) begin
        pulse_step_r <= 2'd2;
      end else if (hs_evt_on) begin
        pulse_step_r <= 2'd1;
      end else if (ls_evt_lead) begin
        pulse_step_r <= 2'd0;
      end
      hs_evt_off_age_r <= hs_evt_off ? age_t'(1) : older(hs_evt_off_age_r);
      ls_evt_off_age_r <= ls_evt_off ? age_t'(1) : older(ls_evt_off_age_r);
      if (hs_evt_off) begin
        hs_evt_off_pos_r  <= hs_evt.pos;
        hs_evt_off_seen_r <= 1'b1;
      end
      if (ls_evt_off) begin
        ls_evt_off_pos_r  <= ls_evt.pos;
        ls_evt_off_seen_r <= 1'b1;
      end
    end
  end

  // pulse order: lead, high side on, high side off, low side on
  always_comb begin
    if (!init_r && i_rst_n) begin
      assume (!u_phase.hs_def_r || !hs_evt.valid);
      assume (!u_phase.ls_def_r || !ls_evt.valid);
      if (hs_evt_on) begin
        assume (ls_evt_lead || (pulse_step_r == 2'd0));
      end
      if (hs_evt_off) begin
        assume (!ls_evt_lead && (pulse_step_r == 2'd1));
      end
      if (ls_evt_on) begin
        assume (hs_evt_off || (pulse_step_r == 2'd2));
      end
      if (ls_evt_off && !ls_evt_lead) begin
        assume (!hs_evt.valid && (pulse_step_r == 2'd3));
      end
    end
  end

  always_comb begin
    assume (!(i_ls_evt.valid && i_ls_evt.lead && i_ls_evt.on));
    assume (!i_hs_evt.lead);
    if (!init_r && i_rst_n && hs_evt.valid && hs_evt.on) begin
      assume (ls_evt_off || ls_evt_off_seen_r);
      assume (covers(hs_evt_gap, u_phase.cfg_use.dt_rise));
    end
    if (!init_r && i_rst_n && ls_evt.valid && ls_evt.on) begin
      assume (hs_evt_off || hs_evt_off_seen_r);
      assume (covers(ls_evt_gap, u_phase.cfg_use.dt_fall));
    end
  end
`endif

  // TURN-OFF TIMES
  // A scheduled turn-off is committed at its edge and position, an override turn-off at the
  // next edge with position 0. A high-side turn-off that a code of 64 moved one edge is
  // committed at the edge before, at its own position, and its enable falls at the moved edge
  // with code 0. Both times are kept for the high side.
  age_t hs_off_age_r;  // committed
  age_t ls_off_age_r;
  pos_t hs_off_pos_r;
  pos_t ls_off_pos_r;
  age_t hs_fell_age_r;  // where the enable fell
  pos_t hs_fell_pos_r;
  logic hs_off_seen_r;
  logic ls_off_seen_r;
  logic hs_moved_r;  // the last high-side turn-off was moved by a code of 64
  pos_t hs_late_pos_r;  // position of the high-side event at the edge before
  logic hs_off_moved;
  pos_t hs_on_pos;
  pos_t ls_on_pos;
  pos_t ls_sched_pos;
  gap_t hs_gap;
  gap_t ls_gap;
  gap_t ls_fell_gap;
  gap_t ls_due_gap;

  assign hs_off_moved = u_phase.hs_off_sched && u_phase.hs_def_r;
  assign hs_on_pos = (u_phase.hs_pair && !u_phase.hs_def_r) ? u_phase.hs3_r.pos : pos_t'(0);
  assign ls_on_pos = (u_phase.ls_pair && !u_phase.ls_def_r) ? u_phase.ls3_r.pos : pos_t'(0);
  assign ls_sched_pos = u_phase.ls_def_r ? pos_t'(0) : u_phase.ls3_r.pos;
  assign hs_gap = distance(ls_off_age_r, ls_off_pos_r, hs_on_pos);
  assign ls_fell_gap = distance(hs_fell_age_r, hs_fell_pos_r, ls_on_pos);
  assign ls_gap = u_phase.ls_pair ? distance(hs_off_age_r, hs_off_pos_r, ls_on_pos) : ls_fell_gap;
  assign ls_due_gap = distance(hs_off_age_r, hs_off_pos_r, ls_sched_pos);

  always_ff @(posedge i_clk) begin
    hs_late_pos_r <= u_phase.hs3_r.pos;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_off_age_r  <= '0;
      ls_off_age_r  <= '0;
      hs_off_pos_r  <= '0;
      ls_off_pos_r  <= '0;
      hs_fell_age_r <= '0;
      hs_fell_pos_r <= '0;
      hs_off_seen_r <= 1'b0;
      ls_off_seen_r <= 1'b0;
      hs_moved_r    <= 1'b0;
    end else begin
      if (u_phase.hs_off_now) begin
        if (hs_off_moved) begin
          hs_off_age_r <= age_t'(2);
          hs_off_pos_r <= hs_late_pos_r;
        end else begin
          hs_off_age_r <= u_phase.hs_off_sched ? age_t'(1) : age_t'(0);
          hs_off_pos_r <= u_phase.hs_off_sched ? u_phase.hs3_r.pos : pos_t'(0);
        end
        hs_fell_age_r <= u_phase.hs_off_sched ? age_t'(1) : age_t'(0);
        hs_fell_pos_r <= (u_phase.hs_off_sched && !u_phase.hs_def_r) ? u_phase.hs3_r.pos : pos_t'(0);
        hs_off_seen_r <= 1'b1;
        hs_moved_r <= hs_off_moved;
      end else begin
        hs_off_age_r  <= older(hs_off_age_r);
        hs_fell_age_r <= older(hs_fell_age_r);
      end
      if (u_phase.ls_off_now) begin
        ls_off_age_r <= u_phase.ls_off_sched ? age_t'(1) : age_t'(0);
        ls_off_pos_r <= (u_phase.ls_off_sched && !u_phase.ls_def_r) ? u_phase.ls3_r.pos : pos_t'(0);
        ls_off_seen_r <= 1'b1;
      end else begin
        ls_off_age_r <= older(ls_off_age_r);
      end
    end
  end

  // CODE OF 64
  // Dither carry of each high-side event and line scale of each event, kept in step with the
  // tap pipeline. The scale goes with the event into its product, and the carry is formed one
  // stage later.
  localparam logic [SCALE_W-1:0] SCALE_63 = SCALE_W'(63 << SCALE_FRAC);

  logic [2:0] hs_carry_r;
  logic [3:0][SCALE_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    hs_carry_r <= {hs_carry_r[1:0], u_phase.dither_carry};
    scale_r <= {scale_r[2:0], i_scale};
  end

  // PROPERTIES
  logic hs_turn_on;
  logic ls_turn_on;
  logic hs_gap_ok;
  logic ls_gap_ok;
  logic ls_fell_gap_ok;
  logic ls_due_gap_ok;
  logic ls_due;
  logic hs_off_carried;

  assign hs_turn_on = u_phase.hs_nxt && !hs_en && !u_phase.ls_off_now && ls_off_seen_r;
  assign ls_turn_on = u_phase.ls_nxt && !ls_en && !u_phase.hs_off_now && hs_off_seen_r;
  assign hs_gap_ok = covers(hs_gap, u_phase.cfg_use.dt_rise);
  assign ls_gap_ok = covers(ls_gap, u_phase.cfg_use.dt_fall);
  assign ls_fell_gap_ok = covers(ls_fell_gap, u_phase.cfg_use.dt_fall);
  assign ls_due_gap_ok = covers(ls_due_gap, u_phase.cfg_use.dt_fall);
  assign hs_off_carried = hs_carry_r[2] && (scale_r[3] > SCALE_63);

  // A scheduled low-side turn-on with its dead time after the committed high-side turn-off is
  // made at its edge and position, unless an override, the two-edge hold or a high-side
  // turn-on takes the edge.
  assign ls_due = u_phase.ls_sched_on && !ls_en && !hs_en && hs_off_seen_r && ls_due_gap_ok &&
      u_phase.want_ls && !u_phase.ls_keep_off && !u_phase.hs_nxt;

  // an edge moved one clock by a rounded-up tap keeps its direction
  logic hs_late_on_r;
  logic ls_late_on_r;

  always_ff @(posedge i_clk) begin
    hs_late_on_r <= u_phase.hs3_r.on;
    ls_late_on_r <= u_phase.ls3_r.on;
  end

  // A scheduled low-side turn-on takes the extra tap of a moved high-side turn-off, so it is
  // measured from the committed turn-off. Any other is measured from the edge where the
  // enable fell.
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_never_both : assert (!(hs_en && ls_en));
      a_moved_hs_direction : assert (!u_phase.hs_def_r || (u_phase.ev_hs_on == hs_late_on_r));
      a_moved_ls_direction : assert (!u_phase.ls_def_r || (u_phase.ev_ls_on == ls_late_on_r));
      a_moved_hs_off_carry : assert (!u_phase.hs_def_r || hs_late_on_r || hs_off_carried);
      a_ls_off_not_moved : assert (!u_phase.ls_def_r || ls_late_on_r);
      a_dead_time_rise : assert (!hs_turn_on || hs_gap_ok);
      a_dead_time_fall : assert (!ls_turn_on || ls_gap_ok);
      a_ls_on_when_due : assert (!ls_due || (u_phase.ls_nxt && u_phase.ls_pair));
      c_moved_pair : cover (ls_turn_on && u_phase.ls_pair && hs_moved_r && !ls_fell_gap_ok);
    end
  end

`ifdef TVR_FORMAL_PINS
  // DEAD TIME AT THE PINS AFTER A MOVED TURN-OFF
  // The moved high-side turn-off leaves its edge with code 0, so the paired low-side turn-on
  // needs the rest of DT_FALL in taps of its own line: code * 2^15 >= rest * scale. The check
  // needs the ordered schedule, because free events can hand the extra tap to another low-side
  // turn-on. It runs as a bounded check, because pdr does not close the product with a free
  // scale in useful time.
  localparam int unsigned PIN_W = GAP_W + SCALE_W;

  gap_t ls_pin_rest;  // 1/16 fs of DT_FALL left after the low-side edge
  logic [SCALE_W-1:0] ls_scale;
  logic [PIN_W-1:0] ls_pin_need;
  logic [PIN_W-1:0] ls_pin_have;
  logic ls_pin_ok;

  assign ls_pin_rest = gap_t'({u_phase.cfg_use.dt_fall, {SUB_W{1'b0}}}) -
      (gap_t'(hs_fell_age_r) <<< POS_W);
  assign ls_scale = u_phase.ls_def_r ? scale_r[3] : scale_r[2];
  assign ls_pin_need = PIN_W'(ls_pin_rest) * PIN_W'(ls_scale);
  assign ls_pin_have = PIN_W'(ls_tap) << TAP_SHIFT;
  assign ls_pin_ok = (ls_pin_rest <= 0) || (ls_pin_have >= ls_pin_need);

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_dead_time_fall_pins : assert (!(ls_turn_on && u_phase.ls_pair && hs_moved_r) || ls_pin_ok);
    end
  end
`endif

endmodule
