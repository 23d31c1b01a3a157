// TUNING CONTROL TEST STATE
// The injection runs near the design crossover, so a run with TUNE_GTOL 0 converges in its
// first window and one with TUNE_GTOL 15 never does.
localparam int CTL_FREQ = (NUM_PHASES == 4) ? 1475 : 459;
localparam int CTL_SETTLE = 0;
localparam int CTL_AVG = 0;
localparam logic [31:0] CTL_IRQS = (32'h1 << IRQ_TUNE_DONE) | (32'h1 << IRQ_TUNE_ABORT);
localparam int CTL_RUN_WAIT = 400_000;  // cycles for one run to end by itself

logic [31:0] ctl_bank[2][NUM_COEF];  // register values of both banks, as written
logic ctl_coef_sel;

// TUNING MONITOR
// Port checks of the compensator against the tuning unit while a test of this family runs.
// A value seen at an edge was set at the edge before.
localparam int CTL_SAMPLE_AGE = 40;  // cycles after which a sample with no output is let go

bit ctl_mon_on;
logic [1:0] ctl_set_q;
logic ctl_accept_q;
logic ctl_new_q;
logic ctl_sel_q;
logic ctl_taken_q;
coef_bank_t ctl_tuned_q;
int ctl_sample_age;  // 0 while no tracked sample is in progress
int ctl_take_edge[$];
coef_bank_t ctl_take_copy[$];
int ctl_set_edge[$];
int ctl_set_value[$];
int ctl_new_edge[$];  // i_tuned_new rises
int ctl_out_edge[$];  // outputs from the first take of the run
int ctl_boundary_edge[$];  // outputs followed by a period boundary
bit ctl_numbering;
int ctl_phi;
int ctl_freq = CTL_FREQ;
int ctl_irq_edge;  // first edge with o_irq high since the run began, -1 before
int ctl_monitor_errors;
int ctl_followed;  // samples followed by the monitor
int ctl_changes;  // changes of o_set_active
int ctl_takes;
int ctl_strobe_edge[$];  // accepted error samples

