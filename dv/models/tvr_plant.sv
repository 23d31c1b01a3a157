module tvr_plant
  import tvr_pkg::*;
(
    input logic clk
);

  bit hs_pin[NUM_PHASES];
  bit ls_pin[NUM_PHASES];
  real last_hs_off[NUM_PHASES];
  real last_ls_off[NUM_PHASES];
  real charge[NUM_PHASES];  // A * s over the present cycle
  real vsw_sum[NUM_PHASES];  // V * cycles over the present cycle

  initial begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      last_hs_off[k] = -1.0e9;
      last_ls_off[k] = -1.0e9;
    end
    tvr_tb_pkg::stats_clear();
  end

  // POWER STAGE
  // Integrates one phase over a segment with constant switch states. With both switches off
  // the body diode of the low side carries positive current and that of the high side
  // negative current, until the current reaches zero.
  function automatic void segment(int k, real span);
    real dt;
    real vsw;
    real slope;
    real current;
    real to_zero;
    if (span <= 0.0) return;
    dt = span * tvr_tb_pkg::TCLK;
    current = tvr_tb_pkg::il[k];
    if (hs_pin[k]) vsw = tvr_tb_pkg::vin;
    else if (ls_pin[k]) vsw = 0.0;
    else if (current > 0.0) vsw = -tvr_tb_pkg::v_diode;
    else if (current < 0.0) vsw = tvr_tb_pkg::vin + tvr_tb_pkg::v_diode;
    else vsw = tvr_tb_pkg::vout;
    slope = (vsw - tvr_tb_pkg::vout - current * tvr_tb_pkg::dcr_phase[k]) / tvr_tb_pkg::l_phase[k];

    if (!hs_pin[k] && !ls_pin[k] && current != 0.0 && (current > 0.0) != (current + slope * dt > 0.0)) begin
      to_zero = -current / slope;
      charge[k] += 0.5 * current * to_zero;
      vsw_sum[k] += vsw * to_zero / tvr_tb_pkg::TCLK + tvr_tb_pkg::vout * (dt - to_zero) / tvr_tb_pkg::TCLK;
      tvr_tb_pkg::il[k] = 0.0;
    end else begin
      charge[k] += (current + 0.5 * slope * dt) * dt;
      vsw_sum[k] += vsw * span;
      tvr_tb_pkg::il[k] = current + slope * dt;
    end
  endfunction

  function automatic void apply_edge(tvr_tb_pkg::pin_edge_t pin);
    int k;
    k = pin.phase;
    if (pin.hs) begin
      if (pin.level && !hs_pin[k]) begin
        if (last_ls_off[k] > last_hs_off[k] && pin.t_cyc - last_ls_off[k] < tvr_tb_pkg::dead_rise_min[k])
          tvr_tb_pkg::dead_rise_min[k] = pin.t_cyc - last_ls_off[k];
        tvr_tb_pkg::hs_pulses[k]++;
      end
      if (!pin.level && hs_pin[k]) last_hs_off[k] = pin.t_cyc;
      hs_pin[k] = pin.level;
    end else begin
      if (pin.level && !ls_pin[k]) begin
        if (last_hs_off[k] > last_ls_off[k] && pin.t_cyc - last_hs_off[k] < tvr_tb_pkg::dead_fall_min[k])
          tvr_tb_pkg::dead_fall_min[k] = pin.t_cyc - last_hs_off[k];
      end
      if (!pin.level && ls_pin[k]) last_ls_off[k] = pin.t_cyc;
      ls_pin[k] = pin.level;
    end
    if (hs_pin[k] && ls_pin[k]) begin
      tvr_tb_pkg::shoot_through++;
      tvr_tb_pkg::tb_error($sformatf(
                           "PLANT: shoot-through on phase %0d at plant time %.3f", k, pin.t_cyc));
    end
  endfunction

  // CYCLE STEP
  // Runs on the falling edge and integrates the cycle that ended at the last rising edge. Every
  // pin transition inside that cycle comes from an edge at or before its start, so the delay
  // line models have already posted it.
  always @(negedge clk) begin
    real t_end;
    real t_start;
    real now;
    real sink;
    real current_sum;
    t_end   = real'(tvr_tb_pkg::tick);
    t_start = t_end - 1.0;

    for (int k = 0; k < NUM_PHASES; k++) begin
      charge[k] = 0.0;
      vsw_sum[k] = 0.0;
      now = t_start;
      while (tvr_tb_pkg::plant_edges[k].size() > 0 && tvr_tb_pkg::plant_edges[k][0].t_cyc < t_end) begin
        tvr_tb_pkg::pin_edge_t pin;
        pin = tvr_tb_pkg::plant_edges[k].pop_front();
        if (pin.t_cyc > now) begin
          segment(k, pin.t_cyc - now);
          now = pin.t_cyc;
        end
        apply_edge(pin);
      end
      segment(k, t_end - now);
      tvr_tb_pkg::vsw_avg[k] = vsw_sum[k];
    end

    // load profile
    if (tvr_tb_pkg::load_step != 0.0) begin
      tvr_tb_pkg::load_now += tvr_tb_pkg::load_step;
      if ((tvr_tb_pkg::load_step > 0.0) == (tvr_tb_pkg::load_now >= tvr_tb_pkg::load_target)) begin
        tvr_tb_pkg::load_now  = tvr_tb_pkg::load_target;
        tvr_tb_pkg::load_step = 0.0;
      end
    end
    // The sink folds back below the knee, as a real load does, so an idle rail never goes negative.
    sink = tvr_tb_pkg::load_now;
    if (tvr_tb_pkg::vout < tvr_tb_pkg::load_knee)
      sink *= (tvr_tb_pkg::vout > 0.0) ? tvr_tb_pkg::vout / tvr_tb_pkg::load_knee : 0.0;
    sink += tvr_tb_pkg::vout * tvr_tb_pkg::g_load;

    // output capacitor
    current_sum = 0.0;
    for (int k = 0; k < NUM_PHASES; k++) current_sum += charge[k];
    tvr_tb_pkg::vc += (current_sum - sink * tvr_tb_pkg::TCLK) / tvr_tb_pkg::c_out;
    tvr_tb_pkg::itot = 0.0;
    for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::itot += tvr_tb_pkg::il[k];
    tvr_tb_pkg::vout = tvr_tb_pkg::vc + tvr_tb_pkg::esr_out * (tvr_tb_pkg::itot - sink);

    // statistics
    if (tvr_tb_pkg::vout < tvr_tb_pkg::vout_min) tvr_tb_pkg::vout_min = tvr_tb_pkg::vout;
    if (tvr_tb_pkg::vout > tvr_tb_pkg::vout_max) tvr_tb_pkg::vout_max = tvr_tb_pkg::vout;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (tvr_tb_pkg::il[k] < tvr_tb_pkg::il_min[k]) tvr_tb_pkg::il_min[k] = tvr_tb_pkg::il[k];
      if (tvr_tb_pkg::il[k] > tvr_tb_pkg::il_max[k]) tvr_tb_pkg::il_max[k] = tvr_tb_pkg::il[k];
    end
  end

endmodule
