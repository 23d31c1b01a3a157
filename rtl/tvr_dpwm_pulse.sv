// One pulse of one phase: derives its edges, applies the commit rule and issues its gate events.
module tvr_dpwm_pulse
  import tvr_pkg::*;
  import tvr_dpwm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  coarse_t    i_now_lead,
    input  logic       i_arm,
    input  time_t      i_arm_start,
    input  pulse_cfg_t i_arm_cfg,
    input  span_t      i_ton_raw,
    input  period_t    i_ton_period,
    input  logic       i_succ_set,
    input  logic       i_succ_active,
    input  logic       i_succ_dual,
    input  time_t      i_succ_start,
    input  logic       i_hs_block,
    input  logic       i_ls_block,
    output logic       o_busy,
    output logic       o_hs_req,
    output logic       o_ls_req,
    output pulse_cfg_t o_cfg,
    output gate_evt_t  o_hs_evt,
    output gate_evt_t  o_ls_evt
);

  localparam int unsigned CALC_W = 3;
  localparam logic [CALC_W-1:0] CALC_STEPS = 3'd4;
  localparam int unsigned WAIT_W = DT_W - FINE_W + 1;
  localparam int unsigned SUM_W = POS_W + 1;

  // CAPTURED PULSE
  logic                    busy_r;
  logic       [CALC_W-1:0] calc_r;
  pulse_cfg_t              cfg_r;
  logic                    dual;
  coarse_t                 start_coarse_r;
  pos_t                    start_pos_r;
  dist_t                   dist_r;  // edge COMMIT_LEAD ahead, counted from the start cycle

  // EDGE TIMES, relative to the start cycle
  rel_t                    hs_on_r;  // trailing edge mode
  rel_t                    tail_r;
  rel_t                    centre_r;  // dual edge mode
  rel_t                    max_span_r;
  rel_t                    succ_margin_r;
  rel_t                    trim_up_r;
  rel_t                    x_base_r;
  rel_t                    h_min_r;
  rel_t                    h_max_r;
  rel_t                    h_min_cl_r;
  rel_t                    on_centre_r;
  rel_t                    on_base_r;
  rel_t                    on_lo_r;
  rel_t                    on_hi_r;
  rel_t                    on_hi_cl_r;
  rel_t                    x_r;
  rel_t                    x_on_r;
  span_t                   ton_hold_r;

  // SUCCESSOR
  logic                    succ_known_r;
  logic                    succ_active_r;
  logic                    succ_dual_r;
  coarse_t                 succ_coarse_r;
  pos_t                    succ_pos_r;
  logic       [       2:0] succ_step_r;
  dist_t                   succ_dist_r;
  rel_t                    succ_bound_r;

  // PROGRESS
  logic                    start_done_r;
  logic                    lead_done_r;
  logic                    hs_on_done_r;
  logic                    hs_off_done_r;
  logic                    ls_on_done_r;
  logic                    tail_done_r;
  logic                    hs_on_pend_r;
  logic       [WAIT_W-1:0] hs_on_wait_r;
  pos_t                    hs_on_pos_r;
  logic                    ls_on_pend_r;
  logic       [WAIT_W-1:0] ls_on_wait_r;
  pos_t                    ls_on_pos_r;

  logic                    ready;
  logic                    ton_live;
  span_t                   ton_sel;
  span_t                   ton_half;
  logic                    carry_off;
  logic                    carry_on;

  /* verilator lint_off UNUSEDSIGNAL */  // only their position bits leave the stage
  rel_t                    edge_e;
  rel_t                    edge_l;
  /* verilator lint_on UNUSEDSIGNAL */
  dist_t                   e_dist;
  dist_t                   l_dist;
  dist_t                   hs_on_dist;
  dist_t                   tail_dist;

  logic                    start_fire;
  logic                    lead_due;
  logic                    lead_fire;
  pos_t                    lead_pos;
  logic       [ SUM_W-1:0] hs_sum;
  logic       [WAIT_W-1:0] hs_cycles;
  logic                    hs_on_now;
  logic                    hs_on_pend_due;
  logic                    hs_on_due;
  logic                    hs_on_fire;
  pos_t                    hs_on_pos;
  logic                    hs_off_due;
  logic                    hs_off_fire;
  pos_t                    hs_off_pos;
  logic       [ SUM_W-1:0] ls_sum;
  logic       [WAIT_W-1:0] ls_cycles;
  logic                    ls_now_due;
  logic                    ls_pend_due;
  logic                    ls_on_req;
  logic                    succ_close;
  logic                    ls_on_fire;
  logic                    ls_on_drop;
  pos_t                    ls_on_pos;
  logic                    tail_due;
  logic                    tail_fire;
  logic                    done;

  assign ready = busy_r && (calc_r == '0);
  assign dual = cfg_r.dual_edge;

  // ON-TIME TRACKING
  // A pulse keeps the last on-time computed with its own period once the period changes.
  assign ton_live = (i_ton_period == cfg_r.period);
  assign ton_sel = ton_live ? i_ton_raw : ton_hold_r;
  assign ton_half = ton_sel >> 1;

  // halving (ton_raw + trim) splits into halves plus the carry of the two low bits
  assign carry_off = ton_sel[0] & trim_up_r[0];
  assign carry_on = ton_sel[0] & cfg_r.trim[0];

  // COMMIT RULE
  // trailing edge mode: high side off; dual edge mode: high side off and low side off
  always_comb begin
    if (x_r > h_max_r) begin
      edge_e = h_max_r;
    end else if (x_r < h_min_r) begin
      edge_e = h_min_cl_r;
    end else begin
      edge_e = x_r;
    end
    if (x_on_r < on_lo_r) begin
      edge_l = on_lo_r;
    end else if (x_on_r > on_hi_r) begin
      edge_l = on_hi_cl_r;
    end else begin
      edge_l = x_on_r;
    end
  end

  assign e_dist = dist_t'(edge_e >>> POS_W);
  assign l_dist = dist_t'(edge_l >>> POS_W);
  assign hs_on_dist = dist_t'(hs_on_r >>> POS_W);
  assign tail_dist = dist_t'(tail_r >>> POS_W);

  // START AND LEADING EDGE
  assign start_fire = ready && !start_done_r && (dist_r >= 0) && (dual || !i_ls_block);
  assign lead_due = ready && !lead_done_r && (dual ? (l_dist <= dist_r) : (dist_r >= 0));
  assign lead_fire = lead_due && !i_ls_block;
  always_comb begin
    if (dual) begin
      lead_pos = (l_dist == dist_r) ? edge_l[POS_W-1:0] : '0;
    end else begin
      lead_pos = (dist_r == '0) ? start_pos_r : '0;
    end
  end

  // HIGH SIDE ON
  // dual edge mode: DT_RISE after the committed low-side turn-off
  assign hs_sum = SUM_W'(lead_pos) + SUM_W'({cfg_r.dt_rise[FINE_W-1:0], {SUB_W{1'b0}}});
  assign hs_cycles = WAIT_W'(cfg_r.dt_rise[DT_W-1:FINE_W]) + WAIT_W'(hs_sum[POS_W]);
  assign hs_on_now = dual && lead_fire && (hs_cycles == '0);
  assign hs_on_pend_due = hs_on_pend_r && (hs_on_wait_r == '0);
  always_comb begin
    if (dual) begin
      hs_on_due = ready && !hs_on_done_r && (hs_on_pend_due || (lead_due && (hs_cycles == '0)));
      hs_on_pos = hs_on_pend_r ? hs_on_pos_r : hs_sum[POS_W-1:0];
    end else begin
      hs_on_due = ready && (lead_done_r || lead_due) && !hs_on_done_r && (hs_on_dist <= dist_r);
      hs_on_pos = (hs_on_dist == dist_r) ? hs_on_r[POS_W-1:0] : '0;
    end
  end
  assign hs_on_fire = hs_on_due && !i_hs_block && (dual ? (hs_on_pend_due || hs_on_now) :
                                                          (lead_done_r || lead_fire));

  // HIGH SIDE OFF
  assign hs_off_due = ready && hs_on_done_r && !hs_off_done_r && (e_dist <= dist_r);
  assign hs_off_fire = hs_off_due && !i_hs_block;
  assign hs_off_pos = (e_dist == dist_r) ? edge_e[POS_W-1:0] : '0;

  // LOW SIDE ON, DT_FALL after the committed high-side turn-off
  assign ls_sum = SUM_W'(hs_off_pos) + SUM_W'({cfg_r.dt_fall[FINE_W-1:0], {SUB_W{1'b0}}});
  assign ls_cycles = WAIT_W'(cfg_r.dt_fall[DT_W-1:FINE_W]) + WAIT_W'(ls_sum[POS_W]);
  assign ls_now_due = hs_off_due && (ls_cycles == '0);
  assign ls_pend_due = ls_on_pend_r && (ls_on_wait_r == '0);
  assign ls_on_req = (hs_off_fire && (ls_cycles == '0)) || ls_pend_due;
  assign ls_on_pos = ls_pend_due ? ls_on_pos_r : ls_sum[POS_W-1:0];

  // A fixed leading edge replaces a low-side turn-on that would land on it or one edge before it.
  assign succ_close = succ_known_r && succ_active_r && !succ_dual_r && (succ_step_r == '0) &&
      (succ_dist_r <= dist_r + dist_t'(1));
  assign ls_on_drop = ls_on_req && succ_close;
  assign ls_on_fire = ls_on_req && !succ_close && !i_ls_block;

  // DROPPED PHASE: low side off a period after the start
  assign tail_due = ready && ls_on_done_r && succ_known_r && !succ_active_r && !tail_done_r &&
      (tail_dist <= dist_r);
  assign tail_fire = tail_due && !i_ls_block;

  assign done = ready && start_done_r && hs_off_done_r && ls_on_done_r && succ_known_r &&
      (succ_active_r || tail_done_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      calc_r         <= '0;
      cfg_r          <= '0;
      start_coarse_r <= '0;
      start_pos_r    <= '0;
      dist_r         <= '0;
      hs_on_r        <= '0;
      tail_r         <= '0;
      centre_r       <= '0;
      max_span_r     <= '0;
      succ_margin_r  <= '0;
      trim_up_r      <= '0;
      x_base_r       <= '0;
      h_min_r        <= '0;
      h_max_r        <= '0;
      h_min_cl_r     <= '0;
      on_centre_r    <= '0;
      on_base_r      <= '0;
      on_lo_r        <= '0;
      on_hi_r        <= '0;
      on_hi_cl_r     <= '0;
      x_r            <= '0;
      x_on_r         <= '0;
      ton_hold_r     <= '0;
      succ_known_r   <= 1'b0;
      succ_active_r  <= 1'b0;
      succ_dual_r    <= 1'b0;
      succ_coarse_r  <= '0;
      succ_pos_r     <= '0;
      succ_step_r    <= '0;
      succ_dist_r    <= '0;
      succ_bound_r   <= '0;
      start_done_r   <= 1'b0;
      lead_done_r    <= 1'b0;
      hs_on_done_r   <= 1'b0;
      hs_off_done_r  <= 1'b0;
      ls_on_done_r   <= 1'b0;
      tail_done_r    <= 1'b0;
      hs_on_pend_r   <= 1'b0;
      hs_on_wait_r   <= '0;
      hs_on_pos_r    <= '0;
      ls_on_pend_r   <= 1'b0;
      ls_on_wait_r   <= '0;
      ls_on_pos_r    <= '0;
    end else begin
      // newest on-time, one add per edge time
      if (ton_live) begin
        ton_hold_r <= i_ton_raw;
      end
      if (dual) begin
        x_r    <= x_base_r + rel_t'(ton_half) + rel_t'(carry_off);
        x_on_r <= on_base_r + ~rel_t'(ton_half) + rel_t'(!carry_on);
      end else begin
        x_r <= x_base_r + rel_t'(ton_sel);
      end

      if (dist_r != {1'b0, {(CNT_W - 1) {1'b1}}}) begin
        dist_r <= dist_r + dist_t'(1);
      end

      if (i_arm) begin
        busy_r         <= 1'b1;
        calc_r         <= CALC_STEPS;
        cfg_r          <= i_arm_cfg;
        start_coarse_r <= i_arm_start[TIME_W-1-:COARSE_W];
        start_pos_r    <= i_arm_start[POS_W-1:0];
        dist_r         <= dist_t'(i_now_lead - i_arm_start[TIME_W-1-:COARSE_W]);
        succ_known_r   <= 1'b0;
        succ_active_r  <= 1'b0;
        succ_dual_r    <= 1'b0;
        succ_step_r    <= '0;
        start_done_r   <= 1'b0;
        lead_done_r    <= 1'b0;
        hs_on_done_r   <= 1'b0;
        hs_off_done_r  <= 1'b0;
        ls_on_done_r   <= 1'b0;
        tail_done_r    <= 1'b0;
        hs_on_pend_r   <= 1'b0;
        ls_on_pend_r   <= 1'b0;
      end else begin
        // derived edge times, one add per step
        unique case (calc_r)
          3'd4: begin
            hs_on_r <= rel_t'(start_pos_r) + (rel_t'(cfg_r.dt_rise) <<< SUB_W);
            tail_r <= rel_t'(start_pos_r) + (rel_t'(cfg_r.period) <<< SUB_W);
            centre_r <= rel_t'(start_pos_r) + (rel_t'(cfg_r.period) <<< (SUB_W - 1));
            max_span_r <= (rel_t'(cfg_r.period) - rel_t'(cfg_r.toff_min)) <<< SUB_W;
            succ_margin_r <= cfg_r.dual_edge ? -(rel_t'(cfg_r.toff_min) <<< (SUB_W - 1)) :
                ((rel_t'(cfg_r.dt_rise) - rel_t'(cfg_r.toff_min)) <<< SUB_W);
            trim_up_r <= rel_t'(cfg_r.trim) + rel_t'(1);
            calc_r <= 3'd3;
          end
          3'd3: begin
            if (cfg_r.dual_edge) begin
              x_base_r <= centre_r + (trim_up_r >>> 1);
              h_min_r  <= centre_r + (rel_t'(cfg_r.ton_min) <<< (SUB_W - 1));
              h_max_r  <= tail_r - (rel_t'(cfg_r.toff_min) <<< (SUB_W - 1));
            end else begin
              x_base_r <= hs_on_r + rel_t'(cfg_r.trim);
              h_min_r  <= hs_on_r + (rel_t'(cfg_r.ton_min) <<< SUB_W);
              h_max_r  <= hs_on_r + max_span_r;
            end
            on_centre_r <= centre_r - (rel_t'(cfg_r.dt_rise) <<< SUB_W);
            calc_r <= 3'd2;
          end
          3'd2: begin
            h_min_cl_r <= (h_min_r < h_max_r) ? h_min_r : h_max_r;
            on_base_r <= on_centre_r - (rel_t'(cfg_r.trim) >>> 1);
            on_lo_r <= on_centre_r - (max_span_r >>> 1);
            on_hi_r <= on_centre_r - (rel_t'(cfg_r.ton_min) <<< (SUB_W - 1));
            calc_r <= 3'd1;
          end
          3'd1: begin
            on_hi_cl_r <= (on_hi_r > on_lo_r) ? on_hi_r : on_lo_r;
            calc_r <= 3'd0;
          end
          default: ;
        endcase

        // next pulse of this phase: its start bounds this trailing edge
        if (i_succ_set) begin
          succ_known_r  <= 1'b1;
          succ_active_r <= i_succ_active;
          succ_dual_r   <= i_succ_dual;
          succ_coarse_r <= i_succ_start[TIME_W-1-:COARSE_W];
          succ_pos_r    <= i_succ_start[POS_W-1:0];
          succ_step_r   <= i_succ_active ? 3'd4 : 3'd0;
        end else begin
          unique case (succ_step_r)
            3'd4: begin
              succ_dist_r <= dist_t'(succ_coarse_r - start_coarse_r);
              succ_step_r <= 3'd3;
            end
            3'd3: begin
              succ_bound_r <= (rel_t'(succ_dist_r) <<< POS_W) + rel_t'(succ_pos_r) + succ_margin_r;
              succ_step_r  <= 3'd2;
            end
            3'd2: begin
              if (succ_bound_r < h_max_r) begin
                h_max_r <= succ_bound_r;
              end
              succ_step_r <= 3'd1;
            end
            3'd1: begin
              h_min_cl_r  <= (h_min_r < h_max_r) ? h_min_r : h_max_r;
              succ_step_r <= 3'd0;
            end
            default: ;
          endcase
        end

        if (start_fire) begin
          start_done_r <= 1'b1;
        end
        if (lead_fire) begin
          lead_done_r <= 1'b1;
          if (dual && (hs_cycles != '0)) begin
            hs_on_pend_r <= 1'b1;
            hs_on_wait_r <= hs_cycles - WAIT_W'(1);
            hs_on_pos_r  <= hs_sum[POS_W-1:0];
          end
        end
        if (hs_on_fire) begin
          hs_on_done_r <= 1'b1;
          hs_on_pend_r <= 1'b0;
        end else if (hs_on_pend_r && (hs_on_wait_r != '0)) begin
          hs_on_wait_r <= hs_on_wait_r - WAIT_W'(1);
        end
        if (hs_off_fire) begin
          hs_off_done_r <= 1'b1;
          if (ls_cycles == '0) begin
            ls_on_done_r <= ls_on_fire || ls_on_drop;
            ls_on_pend_r <= !(ls_on_fire || ls_on_drop);
            ls_on_wait_r <= '0;
            ls_on_pos_r  <= ls_sum[POS_W-1:0];
          end else begin
            ls_on_pend_r <= 1'b1;
            ls_on_wait_r <= ls_cycles - WAIT_W'(1);
            ls_on_pos_r  <= ls_sum[POS_W-1:0];
          end
        end else if (ls_pend_due && (ls_on_fire || ls_on_drop)) begin
          ls_on_pend_r <= 1'b0;
          ls_on_done_r <= 1'b1;
        end else if (ls_on_pend_r && (ls_on_wait_r != '0)) begin
          ls_on_wait_r <= ls_on_wait_r - WAIT_W'(1);
        end
        if (tail_fire) begin
          tail_done_r <= 1'b1;
        end
        if (done) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // GATE EVENTS
  always_comb begin
    o_hs_evt = '0;
    o_ls_evt = '0;
    if (hs_off_fire) begin
      o_hs_evt.valid = 1'b1;
      o_hs_evt.pos   = hs_off_pos;
    end else if (hs_on_fire) begin
      o_hs_evt.valid = 1'b1;
      o_hs_evt.on    = 1'b1;
      o_hs_evt.pos   = hs_on_pos;
    end
    if (lead_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.lead  = 1'b1;
      o_ls_evt.pos   = lead_pos;
    end else if (ls_on_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.on    = 1'b1;
      o_ls_evt.pos   = ls_on_pos;
    end else if (tail_fire) begin
      o_ls_evt.valid = 1'b1;
      o_ls_evt.pos   = (tail_dist == dist_r) ? tail_r[POS_W-1:0] : '0;
    end
    o_ls_evt.start = start_fire;
  end

  assign o_busy = busy_r;
  assign o_hs_req = hs_on_due || hs_off_due;
  assign o_ls_req = lead_due || ((ls_now_due || ls_pend_due) && !succ_close) || tail_due;
  assign o_cfg = cfg_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // fixed edges are issued exactly COMMIT_LEAD edges ahead
  a_start_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fire |-> (dist_r == '0));
  a_hs_on_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_on_fire && !dual |-> (hs_on_dist == dist_r));
  // the committed trailing edge never passes the maximum on-time
  a_max_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_off_fire |-> ((e_dist == dist_r) || ((rel_t'(dist_r) <<< POS_W) <= h_max_r)));
  a_ls_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lead_fire, ls_on_fire, tail_fire}
  ));
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> !busy_r);
  a_succ_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_succ_set |-> !succ_known_r);
  // edges of one pulse come in order
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hs_off_fire |-> hs_on_done_r) and (hs_on_fire |-> (lead_done_r || lead_fire)));
`endif

endmodule