always @(posedge clk) begin
  logic [1:0] set_now;
  logic accept_now;
  logic new_now;
  logic taken_now;
  logic out_now;
  coef_bank_t tuned_now;
  if (rst_n !== 1'b1 || !ctl_mon_on) begin
    ctl_sample_age = 0;
    ctl_accept_q = 0;
    ctl_new_q = 0;
    ctl_sel_q = 0;
    ctl_taken_q = 0;
    ctl_set_q = dut.u_comp.o_set_active;
    ctl_tuned_q = dut.u_comp.i_tuned;
  end else begin
    set_now = dut.u_comp.o_set_active;
    accept_now = dut.u_comp.i_err_valid && !dut.u_comp.i_hold && !dut.u_comp.i_clear;
    new_now = dut.u_comp.i_tuned_new;
    taken_now = dut.u_comp.o_tuned_taken;
    out_now = dut.u_comp.o_duty_valid;
    tuned_now = dut.u_comp.i_tuned;

    // set in use changes only with no sample in progress
    if (set_now != ctl_set_q) begin
      if (ctl_sample_age > 0 && out_now !== 1'b1) begin
        tb_error($sformatf(
                 "o_set_active changed from %0d to %0d at edge %0d inside a sample",
                 ctl_set_q,
                 set_now,
                 cycle - 1
                 ));
        ctl_monitor_errors++;
      end
      ctl_set_edge.push_back(int'(cycle) - 1);
      ctl_set_value.push_back(int'(set_now));
      ctl_changes++;
    end
    if (out_now === 1'b1 || dut.u_comp.i_clear === 1'b1) ctl_sample_age = 0;
    else if (ctl_sample_age > 0) ctl_sample_age++;
    if (ctl_sample_age > CTL_SAMPLE_AGE) ctl_sample_age = 0;
    if (ctl_accept_q && ctl_sample_age == 0 && out_now !== 1'b1) begin
      ctl_sample_age = 1;
      ctl_followed++;
    end

    // pending copy stays put while it is offered
    if (ctl_new_q && new_now && !taken_now && !ctl_taken_q && tuned_now != ctl_tuned_q) begin
      tb_error($sformatf("i_tuned changed at edge %0d while i_tuned_new was high", cycle - 1));
      ctl_monitor_errors++;
    end
    if (new_now && !ctl_new_q) ctl_new_edge.push_back(int'(cycle) - 1);
    if (accept_now) ctl_strobe_edge.push_back(int'(cycle) - 1);

    // takes
    if (taken_now === 1'b1) begin
      if (!ctl_new_q || !ctl_sel_q) begin
        tb_error($sformatf(
                 "take at edge %0d with i_tuned_new %0d and i_tuned_sel %0d",
                 cycle - 1,
                 ctl_new_q,
                 ctl_sel_q
                 ));
        ctl_monitor_errors++;
      end
      if (set_now != SET_TUNED) begin
        tb_error($sformatf("take at edge %0d left o_set_active at %0d", cycle - 1, set_now));
        ctl_monitor_errors++;
      end
      ctl_take_edge.push_back(int'(cycle) - 1);
      ctl_take_copy.push_back(ctl_tuned_q);
      ctl_takes++;
      if (!ctl_numbering) begin
        ctl_numbering = 1;
        ctl_phi = 0;
      end
    end

    // outputs and period boundaries from the first take
    if (out_now === 1'b1 && ctl_numbering && taken_now !== 1'b1) begin
      ctl_out_edge.push_back(int'(cycle) - 1);
      if (ctl_phi + ctl_freq >= 65536) ctl_boundary_edge.push_back(int'(cycle) - 1);
      ctl_phi = (ctl_phi + ctl_freq) % 65536;
    end

    if (irq === 1'b1 && ctl_irq_edge < 0) ctl_irq_edge = int'(cycle) - 1;

    ctl_set_q = set_now;
    ctl_accept_q = accept_now;
    ctl_new_q = new_now;
    ctl_sel_q = dut.u_comp.i_tuned_sel;
    ctl_taken_q = taken_now;
    ctl_tuned_q = tuned_now;
  end
end

function automatic void ctl_run_clear();
  ctl_take_edge.delete();
  ctl_take_copy.delete();
  ctl_set_edge.delete();
  ctl_set_value.delete();
  ctl_new_edge.delete();
  ctl_out_edge.delete();
  ctl_boundary_edge.delete();
  ctl_strobe_edge.delete();
  ctl_numbering = 0;
  ctl_phi = 0;
  ctl_irq_edge = -1;
endfunction

// REGISTER ACCESS
task automatic ctl_rd(input addr_t addr, output logic [31:0] data);
  bit err;
  u_apb.read(addr, data, err);
  if (err) tb_error($sformatf("read of 0x%03h refused", addr));
endtask

task automatic ctl_status(output logic [31:0] data);
  ctl_rd(ADDR_TUNE_STATUS, data);
endtask

function automatic addr_t ctl_coef_addr(input int bank, input int index);
  return addr_t'(32'(ADDR_COEF_BASE) + 32'(COEF_BANK_STRIDE * bank + 4 * index));
endfunction

function automatic logic [31:0] ctl_field(input int index, input logic [31:0] value);
  return index < COEF_B0 ? (value & 32'h00FF_FFFF) : value;
endfunction

task automatic ctl_bank_read();
  for (int b = 0; b < 2; b++)
    for (int i = 0; i < NUM_COEF; i++) ctl_rd(ctl_coef_addr(b, i), ctl_bank[b][i]);
endtask

task automatic ctl_bank_write(input int bank, input logic [31:0] values[NUM_COEF]);
  for (int i = 0; i < NUM_COEF; i++) begin
    wr_expect(ctl_coef_addr(bank, i), values[i], 0, $sformatf("bank %0d coefficient %0d", bank, i));
    ctl_bank[bank][i] = ctl_field(i, values[i]);
  end
endtask

task automatic ctl_coef_sel_write(input logic sel);
  wr_expect(ADDR_COEF_SEL, 32'(sel), 0, "COEF_SEL");
  ctl_coef_sel = sel;
endtask

// Tuned numerator from the knobs and the banks.
function automatic logic [31:0] ctl_tuned_b(input longint k, input longint mix, input int index);
  longint m;
  longint r;
  m = (256 - mix) * longint'(signed'(ctl_bank[0][index])) +
      mix * longint'(signed'(ctl_bank[1][index]));
  r = (k * m + (longint'(1) << 19)) >>> 20;
  if (r > 64'sh7FFF_FFFF) r = 64'sh7FFF_FFFF;
  if (r < -64'sh8000_0000) r = -64'sh8000_0000;
  return 32'(r);
endfunction

function automatic logic [31:0] ctl_copy_coef(input coef_bank_t copy, input int index);
  case (index)
    COEF_A1: return 32'(copy.a1) & 32'h00FF_FFFF;
    COEF_A2: return 32'(copy.a2) & 32'h00FF_FFFF;
    COEF_A3: return 32'(copy.a3) & 32'h00FF_FFFF;
    COEF_B0: return 32'(copy.b0);
    COEF_B1: return 32'(copy.b1);
    COEF_B2: return 32'(copy.b2);
    default: return 32'(copy.b3);
  endcase
endfunction

// SETUP
task automatic ctl_config(input int gtol, input int max_iter, input int timeout);
  wr_expect(ADDR_TUNE_FREQ, CTL_FREQ, 0, "TUNE_FREQ");
  wr_expect(ADDR_TUNE_AMP, 64, 0, "TUNE_AMP");
  wr_expect(ADDR_TUNE_AVG, CTL_AVG, 0, "TUNE_AVG");
  wr_expect(ADDR_TUNE_SETTLE, CTL_SETTLE, 0, "TUNE_SETTLE");
  wr_expect(ADDR_TUNE_GTOL, gtol, 0, "TUNE_GTOL");
  wr_expect(ADDR_TUNE_PTOL, 32767, 0, "TUNE_PTOL");
  wr_expect(ADDR_TUNE_MAX_ITER, max_iter, 0, "TUNE_MAX_ITER");
  wr_expect(ADDR_TUNE_TIMEOUT, timeout, 0, "TUNE_TIMEOUT");
  ctl_freq = CTL_FREQ;
endtask

// Bank 0 takes the numerator of bank 1 scaled by num/4 and either the same denominator or
// one with the derivative pole moved down by 1/16.
task automatic ctl_bank0_prepare(input int num, input bit other_denominator);
  logic [31:0] values[NUM_COEF];
  longint pole;
  for (int i = 0; i < NUM_COEF; i++) values[i] = ctl_bank[1][i];
  for (int i = COEF_B0; i <= COEF_B3; i++)
    values[i] = 32'(longint'(signed'(ctl_bank[1][i])) * num / 4);
  if (other_denominator) begin
    pole = longint'(signed'(ctl_bank[1][COEF_A2] << 8)) / 256 - (longint'(1) << 16);
    values[COEF_A1] = 32'(-((longint'(1) << 20) + pole)) & 32'h00FF_FFFF;
    values[COEF_A2] = 32'(pole) & 32'h00FF_FFFF;
    values[COEF_A3] = 0;
  end
  ctl_bank_write(0, values);
endtask

task automatic ctl_bring_up(output bit ok);
  load_set(5.0 * NUM_PHASES);
  bring_up(100, 400_000, ok);
  if (!ok) return;
  wait_us(20.0);
  ctl_coef_sel = 1;
  ctl_bank_read();
  ctl_bank0_prepare(4, 0);
  ctl_config(15, 255, 200);
  wr("IRQ_ENABLE", CTL_IRQS);
  wr("IRQ_STATUS", '1);
  ctl_mon_on = 1;
endtask

task automatic ctl_start(input bit mode, input int mix);
  ctl_run_clear();
  wr_expect(ADDR_TUNE_CTRL, (32'(mix) << TUNE_CTRL_MIX_LSB) | (32'(mode) << TUNE_CTRL_MODE) | 32'h1,
            0, "TUNE_CTRL start");
endtask

// Waits until the tuned set is in use and a little longer.
task automatic ctl_wait_tuned(input int extra, output bit ok);
  ok = 0;
  for (int i = 0; i < 50_000; i++) begin
    @(posedge clk);
    if (dut.u_comp.o_set_active == SET_TUNED) begin
      ok = 1;
      break;
    end
  end
  if (!ok) tb_error("the tuned set never came into use");
  else wait_cycles(extra);
endtask

task automatic ctl_wait_idle(input int max_wait, output logic [31:0] status);
  for (int waited = 0; waited < max_wait; waited += 40) begin
    ctl_status(status);
    if (!status[TUNE_STATUS_BUSY]) return;
    wait_cycles(32);
  end
endtask

// Checks how a run or a refused start ended: its status, its interrupt, and the set in use,
// which is the given bank (or SET_TUNED after a convergence) by the next partial sum.
task automatic ctl_expect_end(input tune_cause_e cause, input int bank, input string what);
  logic [31:0] status;
  logic [31:0] data;
  bit converged;
  int irq_bit;
  converged = (cause == TUNE_CAUSE_NONE);
  irq_bit   = converged ? IRQ_TUNE_DONE : IRQ_TUNE_ABORT;
  ctl_wait_idle(CTL_RUN_WAIT, status);
  tb_info(
      $sformatf(
      "%s: TUNE_STATUS 0x%04h (cause %0d, iter %0d)", what, status[15:0], status[7:4], status[15:8]
      ));
  if (status[TUNE_STATUS_BUSY]) begin
    tb_error($sformatf("%s: still busy after %0d cycles", what, CTL_RUN_WAIT));
    return;
  end
  if (!status[TUNE_STATUS_DONE]) tb_error($sformatf("%s: DONE clear", what));
  if (status[TUNE_STATUS_CONVERGED] != converged)
    tb_error($sformatf("%s: CONVERGED %0d, expected %0d", what, status[2], converged));
  if (status[7:4] != 4'(cause))
    tb_error($sformatf("%s: CAUSE %0d, expected %0d (%s)", what, status[7:4], cause, cause.name()));
  ctl_rd(ADDR_IRQ_STATUS, data);
  if (data[IRQ_TUNE_DONE] != converged || data[IRQ_TUNE_ABORT] != !converged)
    tb_error($sformatf(
             "%s: IRQ_STATUS TUNE_DONE %0d TUNE_ABORT %0d",
             what,
             data[IRQ_TUNE_DONE],
             data[IRQ_TUNE_ABORT]
             ));
  if (irq !== 1'b1)
    tb_error($sformatf("%s: o_irq low with bit %0d set and enabled", what, irq_bit));
  if (bank >= 0) ctl_expect_set(bank, what);
  wr("IRQ_STATUS", CTL_IRQS);
  wait_cycles(3);
  if (irq !== 1'b0) tb_error($sformatf("%s: o_irq high after the clear", what));
endtask

task automatic ctl_expect_set(input int bank, input string what);
  logic [31:0] data;
  logic [31:0] status;
  for (int i = 0; i < 400 && int'(dut.u_comp.o_set_active) != bank; i++) @(posedge clk);
  if (int'(dut.u_comp.o_set_active) != bank)
    tb_error($sformatf("%s: o_set_active %0d, expected %0d", what, dut.u_comp.o_set_active, bank));
  ctl_rd(ADDR_COMP_STATUS, data);
  if (int'(data[1:0]) != bank)
    tb_error($sformatf("%s: COMP_STATUS set %0d, expected %0d", what, data[1:0], bank));
  ctl_status(status);
  if (status[TUNE_STATUS_TUNED] != (bank == int'(SET_TUNED)))
    tb_error($sformatf("%s: TUNED %0d with set %0d in use", what, status[3], bank));
endtask

// No copy is taken after the abort edge. A pending copy is dropped at the abort edge only if
// it was not taken there, except after a COEF_SEL write, which drops it in any case.
function automatic void ctl_expect_no_take(input int abort_edge, input bit at_edge,
                                           input string what);
  foreach (ctl_take_edge[i])
  if (ctl_take_edge[i] > abort_edge || (at_edge && ctl_take_edge[i] == abort_edge))
    tb_error(
        $sformatf(
        "%s: copy taken at edge %0d, the run ended at edge %0d", what, ctl_take_edge[i], abort_edge
        ));
endfunction

// Every copy taken has the start bank's denominator, and the newest one the numerator that
// TUNE_K, TUNE_MIX and the banks give and that TUNE_B0..B3 show.
task automatic ctl_check_copies(input int start_bank, input int first_mix, input string what);
  logic [31:0] k;
  logic [31:0] mix;
  logic [31:0] b[4];
  coef_bank_t last;
  if (ctl_take_copy.size() == 0) begin
    tb_error($sformatf("%s: no copy taken", what));
    return;
  end
  foreach (ctl_take_copy[i])
    for (int c = COEF_A1; c <= COEF_A3; c++)
      if (ctl_copy_coef(ctl_take_copy[i], c) != ctl_bank[start_bank][c])
        tb_error($sformatf(
                 "%s: copy %0d has a%0d 0x%06h, bank %0d holds 0x%06h",
                 what,
                 i,
                 c + 1,
                 ctl_copy_coef(
                     ctl_take_copy[i], c
                 ),
                 start_bank,
                 ctl_bank[start_bank][c]
                 ));
  for (int c = COEF_B0; c <= COEF_B3; c++)
    if (ctl_copy_coef(ctl_take_copy[0], c) != ctl_tuned_b(4096, longint'(first_mix), c))
      tb_error($sformatf(
               "%s: first copy b%0d 0x%08h, expected 0x%08h",
               what,
               c - COEF_B0,
               ctl_copy_coef(
                   ctl_take_copy[0], c
               ),
               ctl_tuned_b(
                   4096, first_mix, c
               )
               ));
  ctl_rd(ADDR_TUNE_K, k);
  ctl_rd(ADDR_TUNE_MIX, mix);
  last = ctl_take_copy[ctl_take_copy.size()-1];
  tb_info($sformatf(
          "%s: %0d copies taken, TUNE_K %0d, TUNE_MIX %0d", what, ctl_take_copy.size(), k, mix));
  for (int i = 0; i < 4; i++) begin
    ctl_rd(addr_t'(32'(ADDR_TUNE_B_BASE) + 32'(4 * i)), b[i]);
    if (b[i] != ctl_tuned_b(longint'(k[15:0]), longint'(mix[8:0]), COEF_B0 + i))
      tb_error($sformatf(
               "%s: TUNE_B%0d 0x%08h, expected 0x%08h from K %0d and mix %0d",
               what,
               i,
               b[i],
               ctl_tuned_b(
                   longint'(k[15:0]), longint'(mix[8:0]), COEF_B0 + i
               ),
               k,
               mix
               ));
    if (ctl_copy_coef(last, COEF_B0 + i) != b[i])
      tb_error($sformatf(
               "%s: newest copy b%0d 0x%08h, TUNE_B%0d 0x%08h",
               what,
               i,
               ctl_copy_coef(
                   last, COEF_B0 + i
               ),
               i,
               b[i]
               ));
  end
endtask

// BANK LOCK
// A locked coefficient refuses a changed value and keeps its own, a free one takes its own
// value back without an error.
task automatic ctl_lock_check(input bit locked0, input bit locked1, input string what);
  bit locked[2];
  logic [31:0] data;
  locked[0] = locked0;
  locked[1] = locked1;
  for (int b = 0; b < 2; b++)
    for (int i = 0; i < NUM_COEF; i++) begin
      if (locked[b]) begin
        wr_expect(ctl_coef_addr(b, i), ctl_bank[b][i] ^ 32'h1, 1, $sformatf(
                  "%s: bank %0d coefficient %0d locked", what, b, i));
        rd_expect(ctl_coef_addr(b, i), ctl_bank[b][i], '1, 0, $sformatf(
                  "%s: bank %0d coefficient %0d after a refused write", what, b, i));
      end else begin
        wr_expect(ctl_coef_addr(b, i), ctl_bank[b][i], 0, $sformatf(
                  "%s: bank %0d coefficient %0d free", what, b, i));
      end
    end
endtask

// One coefficient write whose refusal is judged from the state at its setup edge: the
// selection, the set in use and whether the tuned set is selected. The banks the set was
// built from are given, and busy must be known.
task automatic ctl_coef_write_judged(input int bank, input int index, input bit busy,
                                     input bit [1:0] built_from, input string what);
  bit err;
  bit expect_err[2];
  logic [31:0] value;
  value = ctl_bank[bank][index];
  fork
    u_apb.write(ctl_coef_addr(bank, index), value, err);
    begin
      // the setup edge is the first edge of the transfer, and the access edge is sampled too
      // in case the rule is decided a cycle later
      for (int e = 0; e < 2; e++) begin
        bit selected;
        int set_in_use;
        @(posedge clk);
        selected = dut.u_comp.i_tuned_sel;
        set_in_use = int'(dut.u_comp.o_set_active);
        expect_err[e] = (int'(ctl_coef_sel) == bank && !selected) || set_in_use == bank ||
            (built_from[bank] && (busy || selected || set_in_use == int'(SET_TUNED)));
      end
    end
  join
  if (expect_err[0] != expect_err[1])
    tb_info($sformatf(
            "%s: lock of bank %0d changes at the setup edge, PSLVERR %0d taken", what, bank, err));
  else if (err != expect_err[0])
    tb_error($sformatf(
             "%s: write to bank %0d coefficient %0d gave PSLVERR %0d, expected %0d (set in use %0d)",
             what,
             bank,
             index,
             err,
             expect_err[0],
             dut.u_comp.o_set_active
             ));
endtask

// REFUSED STARTS
task automatic ctl_expect_refusal(input bit mode, input tune_cause_e cause, input string what,
                                  input bit quick = 0);
  logic [31:0] prior[7];
  logic [31:0] later[7];
  logic [31:0] comp_before;
  logic [31:0] comp_after;
  addr_t knob[7];
  knob = '{
      ADDR_TUNE_K,
      ADDR_TUNE_MIX,
      ADDR_TUNE_B_BASE,
      ADDR_TUNE_B_BASE + 4,
      ADDR_TUNE_B_BASE + 8,
      ADDR_TUNE_B_BASE + 12,
      ADDR_TUNE_MAG_U
  };
  // a quick start skips the reads before it, for a condition that lasts only a few cycles
  if (!quick) foreach (knob[i]) ctl_rd(knob[i], prior[i]);
  comp_before = 32'(dut.u_comp.o_set_active);
  ctl_start(mode, 128);
  ctl_expect_end(cause, int'(comp_before[1:0]), what);
  foreach (knob[i]) begin
    if (quick) break;
    ctl_rd(knob[i], later[i]);
    if (later[i] != prior[i])
      tb_error(
          $sformatf(
          "%s: register 0x%03h changed from 0x%08h to 0x%08h", what, knob[i], prior[i], later[i]));
  end
  ctl_rd(ADDR_COMP_STATUS, comp_after);
  if (comp_after[1:0] != comp_before[1:0])
    tb_error($sformatf(
             "%s: set in use changed from %0d to %0d", what, comp_before[1:0], comp_after[1:0]));
  if (ctl_take_edge.size() != 0) tb_error($sformatf("%s: a copy was taken", what));
endtask

task automatic test_tune_ctl_refuse();
  bit ok;
  logic [31:0] data;
  logic [31:0] values[NUM_COEF];

  // rail off, and the rail check before the frequency check
  wr("IRQ_ENABLE", CTL_IRQS);
  ctl_mon_on   = 1;
  ctl_coef_sel = 0;
  ctl_expect_refusal(0, TUNE_REFUSE_RAIL, "rail off");
  wr_expect(ADDR_TUNE_FREQ, 0, 0, "TUNE_FREQ 0");
  ctl_expect_refusal(0, TUNE_REFUSE_RAIL, "rail off, TUNE_FREQ 0");
  ctl_mon_on = 0;

  ctl_bring_up(ok);
  if (!ok) return;

  // a converged run leaves the tuned set in use, and the refusals keep it
  ctl_config(0, 255, 200);
  ctl_start(0, 0);
  ctl_expect_end(TUNE_CAUSE_NONE, int'(SET_TUNED), "converged run before the refusals");
  ctl_check_copies(1, 256, "converged run before the refusals");

  // frequency outside 1 to 32767
  wr_expect(ADDR_TUNE_FREQ, 0, 0, "TUNE_FREQ 0");
  ctl_expect_refusal(0, TUNE_REFUSE_FREQ, "TUNE_FREQ 0");
  wr_expect(ADDR_TUNE_FREQ, 32768, 0, "TUNE_FREQ 32768");
  ctl_expect_refusal(0, TUNE_REFUSE_FREQ, "TUNE_FREQ 32768");
  wr_expect(ADDR_TUNE_FREQ, 65535, 0, "TUNE_FREQ 65535");
  ctl_expect_refusal(1, TUNE_REFUSE_FREQ, "TUNE_FREQ 65535, phase mode");

  // unequal denominators in phase mode, after the frequency check
  wr_expect(ADDR_COEF_SEL, 1, 0, "COEF_SEL deselects the tuned set");
  ctl_expect_set(1, "COEF_SEL after the converged run");
  ctl_bank0_prepare(3, 1);
  ctl_expect_refusal(1, TUNE_REFUSE_FREQ, "TUNE_FREQ 65535 with unequal denominators");
  wr_expect(ADDR_TUNE_FREQ, CTL_FREQ, 0, "TUNE_FREQ");
  ctl_expect_refusal(1, TUNE_REFUSE_DENOM, "unequal a1..a3");
  for (int c = COEF_A1; c <= COEF_A3; c++) begin
    for (int i = 0; i < NUM_COEF; i++) values[i] = ctl_bank[1][i];
    for (int i = COEF_B0; i <= COEF_B3; i++) values[i] = ctl_bank[0][i];
    values[c] = ctl_bank[1][c] ^ 32'h10;
    ctl_bank_write(0, values);
    ctl_expect_refusal(1, TUNE_REFUSE_DENOM, $sformatf("a%0d unequal", c + 1));
  end

  // open loop
  ctl_rd(ADDR_COMP_STATUS, data);
  wr("DUTY_OL", data[31:16]);
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | (1 << CTRL_OPEN_LOOP));
  wait_cycles(200);
  ctl_expect_refusal(0, TUNE_REFUSE_RAIL, "CTRL.OPEN_LOOP");
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
  wait_us(20.0);

  // a setpoint ramp
  wr("VID_TARGET", BOOT_VID_RESET + 40);
  ctl_expect_refusal(0, TUNE_REFUSE_RAIL, "setpoint ramp");
  wait_us(10.0);
  expect_reg("STATUS", 0, 32'h1 << STATUS_RAMPING);
  wr("VID_TARGET", BOOT_VID_RESET);
  wait_us(20.0);

  // a responder action: the start lands while the responder holds the compensator
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | (1 << CTRL_TR_EN));
  wait_us(5.0);
  load_ramp(15.0 * NUM_PHASES, 200);
  ok = 0;
  for (int i = 0; i < 20_000; i++) begin
    @(posedge clk);
    if (dut.u_comp.i_hold === 1'b1) begin
      ok = 1;
      break;
    end
  end
  if (!ok) tb_error("the load step raised no responder action");
  else ctl_expect_refusal(0, TUNE_REFUSE_RAIL, "responder action", 1);
  wait_us(60.0);
  load_ramp(5.0 * NUM_PHASES, 200);
  wait_us(60.0);
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));

  // a latched fault, checked before the rail
  wr_expect(ADDR_TUNE_FREQ, 0, 0, "TUNE_FREQ 0");
  tvr_tb_pkg::temp_code[0] = 220;
  temp_interval = 300;
  for (int i = 0; i < 20_000 && fault !== 1'b1; i++) @(posedge clk);
  if (fault !== 1'b1) tb_error("no OTP fault");
  wait_cycles(100);
  ctl_expect_refusal(0, TUNE_REFUSE_FAULT, "fault latched, TUNE_FREQ 0");
  tvr_tb_pkg::temp_code[0] = 60;
endtask

// ABORTS
task automatic ctl_abort_begin(input bit mode, output bit ok);
  ctl_start(mode, 128);
  ctl_wait_tuned(3000, ok);
endtask

task automatic test_tune_ctl_abort_request();
  bit ok;
  logic [31:0] data;
  logic [31:0] status;
  ctl_bring_up(ok);
  if (!ok) return;

  // ABORT alone, with MODE and MIX in the write that the run keeps
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr_expect(ADDR_TUNE_CTRL, (32'd17 << TUNE_CTRL_MIX_LSB) | (32'h1 << TUNE_CTRL_MODE) | 32'h2, 0,
            "TUNE_CTRL ABORT in a run");
  ctl_expect_end(TUNE_ABORT_REQUEST, 1, "TUNE_CTRL.ABORT");
  rd_expect(ADDR_TUNE_CTRL, 32'd128 << TUNE_CTRL_MIX_LSB, 32'h1_FF07, 0,
            "MODE and MIX after ABORT");
  ctl_expect_no_take(int'(u_apb.last_end), 0, "TUNE_CTRL.ABORT");

  // START and ABORT in one write in a run
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr_expect(ADDR_TUNE_CTRL, 32'h3, 0, "TUNE_CTRL START and ABORT in a run");
  ctl_expect_end(TUNE_ABORT_REQUEST, 1, "START and ABORT in a run");

  // with the tuning interrupts disabled the status bit is set and o_irq stays low
  wr("IRQ_ENABLE", 0);
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT");
  wait_cycles(8);
  rd_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_TUNE_ABORT, CTL_IRQS, 0,
            "IRQ_STATUS with the tuning interrupts disabled");
  if (irq !== 1'b0) tb_error("o_irq high with the tuning interrupts disabled");
  wr("IRQ_ENABLE", CTL_IRQS);
  wait_cycles(3);
  if (irq !== 1'b1) tb_error("o_irq low once TUNE_ABORT is enabled");
  wr("IRQ_STATUS", CTL_IRQS);

  // START and ABORT in one write outside a run: no run, no status change, no interrupt
  ctl_status(status);
  ctl_run_clear();
  wr_expect(ADDR_TUNE_CTRL, 32'h3, 0, "TUNE_CTRL START and ABORT idle");
  wait_cycles(2000);
  rd_expect(ADDR_TUNE_STATUS, status, 32'hFFFF, 0, "TUNE_STATUS after START and ABORT idle");
  rd_expect(ADDR_IRQ_STATUS, 0, CTL_IRQS, 0, "IRQ_STATUS after START and ABORT idle");
  if (ctl_take_edge.size() != 0) tb_error("START and ABORT idle: a copy was taken");
  ctl_expect_set(1, "START and ABORT idle");

  // ABORT alone outside a run raises nothing
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT idle");
  wait_cycles(100);
  rd_expect(ADDR_TUNE_STATUS, status, 32'hFFFF, 0, "TUNE_STATUS after ABORT idle");
  rd_expect(ADDR_IRQ_STATUS, 0, CTL_IRQS, 0, "IRQ_STATUS after ABORT idle");
endtask

task automatic test_tune_ctl_abort_ramp();
  bit ok;
  ctl_bring_up(ok);
  if (!ok) return;

  // VID_TARGET write
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr("VID_TARGET", BOOT_VID_RESET + 20);
  ctl_expect_end(TUNE_ABORT_RAMP, 1, "VID_TARGET write");
  ctl_expect_no_take(ctl_irq_edge, 0, "VID_TARGET write");
  wait_us(30.0);

  // DVFS request
  ctl_abort_begin(1, ok);
  if (!ok) return;
  u_dvfs.request(12'(BOOT_VID_RESET));
  ctl_expect_end(TUNE_ABORT_RAMP, 1, "DVFS request");
  wait_us(30.0);
endtask

task automatic test_tune_ctl_abort_commit();
  bit ok;
  ctl_bring_up(ok);
  if (!ok) return;

  // phase count
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr("PHASE_CNT", NUM_PHASES - 1);
  ctl_expect_end(TUNE_ABORT_COMMIT, 1, "PHASE_CNT write");
  wr("PHASE_CNT", NUM_PHASES);
  wait_us(40.0);

  // period
  ctl_abort_begin(1, ok);
  if (!ok) return;
  wr("PERIOD", PERIOD_RESET + 16);
  ctl_expect_end(TUNE_ABORT_COMMIT, 1, "PERIOD write");
  wr("PERIOD", PERIOD_RESET);
  wait_us(40.0);

  // a write of the active values commits nothing new
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr("PHASE_CNT", NUM_PHASES);
  wait_cycles(3 * PERIOD_RESET / 32);
  rd_expect(ADDR_TUNE_STATUS, 32'h1, 32'h1, 0, "busy after a PHASE_CNT write of the active count");
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT");
  ctl_expect_end(TUNE_ABORT_REQUEST, 1, "abort after a PHASE_CNT write of the active count");
endtask

task automatic test_tune_ctl_abort_transient();
  bit ok;
  ctl_bring_up(ok);
  if (!ok) return;
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | (1 << CTRL_TR_EN));
  wait_us(10.0);
  ctl_abort_begin(0, ok);
  if (!ok) return;
  load_ramp(15.0 * NUM_PHASES, 200);
  ctl_expect_end(TUNE_ABORT_TRANSIENT, 1, "load step with the responder on");
  wait_us(60.0);
  load_ramp(5.0 * NUM_PHASES, 200);
  wait_us(60.0);
endtask

task automatic test_tune_ctl_abort_en();
  bit ok;
  logic [31:0] data;
  ctl_bring_up(ok);
  if (!ok) return;
  ctl_abort_begin(0, ok);
  if (!ok) return;
  wr("CTRL", (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
  ctl_expect_end(TUNE_ABORT_EN, -1, "CTRL.EN cleared");
  ctl_expect_no_take(ctl_irq_edge, 0, "CTRL.EN cleared");
  ctl_rd(ADDR_COMP_STATUS, data);
  tb_info($sformatf("CTRL.EN cleared: set in use %0d with the rail off", data[1:0]));

  // the bank of before once the rail runs again
  wr("CTRL", (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN));
  wait_rail(RAIL_RUN, 400_000, ok);
  if (!ok) tb_error("CTRL.EN cleared: no restart");
  ctl_expect_set(1, "CTRL.EN cleared, after the restart");
endtask

task automatic test_tune_ctl_abort_fault();
  bit ok;
  logic [31:0] data;
  ctl_bring_up(ok);
  if (!ok) return;
  ctl_abort_begin(1, ok);
  if (!ok) return;
  temp_interval = 300;
  tvr_tb_pkg::temp_code[0] = 220;
  ctl_expect_end(TUNE_ABORT_FAULT, -1, "OTP fault");
  if (fault !== 1'b1) tb_error("OTP fault: o_fault low");
  ctl_rd(ADDR_COMP_STATUS, data);
  tb_info($sformatf("OTP fault: set in use %0d in the fault", data[1:0]));

  // the bank of before once the rail runs again
  tvr_tb_pkg::temp_code[0] = 60;
  wait_cycles(2000);
  wr("FAULT_CLR", 1 << FAULT_CLR_LATCH);
  wait_rail(RAIL_RUN, 400_000, ok);
  if (!ok) tb_error("OTP fault: no restart after FAULT_CLR");
  ctl_expect_set(1, "OTP fault, after the restart");
endtask

// TIMEOUT, ITERATIONS, LIMITS AND CLAMPS
int ctl_timeouts[3] = '{1, 3, 12};

task automatic test_tune_ctl_abort_timeout();
  bit ok;
  int start_edge;
  int irq_edge;
  ctl_bring_up(ok);
  if (!ok) return;

  // a run at its time limit, timed by the interrupt
  foreach (ctl_timeouts[j]) begin
    wr_expect(ADDR_TUNE_TIMEOUT, ctl_timeouts[j], 0, "TUNE_TIMEOUT");
    ctl_start(0, 0);
    start_edge = int'(u_apb.last_end);
    irq_edge   = -1;
    while (int'(cycle) < start_edge + 1024 * ctl_timeouts[j] + 64) begin
      @(posedge clk);
      if (irq === 1'b1 && irq_edge < 0) irq_edge = int'(cycle);
    end
    tb_info($sformatf(
            "TUNE_TIMEOUT %0d: o_irq seen %0d edges after the start edge",
            ctl_timeouts[j],
            irq_edge - start_edge
            ));
    // The abort edge is start + 1024 * TUNE_TIMEOUT. The event, IRQ_STATUS and o_irq each add
    // a register, and the edge is seen one later, so up to 5 edges are allowed.
    if (irq_edge < start_edge + 1024 * ctl_timeouts[j] + 1 ||
        irq_edge > start_edge + 1024 * ctl_timeouts[j] + 5)
      tb_error($sformatf(
               "TUNE_TIMEOUT %0d: o_irq at %0d edges after the start, expected %0d + 1..5",
               ctl_timeouts[j],
               irq_edge - start_edge,
               1024 * ctl_timeouts[j]
               ));
    ctl_expect_end(TUNE_ABORT_TIMEOUT, 1, $sformatf("TUNE_TIMEOUT %0d", ctl_timeouts[j]));
  end
endtask

task automatic test_tune_ctl_abort_window();
  bit ok;
  logic [31:0] status;
  logic [31:0] margin;
  logic [31:0] data;
  ctl_bring_up(ok);
  if (!ok) return;

  // TUNE_MAX_ITER windows without convergence
  ctl_config(15, 1, 200);
  ctl_start(0, 0);
  ctl_expect_end(TUNE_ABORT_ITER, 1, "TUNE_MAX_ITER 1");
  rd_expect(ADDR_TUNE_STATUS, 32'h1 << TUNE_STATUS_ITER_LSB, 32'hFF00, 0, "ITER after ABORT_ITER");
  ctl_config(15, 3, 200);
  wr_expect(ADDR_TUNE_PTOL, 0, 0, "TUNE_PTOL 0");
  ctl_bank0_prepare(3, 0);
  ctl_start(1, 128);
  ctl_expect_end(TUNE_ABORT_ITER, 1, "TUNE_MAX_ITER 3, phase mode");
  ctl_check_copies(1, 128, "TUNE_MAX_ITER 3, phase mode");
  rd_expect(ADDR_TUNE_STATUS, 32'h3 << TUNE_STATUS_ITER_LSB, 32'hFF00, 0, "ITER after ABORT_ITER");

  // a mix pushed against 256 twice: the target lies a quarter turn above the margin measured
  ctl_rd(ADDR_TUNE_MARGIN, margin);
  wr_expect(ADDR_TUNE_PM_TARGET, 32'(16'(margin[15:0] + 16'd16384)), 0, "TUNE_PM_TARGET");
  wr_expect(ADDR_TUNE_PTOL, 546, 0, "TUNE_PTOL");
  wr_expect(ADDR_TUNE_MAX_ITER, 255, 0, "TUNE_MAX_ITER");
  ctl_bank0_prepare(4, 0);
  ctl_start(1, 256);
  ctl_expect_end(TUNE_ABORT_LIMIT, 1, "mix at 256");
  ctl_rd(ADDR_TUNE_MIX, data);
  if (data != 256) tb_error($sformatf("mix at 256: TUNE_MIX %0d", data));
  // windows 2 and 4 make the phase steps, and ITER counts the window that aborts
  ctl_status(status);
  tb_info($sformatf("mix at 256: ABORT_LIMIT after %0d windows", status[15:8]));
  if (status[15:8] != 8'd4) tb_error($sformatf("mix at 256: ITER %0d, expected 4", status[15:8]));
  wr_expect(ADDR_TUNE_PM_TARGET, TUNE_PM_TARGET_RESET, 0, "TUNE_PM_TARGET");

  // a duty clamped inside a window: DUTY_MIN just below the duty, so the injection clamps
  ctl_config(15, 255, 200);
  ctl_start(0, 0);
  ctl_wait_tuned(100, ok);
  if (!ok) return;
  ctl_rd(ADDR_COMP_STATUS, data);
  wr("DUTY_MIN", data[31:16] - 16);
  ctl_expect_end(TUNE_ABORT_CLAMP, 1, "DUTY_MIN under the injection");
  wr("DUTY_MIN", DUTY_MIN_RESET);
  wait_us(20.0);
endtask

// A gain pushed against its upper limit twice: bank 0 crosses over far below the injection
// frequency, so each window raises K by an eighth until the clamp at 65535 stops it.
task automatic test_tune_ctl_abort_limit_k();
  bit ok;
  logic [31:0] values[NUM_COEF];
  logic [31:0] status;
  logic [31:0] data;
  ctl_bring_up(ok);
  if (!ok) return;
  ctl_config(15, 255, 2000);
  for (int i = 0; i < NUM_COEF; i++) values[i] = ctl_bank[1][i];
  for (int i = COEF_B0; i <= COEF_B3; i++) values[i] = 32'(longint'(signed'(ctl_bank[1][i])) / 64);
  ctl_bank_write(0, values);
  ctl_coef_sel_write(0);
  wait_us(50.0);
  ctl_start(0, 0);
  ctl_expect_end(TUNE_ABORT_LIMIT, 0, "K at 65535");
  ctl_rd(ADDR_TUNE_K, data);
  if (data != 65535) tb_error($sformatf("K at 65535: TUNE_K %0d", data));
  // 24 raises from 4096 reach the clamp, and the window after it ends at the limit again
  ctl_status(status);
  tb_info($sformatf("K at 65535: ABORT_LIMIT after %0d windows", status[15:8]));
  if (status[15:8] != 8'd25) tb_error($sformatf("K at 65535: ITER %0d, expected 25", status[15:8]));
endtask

// COEF_SEL WRITES
// Right after the write the refusal follows the set in use, and later only the written bank
// is locked.
task automatic ctl_coef_writes_after(input int written, input bit [1:0] built_from,
                                     input string what);
  for (int i = 0; i < NUM_COEF; i++)
    ctl_coef_write_judged(1 - written, i, 0, built_from, {what, ", other bank"});
  for (int i = 0; i < NUM_COEF; i++)
    ctl_coef_write_judged(written, i, 0, built_from, {what, ", written bank"});
  wait_cycles(200);
  ctl_lock_check(written == 0, written == 1, {what, ", later"});
endtask

task automatic test_tune_ctl_coef_sel();
  bit ok;
  int abort_edge;
  string mode_name[2];
  ctl_bring_up(ok);
  if (!ok) return;

  // gain mode on bank 1, then phase mode from bank 0, each switched in mid-run
  mode_name = '{"gain", "phase"};
  for (int run = 0; run < 2; run++) begin
    string what;
    int written;
    written = 1 - int'(ctl_coef_sel);
    what = $sformatf("COEF_SEL %0d in a %s-mode run", written, mode_name[run]);
    ctl_abort_begin(run == 1, ok);
    if (!ok) return;
    ctl_coef_sel_write(written[0]);
    abort_edge = int'(u_apb.last_end);
    ctl_coef_writes_after(written, run == 0 ? 2'(1 << (1 - written)) : 2'b11, what);
    ctl_expect_end(TUNE_ABORT_COEF_SEL, written, what);
    ctl_expect_no_take(abort_edge, 1, what);
    if (ctl_set_value.size() == 0 || ctl_set_value[ctl_set_value.size()-1] != written)
      tb_error($sformatf("%s: bank %0d never came into use", what, written));
  end
endtask

task automatic test_tune_ctl_coef_sel_knob();
  bit ok;
  int abort_edge;
  int latency;
  int index;
  ctl_bring_up(ok);
  if (!ok) return;
  index = CTL_SETTLE + (1 << CTL_AVG);

  // the knob update after the first window: its edge from the window's last output
  ctl_start(0, 0);
  for (int i = 0; i < CTL_RUN_WAIT && ctl_new_edge.size() < 2; i++) @(posedge clk);
  if (ctl_new_edge.size() < 2 || ctl_boundary_edge.size() <= index) begin
    tb_error("no knob update after the first window");
    return;
  end
  latency = ctl_new_edge[1] - ctl_boundary_edge[index];
  tb_info($sformatf("knob update %0d edges after the last output of the first window", latency));
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT");
  ctl_expect_end(TUNE_ABORT_REQUEST, int'(ctl_coef_sel), "abort after the first knob update");
  if (latency < 4) begin
    tb_error($sformatf("knob update latency %0d too short to aim a write at", latency));
    return;
  end

  // COEF_SEL writes whose access edge lands around the knob update
  for (int offset = -2; offset <= 2; offset++) begin
    logic sel;
    int target;
    string what;
    sel  = !ctl_coef_sel;
    what = $sformatf("COEF_SEL %0d edges from the knob update", offset);
    ctl_start(0, 0);
    for (int i = 0; i < CTL_RUN_WAIT && ctl_boundary_edge.size() <= index; i++) @(posedge clk);
    if (ctl_boundary_edge.size() <= index) begin
      tb_error({what, ": first window never ended"});
      return;
    end
    target = ctl_boundary_edge[index] + latency + offset;
    while (int'(cycle) < target - 2) @(posedge clk);
    ctl_coef_sel_write(sel);
    abort_edge = int'(u_apb.last_end);
    if (abort_edge != target)
      tb_error($sformatf("%s: write ended at edge %0d, aimed at %0d", what, abort_edge, target));
    ctl_coef_writes_after(int'(sel), 2'(1 << int'(!sel)), what);
    ctl_expect_end(TUNE_ABORT_COEF_SEL, int'(sel), what);
    ctl_expect_no_take(abort_edge, 1, what);
    tb_info($sformatf(
            "%s: copy complete at %s",
            what,
            ctl_new_edge.size() > 1 ? $sformatf(
                "edge %0d", ctl_new_edge[1] - abort_edge
            ) : "no edge"
            ));
  end
endtask

// COEF_SEL SWEEP AROUND A TAKE
// The take edge of a copy is measured in a run without a write. A sweep run aims its write
// from that run and is judged only if the copy completes and the samples arrive at the same
// edges from its anchor, because either one moves the take.
localparam int CTL_SWEEP_REACH = 3;  // edges before and after the take
localparam int CTL_SWEEP_TRIES = 8;
localparam int CTL_SWEEP_SPAN = 20;  // edges before the copy completes that set the take

int ctl_sweep_new[2];  // i_tuned_new rises, edges from the anchor
int ctl_sweep_take[2];
string ctl_sweep_pattern[2];

function automatic string ctl_strobe_pattern(input int anchor, input bit stepped);
  string text;
  text = "";
  foreach (ctl_strobe_edge[i])
  if (ctl_strobe_edge[i] >= anchor + ctl_sweep_new[stepped] - CTL_SWEEP_SPAN &&
      ctl_strobe_edge[i] <= anchor + ctl_sweep_take[stepped] + CTL_SWEEP_REACH + 1)
    text = {text, $sformatf(" %0d", ctl_strobe_edge[i] - anchor)};
  return text;
endfunction

// The run starts right after an accepted sample, so its first copy meets the samples at about
// the same edges in every run. The anchor of the first copy is the start edge and that of a
// stepped copy the last output of the first window.
task automatic ctl_sweep_start(input bit stepped, output int anchor, output bit ok);
  int seen;
  ok   = 0;
  seen = ctl_strobe_edge.size();
  for (int i = 0; i < 2000 && ctl_strobe_edge.size() == seen; i++) @(posedge clk);
  ctl_start(0, 0);
  anchor = int'(u_apb.last_end);
  if (stepped) begin
    int index;
    index = CTL_SETTLE + (1 << CTL_AVG);
    for (int i = 0; i < CTL_RUN_WAIT && ctl_boundary_edge.size() <= index; i++) @(posedge clk);
    if (ctl_boundary_edge.size() <= index) begin
      tb_error("first window never ended");
      return;
    end
    anchor = ctl_boundary_edge[index];
  end
  ok = 1;
endtask

task automatic ctl_sweep_reference(output bit ok);
  int start_edge;
  int boundary;
  ctl_sweep_start(0, start_edge, ok);
  if (!ok) return;
  for (int i = 0; i < CTL_RUN_WAIT && ctl_take_edge.size() < 2; i++) @(posedge clk);
  if (ctl_take_edge.size() < 2 || ctl_new_edge.size() < 2) begin
    tb_error("reference run: no stepped copy taken");
    ok = 0;
    return;
  end
  boundary = ctl_boundary_edge[CTL_SETTLE+(1<<CTL_AVG)];
  ctl_sweep_new[0] = ctl_new_edge[0] - start_edge;
  ctl_sweep_take[0] = ctl_take_edge[0] - start_edge;
  ctl_sweep_new[1] = ctl_new_edge[1] - boundary;
  ctl_sweep_take[1] = ctl_take_edge[1] - boundary;
  ctl_sweep_pattern[0] = ctl_strobe_pattern(start_edge, 0);
  ctl_sweep_pattern[1] = ctl_strobe_pattern(boundary, 1);
  for (int c = 0; c < 2; c++)
    tb_info($sformatf(
            "reference run, %s copy: complete at %0d, taken at %0d, samples at%s",
            c ? "stepped" : "first",
            ctl_sweep_new[c],
            ctl_sweep_take[c],
            ctl_sweep_pattern[c]
            ));
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT");
  ctl_expect_end(TUNE_ABORT_REQUEST, int'(ctl_coef_sel), "reference run");
  ok = ctl_sweep_take[0] >= CTL_SWEEP_REACH + 6 && ctl_sweep_take[1] >= CTL_SWEEP_REACH + 3;
  if (!ok) tb_error("reference run: take too early to aim a write at");
endtask

// Takes, set changes and the status of a run that a COEF_SEL write ended at the given edge.
// A copy is taken only at the measured edge and only if that edge comes before the write
// edge. After the write the written bank comes into use within one sample.
task automatic ctl_sweep_judge(input bit stepped, input int anchor, input int abort_edge,
                               input int written, input bit matched, input string what);
  int take_edge;
  int takes;
  int first;
  int change_edge;
  int change_value;
  string note;
  logic [31:0] data;
  logic [31:0] k;
  logic [31:0] b;
  bit complete;

  // takes of this copy
  take_edge = anchor + ctl_sweep_take[stepped];
  first = stepped ? 1 : 0;
  takes = ctl_take_edge.size() - first;
  ctl_expect_no_take(abort_edge, 1, what);
  if (stepped && (ctl_take_edge.size() == 0 || ctl_take_edge[0] >= anchor))
    tb_error($sformatf("%s: first copy not taken before the first window ended", what));
  if (matched) begin
    if (take_edge < abort_edge) begin
      if (takes != 1 || ctl_take_edge[first] != take_edge)
        tb_error($sformatf(
                 "%s: %0d takes, expected one at edge %0d (write at %0d)",
                 what,
                 takes,
                 take_edge,
                 abort_edge
                 ));
    end else if (takes != 0) begin
      tb_error($sformatf(
               "%s: copy taken at edge %0d, withdrawn by the write at %0d",
               what,
               ctl_take_edge[first],
               abort_edge
               ));
    end
  end

  // set in use around the write
  // A withdrawn copy never brings the tuned set into use, so the first change is the bank.
  change_edge = -1;
  foreach (ctl_set_edge[i]) begin
    if (ctl_set_edge[i] < anchor) continue;
    if (ctl_set_edge[i] < abort_edge) begin
      if (stepped || ctl_set_value[i] != int'(SET_TUNED) || ctl_set_edge[i] != take_edge)
        tb_error($sformatf(
                 "%s: set %0d came into use at edge %0d, before the write at %0d",
                 what,
                 ctl_set_value[i],
                 ctl_set_edge[i],
                 abort_edge
                 ));
    end else if (change_edge < 0) begin
      change_edge  = ctl_set_edge[i];
      change_value = ctl_set_value[i];
    end else begin
      tb_error($sformatf(
               "%s: set %0d came into use at edge %0d after bank %0d",
               what,
               ctl_set_value[i],
               ctl_set_edge[i],
               written
               ));
    end
  end
  if (change_edge < 0) tb_error($sformatf("%s: set in use unchanged after the write", what));
  else if (change_value != written || change_edge == abort_edge ||
           change_edge > abort_edge + CTL_SAMPLE_AGE)
    tb_error($sformatf(
             "%s: set %0d came into use at edge %0d, expected bank %0d after edge %0d",
             what,
             change_value,
             change_edge,
             written,
             abort_edge
             ));

  // interrupt from the abort edge
  if (ctl_irq_edge < abort_edge + 1 || ctl_irq_edge > abort_edge + 5)
    tb_error($sformatf(
             "%s: o_irq at edge %0d, the write ended at %0d", what, ctl_irq_edge, abort_edge));

  // status, interrupts and the set in use once settled
  ctl_expect_end(TUNE_ABORT_COEF_SEL, written, what);
  rd_expect(ADDR_TUNE_STATUS, 32'(stepped) << TUNE_STATUS_ITER_LSB, 32'hFF00, 0, {what, ", ITER"});
  rd_expect(ADDR_IRQ_STATUS, 0, CTL_IRQS | (32'h1 << IRQ_SAMPLE_DROP) | (32'h1 << IRQ_FAULT), 0, {
            what, ", IRQ_STATUS"});
  rd_expect(ADDR_SAMPLE_DROP_CNT, 0, 32'hFFFF, 0, {what, ", SAMPLE_DROP_CNT"});

  // knob and numerator of a copy that was complete before the write
  complete = ctl_new_edge.size() > first && ctl_new_edge[first] < abort_edge;
  if (complete) begin
    ctl_rd(ADDR_TUNE_K, k);
    if (!stepped && k != 4096) tb_error($sformatf("%s: TUNE_K %0d, expected 4096", what, k));
    if (stepped && k == 4096) tb_error($sformatf("%s: TUNE_K still 4096 after a step", what));
    for (int i = 0; i < 4; i++) begin
      ctl_rd(addr_t'(32'(ADDR_TUNE_B_BASE) + 32'(4 * i)), b);
      if (b != ctl_tuned_b(longint'(k[15:0]), 256 * longint'(1 - written), COEF_B0 + i))
        tb_error($sformatf("%s: TUNE_B%0d 0x%08h does not follow TUNE_K %0d", what, i, b, k));
      if (ctl_take_edge.size() > first && ctl_copy_coef(ctl_take_copy[first], COEF_B0 + i) != b)
        tb_error($sformatf("%s: taken copy b%0d differs from TUNE_B%0d", what, i, i));
    end
  end
  ctl_lock_check(written == 0, written == 1, what);
  note = ctl_take_edge.size() > first ? "taken" : "withdrawn";
  if (!matched) note = {note, ", samples off the reference"};
  tb_info($sformatf(
          "%s: write at %0d, %s, bank %0d from edge %0d",
          what,
          abort_edge - take_edge,
          note,
          written,
          change_edge - abort_edge
          ));
endtask

task automatic test_tune_ctl_coef_sel_sweep();
  bit ok;
  int judged;
  ctl_bring_up(ok);
  if (!ok) return;
  u_apb.gap = 0;
  ctl_sweep_reference(ok);
  if (!ok) return;

  // first copy, then a copy after a gain step
  judged = 0;
  for (int stepped = 0; stepped < 2; stepped++)
    for (int offset = -CTL_SWEEP_REACH; offset <= CTL_SWEEP_REACH; offset++) begin
      bit matched;
      matched = 0;
      for (int attempt = 0; attempt < CTL_SWEEP_TRIES && !matched; attempt++) begin
        int anchor;
        int target;
        int written;
        string what;
        written = 1 - int'(ctl_coef_sel);
        what = $sformatf("%s copy, write %0d from the take", stepped ? "stepped" : "first", offset);
        ctl_sweep_start(stepped[0], anchor, ok);
        if (!ok) return;
        target = anchor + ctl_sweep_take[stepped] + offset;
        if (int'(cycle) > target - 2) begin
          tb_error($sformatf("%s: edge %0d already passed", what, target));
          return;
        end
        while (int'(cycle) < target - 2) @(posedge clk);
        ctl_coef_sel_write(written[0]);
        if (int'(u_apb.last_end) != target)
          tb_error($sformatf(
                   "%s: write ended at edge %0d, aimed at %0d", what, u_apb.last_end, target));
        wait_cycles(2 * CTL_SWEEP_REACH + 2);

        // aim holds if the copy completed and the samples came where the reference saw them
        matched = ctl_strobe_pattern(anchor, stepped[0]) == ctl_sweep_pattern[stepped];
        // a copy completed at the setup edge is hidden by the write and never seen to rise
        if (target > anchor + ctl_sweep_new[stepped] + 1)
          matched &= ctl_new_edge.size() > stepped &&
              ctl_new_edge[stepped] == anchor + ctl_sweep_new[stepped];
        ctl_sweep_judge(stepped[0], anchor, target, written, matched, what);
        if (matched) judged++;
      end
      if (!matched)
        tb_error($sformatf("offset %0d: no run met the samples of the reference", offset));
    end
  tb_info($sformatf("%0d runs judged", judged));
endtask

// BANK LOCK AND THE TUNED SET
task automatic test_tune_ctl_lock();
  bit ok;
  ctl_bring_up(ok);
  if (!ok) return;
  ctl_config(0, 255, 200);
  ctl_bank0_prepare(3, 1);

  // before a run the selected bank is locked
  ctl_lock_check(0, 1, "before a run, bank 1 selected");

  // gain mode on bank 1, bank 0 with another denominator
  ctl_start(0, 0);
  ctl_lock_check(0, 1, "gain-mode run on bank 1, busy");
  ctl_expect_end(TUNE_CAUSE_NONE, int'(SET_TUNED), "gain-mode run on bank 1");
  ctl_check_copies(1, 256, "gain-mode run on bank 1");
  ctl_lock_check(0, 1, "after the run on bank 1, tuned set in use");

  // COEF_SEL outside a run deselects the tuned set
  ctl_coef_sel_write(0);
  ctl_expect_set(0, "COEF_SEL 0 after the run on bank 1");
  ctl_lock_check(1, 0, "bank 0 selected");

  // gain mode on bank 0
  ctl_start(0, 0);
  ctl_lock_check(1, 0, "gain-mode run on bank 0, busy");
  ctl_expect_end(TUNE_CAUSE_NONE, int'(SET_TUNED), "gain-mode run on bank 0");
  ctl_check_copies(0, 0, "gain-mode run on bank 0");
  ctl_lock_check(1, 0, "after the run on bank 0, tuned set in use");
  ctl_coef_sel_write(1);
  ctl_expect_set(1, "COEF_SEL 1 after the run on bank 0");

  // phase mode locks both banks
  ctl_bank0_prepare(3, 0);
  ctl_start(1, 128);
  ctl_lock_check(1, 1, "phase-mode run, busy");
  ctl_expect_end(TUNE_CAUSE_NONE, int'(SET_TUNED), "phase-mode run");
  ctl_check_copies(1, 128, "phase-mode run");
  ctl_lock_check(1, 1, "after the phase-mode run, tuned set in use");
  ctl_coef_sel_write(1);
  ctl_expect_set(1, "COEF_SEL 1 after the phase-mode run");
  ctl_lock_check(0, 1, "after the phase-mode run, bank 1 selected");

  // an aborted phase-mode run frees the banks it locked
  ctl_config(15, 255, 200);
  ctl_abort_begin(1, ok);
  if (!ok) return;
  ctl_lock_check(1, 1, "phase-mode run to be aborted, busy");
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT");
  ctl_expect_end(TUNE_ABORT_REQUEST, 1, "aborted phase-mode run");
  ctl_lock_check(0, 1, "after the aborted phase-mode run");
endtask

// TUNING REGISTERS
task automatic test_tune_ctl_pslverr();
  bit ok;
  addr_t config_addr[9];
  logic [31:0] config_mask[9];
  logic [31:0] config_value[9];
  config_addr = '{
      ADDR_TUNE_FREQ,
      ADDR_TUNE_AMP,
      ADDR_TUNE_AVG,
      ADDR_TUNE_SETTLE,
      ADDR_TUNE_PM_TARGET,
      ADDR_TUNE_GTOL,
      ADDR_TUNE_PTOL,
      ADDR_TUNE_MAX_ITER,
      ADDR_TUNE_TIMEOUT
  };
  config_mask = '{32'hFFFF, 32'h7FF, 32'h7, 32'hFF, 32'hFFFF, 32'hF, 32'hFFFF, 32'hFF, 32'hFFFF};

  // idle: fields, ranges and read-only registers
  for (int i = 0; i < 9; i++) begin
    logic [31:0] value;
    value = $urandom & config_mask[i];
    if (config_addr[i] == ADDR_TUNE_MAX_ITER && value == 0) value = 1;
    wr_expect(config_addr[i], value | ~config_mask[i], 0,
              "tuning register, bits outside the field");
    rd_expect(config_addr[i], value, '1, 0, "tuning register read back");
  end
  wr_expect(ADDR_TUNE_MAX_ITER, 7, 0, "TUNE_MAX_ITER 7");
  wr_expect(ADDR_TUNE_MAX_ITER, 0, 1, "TUNE_MAX_ITER 0");
  rd_expect(ADDR_TUNE_MAX_ITER, 7, '1, 0, "TUNE_MAX_ITER after a refused write");
  wr_expect(ADDR_TUNE_MAX_ITER, 255, 0, "TUNE_MAX_ITER 255");
  wr_expect(ADDR_TUNE_MAX_ITER, 1, 0, "TUNE_MAX_ITER 1");
  wr_expect(ADDR_TUNE_CTRL, (32'd256 << TUNE_CTRL_MIX_LSB) | (32'h1 << TUNE_CTRL_MODE), 0,
            "TUNE_CTRL MIX 256");
  rd_expect(ADDR_TUNE_CTRL, (32'd256 << TUNE_CTRL_MIX_LSB) | (32'h1 << TUNE_CTRL_MODE), '1, 0,
            "TUNE_CTRL read back");
  wr_expect(ADDR_TUNE_CTRL, 32'd257 << TUNE_CTRL_MIX_LSB, 1, "TUNE_CTRL MIX 257");
  wr_expect(ADDR_TUNE_CTRL, 32'd511 << TUNE_CTRL_MIX_LSB, 1, "TUNE_CTRL MIX 511");
  rd_expect(ADDR_TUNE_CTRL, (32'd256 << TUNE_CTRL_MIX_LSB) | (32'h1 << TUNE_CTRL_MODE), '1, 0,
            "TUNE_CTRL after refused writes");
  wr_expect(ADDR_TUNE_CTRL, 32'd0, 0, "TUNE_CTRL 0");
  for (addr_t a = ADDR_TUNE_STATUS; a <= ADDR_TUNE_B_BASE + 12; a += 4) begin
    wr_expect(a, '1, 1, "read-only tuning register");
    rd_expect(a, 0, '1, 0, "read-only tuning register after a write");
  end
  for (addr_t a = ADDR_TUNE_B_BASE + 16; a < ADDR_TUNE_B_BASE + 64; a += 4) begin
    wr_expect(a, '1, 1, "unmapped address after the tuning registers");
    rd_expect(a, 0, 0, 1, "unmapped address after the tuning registers");
  end
  for (int s = 0; s < 15; s++) begin
    bit err;
    u_apb.write_strb(ADDR_TUNE_FREQ, 32'd1234, 4'(s), err);
    if (!err) tb_error($sformatf("TUNE_FREQ write with PSTRB %h accepted", s));
  end

  // busy: every configuration write and TUNE_CTRL without ABORT refused
  ctl_bring_up(ok);
  if (!ok) return;
  for (int i = 0; i < 9; i++) begin
    bit err;
    u_apb.read(config_addr[i], config_value[i], err);
  end
  ctl_abort_begin(0, ok);
  if (!ok) return;
  for (int i = 0; i < 9; i++) begin
    wr_expect(config_addr[i], config_value[i] ^ 32'h1, 1, "tuning register while busy");
    rd_expect(config_addr[i], config_value[i], '1, 0, "tuning register after a refused write");
  end
  wr_expect(ADDR_TUNE_CTRL, 32'h1, 1, "TUNE_CTRL START while busy");
  wr_expect(ADDR_TUNE_CTRL, 32'h1 << TUNE_CTRL_MODE, 1, "TUNE_CTRL MODE while busy");
  wr_expect(ADDR_TUNE_CTRL, 32'd64 << TUNE_CTRL_MIX_LSB, 1, "TUNE_CTRL MIX while busy");
  rd_expect(ADDR_TUNE_STATUS, 32'h1, 32'hF7, 0, "busy after refused TUNE_CTRL writes");
  for (addr_t a = ADDR_TUNE_STATUS; a <= ADDR_TUNE_B_BASE + 12; a += 4)
    wr_expect(a, '1, 1, "read-only tuning register while busy");
  wr_expect(ADDR_TUNE_CTRL, 32'h2, 0, "TUNE_CTRL ABORT while busy");
  ctl_expect_end(TUNE_ABORT_REQUEST, 1, "ABORT after the refusals");

  // after the run every configuration register takes writes again
  for (int i = 0; i < 9; i++) begin
    wr_expect(config_addr[i], config_value[i], 0, "tuning register after the run");
    rd_expect(config_addr[i], config_value[i], '1, 0, "tuning register after the run");
  end
endtask

// RESET IN A RUN
task automatic ctl_reset_values_check(input string what);
  addr_t addr[25];
  logic [31:0] value[25];
  addr = '{
      ADDR_TUNE_CTRL,
      ADDR_TUNE_FREQ,
      ADDR_TUNE_AMP,
      ADDR_TUNE_AVG,
      ADDR_TUNE_SETTLE,
      ADDR_TUNE_PM_TARGET,
      ADDR_TUNE_GTOL,
      ADDR_TUNE_PTOL,
      ADDR_TUNE_MAX_ITER,
      ADDR_TUNE_TIMEOUT,
      ADDR_TUNE_STATUS,
      ADDR_TUNE_K,
      ADDR_TUNE_MIX,
      ADDR_TUNE_MAG_U,
      ADDR_TUNE_MAG_D,
      ADDR_TUNE_MARGIN,
      ADDR_TUNE_B_BASE,
      ADDR_TUNE_B_BASE + 4,
      ADDR_TUNE_B_BASE + 8,
      ADDR_TUNE_B_BASE + 12,
      ADDR_COMP_STATUS,
      ADDR_IRQ_STATUS,
      ADDR_COEF_SEL,
      ADDR_IRQ_ENABLE,
      ADDR_CTRL
  };
  value = '{
      TUNE_CTRL_RESET,
      TUNE_FREQ_RESET,
      TUNE_AMP_RESET,
      TUNE_AVG_RESET,
      TUNE_SETTLE_RESET,
      TUNE_PM_TARGET_RESET,
      TUNE_GTOL_RESET,
      TUNE_PTOL_RESET,
      TUNE_MAX_ITER_RESET,
      TUNE_TIMEOUT_RESET,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      CTRL_RESET
  };
  foreach (addr[i]) rd_expect(addr[i], value[i], '1, 0, what);
  if (dut.u_comp.o_set_active != SET_BANK0)
    tb_error($sformatf("%s: o_set_active %0d", what, dut.u_comp.o_set_active));
  if (irq !== 1'b0) tb_error($sformatf("%s: o_irq high", what));
endtask

task automatic test_tune_ctl_reset();
  bit ok;
  bit err;
  logic [31:0] data;
  ctl_bring_up(ok);
  if (!ok) return;
  ctl_config(15, 255, 200);
  wr_expect(ADDR_TUNE_AMP, 100, 0, "TUNE_AMP");
  ctl_abort_begin(1, ok);
  if (!ok) return;

  // the setup phase in the last reset cycle, the access phase right after edge 0
  ctl_mon_on = 0;
  rst_n <= 0;
  wait_cycles(5);
  fork
    begin
      rst_n <= 1;
      u_apb.read(ADDR_TUNE_STATUS, data, err);
    end
  join
  if (err || data !== 0)
    tb_error($sformatf("first read after reset: err %0d TUNE_STATUS 0x%08h", err, data));
  if (u_apb.last_end != 1)
    tb_error($sformatf("first transfer ended at edge %0d, expected 1", u_apb.last_end));
  ctl_reset_values_check("after a reset in a run");

  // a start in the first cycle after reset is refused, the rail being off
  rst_n <= 0;
  wait_cycles(5);
  fork
    begin
      rst_n <= 1;
      u_apb.write(ADDR_TUNE_CTRL, 32'h1, err);
    end
  join
  if (err) tb_error("start in the first cycle after reset: PSLVERR");
  rd_expect(ADDR_TUNE_STATUS, (32'(TUNE_REFUSE_RAIL) << TUNE_STATUS_CAUSE_LSB) | 32'h2, 32'hFFFF, 0,
            "start in the first cycle after reset");
  rd_expect(ADDR_COMP_STATUS, 32'(SET_BANK0), 32'h3, 0, "start in the first cycle after reset");
endtask

// DISPATCH
task automatic run_tune_ctl_test(input string name, output bit found);
  found = 1;
  ctl_mon_on = 0;
  ctl_monitor_errors = 0;
  ctl_followed = 0;
  ctl_changes = 0;
  ctl_takes = 0;
  u_apb.gap = 1;
  case (name)
    "tune_ctl_refuse": test_tune_ctl_refuse();
    "tune_ctl_abort_request": test_tune_ctl_abort_request();
    "tune_ctl_abort_ramp": test_tune_ctl_abort_ramp();
    "tune_ctl_abort_commit": test_tune_ctl_abort_commit();
    "tune_ctl_abort_transient": test_tune_ctl_abort_transient();
    "tune_ctl_abort_en": test_tune_ctl_abort_en();
    "tune_ctl_abort_fault": test_tune_ctl_abort_fault();
    "tune_ctl_abort_timeout": test_tune_ctl_abort_timeout();
    "tune_ctl_abort_window": test_tune_ctl_abort_window();
    "tune_ctl_abort_limit_k": test_tune_ctl_abort_limit_k();
    "tune_ctl_coef_sel": test_tune_ctl_coef_sel();
    "tune_ctl_coef_sel_knob": test_tune_ctl_coef_sel_knob();
    "tune_ctl_coef_sel_sweep": test_tune_ctl_coef_sel_sweep();
    "tune_ctl_lock": test_tune_ctl_lock();
    "tune_ctl_pslverr": test_tune_ctl_pslverr();
    "tune_ctl_reset": test_tune_ctl_reset();
    default: found = 0;
  endcase
  if (found)
    tb_info($sformatf(
            "tuning monitor: %0d samples followed, %0d set changes, %0d takes, %0d errors",
            ctl_followed,
            ctl_changes,
            ctl_takes,
            ctl_monitor_errors
            ));
endtask
