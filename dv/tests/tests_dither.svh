// DUAL-EDGE DITHER ACROSS SKIPPED PULSES
// Long pulses fill the turn-on sum, a short duty then skips a pulse or a few in diode
// emulation, and a long duty follows at a different point of the period each round. The
// reference model checks every edge, and the phase assertions check the turn-on step.
task automatic dither_test_skip();
  localparam int PERIOD = 54325;
  localparam int ROUNDS = 24;
  int period_cycles;
  int skipped;
  for (int k = 0; k < NUM_PHASES; k++) tvr_tb_pkg::dl_tpc[k] = (k % 2 == 0) ? 47.37 : 58.61;
  void'($urandom(32'h5EED_0D17));
  period_cycles = ref_period_cycles(PERIOD);
  ref_wr(ADDR_PWM_MODE, (1 << MODE_DUAL_EDGE) | (1 << MODE_DITHER) | (1 << MODE_DIODE_EMU));
  ref_wr(ADDR_DT_RISE, 352);
  ref_wr(ADDR_DT_FALL, 127);
  ref_wr(ADDR_TON_MIN, 714);
  ref_wr(ADDR_TOFF_MIN, 662);
  ref_start_open_loop(PERIOD, 4, 'hFA9A);
  ref_after_commit();
  ref_after_commit();
  tvr_ref_pkg::model.decisions.delete();
  tvr_ref_pkg::model.log_decisions = 1;
  ref_arm();
  for (int i = 0; i < ROUNDS; i++) begin
    ref_cycles(2 * period_cycles + int'($urandom_range(0, period_cycles)));
    ref_wr(ADDR_DUTY_OL, 'h00BE);
    skipped = 1 + i % 3;
    ref_cycles((skipped - 1) * period_cycles + int'($urandom_range(0, period_cycles)));
    ref_wr(ADDR_DUTY_OL, 'hFA9A);
  end
  ref_cycles(2 * period_cycles);
  ref_disarm(longint'(ROUNDS * 4 * 4));
  tvr_ref_pkg::model.log_decisions = 0;

  // the rounds must have skipped pulses in diode emulation
  skipped = 0;
  foreach (tvr_ref_pkg::model.decisions[i])
    if (tvr_ref_pkg::model.decisions[i].skipped && tvr_ref_pkg::model.decisions[i].diode_emu)
      skipped++;
  $display("dither: %0d pulses skipped in %0d decisions", skipped,
           tvr_ref_pkg::model.decisions.size());
  if (skipped < ROUNDS) ref_fail($sformatf("only %0d pulses skipped", skipped));
endtask

// DISPATCH
task automatic run_dither_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "sys_dither_skip": dither_test_skip();
    default: found = 0;
  endcase
endtask
