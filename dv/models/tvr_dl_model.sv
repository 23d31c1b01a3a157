module tvr_dl_model
  import tvr_pkg::*;
#(
    parameter int PHASE = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hs_en,
    input  logic               ls_en,
    input  tap_t               hs_tap,
    input  tap_t               ls_tap,
    input  logic               meas_req,
    output logic               meas_valid,
    output logic [SCALE_W-1:0] meas_count
);

  logic hs_en_q;
  logic ls_en_q;
  tap_t hs_tap_q;
  tap_t ls_tap_q;
  logic rst_n_q;
  bit primed;
  int unsigned edges;

  longint unsigned answer_tick;
  bit answer_pending;
  int answer_count;

  initial begin
    meas_valid = 0;
    meas_count = '0;
    primed = 0;
    answer_pending = 0;
  end

  function automatic void push(bit hs, bit level, tap_t tap, bit in_reset);
    tvr_tb_pkg::pin_edge_t pin;
    real delay;
    int pos;
    delay = real'(tap) / tvr_tb_pkg::dl_tpc[PHASE];
    pin.phase = PHASE;
    pin.hs = hs;
    pin.level = level;

    // Edge c is the previous rising edge, so one cycle back from this one.
    pin.t_cyc = real'(tvr_tb_pkg::cycle) - 1.0 + delay;
    if (tvr_tb_pkg::started && tvr_tb_pkg::cycle > 0) tvr_tb_pkg::pin_edges.push_back(pin);

    pin.t_cyc = real'(tvr_tb_pkg::tick) - 1.0 + delay;
    pos = tvr_tb_pkg::plant_edges[PHASE].size();
    while (pos > 0 && (tvr_tb_pkg::plant_edges[PHASE][pos-1].t_cyc > pin.t_cyc ||
                       (tvr_tb_pkg::plant_edges[PHASE][pos-1].t_cyc == pin.t_cyc &&
                        tvr_tb_pkg::plant_edges[PHASE][pos-1].level && !level)))
    pos--;
    tvr_tb_pkg::plant_edges[PHASE].insert(pos, pin);
    edges++;
    if (!in_reset && tvr_tb_pkg::dl_tpc[PHASE] < 40.0)
      tvr_tb_pkg::tb_error("DL: line slower than specified");
  endfunction

  // GATE TRANSITIONS
  // Sampled values at edge n are the register outputs after edge n-1.
  always @(posedge clk) begin
    if (primed) begin
      if (hs_en !== hs_en_q) begin
        if (hs_tap !== hs_tap_q && rst_n_q)
          tvr_tb_pkg::tb_error($sformatf(
                               "DL%0d: HS tap changed from %0d to %0d at the edge HS_EN changed (edge %0d)",
                               PHASE,
                               hs_tap_q,
                               hs_tap,
                               tvr_tb_pkg::cycle - 1
                               ));
        push(1, hs_en, hs_tap_q, !rst_n_q);
      end
      if (ls_en !== ls_en_q) begin
        if (ls_tap !== ls_tap_q && rst_n_q)
          tvr_tb_pkg::tb_error($sformatf(
                               "DL%0d: LS tap changed from %0d to %0d at the edge LS_EN changed (edge %0d)",
                               PHASE,
                               ls_tap_q,
                               ls_tap,
                               tvr_tb_pkg::cycle - 1
                               ));
        push(0, ls_en, ls_tap_q, !rst_n_q);
      end
      if ($isunknown({hs_en, ls_en}) && tvr_tb_pkg::started)
        tvr_tb_pkg::tb_error($sformatf("DL%0d: unknown gate enable", PHASE));
    end
    hs_en_q  <= hs_en;
    ls_en_q  <= ls_en;
    hs_tap_q <= hs_tap;
    ls_tap_q <= ls_tap;
    rst_n_q  <= rst_n;
    primed   <= 1;

    // slow drift
    if (tvr_tb_pkg::dl_drift[PHASE] != 0.0)
      tvr_tb_pkg::dl_tpc[PHASE] += tvr_tb_pkg::dl_drift[PHASE] * 1.0e-6;
  end

  // MEASUREMENT
  // The request seen here was raised at the previous edge, and the count is presented so that
  // the design samples it at that edge plus the latency. A request raised at a reset edge is
  // not real, and a reset drops an answer in flight.
  always @(posedge clk) begin
    meas_valid <= 0;
    if (answer_pending && tvr_tb_pkg::tick == answer_tick) begin
      answer_pending = 0;
      meas_valid <= 1;
      meas_count <= SCALE_W'(answer_count);
    end
    if (!rst_n_q) answer_pending = 0;
    if (meas_req === 1'b1 && rst_n_q) begin
      int latency;
      if (answer_pending)
        tvr_tb_pkg::tb_error($sformatf("DL%0d: second measurement request", PHASE));
      latency = tvr_tb_pkg::dl_meas_latency[PHASE];
      if (latency == 0) latency = 64 + int'($urandom_range(64));
      answer_count = int'($floor(64.0 * tvr_tb_pkg::dl_tpc[PHASE]));
      if (tvr_tb_pkg::dl_meas_override[PHASE] >= 0)
        answer_count = tvr_tb_pkg::dl_meas_override[PHASE];
      if (tvr_tb_pkg::dl_meas_override[PHASE] != -2) begin
        answer_pending = 1;
        answer_tick = tvr_tb_pkg::tick + longint'(latency) - 2;
      end
    end
  end

endmodule
