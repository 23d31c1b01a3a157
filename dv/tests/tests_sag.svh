// OUTPUT AFTER SOFT START
// The output is compared with the reference code on every cycle from the RAMP_DONE interrupt
// on. The specification states no regulation band, so the +/-10 mV of main_bringup applies.
// Full load is 30 A per phase, as in prot_tr_chatter and sys_share.
localparam real SAG_BAND_MV = 10.0;
localparam real SAG_FULL_LOAD = 30.0;  // A per phase
localparam real SAG_OBSERVE_US = 100.0;

task automatic sag_run(input real per_phase, input int ss_slew);
  string what;
  bit ok;
  real deviation;
  real low;
  real high;
  int low_edge;
  int high_edge;
  int cycles;
  real at_done;
  real after_low;
  int after_edge;
  bit arrived;
  what = $sformatf("%.1f A per phase, SS_SLEW %0d", per_phase, ss_slew);
  uvp_start(PERIOD_RESET, NUM_PHASES, per_phase, 0.0, ss_slew, ok);
  if (!ok) return;

  low = 1.0e9;
  high = -1.0e9;
  low_edge = -1;
  high_edge = -1;
  after_low = 1.0e9;
  after_edge = -1;
  arrived = 0;
  at_done = vout * 1000.0 - real'(ref_code) * 0.5;
  cycles = int'(SAG_OBSERVE_US * 425.0);
  for (int i = 0; i < cycles; i++) begin
    deviation = vout * 1000.0 - real'(ref_code) * 0.5;
    if (deviation >= 0.0) arrived = 1;
    if (arrived && deviation < after_low) begin
      after_low  = deviation;
      after_edge = int'(cycle);
    end
    if (deviation < low) begin
      low = deviation;
      low_edge = int'(cycle);
    end
    if (deviation > high) begin
      high = deviation;
      high_edge = int'(cycle);
    end
    @(posedge clk);
  end
  tb_info($sformatf(
          "sag: %s, %0d phases: worst %.2f mV below the reference at %.2f us and %.2f mV above it at %.2f us after RAMP_DONE",
          what,
          NUM_PHASES,
          -low,
          real'(low_edge - uvp_run_edge) / 425.0,
          high,
          real'(high_edge - uvp_run_edge) / 425.0
          ));
  tb_info($sformatf(
          "sag: %s: %.2f mV from the reference at RAMP_DONE, worst %.2f mV below it at %.2f us once the output has reached it",
          what,
          at_done,
          arrived ? -after_low : 0.0,
          real'(after_edge - uvp_run_edge) / 425.0
          ));
  if (low < -SAG_BAND_MV || high > SAG_BAND_MV)
    tb_error($sformatf(
             "sag: %s: output %.2f to %.2f mV from the reference within %.0f us of RAMP_DONE, band +/-%.0f mV",
             what,
             low,
             high,
             SAG_OBSERVE_US,
             SAG_BAND_MV
             ));
  uvp_expect_no_fault($sformatf("sag: %s", what));
endtask

task automatic test_sag_softstart();
  sag_run(3.0, 100);
  sag_run(SAG_FULL_LOAD / 2.0, 100);
endtask

// DISPATCH
task automatic run_sag_test(input string name, output bit found);
  found = 1;
  case (name)
    "sag_softstart": test_sag_softstart();
    default: found = 0;
  endcase
endtask
