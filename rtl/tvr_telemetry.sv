// Windowed current and voltage statistics and the energy accumulator.
module tvr_telemetry
  import tvr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  tel_cfg_t                             i_cfg,
    input  logic                                 i_period_tick,
    input  period_t                              i_period,
    input  logic     [NUM_PHASES-1:0][CUR_W-1:0] i_iph_filt,
    input  itot_t                                i_itotal,
    input  logic                                 i_err_valid,
    input  err_t                                 i_err,
    input  vid_t                                 i_ref_code,
    output tel_res_t                             o_res,
    output logic                                 o_done_evt
);

  localparam int unsigned WIN_W = $bits(i_cfg.window);
  localparam int unsigned WIN_MAX = (1 << WIN_W) - 1;
  localparam int unsigned TICK_W = WIN_MAX;  // counts up to 2^WIN_MAX - 1
  localparam int unsigned VOUT_W = VID_W + 1;  // ref_code - 2*e reaches 4095 + 256
  localparam int unsigned VDIFF_W = VOUT_W + 1;
  localparam int unsigned PH_SUM_W = CUR_W + WIN_MAX;
  localparam int unsigned VOUT_SUM_W = VOUT_W + WIN_MAX;
  localparam int unsigned ITOT_LO_W = ITOT_W;
  localparam int unsigned ITOT_HI_W = WIN_MAX;
  localparam int unsigned IPOS_W = ITOT_W - 1;
  localparam int unsigned VI_W = VOUT_W + IPOS_W;
  localparam int unsigned EPROD_W = VI_W + PERIOD_W;
  localparam int unsigned PART_W = VI_W + 2;  // three times the multiplicand
  localparam int unsigned MUL_STEPS = PERIOD_W / 2;
  localparam int unsigned STEP_W = $clog2(MUL_STEPS);
  localparam int unsigned PIECE_W = 24;  // accumulator add width per stage
  localparam int unsigned ENERGY_W = $bits(o_res.energy);

  typedef logic [WIN_W-1:0] win_t;
  typedef logic [TICK_W-1:0] tick_cnt_t;
  typedef logic [VOUT_W-1:0] vout_t;
  typedef logic signed [PH_SUM_W-1:0] ph_sum_t;
  typedef logic [PIECE_W-1:0] piece_t;

  function automatic vid_t vout_sat(input vout_t value);
    vout_sat = value[VOUT_W-1] ? '1 : value[VID_W-1:0];
  endfunction

  // NEWEST ERROR SAMPLE
  err_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else if (i_err_valid) begin
      err_r <= i_err;
    end
  end

  // WINDOW COUNTER
  tick_cnt_t tick_cnt_r;
  win_t      win_r;  // window size in force since the window start
  win_t      win_cur;
  tick_cnt_t tick_last_cnt;
  logic      tick_first;
  logic      tick_last;

  assign tick_first    = (tick_cnt_r == '0);
  assign win_cur       = tick_first ? i_cfg.window : win_r;
  assign tick_last_cnt = TICK_W'((1 << win_cur) - 1);
  assign tick_last     = (tick_cnt_r == tick_last_cnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_cnt_r <= '0;
      win_r      <= '0;
    end else if (i_period_tick) begin
      tick_cnt_r <= tick_last ? '0 : tick_cnt_r + 1'b1;
      win_r      <= win_cur;
    end
  end

  // SNAPSHOT AT THE TICK
  logic signed [   VDIFF_W-1:0]            vout_diff;
  vout_t                                   vout_now;
  logic                                    snap_vld_r;
  logic                                    snap_first_r;
  logic                                    snap_last_r;
  win_t                                    snap_win_r;
  logic        [NUM_PHASES-1:0][CUR_W-1:0] snap_ph_r;
  itot_t                                   snap_itot_r;
  vout_t                                   snap_vout_r;
  period_t                                 snap_period_r;

  assign vout_diff = $signed({2'b00, i_ref_code}) - VDIFF_W'($signed({err_r, 1'b0}));
  assign vout_now  = vout_diff[VDIFF_W-1] ? '0 : vout_diff[VOUT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_vld_r    <= 1'b0;
      snap_first_r  <= 1'b0;
      snap_last_r   <= 1'b0;
      snap_win_r    <= '0;
      snap_ph_r     <= '0;
      snap_itot_r   <= '0;
      snap_vout_r   <= '0;
      snap_period_r <= '0;
    end else begin
      snap_vld_r <= i_period_tick;
      if (i_period_tick) begin
        snap_first_r  <= tick_first;
        snap_last_r   <= tick_last;
        snap_win_r    <= win_cur;
        snap_ph_r     <= i_iph_filt;
        snap_itot_r   <= i_itotal;
        snap_vout_r   <= vout_now;
        snap_period_r <= i_period;
      end
    end
  end

  // PHASE STATISTICS, ONE PHASE PER CYCLE
  ph_mask_t                  seq_r;  // phase in the accumulate stage
  ph_sum_t  [NUM_PHASES-1:0] ph_sum_r;
  cur_t     [NUM_PHASES-1:0] ph_min_r;
  cur_t     [NUM_PHASES-1:0] ph_max_r;
  cur_t                      seq_val;
  ph_sum_t                   seq_sum;
  cur_t                      seq_min;
  cur_t                      seq_max;
  ph_sum_t                   sum_nxt;
  cur_t                      min_nxt;
  cur_t                      max_nxt;
  ph_mask_t                  pub_r;  // phase in the publish stage
  ph_sum_t                   pub_sum_r;
  cur_t                      pub_min_r;
  cur_t                      pub_max_r;

  always_comb begin
    seq_val = '0;
    seq_sum = '0;
    seq_min = '0;
    seq_max = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      seq_val |= snap_ph_r[k] & {CUR_W{seq_r[k]}};
      seq_sum |= ph_sum_r[k] & {PH_SUM_W{seq_r[k]}};
      seq_min |= ph_min_r[k] & {CUR_W{seq_r[k]}};
      seq_max |= ph_max_r[k] & {CUR_W{seq_r[k]}};
    end

    sum_nxt = snap_first_r ? PH_SUM_W'(seq_val) : seq_sum + PH_SUM_W'(seq_val);
    min_nxt = (snap_first_r || (seq_val < seq_min)) ? seq_val : seq_min;
    max_nxt = (snap_first_r || (seq_val > seq_max)) ? seq_val : seq_max;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r     <= '0;
      ph_sum_r  <= '0;
      ph_min_r  <= '0;
      ph_max_r  <= '0;
      pub_r     <= '0;
      pub_sum_r <= '0;
      pub_min_r <= '0;
      pub_max_r <= '0;
    end else begin
      seq_r <= snap_vld_r ? NUM_PHASES'(1) : seq_r << 1;
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (seq_r[k]) begin
          ph_sum_r[k] <= sum_nxt;
          ph_min_r[k] <= min_nxt;
          ph_max_r[k] <= max_nxt;
        end
      end
      pub_r     <= snap_last_r ? seq_r : '0;
      pub_sum_r <= sum_nxt;
      pub_min_r <= min_nxt;
      pub_max_r <= max_nxt;
    end
  end

  // TOTAL CURRENT AND VOLTAGE STATISTICS
  // The total-current sum is added in two pieces, the upper one a cycle later.
  logic  [ ITOT_LO_W-1:0] itot_lo_r;
  logic  [ ITOT_HI_W-1:0] itot_hi_r;
  logic                   itot_carry_r;
  itot_t                  itot_min_r;
  itot_t                  itot_max_r;
  logic  [VOUT_SUM_W-1:0] vout_sum_r;
  vout_t                  vout_min_r;
  vout_t                  vout_max_r;
  logic                   hi_vld_r;
  logic                   tot_pub_r;
  logic  [   ITOT_LO_W:0] itot_lo_sum;
  logic  [ ITOT_HI_W-1:0] itot_hi_ext;
  itot_t                  itot_avg;
  vout_t                  vout_avg;

  assign itot_lo_sum = {1'b0, itot_lo_r} + {1'b0, snap_itot_r};
  assign itot_hi_ext = {ITOT_HI_W{snap_itot_r[ITOT_W-1]}};
  assign itot_avg    = ITOT_W'($signed({itot_hi_r, itot_lo_r}) >>> snap_win_r);
  assign vout_avg    = VOUT_W'(vout_sum_r >> snap_win_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      itot_lo_r    <= '0;
      itot_hi_r    <= '0;
      itot_carry_r <= 1'b0;
      itot_min_r   <= '0;
      itot_max_r   <= '0;
      vout_sum_r   <= '0;
      vout_min_r   <= '0;
      vout_max_r   <= '0;
      hi_vld_r     <= 1'b0;
      tot_pub_r    <= 1'b0;
    end else begin
      hi_vld_r  <= snap_vld_r;
      tot_pub_r <= hi_vld_r && snap_last_r;

      if (snap_vld_r) begin
        if (snap_first_r) begin
          itot_lo_r    <= snap_itot_r;
          itot_carry_r <= 1'b0;
          itot_min_r   <= snap_itot_r;
          itot_max_r   <= snap_itot_r;
          vout_sum_r   <= VOUT_SUM_W'(snap_vout_r);
          vout_min_r   <= snap_vout_r;
          vout_max_r   <= snap_vout_r;
        end else begin
          itot_lo_r    <= itot_lo_sum[ITOT_LO_W-1:0];
          itot_carry_r <= itot_lo_sum[ITOT_LO_W];
          if (snap_itot_r < itot_min_r) begin
            itot_min_r <= snap_itot_r;
          end
          if (snap_itot_r > itot_max_r) begin
            itot_max_r <= snap_itot_r;
          end
          vout_sum_r <= vout_sum_r + VOUT_SUM_W'(snap_vout_r);
          if (snap_vout_r < vout_min_r) begin
            vout_min_r <= snap_vout_r;
          end
          if (snap_vout_r > vout_max_r) begin
            vout_max_r <= snap_vout_r;
          end
        end
      end

      if (hi_vld_r) begin
        if (snap_first_r) begin
          itot_hi_r <= itot_hi_ext;
        end else begin
          itot_hi_r <= itot_hi_r + itot_hi_ext + ITOT_HI_W'(itot_carry_r);
        end
      end
    end
  end

  // ENERGY PRODUCT
  // V * max(itotal, 0), then that times the period, on one radix-4 shift-add multiplier. Each
  // product takes a cycle to form three times the multiplicand and eight steps of two bits.
  typedef enum logic [1:0] {
    MUL_IDLE,
    MUL_TRIPLE,
    MUL_STEP
  } mul_state_e;

  logic       [  IPOS_W-1:0] ipos;
  mul_state_e                mul_state_r;
  logic                      mul_second_r;  // forming V * I * P
  logic       [  STEP_W-1:0] mul_step_r;
  logic       [    VI_W-1:0] mcand_r;
  logic       [  PART_W-1:0] triple_r;
  logic       [  PART_W-1:0] prod_hi_r;
  logic       [PERIOD_W-1:0] prod_lo_r;
  logic       [  PART_W-1:0] mul_addend;
  logic       [  PART_W-1:0] mul_base;
  logic       [  PART_W-1:0] mul_sum;
  logic                      prod_vld_r;
  logic       [ EPROD_W-1:0] prod;

  assign ipos = snap_itot_r[ITOT_W-1] ? '0 : snap_itot_r[IPOS_W-1:0];
  assign prod = {prod_hi_r[VI_W-1:0], prod_lo_r};

  always_comb begin
    mul_base = prod_hi_r;
    unique case (prod_lo_r[1:0])
      2'd0: mul_addend = '0;
      2'd1: mul_addend = PART_W'(mcand_r);
      2'd2: mul_addend = PART_W'(mcand_r) << 1;
      default: mul_addend = triple_r;
    endcase
    if (mul_state_r == MUL_TRIPLE) begin
      mul_base   = PART_W'(mcand_r);
      mul_addend = PART_W'(mcand_r) << 1;
    end
  end

  assign mul_sum = mul_base + mul_addend;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_state_r  <= MUL_IDLE;
      mul_second_r <= 1'b0;
      mul_step_r   <= '0;
      mcand_r      <= '0;
      triple_r     <= '0;
      prod_hi_r    <= '0;
      prod_lo_r    <= '0;
      prod_vld_r   <= 1'b0;
    end else begin
      prod_vld_r <= 1'b0;
      unique case (mul_state_r)
        MUL_IDLE: begin
          if (snap_vld_r) begin
            mcand_r      <= VI_W'(ipos);
            prod_hi_r    <= '0;
            prod_lo_r    <= PERIOD_W'(snap_vout_r);
            mul_second_r <= 1'b0;
            mul_state_r  <= MUL_TRIPLE;
          end
        end
        MUL_TRIPLE: begin
          triple_r    <= mul_sum;
          mul_step_r  <= '0;
          mul_state_r <= MUL_STEP;
        end
        MUL_STEP: begin
          {prod_hi_r, prod_lo_r} <= {2'b00, mul_sum, prod_lo_r[PERIOD_W-1:2]};
          mul_step_r <= mul_step_r + 1'b1;
          if (mul_step_r == STEP_W'(MUL_STEPS - 1)) begin
            if (mul_second_r) begin
              prod_vld_r  <= 1'b1;
              mul_state_r <= MUL_IDLE;
            end else begin
              mcand_r      <= {mul_sum[VI_W-PERIOD_W+1:0], prod_lo_r[PERIOD_W-1:2]};
              prod_hi_r    <= '0;
              prod_lo_r    <= snap_period_r;
              mul_second_r <= 1'b1;
              mul_state_r  <= MUL_TRIPLE;
            end
          end
        end
        default: mul_state_r <= MUL_IDLE;
      endcase
    end
  end

  // ENERGY ACCUMULATOR
  // Three 24-bit pieces with registered carries. ENERGY is bits 71:24 and is
  // published with the top piece, so it never shows a partial sum.
  piece_t             acc0_r;
  piece_t             acc1_r;
  piece_t             acc2_r;
  logic               carry0_r;
  logic               carry1_r;
  logic               a1_vld_r;
  logic               a2_vld_r;
  logic   [PIECE_W:0] acc0_sum;
  logic   [PIECE_W:0] acc1_sum;
  piece_t             acc2_nxt;

  assign acc0_sum = {1'b0, acc0_r} + {1'b0, prod[PIECE_W-1:0]};
  assign acc1_sum = {1'b0, acc1_r} + {1'b0, prod[EPROD_W-1:PIECE_W]} + (PIECE_W + 1)'(carry0_r);
  assign acc2_nxt = acc2_r + PIECE_W'(carry1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc0_r   <= '0;
      acc1_r   <= '0;
      acc2_r   <= '0;
      carry0_r <= 1'b0;
      carry1_r <= 1'b0;
      a1_vld_r <= 1'b0;
      a2_vld_r <= 1'b0;
    end else begin
      a1_vld_r <= prod_vld_r;
      a2_vld_r <= a1_vld_r;
      if (prod_vld_r) begin
        {carry0_r, acc0_r} <= acc0_sum;
      end
      if (a1_vld_r) begin
        {carry1_r, acc1_r} <= acc1_sum;
      end
      if (a2_vld_r) begin
        acc2_r <= acc2_nxt;
      end
    end
  end

  // PUBLISHED RESULTS
  logic  [NUM_PHASES-1:0][CUR_W-1:0] res_ph_avg_r;
  logic  [NUM_PHASES-1:0][CUR_W-1:0] res_ph_min_r;
  logic  [NUM_PHASES-1:0][CUR_W-1:0] res_ph_max_r;
  itot_t                             res_itot_avg_r;
  itot_t                             res_itot_min_r;
  itot_t                             res_itot_max_r;
  vid_t                              res_vout_avg_r;
  vid_t                              res_vout_min_r;
  vid_t                              res_vout_max_r;
  logic  [  ENERGY_W-1:0]            res_energy_r;
  logic                              done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_ph_avg_r   <= '0;
      res_ph_min_r   <= '0;
      res_ph_max_r   <= '0;
      res_itot_avg_r <= '0;
      res_itot_min_r <= '0;
      res_itot_max_r <= '0;
      res_vout_avg_r <= '0;
      res_vout_min_r <= '0;
      res_vout_max_r <= '0;
      res_energy_r   <= '0;
      done_r         <= 1'b0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (pub_r[k]) begin
          res_ph_avg_r[k] <= CUR_W'(pub_sum_r >>> snap_win_r);
          res_ph_min_r[k] <= pub_min_r;
          res_ph_max_r[k] <= pub_max_r;
        end
      end
      if (tot_pub_r) begin
        res_itot_avg_r <= itot_avg;
        res_itot_min_r <= itot_min_r;
        res_itot_max_r <= itot_max_r;
        res_vout_avg_r <= vout_sat(vout_avg);
        res_vout_min_r <= vout_sat(vout_min_r);
        res_vout_max_r <= vout_sat(vout_max_r);
      end
      if (a2_vld_r) begin
        res_energy_r <= {acc2_nxt, acc1_r};
      end
      done_r <= pub_r[NUM_PHASES-1];
    end
  end

  always_comb begin
    o_res          = '0;
    o_res.ph_avg   = res_ph_avg_r;
    o_res.ph_min   = res_ph_min_r;
    o_res.ph_max   = res_ph_max_r;
    o_res.itot_avg = res_itot_avg_r;
    o_res.itot_min = res_itot_min_r;
    o_res.itot_max = res_itot_max_r;
    o_res.vout_avg = res_vout_avg_r;
    o_res.vout_min = res_vout_min_r;
    o_res.vout_max = res_vout_max_r;
    o_res.energy   = res_energy_r;
  end

  assign o_done_evt = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic busy;

  assign busy = snap_vld_r || (seq_r != '0) || (pub_r != '0) || hi_vld_r || tot_pub_r ||
      (mul_state_r != MUL_IDLE) || prod_vld_r || a1_vld_r || a2_vld_r;

  a_tick_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_period_tick |-> !busy);

  a_tick_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tick_cnt_r != '0) |-> (tick_cnt_r <= TICK_W'((1 << win_r) - 1)));

  a_seq_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(seq_r) && $onehot0(pub_r));

  a_ph_avg_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pub_r != '0) |-> ((pub_sum_r >>> snap_win_r) >= -(1 <<< (CUR_W - 1))) &&
      ((pub_sum_r >>> snap_win_r) < (1 <<< (CUR_W - 1))));

  a_done_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_evt |=> !o_done_evt);
`endif

endmodule
