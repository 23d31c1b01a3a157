// Error and current ADC front end with current correction, filtering and total.
module tvr_adc_fe
  import tvr_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  fe_cfg_t                                i_cfg,
    input  logic     [NUM_PHASES-1:0][ IADC_W-1:0] i_ioffset,
    input  logic     [NUM_PHASES-1:0][IGAIN_W-1:0] i_igain,
    input  ph_mask_t                               i_phase_start,
    input  ph_mask_t                               i_isample_req,
    input  ph_mask_t                               i_edge_evt,
    output logic                                   o_eadc_strobe,
    input  logic                                   i_eadc_valid,
    input  err_t                                   i_eadc_data,
    output ph_mask_t                               o_iadc_strobe,
    input  ph_mask_t                               i_iadc_valid,
    input  logic     [NUM_PHASES-1:0][ IADC_W-1:0] i_iadc_data,
    output logic                                   o_err_valid,
    output err_t                                   o_err,
    output ph_mask_t                               o_iph_valid,
    output logic     [NUM_PHASES-1:0][  CUR_W-1:0] o_iph,
    output logic     [NUM_PHASES-1:0][  CUR_W-1:0] o_iph_filt,
    output itot_t                                  o_itotal,
    output ph_mask_t                               o_isat_evt
);

  localparam int unsigned BLANK_W = $bits(i_cfg.iadc_blank);
  localparam int unsigned DIFF_W = IADC_W + 2;  // raw minus signed offset
  localparam int unsigned PROD_W = DIFF_W + IGAIN_W + 1;
  localparam int unsigned SHIFTED_W = PROD_W - IGAIN_FRAC;
  localparam int unsigned FILT_W = CUR_W + IFILT_FRAC;  // F(k), stays within the range of I << 8
  localparam int unsigned FDIFF_W = FILT_W + 1;
  localparam int unsigned TREE_LVL = $clog2(NUM_PHASES);
  localparam int unsigned TREE_LEAVES = 1 << TREE_LVL;

  localparam logic signed [SHIFTED_W-1:0] CUR_MAX = SHIFTED_W'((1 << (CUR_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] CUR_MIN = -SHIFTED_W'(1 << (CUR_W - 1));

  typedef logic [BLANK_W-1:0] blank_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [FILT_W-1:0] filt_t;
  typedef logic signed [FDIFF_W-1:0] fdiff_t;

  // ERROR ADC
  // A period start within COMP_INTERVAL cycles of the last strobe gets no strobe, so
  // the compensator never receives a sample while the previous one is in progress.
  localparam int unsigned STROBE_GAP_W = $clog2(COMP_INTERVAL);
  localparam logic [STROBE_GAP_W-1:0] STROBE_GAP_MIN = STROBE_GAP_W'(COMP_INTERVAL - 1);

  logic                    eadc_strobe_r;
  logic                    eadc_strobe_nxt;
  logic [STROBE_GAP_W-1:0] strobe_gap_r;  // cycles since the last strobe, saturating
  logic                    err_valid_r;
  err_t                    err_r;

  assign eadc_strobe_nxt = i_en && (|i_phase_start) && (strobe_gap_r == STROBE_GAP_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eadc_strobe_r <= 1'b0;
      strobe_gap_r  <= STROBE_GAP_MIN;
      err_valid_r   <= 1'b0;
      err_r         <= '0;
    end else begin
      eadc_strobe_r <= eadc_strobe_nxt;
      if (eadc_strobe_nxt) begin
        strobe_gap_r <= '0;
      end else if (strobe_gap_r != STROBE_GAP_MIN) begin
        strobe_gap_r <= strobe_gap_r + 1'b1;
      end
      err_valid_r <= i_eadc_valid;
      if (i_eadc_valid) begin
        err_r <= i_eadc_data;
      end
    end
  end

  assign o_eadc_strobe = eadc_strobe_r;
  assign o_err_valid   = err_valid_r;
  assign o_err         = err_r;

  // CURRENT ADC STROBES
  // The strobe register rises only where the blanking count after this edge is
  // zero, and never in two consecutive cycles, so a request right after a
  // strobe is held for one cycle.
  blank_t   [NUM_PHASES-1:0] blank_cnt_r;
  blank_t   [NUM_PHASES-1:0] blank_cnt_nxt;
  ph_mask_t                  req_pend_r;
  ph_mask_t                  req_pend_nxt;
  ph_mask_t                  iadc_strobe_r;
  ph_mask_t                  iadc_strobe_nxt;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (i_edge_evt[k]) begin
        blank_cnt_nxt[k] = i_cfg.iadc_blank;
      end else if (blank_cnt_r[k] != '0) begin
        blank_cnt_nxt[k] = blank_cnt_r[k] - 1'b1;
      end else begin
        blank_cnt_nxt[k] = '0;
      end
      iadc_strobe_nxt[k] = (req_pend_r[k] || i_isample_req[k]) && (blank_cnt_nxt[k] == '0) &&
          !iadc_strobe_r[k];
      req_pend_nxt[k] = (req_pend_r[k] || i_isample_req[k]) && !iadc_strobe_nxt[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_cnt_r   <= '0;
      req_pend_r    <= '0;
      iadc_strobe_r <= '0;
    end else begin
      blank_cnt_r   <= blank_cnt_nxt;
      req_pend_r    <= req_pend_nxt;
      iadc_strobe_r <= iadc_strobe_nxt;
    end
  end

  assign o_iadc_strobe = iadc_strobe_r;

  // HOLDING REGISTERS
  logic     [NUM_PHASES-1:0][IADC_W-1:0] raw_r;
  ph_mask_t                              hold_r;
  ph_mask_t                              hold_nxt;
  ph_mask_t                              isat_r;
  ph_mask_t                              grant;

  assign hold_nxt = i_iadc_valid | (hold_r & ~grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r  <= '0;
      hold_r <= '0;
      isat_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (i_iadc_valid[k]) begin
          raw_r[k] <= i_iadc_data[k];
        end
        isat_r[k] <= i_iadc_valid[k] && ((i_iadc_data[k] == '0) || (i_iadc_data[k] == '1));
      end
      hold_r <= hold_nxt;
    end
  end

  assign o_isat_evt = isat_r;

  // SAMPLES DUE
  // Two strobes of a phase can be two cycles apart, and round robin over
  // every phase can take longer than that. A phase with a held sample and a
  // strobe still out is therefore granted first, so its next sample never
  // overwrites the held one.
  localparam int unsigned DUE_W = 3;  // strobes two cycles apart, 12 cycles of latency
  localparam logic [DUE_W-1:0] DUE_MAX = '1;

  logic     [NUM_PHASES-1:0][DUE_W-1:0] due_r;  // strobes whose sample has not arrived
  logic     [NUM_PHASES-1:0][DUE_W-1:0] due_nxt;
  ph_mask_t                             urgent_r;

  always_comb begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      due_nxt[k] = due_r[k];
      if (iadc_strobe_r[k] && !i_iadc_valid[k] && (due_r[k] != DUE_MAX)) begin
        due_nxt[k] = due_r[k] + 1'b1;
      end else if (!iadc_strobe_r[k] && i_iadc_valid[k] && (due_r[k] != '0)) begin
        due_nxt[k] = due_r[k] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r    <= '0;
      urgent_r <= '0;
    end else begin
      due_r <= due_nxt;
      for (int k = 0; k < NUM_PHASES; k++) begin
        urgent_r[k] <= hold_nxt[k] && (due_nxt[k] != '0);
      end
    end
  end

  // ROUND-ROBIN ARBITER
  // A phase is not granted again while its previous sample is still ahead of
  // the filter write, so the filter never reads a stale F(k).
  ph_mask_t prio_r;  // phases after the last grant
  ph_mask_t inflight;
  ph_mask_t eligible;
  ph_mask_t eligible_urgent;
  ph_mask_t eligible_hi;
  ph_mask_t candidates;

  assign eligible        = hold_r & ~inflight;
  assign eligible_urgent = eligible & urgent_r;
  assign eligible_hi     = eligible & prio_r;

  always_comb begin
    if (eligible_urgent != '0) begin
      candidates = eligible_urgent;
    end else if (eligible_hi != '0) begin
      candidates = eligible_hi;
    end else begin
      candidates = eligible;
    end
  end

  assign grant = candidates & (~candidates + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '1;
    end else if (grant != '0) begin
      prio_r <= ~(grant | (grant - 1'b1));
    end
  end

  // STAGE 1: SELECT AND SUBTRACT OFFSET
  logic     [ IADC_W-1:0] sel_raw;
  logic     [ IADC_W-1:0] sel_offset;
  logic     [IGAIN_W-1:0] sel_gain;
  ph_mask_t               s1_oh_r;
  diff_t                  s1_diff_r;
  logic     [IGAIN_W-1:0] s1_gain_r;

  always_comb begin
    sel_raw    = '0;
    sel_offset = '0;
    sel_gain   = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      sel_raw |= raw_r[k] & {IADC_W{grant[k]}};
      sel_offset |= i_ioffset[k] & {IADC_W{grant[k]}};
      sel_gain |= i_igain[k] & {IGAIN_W{grant[k]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_oh_r   <= '0;
      s1_diff_r <= '0;
      s1_gain_r <= '0;
    end else begin
      s1_oh_r   <= grant;
      s1_diff_r <= $signed({2'b00, sel_raw}) - DIFF_W'($signed(sel_offset));
      s1_gain_r <= sel_gain;
    end
  end

  // STAGE 2: GAIN PRODUCT
  ph_mask_t s2_oh_r;
  prod_t    s2_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_oh_r   <= '0;
      s2_prod_r <= '0;
    end else begin
      s2_oh_r   <= s1_oh_r;
      s2_prod_r <= PROD_W'(s1_diff_r) * $signed({1'b0, s1_gain_r});
    end
  end

  // STAGE 3: SCALE AND SATURATE
  logic signed [ SHIFTED_W-1:0]            shifted;
  cur_t                                    cur_sat;
  logic        [NUM_PHASES-1:0][CUR_W-1:0] iph_r;
  ph_mask_t                                iph_valid_r;
  ph_mask_t                                s3_oh_r;
  cur_t                                    s3_cur_r;

  assign shifted = SHIFTED_W'(s2_prod_r >>> IGAIN_FRAC);

  always_comb begin
    if (shifted > CUR_MAX) begin
      cur_sat = CUR_MAX[CUR_W-1:0];
    end else if (shifted < CUR_MIN) begin
      cur_sat = CUR_MIN[CUR_W-1:0];
    end else begin
      cur_sat = shifted[CUR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iph_r       <= '0;
      iph_valid_r <= '0;
      s3_oh_r     <= '0;
      s3_cur_r    <= '0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (s2_oh_r[k]) begin
          iph_r[k] <= cur_sat;
        end
      end
      iph_valid_r <= s2_oh_r;
      s3_oh_r     <= s2_oh_r;
      s3_cur_r    <= cur_sat;
    end
  end

  assign o_iph       = iph_r;
  assign o_iph_valid = iph_valid_r;

  // STAGE 4: FILTER DIFFERENCE
  filt_t    [NUM_PHASES-1:0] filt_r;
  filt_t                     sel_filt;
  ph_mask_t                  s4_oh_r;
  filt_t                     s4_filt_r;
  fdiff_t                    s4_delta_r;

  always_comb begin
    sel_filt = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      sel_filt |= filt_r[k] & {FILT_W{s3_oh_r[k]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_oh_r    <= '0;
      s4_filt_r  <= '0;
      s4_delta_r <= '0;
    end else begin
      s4_oh_r    <= s3_oh_r;
      s4_filt_r  <= sel_filt;
      s4_delta_r <= FDIFF_W'($signed({s3_cur_r, {IFILT_FRAC{1'b0}}})) - FDIFF_W'(sel_filt);
    end
  end

  // STAGE 5: FILTER UPDATE
  fdiff_t filt_step;
  fdiff_t filt_sum;

  assign filt_step = s4_delta_r >>> i_cfg.ifilt_shift;
  assign filt_sum  = FDIFF_W'(s4_filt_r) + filt_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_r <= '0;
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (s4_oh_r[k]) begin
          filt_r[k] <= filt_sum[FILT_W-1:0];
        end
      end
    end
  end

  assign inflight = s1_oh_r | s2_oh_r | s3_oh_r | s4_oh_r;

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_filt_out
    assign o_iph_filt[k] = filt_r[k][FILT_W-1-:CUR_W];
  end

  // TOTAL CURRENT TREE
  // Leaves are padded with zeros to a power of two. Internal node n has
  // children 2n and 2n+1, and a child index at or past TREE_LEAVES is a leaf.
  itot_t leaf  [    TREE_LEAVES];
  itot_t node_r[1:TREE_LEAVES-1];

  for (genvar k = 0; k < TREE_LEAVES; k++) begin : g_leaf
    if (k < NUM_PHASES) begin : g_used
      assign leaf[k] = ITOT_W'($signed(o_iph_filt[k]));
    end else begin : g_pad
      assign leaf[k] = '0;
    end
  end

  for (genvar n = 1; n < TREE_LEAVES; n++) begin : g_node
    itot_t left;
    itot_t right;

    if (2 * n >= TREE_LEAVES) begin : g_from_leaf
      assign left  = leaf[2*n-TREE_LEAVES];
      assign right = leaf[2*n+1-TREE_LEAVES];
    end else begin : g_from_node
      assign left  = node_r[2*n];
      assign right = node_r[2*n+1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        node_r[n] <= '0;
      end else begin
        node_r[n] <= left + right;
      end
    end
  end

  assign o_itotal = node_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic itot_t filt_total(input logic [NUM_PHASES-1:0][CUR_W-1:0] filt);
    filt_total = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      filt_total += ITOT_W'($signed(filt[k]));
    end
  endfunction

  logic [TREE_LVL:0] since_reset_r;  // saturating, for the tree delay
  blank_t [NUM_PHASES-1:0] blank_seen_r;  // blanking loaded at the last edge
  logic [NUM_PHASES-1:0][BLANK_W:0] since_edge_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
      blank_seen_r  <= '0;
      since_edge_r  <= '1;
    end else begin
      if (since_reset_r != '1) begin
        since_reset_r <= since_reset_r + 1'b1;
      end
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (i_edge_evt[k]) begin
          blank_seen_r[k] <= i_cfg.iadc_blank;
          since_edge_r[k] <= '0;
        end else if (since_edge_r[k] != '1) begin
          since_edge_r[k] <= since_edge_r[k] + 1'b1;
        end
      end
    end
  end

  logic [7:0] since_strobe_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_strobe_r <= '1;
    end else if (o_eadc_strobe) begin
      since_strobe_r <= 8'd1;
    end else if (since_strobe_r != '1) begin
      since_strobe_r <= since_strobe_r + 1'b1;
    end
  end

  a_eadc_strobe_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eadc_strobe |-> (since_strobe_r >= 8'(COMP_INTERVAL)));

  a_filt_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_oh_r != '0) |-> (filt_sum[FDIFF_W-1] == filt_sum[FILT_W-1]));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  itot_t filt_total_now;

  assign filt_total_now = filt_total(o_iph_filt);

  a_itotal_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r > (TREE_LVL + 1)'(TREE_LVL)) |-> (o_itotal == $past(
      filt_total_now, TREE_LVL
  )));

  // request model
  ph_mask_t unserved_r;  // a request up to the last cycle that no strobe has served
  ph_mask_t strobe_prev_r;
  ph_mask_t blank_over;
  logic [NUM_PHASES-1:0][DUE_W-1:0] taken_r;  // samples received and not yet corrected

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unserved_r    <= '0;
      strobe_prev_r <= '0;
      taken_r       <= '0;
    end else begin
      unserved_r    <= (unserved_r & ~o_iadc_strobe) | i_isample_req;
      strobe_prev_r <= o_iadc_strobe;
      for (int k = 0; k < NUM_PHASES; k++) begin
        taken_r[k] <= taken_r[k] + DUE_W'(i_iadc_valid[k]) - DUE_W'(o_iph_valid[k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_blank_over
    assign blank_over[k] = since_edge_r[k] >= (BLANK_W + 1)'(blank_seen_r[k]);
  end

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_assert
    a_iadc_strobe_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iadc_strobe[k] |=> !o_iadc_strobe[k]);

    a_iadc_strobe_blank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iadc_strobe[k] |-> blank_over[k]);

    // one strobe serves every request before it
    a_iadc_strobe_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iadc_strobe[k] |-> unserved_r[k]);

    a_iadc_strobe_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (unserved_r[k] && blank_over[k] && !strobe_prev_r[k]) |-> o_iadc_strobe[k]);

    a_iadc_sample_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (hold_r[k] && !grant[k]) |-> !i_iadc_valid[k]);

    // held values
    a_iph_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r != '0) && !o_iph_valid[k] |-> $stable(
        o_iph[k]
    ));

    a_iph_from_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iph_valid[k] |-> (taken_r[k] != '0));

    a_iph_filt_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r > (TREE_LVL + 1)'(1)) && !$past(
        o_iph_valid[k], 2
    ) |-> $stable(
        o_iph_filt[k]
    ));

    a_isat_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (since_reset_r != '0) |-> (o_isat_evt[k] == $past(
        i_iadc_valid[k] && ((i_iadc_data[k] == IADC_W'(0)) || (i_iadc_data[k] == IADC_W'(1023)))
    )));
  end
`endif

endmodule
