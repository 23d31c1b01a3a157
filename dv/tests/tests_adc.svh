// CURRENT-ADC WATCH
// Each phase's sample requests come from the master periods of the reference model, and the
// strobe rule is replayed from the gate edges at the ports. Every edge is compared: a strobe
// is due at the first edge e at or after a waiting request with no gate edge of its phase in
// edges e - IADC_BLANK to e - 1, and requests that meet while one waits share one strobe.
// A request at time (c, f, s) is raised at edge c, like a gate event.
typedef struct {
  longint at;
  bit shed;
} adc_request_t;

bit adc_watch;
bit adc_begun;
bit adc_req_ceil;  // +ADC_REQ_CEIL takes the first edge at or after the request time
bit adc_same_edge;  // +ADC_SAME_EDGE lets a gate edge block a strobe at its own edge
bit adc_trace;  // +ADC_TRACE prints every strobe
int unsigned adc_index;
adc_request_t adc_requests[NUM_PHASES][$];
longint adc_starts[$];  // period start edges, each with an error strobe of phase 0
bit adc_waiting[NUM_PHASES];
longint adc_wait_from[NUM_PHASES];
bit adc_wait_shed[NUM_PHASES];
longint adc_last_edge[NUM_PHASES];
bit adc_hs_q[NUM_PHASES];
bit adc_ls_q[NUM_PHASES];
int adc_blank_old = int'(IADC_BLANK_RESET);
int adc_blank_new = int'(IADC_BLANK_RESET);
longint adc_blank_edge = -1;  // edge that ended the newest IADC_BLANK write
longint adc_blank_ends[$];  // edges that ended IADC_BLANK writes, oldest first
int adc_blank_values[$];  // the value each of them wrote
// The blank running at an IADC_BLANK write is taken at the old or the new value until the
// phase's next gate edge, unless adc_blank_strict is set. Strictly, a blank keeps the value
// in force in the cycle after the gate edge that started it.
bit adc_blank_strict;
bit adc_loose[NUM_PHASES];
longint adc_loose_taken;
longint adc_valid_edge[NUM_PHASES];  // newest edge that took a current sample

// statistics while watching
longint adc_strobes[NUM_PHASES];
longint adc_served;
longint adc_waited;
longint adc_joins;
longint adc_shed_served;
longint adc_longest;
longint adc_starts_checked;
int adc_errors;

function automatic void adc_error(string msg);
  adc_errors++;
  tvr_tb_pkg::tb_error(msg);
endfunction

function automatic void adc_push(int k, longint at, bit shed);
  adc_request_t request;
  int i;
  request.at   = at;
  request.shed = shed;
  for (i = 0; i < adc_requests[k].size(); i++) if (adc_requests[k][i].at > at) break;
  adc_requests[k].insert(i, request);
endfunction

// Requests of a new master period starting at t0 (fine steps).
function automatic void adc_period(longint t0, longint period, int count);
  longint t;
  for (int k = 0; k < NUM_PHASES; k++) begin
    t = 16 * t0 + 8 * period;
    if (k < count) t += tvr_ref_pkg::offset(k, period, count);
    adc_push(k, adc_req_ceil ? ((t + 511) >>> 9) : (t >>> 9), k >= count);
  end
  adc_starts.push_back(t0 >>> 5);
endfunction

always @(negedge clk) begin
  longint e;
  int blank;
  bit due;
  bit due_old;
  bit seen;
  if (tvr_ref_pkg::ref_cycle < 0) begin
    adc_begun = 0;
  end else begin
    e = tvr_ref_pkg::ref_cycle;
    if (!adc_begun || tvr_ref_pkg::model.index != adc_index) begin
      if (!adc_begun) begin
        adc_req_ceil = $test$plusargs("ADC_REQ_CEIL");
        adc_same_edge = $test$plusargs("ADC_SAME_EDGE");
        adc_trace = $test$plusargs("ADC_TRACE");
        for (int k = 0; k < NUM_PHASES; k++) begin
          adc_requests[k].delete();
          adc_waiting[k] = 0;
          adc_last_edge[k] = -100000;
          adc_hs_q[k] = 0;
          adc_ls_q[k] = 0;
          adc_valid_edge[k] = -1;
        end
        adc_starts.delete();
      end
      adc_begun = 1;
      adc_index = tvr_ref_pkg::model.index;
      adc_period(tvr_ref_pkg::model.t0_next - tvr_ref_pkg::model.active.period,
                 tvr_ref_pkg::model.active.period, tvr_ref_pkg::model.active.phase_cnt);
    end

    // period starts
    while (adc_starts.size() > 0 && adc_starts[0] <= e) begin
      if (adc_watch && adc_starts[0] == e) begin
        adc_starts_checked++;
        if (eadc_strobe !== 1'b1)
          adc_error($sformatf("no error strobe at the period start at edge %0d", e));
      end
      void'(adc_starts.pop_front());
    end

    blank = (e > adc_blank_edge) ? adc_blank_new : adc_blank_old;
    for (int k = 0; k < NUM_PHASES; k++) begin
      // requests
      while (adc_requests[k].size() > 0 && adc_requests[k][0].at <= e) begin
        if (adc_waiting[k]) begin
          if (adc_watch) adc_joins++;
        end else begin
          adc_waiting[k]   = 1;
          adc_wait_from[k] = adc_requests[k][0].at;
          adc_wait_shed[k] = adc_requests[k][0].shed;
        end
        void'(adc_requests[k].pop_front());
      end

      // strobe rule
      if (adc_same_edge && (hs_en[k] !== adc_hs_q[k] || ls_en[k] !== adc_ls_q[k]))
        adc_last_edge[k] = e;
      if (adc_blank_strict) blank = adc_blank_at(adc_last_edge[k]);
      due = adc_waiting[k] && (e - adc_last_edge[k] > longint'(blank));
      due_old = adc_waiting[k] && (e - adc_last_edge[k] > longint'(adc_blank_old));
      if (adc_loose[k] && e > adc_blank_edge && due != due_old) begin
        if (adc_watch && iadc_strobe[k] === due_old) adc_loose_taken++;
        due = iadc_strobe[k] === 1'b1;
      end
      seen = iadc_strobe[k] === 1'b1;
      if (adc_trace && (seen || due))
        $display(
            "[%0d] adc: phase %0d strobe %0d due %0d, request %0d, last gate edge %0d",
            e,
            k,
            seen,
            due,
            adc_waiting[k] ? adc_wait_from[k] : -1,
            adc_last_edge[k]
        );
      if (adc_watch) begin
        if (seen) adc_strobes[k]++;
        if (due && !seen)
          adc_error($sformatf(
                    "phase %0d: no strobe at edge %0d, request at %0d, last gate edge %0d, IADC_BLANK %0d",
                    k,
                    e,
                    adc_wait_from[k],
                    adc_last_edge[k],
                    blank
                    ));
        else if (seen && !due)
          adc_error($sformatf(
                    "phase %0d: strobe at edge %0d, %0s, last gate edge %0d, IADC_BLANK %0d",
                    k,
                    e,
                    adc_waiting[k] ? $sformatf(
                        "request at %0d", adc_wait_from[k]
                    ) : "no request waiting",
                    adc_last_edge[k],
                    blank
                    ));
        if (due && seen) begin
          adc_served++;
          if (e > adc_wait_from[k]) adc_waited++;
          if (adc_wait_shed[k]) adc_shed_served++;
          if (e - adc_wait_from[k] > adc_longest) adc_longest = e - adc_wait_from[k];
        end
      end
      if (due || seen) adc_waiting[k] = 0;

      // gate edges, seen by the rule from the next edge on
      if (hs_en[k] !== adc_hs_q[k] || ls_en[k] !== adc_ls_q[k]) begin
        adc_last_edge[k] = e;
        if (e > adc_blank_edge) adc_loose[k] = 0;
      end
      adc_hs_q[k] = hs_en[k];
      adc_ls_q[k] = ls_en[k];
      if (iadc_valid[k] === 1'b1) adc_valid_edge[k] = e + 1;
    end
  end
end

task automatic adc_arm();
  adc_served = 0;
  adc_waited = 0;
  adc_joins = 0;
  adc_shed_served = 0;
  adc_longest = 0;
  adc_starts_checked = 0;
  adc_loose_taken = 0;
  for (int k = 0; k < NUM_PHASES; k++) adc_strobes[k] = 0;
  @(negedge clk);
  adc_watch = 1;
endtask

task automatic adc_disarm(input longint min_served);
  adc_watch = 0;
  $display(
      "adc: %0d strobes against the rule, %0d after a wait (longest %0d cycles), %0d joined requests, %0d on shed phases, %0d period starts, %0d edges on the old IADC_BLANK",
      adc_served, adc_waited, adc_longest, adc_joins, adc_shed_served, adc_starts_checked,
      adc_loose_taken);
  if (adc_served < min_served)
    ref_fail($sformatf("only %0d strobes checked, expected at least %0d", adc_served, min_served));
  if (tvr_ref_pkg::model.ambiguous != 0) ref_fail("a commit fell within the table time");
endtask

// IADC_BLANK in force in the cycle after edge g
function automatic int adc_blank_at(input longint g);
  for (int i = adc_blank_ends.size() - 1; i >= 0; i--)
  if (adc_blank_ends[i] <= g) return adc_blank_values[i];
  return int'(IADC_BLANK_RESET);
endfunction

// The rule takes the new value from the edge after the one that ends the write.
task automatic adc_blank_set(input int blank);
  ref_wr(ADDR_IADC_BLANK, blank);
  adc_blank_old  = adc_blank_new;
  adc_blank_new  = blank;
  adc_blank_edge = longint'(u_apb.last_end);
  adc_blank_ends.push_back(adc_blank_edge);
  adc_blank_values.push_back(blank);
  for (int k = 0; k < NUM_PHASES; k++) adc_loose[k] = !adc_blank_strict;
endtask

task automatic adc_periods(input int period, input int count);
  ref_cycles(count * ref_period_cycles(period));
endtask

// BLANKING SWEEP
// IADC_BLANK 0, reset and 255 at 1, half and every phase, with duties that put the high-side
// turn-off before, near and after the request.
task automatic adc_test_blank(input int period, input bit dual);
  int counts[3];
  int blanks[3] = '{0, int'(IADC_BLANK_RESET), 255};
  int duties[4] = '{'h0800, 'h7000, 'h7C00, 'hC000};
  counts[0] = 1;
  counts[1] = (NUM_PHASES > 2) ? int'(NUM_PHASES) / 2 : 1;
  counts[2] = int'(NUM_PHASES);
  ref_wr(ADDR_PWM_MODE, 32'(dual) << MODE_DUAL_EDGE);
  ref_start_open_loop(period, NUM_PHASES, duties[0]);
  if (ref_failed) return;
  adc_periods(period, 3);
  adc_arm();
  foreach (counts[c]) begin
    ref_after_commit();
    ref_wr(ADDR_PHASE_CNT, counts[c]);
    ref_after_commit();
    foreach (blanks[b]) begin
      adc_blank_set(blanks[b]);
      foreach (duties[d]) begin
        ref_wr(ADDR_DUTY_OL, duties[d]);
        adc_periods(period, 5);
      end
    end
  end
  adc_blank_set(int'(IADC_BLANK_RESET));
  adc_periods(period, 3);
  adc_disarm(longint'(NUM_PHASES) * 60);
  if (adc_waited == 0) ref_fail("no request waited for blanking");
  if (NUM_PHASES > 1 && adc_shed_served == 0) ref_fail("no shed phase was sampled");
endtask

// CORRECTED CURRENTS
int adc_offset[NUM_PHASES];
int adc_gain  [NUM_PHASES];

function automatic int adc_corrected(int k, int raw);
  longint value;
  value = ((longint'(raw) - longint'(adc_offset[k])) * longint'(adc_gain[k])) >>> IGAIN_FRAC;
  if (value > 32767) value = 32767;
  if (value < -32768) value = -32768;
  return int'(value);
endfunction

task automatic adc_correction_write();
  for (int k = 0; k < NUM_PHASES; k++) begin
    ref_wr(ADDR_IOFFSET_BASE + 12'(4 * k), 32'(adc_offset[k]) & 32'h3FF);
    ref_wr(ADDR_IGAIN_BASE + 12'(4 * k), 32'(adc_gain[k]));
  end
endtask

// Phase and total currents against the codes in force, with IFILT_SHIFT 0 so that Ifilt
// is the corrected value of the newest sample.
task automatic adc_expect_currents(input int codes[NUM_PHASES], input string what);
  logic [31:0] data;
  int total = 0;
  int value;
  for (int k = 0; k < NUM_PHASES; k++) begin
    value = adc_corrected(k, codes[k]);
    total += value;
    ref_rd(ADDR_IPHASE_BASE + 12'(4 * k), data);
    if (int'(signed'(data[15:0])) != value)
      adc_error($sformatf(
                "%s: IPHASE%0d reads %0d, expected %0d from code %0d",
                what,
                k,
                int'(signed'(data[15:0])),
                value,
                codes[k]
                ));
  end
  ref_rd(ADDR_ITOTAL, data);
  if (int'(signed'(data[19:0])) != total)
    adc_error($sformatf("%s: ITOTAL reads %0d, expected %0d", what, int'(signed'(data[19:0])), total
              ));
endtask

// BLANKING LONGER THAN EVERY EDGE-FREE INTERVAL
// At 2 MHz with a short pulse and IADC_BLANK 255 no switching phase is strobed. The codes
// change meanwhile, phase 0 to full scale, so the held currents and the untouched ISAT show
// that no sample was taken. Dropping to one phase stops the others, which then get one
// strobe each, and a 250 kHz period gives phase 0 an interval long enough.
task automatic adc_test_long();
  int held[NUM_PHASES];
  int fresh[NUM_PHASES];
  longint strobes[NUM_PHASES];
  logic [31:0] data;
  for (int k = 0; k < NUM_PHASES; k++) begin
    adc_offset[k] = 0;
    adc_gain[k] = int'(IGAIN_RESET);
    held[k] = 200 + 8 * k;
    fresh[k] = 600 + 8 * k;
    u_iadc.code_force[k] = held[k];
  end
  fresh[0] = 1023;
  ref_wr(ADDR_IFILT_SHIFT, 0);
  ref_start_open_loop(6800, NUM_PHASES, 'h0800);
  if (ref_failed) return;
  adc_periods(6800, 4);
  adc_arm();
  adc_periods(6800, 4);
  adc_expect_currents(held, "before the long blank");
  ref_wr(ADDR_ISAT, (1 << NUM_PHASES) - 1);

  adc_blank_set(255);
  adc_periods(6800, 2);
  for (int k = 0; k < NUM_PHASES; k++) begin
    strobes[k] = adc_strobes[k];
    u_iadc.code_force[k] = fresh[k];
  end
  adc_periods(6800, 20);
  for (int k = 0; k < NUM_PHASES; k++)
    if (adc_strobes[k] != strobes[k])
      adc_error($sformatf(
                "phase %0d: %0d strobes while the blank outlasts every interval",
                k,
                adc_strobes[k] - strobes[k]
                ));
  adc_expect_currents(held, "while the blank lasts");
  ref_rd(ADDR_ISAT, data);
  if (data != 0) adc_error($sformatf("ISAT reads 0x%0h while phase 0 is not sampled", data));
  if (adc_joins == 0) adc_error("no request joined a waiting one");

  // the dropped phases stop switching
  ref_after_commit();
  ref_wr(ADDR_PHASE_CNT, 1);
  for (int k = 0; k < NUM_PHASES; k++) strobes[k] = adc_strobes[k];
  adc_periods(6800, 6);
  for (int k = 1; k < NUM_PHASES; k++) begin
    if (adc_strobes[k] == strobes[k])
      adc_error($sformatf("phase %0d: no strobe after it stopped switching", k));
    held[k] = fresh[k];
  end
  if (adc_strobes[0] != strobes[0]) adc_error("phase 0: strobe while it still switches");
  adc_expect_currents(held, "after the drop");

  // a period with intervals long enough for phase 0
  ref_after_commit();
  ref_wr(ADDR_PERIOD, 54400);
  adc_periods(54400, 3);
  if (adc_strobes[0] == strobes[0]) adc_error("phase 0: no strobe at 250 kHz");
  adc_expect_currents(fresh, "at 250 kHz");
  ref_rd(ADDR_ISAT, data);
  if (data != 1) adc_error($sformatf("ISAT reads 0x%0h after phase 0 took code 1023", data));
  adc_disarm(longint'(NUM_PHASES) * 10);
endtask

// SATURATION FLAGS
// Every phase's code is held by the converter model, except the saturated one at the low end,
// which the model's offset drives to 0 through the plant path.
task automatic adc_sat_setup(input int sat, output int codes[NUM_PHASES]);
  for (int k = 0; k < NUM_PHASES; k++) begin
    adc_offset[k] = k - 3;
    adc_gain[k] = 4096 + 37 * k;
    codes[k] = 300 + 16 * k;
    u_iadc.code_force[k] = codes[k];
  end
  ref_wr(ADDR_IFILT_SHIFT, 0);
  ref_wr(ADDR_TELEM_CFG, 1);
  adc_correction_write();
endtask

function automatic void adc_irq_expect(input bit level, input string what);
  if (irq !== level) adc_error($sformatf("%s: o_irq is %b, expected %0d", what, irq, level));
endfunction

task automatic adc_test_sat(input bit high);
  int sat = int'(NUM_PHASES) - 2;
  int codes[NUM_PHASES];
  int total = 0;
  int value;
  int waited;
  logic [31:0] data;
  adc_sat_setup(sat, codes);
  // a negative corrected value at the low end, near the top of the range at the high end
  adc_offset[sat] = high ? -200 : 20;
  adc_gain[sat]   = high ? 'hFFFF : 5000;
  adc_correction_write();
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1000);
  if (ref_failed) return;
  adc_periods(PERIOD_RESET, 4);
  ref_wr(ADDR_ISAT, (1 << NUM_PHASES) - 1);
  ref_wr(ADDR_IRQ_STATUS, 'h1FF);
  ref_rd(ADDR_ISAT, data);
  if (data != 0) adc_error($sformatf("ISAT reads 0x%0h before saturation", data));
  adc_expect_currents(codes, "before saturation");

  if (high) begin
    codes[sat] = 1023;
    u_iadc.code_force[sat] = 1023;
  end else begin
    codes[sat] = 0;
    tvr_tb_pkg::iadc_offset[sat] = -400.0;
    u_iadc.code_force[sat] = -1;
  end
  adc_periods(PERIOD_RESET, 3);
  ref_rd(ADDR_ISAT, data);
  if (data != (1 << sat)) adc_error($sformatf("ISAT reads 0x%0h, expected 0x%0h", data, 1 << sat));
  ref_rd(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_ISAT]) adc_error("IRQ_STATUS.ISAT clear after a saturated sample");
  adc_irq_expect(0, "ISAT not enabled");
  ref_wr(ADDR_IRQ_ENABLE, 1 << IRQ_ISAT);
  ref_cycles(3);
  adc_irq_expect(1, "ISAT enabled");
  ref_wr(ADDR_IRQ_ENABLE, 0);
  ref_cycles(3);
  adc_irq_expect(0, "ISAT disabled again");
  ref_wr(ADDR_IRQ_ENABLE, 1 << IRQ_ISAT);

  // the saturated sample in the currents, the telemetry and the average OCP
  adc_expect_currents(codes, "saturated");
  adc_periods(PERIOD_RESET, 6);
  for (int k = 0; k < NUM_PHASES; k++) begin
    value = adc_corrected(k, codes[k]);
    total += value;
    ref_rd(ADDR_TELEM_PH_I_BASE + 12'(4 * k), data);
    if (int'(signed'(data[15:0])) != value)
      adc_error($sformatf(
                "TELEM_PH_I%0d reads %0d, expected %0d", k, int'(signed'(data[15:0])), value));
    ref_rd(ADDR_TELEM_PH_MIN_BASE + 12'(4 * k), data);
    if (int'(signed'(data[15:0])) != value)
      adc_error($sformatf(
                "TELEM_PH_MIN%0d reads %0d, expected %0d", k, int'(signed'(data[15:0])), value));
    ref_rd(ADDR_TELEM_PH_MAX_BASE + 12'(4 * k), data);
    if (int'(signed'(data[15:0])) != value)
      adc_error($sformatf(
                "TELEM_PH_MAX%0d reads %0d, expected %0d", k, int'(signed'(data[15:0])), value));
  end
  ref_rd(ADDR_TELEM_IOUT, data);
  if (int'(signed'(data[19:0])) != total)
    adc_error($sformatf("TELEM_IOUT reads %0d, expected %0d", int'(signed'(data[19:0])), total));
  $display("adc: saturated phase %0d, code %0d, corrected %0d, total %0d", sat, codes[sat],
           adc_corrected(sat, codes[sat]), total);

  // clear while the phase stays saturated, then after it recovers
  ref_wr(ADDR_ISAT, 1 << sat);
  ref_wr(ADDR_IRQ_STATUS, 1 << IRQ_ISAT);
  adc_periods(PERIOD_RESET, 2);
  ref_rd(ADDR_ISAT, data);
  if (data != (1 << sat))
    adc_error($sformatf("ISAT reads 0x%0h with the phase still saturated", data));
  ref_rd(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_ISAT]) adc_error("IRQ_STATUS.ISAT clear with the phase still saturated");
  adc_irq_expect(1, "phase still saturated");
  if (high) u_iadc.code_force[sat] = 500;
  else tvr_tb_pkg::iadc_offset[sat] = 0.0;
  adc_periods(PERIOD_RESET, 2);
  ref_wr(ADDR_ISAT, (1 << NUM_PHASES) - 1);
  ref_cycles(3);
  ref_rd(ADDR_ISAT, data);
  if (data != 0) adc_error($sformatf("ISAT reads 0x%0h after the clear", data));
  ref_wr(ADDR_IRQ_STATUS, 1 << IRQ_ISAT);
  ref_cycles(3);
  ref_rd(ADDR_IRQ_STATUS, data);
  if (data[IRQ_ISAT]) adc_error("IRQ_STATUS.ISAT set after its clear");
  adc_irq_expect(0, "IRQ_STATUS.ISAT cleared");
  if (high) u_iadc.code_force[sat] = 1023;
  else tvr_tb_pkg::iadc_offset[sat] = -400.0;
  adc_periods(PERIOD_RESET, 3);
  if (total <= 1) begin
    adc_error($sformatf("total %0d leaves no average-OCP threshold below it", total));
    return;
  end

  // AOCP_THR at the total must not trip, one below it must
  ref_wr(ADDR_AOCP_DEB, 20);
  ref_wr(ADDR_AOCP_THR, total);
  ref_wr(ADDR_PROT_EN, 1 << PROT_AOCP);
  adc_periods(PERIOD_RESET, 4);
  if (fault !== 1'b0) begin
    adc_error($sformatf("average OCP tripped with AOCP_THR at the total %0d", total));
    return;
  end
  ref_wr(ADDR_AOCP_THR, total - 1);
  waited = 0;
  while (fault !== 1'b1 && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  if (fault !== 1'b1 || waited > 40)
    adc_error($sformatf(
              "average OCP %0s %0d cycles after AOCP_THR went below the total",
              fault === 1'b1 ? "tripped" : "not tripped",
              waited
              ));
  ref_rd(ADDR_FAULT_LOG, data);
  if (data[3:0] != 4'(FLT_AOCP) || !data[16])
    adc_error($sformatf("FAULT_LOG reads 0x%0h, expected average OCP", data));
  $display("adc: average OCP %0d cycles after AOCP_THR %0d", waited, total - 1);
endtask

// CLEAR AGAINST A SATURATED SAMPLE
// One phase stays at code 1023. Reads return the state after the edge before their setup
// edge, which gives the set edge of ISAT and of IRQ_STATUS.ISAT after the sample edge, and
// o_irq is timed against the latter. Clears of each bit then end from two edges before to
// two edges after the set edge of a later sample.
task automatic adc_next_sample(input int sat, output longint next);
  longint first;
  first = adc_valid_edge[sat];
  while (adc_valid_edge[sat] == first) @(negedge clk);
  first = adc_valid_edge[sat];
  while (adc_valid_edge[sat] == first) @(negedge clk);
  next = 2 * adc_valid_edge[sat] - first;
endtask

task automatic adc_access_at(input longint setup, input bit write, input logic [11:0] addr,
                             input logic [31:0] value, output logic [31:0] data);
  while (longint'(tvr_tb_pkg::cycle) < setup - 1) @(posedge clk);
  if (write) ref_wr(addr, value);
  else ref_rd(addr, data);
  if (longint'(u_apb.last_end) != setup + 1)
    adc_error($sformatf("access ended at edge %0d, not %0d", u_apb.last_end, setup + 1));
endtask

function automatic void adc_sample_at(input int sat, input longint next);
  if (adc_valid_edge[sat] != next)
    adc_error($sformatf("sample at edge %0d, predicted %0d", adc_valid_edge[sat], next));
endfunction

// Edge after the sample edge at which a read first sees the bit, one probe per sample.
task automatic adc_set_lag(input int sat, input logic [11:0] addr, input int bit_index,
                           output longint lag);
  longint next;
  logic [31:0] data;
  lag = -1;
  for (int o = 1; o < 12 && lag < 0; o++) begin
    adc_next_sample(sat, next);
    ref_cycles(40);
    ref_wr(addr, 1 << bit_index);
    adc_access_at(next + longint'(o), 0, addr, 0, data);
    adc_sample_at(sat, next);
    if (data[bit_index]) lag = longint'(o) - 1;
  end
  if (lag < 0)
    adc_error($sformatf("bit %0d of 0x%03h not set within 10 edges of a sample", bit_index, addr));
endtask

task automatic adc_test_sat_clear();
  int sat = 1;
  int codes[NUM_PHASES];
  longint next;
  longint lag_irq;
  longint lag_isat;
  longint delay = -1;
  longint set_edge;
  longint clear_edge;
  int lows;
  int expected;
  int d;
  logic [31:0] data;
  adc_sat_setup(sat, codes);
  ref_start_open_loop(PERIOD_RESET, NUM_PHASES, 'h1000);
  if (ref_failed) return;
  u_iadc.code_force[sat] = 1023;
  ref_wr(ADDR_IRQ_ENABLE, 1 << IRQ_ISAT);
  adc_periods(PERIOD_RESET, 3);
  adc_set_lag(sat, ADDR_ISAT, sat, lag_isat);
  adc_set_lag(sat, ADDR_IRQ_STATUS, IRQ_ISAT, lag_irq);
  if (lag_isat < 0 || lag_irq < 0) return;

  // o_irq after the set edge of IRQ_STATUS.ISAT
  for (int i = 0; i < 3; i++) begin
    adc_next_sample(sat, next);
    ref_cycles(40);
    ref_wr(ADDR_IRQ_STATUS, 1 << IRQ_ISAT);
    ref_cycles(3);
    adc_irq_expect(0, "after the clear");
    while (irq !== 1'b1 && longint'(tvr_tb_pkg::cycle) < next + 200) @(negedge clk);
    adc_sample_at(sat, next);
    if (irq !== 1'b1) begin
      adc_error("no interrupt from the next saturated sample");
      return;
    end
    if (delay >= 0 && longint'(tvr_tb_pkg::cycle) - next - lag_irq != delay)
      adc_error($sformatf(
                "o_irq rose %0d edges after IRQ_STATUS.ISAT, %0d before",
                longint'(tvr_tb_pkg::cycle) - next - lag_irq,
                delay
                ));
    delay = longint'(tvr_tb_pkg::cycle) - next - lag_irq;
  end
  $display("adc: ISAT set %0d and IRQ_STATUS.ISAT %0d edges after the sample edge, o_irq %0d later",
           lag_isat, lag_irq, delay);
  if (delay < 0 || delay > 1)
    adc_error($sformatf("o_irq follows IRQ_STATUS %0d edges late", delay));

  // IRQ_STATUS.ISAT clears, seen on o_irq edge by edge
  for (int i = 0; i < 10; i++) begin
    d = i % 5 - 2;
    adc_next_sample(sat, next);
    set_edge   = next + lag_irq;
    clear_edge = set_edge + longint'(d);
    adc_access_at(clear_edge - 1, 1, ADDR_IRQ_STATUS, 1 << IRQ_ISAT, data);
    lows = 0;
    expected = 0;
    for (longint n = clear_edge + 1; n <= clear_edge + 10; n++) begin
      @(negedge clk);
      if (irq !== 1'b1) lows++;
      if (d != 0 && n - delay >= clear_edge && (d > 0 || n - delay < set_edge)) expected++;
    end
    adc_sample_at(sat, next);
    ref_rd(ADDR_IRQ_STATUS, data);
    $display("adc: IRQ_STATUS clear %0d edges from the set edge, o_irq low for %0d cycles", d,
             lows);
    if (lows != expected)
      adc_error($sformatf(
                "IRQ_STATUS clear %0d edges from the set edge: o_irq low for %0d, not %0d",
                d,
                lows,
                expected
                ));
    if (data[IRQ_ISAT] != (d <= 0))
      adc_error($sformatf(
                "IRQ_STATUS clear %0d edges from the set edge: IRQ_STATUS.ISAT reads %0d",
                d,
                data[IRQ_ISAT]
                ));
  end

  // ISAT clears
  for (int i = 0; i < 10; i++) begin
    d = i % 5 - 2;
    adc_next_sample(sat, next);
    adc_access_at(next + lag_isat + longint'(d) - 1, 1, ADDR_ISAT, 1 << sat, data);
    ref_cycles(4);
    adc_sample_at(sat, next);
    ref_rd(ADDR_ISAT, data);
    $display("adc: ISAT clear %0d edges from the set edge, ISAT 0x%0h", d, data);
    if (data != ((d <= 0) ? (1 << sat) : 0))
      adc_error($sformatf("ISAT clear %0d edges from the set edge: ISAT reads 0x%0h", d, data));
  end
endtask

// IADC_BLANK WRITES DURING A BLANK
// Dual edge at 250 kHz with a short pulse centres the pulse on the request, so writes that
// alternate 255 and 16 meet blanks in progress. A blank keeps the value it started with, and
// the new value applies from the phase's next gate edge.
task automatic adc_test_blank_write();
  adc_blank_strict = 1;
  ref_wr(ADDR_PWM_MODE, 1 << MODE_DUAL_EDGE);
  ref_start_open_loop(54400, NUM_PHASES, 'h0800);
  if (ref_failed) return;
  adc_periods(54400, 2);
  adc_arm();
  for (int i = 0; i < 60; i++) begin
    ref_cycles(89);
    adc_blank_set((i % 2 == 0) ? 255 : 16);
  end
  adc_periods(54400, 2);
  adc_disarm(longint'(NUM_PHASES) * 2);
endtask

task automatic run_adc_test(input string name, output bit found);
  found = 1;
  ref_failed = 0;
  ref_reason = "";
  case (name)
    "adc_blank_250k_te": adc_test_blank(54400, 0);
    "adc_blank_250k_dual": adc_test_blank(54400, 1);
    "adc_blank_1m_te": adc_test_blank(13600, 0);
    "adc_blank_1m_dual": adc_test_blank(13600, 1);
    "adc_blank_2m_te": adc_test_blank(6800, 0);
    "adc_blank_2m_dual": adc_test_blank(6800, 1);
    "adc_blank_long": adc_test_long();
    "adc_sat_high": adc_test_sat(1);
    "adc_sat_low": adc_test_sat(0);
    "adc_sat_clear": adc_test_sat_clear();
    "adc_blank_write": adc_test_blank_write();
    default: found = 0;
  endcase
endtask
