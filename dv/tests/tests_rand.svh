// RANDOM TRAFFIC STATE
// The stimulus draws from its own generator, seeded from +SEED, so a seed gives the same run
// whatever the models draw from $urandom.
longint unsigned rnd_state;
bit rnd_on;
bit rnd_closed;  // closed-loop traffic, else open loop with the edge checker armed
bit rnd_stop;  // no new transfer starts, for a reset under traffic
bit rnd_apb_busy;
bit rnd_expect_run;  // the rail is in run with no fault, and the log is clear
int unsigned rnd_ops;
int unsigned rnd_writes;
int unsigned rnd_refused;
int unsigned rnd_reads;
int unsigned rnd_races;
int unsigned rnd_dvfs_count;
int unsigned rnd_irq_checks;
int unsigned rnd_ramp_checks;
int unsigned rnd_bank_switches;
int unsigned rnd_resets;
int unsigned rnd_relatches;  // second OVPs allowed during a restart from above
longint rnd_sync_edge;  // the model's ramp follows the design from this edge on
bit rnd_trace = $test$plusargs("RND_TRACE");

// REGISTER MIRROR, by address, from the accepted writes seen on the bus
logic [31:0] rnd_mirror[int];
logic [31:0] rnd_mask[int];
access_e rnd_access[int];

// TARGET REGISTER, written by APB, DVFS, the enable and a fault
longint rnd_vt_edge[$];
int rnd_vt_value[$];
longint rnd_conflict_edges[$];
bit rnd_acc_q;
bit rnd_rst_q;

// INTERRUPT STATUS
longint rnd_irq_clear[NUM_IRQ];  // edge of the newest W1C of each bit
logic [NUM_IRQ-1:0] rnd_irq_seen;  // read set and not cleared since

// FAULT LATCH, edges at which o_fault rose since the last reset
int rnd_fault_edges[$];
bit rnd_fault_q;

// GENERATOR
function automatic void rnd_seed(input int seed);
  rnd_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
  if (rnd_state == 0) rnd_state = 1;
  repeat (8) void'(rnd_next());
endfunction

function automatic longint unsigned rnd_next();
  rnd_state ^= rnd_state << 13;
  rnd_state ^= rnd_state >> 7;
  rnd_state ^= rnd_state << 17;
  return rnd_state;
endfunction

function automatic int rnd_range(input int lo, input int hi);
  if (hi <= lo) return lo;
  return lo + int'(rnd_next() % 64'(longint'(hi) - longint'(lo) + 1));
endfunction

function automatic bit rnd_chance(input int percent);
  return rnd_range(0, 99) < percent;
endfunction

function automatic real rnd_real(input real lo, input real hi);
  return lo + (hi - lo) * real'(rnd_range(0, 1_000_000)) / 1.0e6;
endfunction

// MIRROR
function automatic void rnd_mirror_reset();
  if (reg_table.size() == 0) reg_table_build();
  rnd_mirror.delete();
  rnd_mask.delete();
  rnd_access.delete();
  foreach (reg_table[i]) begin
    addr_t a;
    if (!reg_addr(reg_table[i].name, a)) continue;
    rnd_mirror[int'(a)] = reg_table[i].reset & reg_table[i].mask;
    rnd_mask[int'(a)]   = reg_table[i].mask;
    rnd_access[int'(a)] = reg_table[i].access;
  end
  rnd_vt_edge.delete();
  rnd_vt_value.delete();
  rnd_vt_edge.push_back(-1);
  rnd_vt_value.push_back(0);
  rnd_conflict_edges.delete();
  for (int b = 0; b < NUM_IRQ; b++) rnd_irq_clear[b] = -1;
  rnd_irq_seen  = '0;
  rnd_sync_edge = -1;
  rnd_fault_edges.delete();
  rnd_fault_q = 0;
endfunction

function automatic logic [31:0] rnd_reg(input addr_t a);
  return rnd_mirror.exists(int'(a)) ? rnd_mirror[int'(a)] : 32'h0;
endfunction

function automatic void rnd_vt_set(input longint c, input int value);
  rnd_vt_edge.push_back(c);
  rnd_vt_value.push_back(value);
  rnd_mirror[int'(ADDR_VID_TARGET)] = 32'(value);
endfunction

// Target register after edge c.
function automatic int rnd_vt_at(input longint c);
  for (int i = rnd_vt_edge.size() - 1; i >= 0; i--) if (rnd_vt_edge[i] <= c) return rnd_vt_value[i];
  return 0;
endfunction

// BUS AND DVFS MONITOR
always @(posedge clk) begin
  if (rnd_on) begin
    if (!started) begin
      if (!rnd_rst_q) begin
        rnd_resets++;
        rnd_mirror_reset();
      end else if (tick > 2) begin
        // outputs that the reset rules give and the port checks leave out
        if (hs_tap !== '0 || ls_tap !== '0) tb_error("tap code not 0 in reset");
        if (prdata !== '0 || pslverr !== 1'b0) tb_error("read data or PSLVERR not 0 in reset");
      end
      rnd_rst_q = 1;
      rnd_acc_q = 0;
    end else begin
      longint c;
      bit accept;
      bit write;
      int a;
      c = longint'(cycle);
      // the acknowledge is high in exactly the cycle after each accepting edge
      if (dvfs_ack !== rnd_acc_q)
        tb_error($sformatf(
                 "DVFS acknowledge %0d at edge %0d, expected %0d from the request at the edge before",
                 dvfs_ack,
                 c,
                 rnd_acc_q
                 ));
      accept = (dvfs_valid === 1'b1) && (dvfs_ack === 1'b0);
      if (rnd_trace && (dvfs_valid === 1'b1 || dvfs_ack === 1'b1))
        tb_info($sformatf("trace: DVFS valid %0d code %0d ack %0d", dvfs_valid, dvfs_code, dvfs_ack
                ));
      write = psel && penable && pready && pwrite && !pslverr;
      if (write) begin
        a = int'(paddr);
        if (rnd_access.exists(a) && rnd_access[a] == ACC_RW) begin
          if (a == int'(ADDR_CTRL) && pwdata[CTRL_EN] && !rnd_mirror[a][CTRL_EN] && !accept)
            rnd_vt_set(c, int'(rnd_reg(ADDR_BOOT_VID)));
          if (a == int'(ADDR_VID_TARGET)) begin
            if (!accept) rnd_vt_set(c, int'(pwdata[11:0]));
          end else begin
            rnd_mirror[a] = pwdata & rnd_mask[a];
          end
        end
      end
      if (accept) begin
        int code;
        code = int'(dvfs_code);
        if (code > int'(rnd_reg(ADDR_VID_MAX))) code = int'(rnd_reg(ADDR_VID_MAX));
        rnd_vt_set(c, code);
        rnd_dvfs_count++;
        if (write && paddr == ADDR_VID_TARGET) rnd_conflict_edges.push_back(c);
      end
      rnd_acc_q = accept;
      rnd_rst_q = 0;
      if (fault === 1'b1 && !rnd_fault_q) rnd_fault_edges.push_back(int'(cycle) - 1);
      rnd_fault_q = (fault === 1'b1);
    end
  end
end

// EXPECTED ERROR RESPONSE
// A write is refused for an unmapped address, a partial strobe, a read-only register of a
// built phase, a value outside its range or a coefficient of the bank in use.
function automatic bit rnd_refuse(input addr_t a, input logic [31:0] d, input logic [3:0] strb,
                                  input int comp_bank);
  int f;
  if (!addr_mapped(a)) return 1;
  if (strb != 4'hF) return 1;
  if (!rnd_access.exists(int'(a))) return !phase_absent(a);
  case (rnd_access[int'(a)])
    ACC_RO: return !phase_absent(a);
    ACC_W1C, ACC_WO: return 0;
    default: ;
  endcase
  f = int'(d & rnd_mask[int'(a)]);
  case (a)
    ADDR_VID_TARGET, ADDR_BOOT_VID: return f > int'(rnd_reg(ADDR_VID_MAX));
    ADDR_VID_MAX: return f < int'(rnd_reg(ADDR_BOOT_VID));
    ADDR_VID_SLEW, ADDR_SS_SLEW: return f == 0 || f > int'(SLEW_MAX);
    ADDR_PERIOD: return f < int'(PERIOD_MIN) || f > int'(PERIOD_MAX);
    ADDR_PHASE_CNT: return f == 0 || f > int'(NUM_PHASES);
    ADDR_DT_RISE: return int'(rnd_reg(ADDR_TOFF_MIN)) < f + int'(rnd_reg(ADDR_DT_FALL));
    ADDR_DT_FALL: return int'(rnd_reg(ADDR_TOFF_MIN)) < int'(rnd_reg(ADDR_DT_RISE)) + f;
    ADDR_TOFF_MIN: return f < int'(rnd_reg(ADDR_DT_RISE)) + int'(rnd_reg(ADDR_DT_FALL));
    ADDR_DUTY_MIN: return f > int'(rnd_reg(ADDR_DUTY_MAX));
    ADDR_DUTY_MAX: return f < int'(rnd_reg(ADDR_DUTY_MIN));
    ADDR_IFILT_SHIFT: return f > int'(IFILT_SHIFT_MAX);
    ADDR_BAL_TRIM_MAX: return f > int'(TRIM_MAX_LIMIT);
    ADDR_TUNE_CTRL: return (f >> TUNE_CTRL_MIX_LSB) > int'(TUNE_MIX_ONE);
    ADDR_TUNE_MAX_ITER: return f == 0;
    default: ;
  endcase
  if (a >= ADDR_COEF_BASE && a < ADDR_COEF_BASE + 64) begin
    int bank;
    bank = int'(a[5]);
    return bank == int'(rnd_reg(ADDR_COEF_SEL)) || bank == comp_bank;
  end
  return 0;
endfunction

// BUS ACCESS
// Every access draws its own idle time. A transfer cut by a reset is not judged.
task automatic rnd_gap();
  u_apb.gap = rnd_chance(40) ? 0 : rnd_range(1, 3);
endtask

task automatic rnd_write(input addr_t a, input logic [31:0] d, input logic [3:0] strb,
                         input int comp_bank, output bit err);
  bit expect_err;
  err = 1;
  if (rnd_stop) return;
  rnd_gap();
  rnd_apb_busy = 1;
  // The response is judged on the mirror at the setup edge. A write that ended at the edge
  // this task started on may not be in the mirror yet, because the monitor runs at that edge.
  fork
    u_apb.write_strb(a, d, strb, err);
    begin
      @(negedge clk);
      expect_err = rnd_refuse(a, d, strb, comp_bank);
    end
  join
  rnd_apb_busy = 0;
  if (u_apb.aborted || rnd_stop) return;
  rnd_writes++;
  if (expect_err) rnd_refused++;
  if (err !== expect_err)
    tb_error($sformatf(
             "write 0x%08h to 0x%03h (strobe %h) gave PSLVERR %0d, expected %0d",
             d,
             a,
             strb,
             err,
             expect_err
             ));
endtask

// A write whose error response follows from the mirror; the bank in use is COEF_SEL.
task automatic rnd_wr(input addr_t a, input logic [31:0] d);
  bit err;
  rnd_write(a, d, 4'hF, int'(rnd_reg(ADDR_COEF_SEL)), err);
endtask

task automatic rnd_rd(input addr_t a, output logic [31:0] d, output bit ok);
  bit err;
  ok = 0;
  d  = '0;
  if (rnd_stop) return;
  rnd_gap();
  rnd_apb_busy = 1;
  u_apb.read(a, d, err);
  rnd_apb_busy = 0;
  if (u_apb.aborted || rnd_stop) return;
  rnd_reads++;
  if (err !== !addr_mapped(a)) begin
    tb_error($sformatf("read of 0x%03h gave PSLVERR %0d, expected %0d", a, err, !addr_mapped(a)));
    return;
  end
  ok = !err;
endtask

// READ CHECKS
// The read data is decided in the setup cycle, so it shows the state after the edge before
// the setup edge, which is two edges before the end of the access.
task automatic rnd_read_check(input addr_t a);
  logic [31:0] d;
  bit ok;
  longint view;
  rnd_rd(a, d, ok);
  if (!ok) return;
  view = longint'(u_apb.last_end) - 2;
  if (a == ADDR_VID_TARGET) begin
    if (int'(d) != rnd_vt_at(view))
      tb_error($sformatf(
               "VID_TARGET reads %0d at edge %0d, expected %0d", d, u_apb.last_end, rnd_vt_at(view)
               ));
    return;
  end
  if (rnd_access.exists(int'(a)) && rnd_access[int'(a)] == ACC_RW) begin
    if (d !== rnd_mirror[int'(a)])
      tb_error($sformatf("0x%03h reads 0x%08h, expected 0x%08h", a, d, rnd_mirror[int'(a)]));
    return;
  end
  if (phase_absent(a)) begin
    if (d !== '0) tb_error($sformatf("0x%03h of a phase the build lacks reads 0x%08h", a, d));
    return;
  end
  case (a)
    ADDR_ID: if (d !== ID_VALUE) tb_error($sformatf("ID reads 0x%08h", d));
    ADDR_BUILD:
    if (d !== {16'h0, VERSION, 4'h0, 4'(NUM_PHASES)}) tb_error($sformatf("BUILD reads 0x%08h", d));
    ADDR_FAULT_CLR: if (d !== '0) tb_error($sformatf("FAULT_CLR reads 0x%08h", d));
    ADDR_SAMPLE_DROP_CNT:
    if (d !== '0) tb_error($sformatf("SAMPLE_DROP_CNT reads %0d with a fixed ADC latency", d));
    ADDR_CAL_ERR: if (d !== '0) tb_error($sformatf("CAL_ERR reads 0x%0h with lines in range", d));
    ADDR_COMP_STATUS:
    if (rnd_expect_run && int'(d[1:0]) != int'(rnd_reg(ADDR_COEF_SEL)))
      tb_error($sformatf("COMP_STATUS set %0d, COEF_SEL %0d", d[1:0], rnd_reg(ADDR_COEF_SEL)));
    ADDR_VID_STATUS: rnd_ramp_check(d, view);
    ADDR_STATUS: rnd_status_check(d);
    ADDR_ACTIVE_PH, ADDR_ACTIVE_PERIOD: rnd_active_check(a, d, view);
    ADDR_FAULT_LOG, ADDR_PROT_STATUS:
    if (rnd_expect_run && d !== '0)
      tb_error($sformatf("0x%03h reads 0x%08h in run after the log was cleared", a, d));
    default: begin
      if (rnd_expect_run && a >= ADDR_DL_SCALE_BASE && a < slot(
              ADDR_DL_SCALE_BASE, NUM_PHASES
          )) begin
        int k;
        k = int'((a - ADDR_DL_SCALE_BASE) >> 2);
        if (int'(d) != int'($floor(64.0 * dl_tpc[k])))
          tb_error(
              $sformatf(
              "DL_SCALE[%0d] reads %0d, the line gives %0d", k, d, int'($floor(64.0 * dl_tpc[k]))));
      end
    end
  endcase
endtask

// Ramp code against the reference model, once the model follows the design.
function automatic void rnd_ramp_check(input logic [31:0] d, input longint view);
  int expect_code;
  if (rnd_sync_edge < 0 || !tvr_ref_pkg::model.sp_valid || view <= rnd_sync_edge) return;
  if (tvr_ref_pkg::ref_cycle - view >= tvr_ref_pkg::HIST_DEPTH - 2) return;
  expect_code = tvr_ref_pkg::model.sp_code(view);
  rnd_ramp_checks++;
  if (int'(d[11:0]) != expect_code)
    tb_error($sformatf(
             "VID_STATUS ramp code %0d after edge %0d, the model has %0d (target %0d)",
             d[11:0],
             view,
             expect_code,
             tvr_ref_pkg::model.sp_t
             ));
endfunction

function automatic void rnd_status_check(input logic [31:0] d);
  if (!rnd_expect_run) return;
  if (int'(d[2:0]) != int'(RAIL_RUN) || d[STATUS_FAULT] || !d[STATUS_CAL_READY])
    tb_error($sformatf("STATUS 0x%02h, expected run, no fault, every line calibrated", d[7:0]));
endfunction

// Active copies against the tracked commits, either side of a commit that falls in the read.
function automatic void rnd_active_check(input addr_t a, input logic [31:0] d, input longint view);
  int m;
  int prior;
  int now_value;
  int old_value;
  m = sys_period_at(view + longint'(COMMIT_ADVANCE) + 1);
  if (m < 0) return;
  now_value = (a == ADDR_ACTIVE_PH) ? sys_periods[m].count : int'(sys_periods[m].period);
  prior = (m > 0) ? m - 1 : m;
  old_value = (a == ADDR_ACTIVE_PH) ? sys_periods[prior].count : int'(sys_periods[prior].period);
  if (int'(d) != now_value && int'(d) != old_value)
    tb_error($sformatf(
             "%s reads %0d after edge %0d, the commits give %0d",
             a == ADDR_ACTIVE_PH ? "ACTIVE_PH" : "ACTIVE_PERIOD",
             d,
             view,
             now_value
             ));
endfunction

// INTERRUPTS
// An event at edge e leaves its bit set from e on; a W1C at edge w clears what was set before
// w. Edge offsets of a cycle or two inside the design are allowed for.
function automatic int rnd_events(input int b, input longint from, input longint till);
  int n;
  n = 0;
  case (b)
    IRQ_RAMP_DONE:
    foreach (tvr_ref_pkg::model.sp_done[i])
    if (tvr_ref_pkg::model.sp_done[i] >= from && tvr_ref_pkg::model.sp_done[i] <= till) n++;
    IRQ_DVFS_CONFLICT:
    foreach (rnd_conflict_edges[i])
    if (rnd_conflict_edges[i] >= from && rnd_conflict_edges[i] <= till) n++;
    IRQ_FAULT:
    foreach (rnd_fault_edges[i])
    if (longint'(rnd_fault_edges[i]) >= from && longint'(rnd_fault_edges[i]) <= till) n++;
    default: ;
  endcase
  return n;
endfunction

task automatic rnd_irq_check(input bit clear_all);
  logic [31:0] s;
  logic [NUM_IRQ-1:0] en;
  logic [NUM_IRQ-1:0] wmask;
  bit ok;
  bit irq_before;
  longint view;
  // the interrupt register lags a W1C or an enable write by a cycle
  repeat (2) @(posedge clk);
  en = NUM_IRQ'(rnd_reg(ADDR_IRQ_ENABLE));
  irq_before = (irq === 1'b1);
  rnd_rd(ADDR_IRQ_STATUS, s, ok);
  if (!ok) return;
  rnd_irq_checks++;
  view = longint'(u_apb.last_end) - 2;

  // sticky bits and the level interrupt
  if ((rnd_irq_seen & ~s[NUM_IRQ-1:0]) != '0)
    tb_error($sformatf(
             "IRQ_STATUS 0x%03h lost bits 0x%03h without a write of one",
             s,
             rnd_irq_seen & ~s[NUM_IRQ-1:0]
             ));
  if (irq_before && (s[NUM_IRQ-1:0] & en) == '0)
    tb_error($sformatf("IRQ high before a read of IRQ_STATUS 0x%03h, enable 0x%03h", s, en));
  if ((s[NUM_IRQ-1:0] & en) != '0 && irq !== 1'b1)
    tb_error($sformatf("IRQ low with IRQ_STATUS 0x%03h and enable 0x%03h", s, en));
  if (s[31:NUM_IRQ] != '0) tb_error($sformatf("IRQ_STATUS 0x%08h sets undefined bits", s));

  // bits with known sources
  if (s[IRQ_SAMPLE_DROP]) tb_error("IRQ_STATUS.SAMPLE_DROP set with a fixed ADC latency");
  if (s[IRQ_CAL_ERR]) tb_error("IRQ_STATUS.CAL_ERR set with every line in range");
  if (s[IRQ_TRANSIENT]) tb_error("IRQ_STATUS.TRANSIENT set with the responder off");
  if (s[IRQ_TUNE_DONE] || s[IRQ_TUNE_ABORT])
    tb_error($sformatf("IRQ_STATUS 0x%03h shows a tuning event without a tuning run", s));
  foreach (en[b]) begin
    bit known;
    int must;
    int may;
    known = (b == IRQ_DVFS_CONFLICT || b == IRQ_FAULT) ||
        (b == IRQ_RAMP_DONE && rnd_sync_edge >= 0 && rnd_irq_clear[b] > rnd_sync_edge);
    if (!known) continue;
    must = rnd_events(b, rnd_irq_clear[b] + 2, view - 2);
    may  = rnd_events(b, rnd_irq_clear[b] - 2, view + 2);
    if (must > 0 && !s[b])
      tb_error($sformatf(
               "IRQ_STATUS bit %0d clear at edge %0d after an event since the clear at %0d",
               b,
               view,
               rnd_irq_clear[b]
               ));
    if (may == 0 && s[b])
      tb_error($sformatf(
               "IRQ_STATUS bit %0d set at edge %0d with no event since the clear at %0d",
               b,
               view,
               rnd_irq_clear[b]
               ));
  end

  // W1C of a random set of bits, or of all
  wmask = clear_all ? '1 : NUM_IRQ'(rnd_range(0, (1 << NUM_IRQ) - 1));
  rnd_wr(ADDR_IRQ_STATUS, 32'(wmask) | (rnd_chance(30) ? ~((32'h1 << NUM_IRQ) - 1) : 32'h0));
  if (u_apb.aborted || rnd_stop) return;
  foreach (wmask[b]) if (wmask[b]) rnd_irq_clear[b] = longint'(u_apb.last_end);
  rnd_irq_seen = s[NUM_IRQ-1:0] & ~wmask;
endtask

// TUNED COMPENSATORS, as in the case files of the build
function automatic int rnd_coef(input int i);
  int n12[7] = '{-1899012, 850436, 0, 9852160, -19307008, 9458944, 0};
  int n4 [7] = '{-1756608, 708032, 0, 7307264, -13845760, 6570496, 0};
  return (NUM_PHASES == 12) ? n12[i] : n4[i];
endfunction

// BANK SWITCH
// The idle bank is loaded, a write to the bank in use is refused, and COMP_STATUS must follow
// COEF_SEL within a few sample intervals. In closed loop the new bank holds the tuned set with
// its zeros scaled by up to 10%, in open loop anything.
task automatic rnd_bank_switch();
  int sel;
  int idle;
  real scale;
  logic [31:0] d;
  bit ok;
  bit err;
  int switch_edge;
  sel   = int'(rnd_reg(ADDR_COEF_SEL));
  idle  = 1 - sel;
  scale = rnd_real(0.9, 1.1);
  for (int i = 0; i < NUM_COEF; i++) begin
    int value;
    if (rnd_closed) value = (i >= 3) ? int'(real'(rnd_coef(i)) * scale) : rnd_coef(i);
    else if (i < 3) value = rnd_range(-(1 << 23), (1 << 23) - 1);
    else value = rnd_range(-2147483647 - 1, 2147483647);
    rnd_write(slot(ADDR_COEF_BASE, 8 * idle + i), prot_coef_field(i, value), 4'hF, sel, err);
  end
  rnd_write(slot(ADDR_COEF_BASE, 8 * sel + rnd_range(0, 6)), 32'(rnd_range(0, 1 << 20)), 4'hF, sel,
            err);
  rnd_write(ADDR_COEF_SEL, 32'(idle), 4'hF, sel, err);
  if (rnd_stop || err) return;
  switch_edge = int'(u_apb.last_end);
  forever begin
    rnd_rd(ADDR_COMP_STATUS, d, ok);
    if (!ok) return;
    if (int'(d[1:0]) == idle) break;
    if (int'(u_apb.last_end) > switch_edge + 64) begin
      tb_error($sformatf("COMP_STATUS shows set %0d 64 cycles after COEF_SEL %0d", d[1:0], idle));
      break;
    end
  end
  rnd_bank_switches++;
endtask

// TRAFFIC OPERATIONS
// Random address over the whole map, mapped or not, aligned or not.
function automatic addr_t rnd_addr();
  int draw;
  addr_t a;
  draw = rnd_range(0, 9);
  case (draw)
    0: a = addr_t'(rnd_range(0, 4095));
    1, 2: a = addr_t'(rnd_range(0, 1023) * 4);
    default: begin
      a = addr_t'(rnd_range(0, 255) * 4);
      if (!addr_mapped(a)) a = ADDR_CTRL + addr_t'(4 * rnd_range(0, 5));
    end
  endcase
  return a;
endfunction

// Write that the design must refuse: unmapped, misaligned, read-only, partial strobe or out
// of range. The mirror is unchanged, so a later read shows whether it changed anything.
task automatic rnd_refused_write();
  int draw;
  addr_t a;
  logic [31:0] d;
  logic [3:0] strb;
  bit err;
  d = 32'(rnd_next());
  strb = 4'hF;
  draw = rnd_range(0, 5);
  case (draw)
    0: begin
      do a = addr_t'(rnd_range(0, 4095)); while (addr_mapped(a));
    end
    1: begin
      a = rnd_addr();
      if (!addr_mapped(a)) a = ADDR_VID_SLEW;
      strb = 4'(rnd_range(0, 14));
    end
    2: begin
      addr_t ro[8] = '{
          ADDR_ID,
          ADDR_STATUS,
          ADDR_VID_STATUS,
          ADDR_ITOTAL,
          ADDR_COMP_STATUS,
          ADDR_FAULT_LOG,
          ADDR_TELEM_VOUT,
          ADDR_ENERGY_LO
      };
      a = ro[rnd_range(0, 7)];
    end
    3: begin
      addr_t ranged[6] = '{
          ADDR_VID_SLEW,
          ADDR_SS_SLEW,
          ADDR_PERIOD,
          ADDR_PHASE_CNT,
          ADDR_IFILT_SHIFT,
          ADDR_BAL_TRIM_MAX
      };
      int bad[6] = '{425, 0, 6799, 0, 11, 4090};
      int pick;
      pick = rnd_range(0, 5);
      a = ranged[pick];
      d = 32'(bad[pick]);
      if (a == ADDR_PERIOD && rnd_chance(50)) d = 32'(PERIOD_MAX + 1 + rnd_range(0, 1000));
      if (a == ADDR_PHASE_CNT && rnd_chance(50))
        d = 32'(NUM_PHASES + 1 + rnd_range(0, 14 - NUM_PHASES));
      if (a == ADDR_VID_SLEW && rnd_chance(50)) d = 0;
    end
    4: begin
      a = rnd_chance(50) ? ADDR_VID_TARGET : ADDR_BOOT_VID;
      d = rnd_reg(ADDR_VID_MAX) + 1 + 32'(rnd_range(0, 500));
      if (d > 4095) d = 4095;
      if (rnd_reg(ADDR_VID_MAX) == 4095) a = ADDR_VID_MAX;
      if (a == ADDR_VID_MAX) d = rnd_reg(ADDR_BOOT_VID) - 1;
    end
    default: begin
      a = rnd_chance(50) ? ADDR_DUTY_MIN : ADDR_DUTY_MAX;
      d = (a == ADDR_DUTY_MIN) ? rnd_reg(ADDR_DUTY_MAX) + 1 : rnd_reg(ADDR_DUTY_MIN) - 1;
      if (rnd_reg(ADDR_DUTY_MAX) == 32'hFFFF || rnd_reg(ADDR_DUTY_MIN) == 0) a = ADDR_ID;
    end
  endcase
  rnd_write(a, d, strb, int'(rnd_reg(ADDR_COEF_SEL)), err);
endtask

// Configuration that neither mode depends on, inside ranges that keep the loop and the
// protection as set up.
task automatic rnd_config_write();
  int draw;
  draw = rnd_range(0, 13);
  case (draw)
    0: rnd_wr(ADDR_TELEM_CFG, rnd_range(0, 6));
    1: rnd_wr(ADDR_PH_DWELL, rnd_range(0, 255));
    2: rnd_wr(ADDR_PH_ADD_THR, rnd_range(0, 65535));
    3: rnd_wr(ADDR_PH_DROP_THR, rnd_range(0, 65535));
    4: rnd_wr(ADDR_TR_UP_LVL, rnd_range(0, 127));
    5: rnd_wr(ADDR_TR_BLANK_WIDTH, rnd_range(0, 4095));
    6: rnd_wr(ADDR_PG_WIN, rnd_range(20, 127));
    7: rnd_wr(ADDR_FF_GAIN, rnd_chance(20) ? 0 : rnd_range(8000, 14000));
    8: rnd_wr(ADDR_CAL_INTERVAL, rnd_range(16, 1024));
    9: rnd_wr(ADDR_IRQ_ENABLE, rnd_range(0, (1 << NUM_IRQ) - 1));
    10: rnd_wr(ADDR_OCP_CNT, rnd_range(1, 255));
    11: rnd_wr(ADDR_BAL_TRIM_MAX, rnd_range(0, 2048));
    12: rnd_wr(ADDR_BAL_KP, rnd_range(8, 64));
    default: rnd_wr(ADDR_FAULT_CLR, rnd_range(0, 3));
  endcase
endtask

// PERIOD and PHASE_CNT writes keep clear of the table time before a commit point, because the
// model does not time a commit that waits for the offset table. The waits are on rising edges:
// a transfer started at a falling edge right after a transfer with no idle cycle would run
// before the master's idle drive and repeat the access phase without a setup.
task automatic rnd_table_wr(input addr_t a, input int value);
  longint room;
  room = longint'(tvr_ref_pkg::TABLE_TIME) + 12;
  while (tvr_ref_pkg::ref_cycle >= 0 &&
         tvr_ref_pkg::model.next_commit() - tvr_ref_pkg::ref_cycle < room)
    @(posedge clk);
  u_apb.gap = 0;
  rnd_apb_busy = 1;
  begin
    bit err;
    bit expect_err;
    expect_err = rnd_refuse(a, 32'(value), 4'hF, -1);
    if (!rnd_stop) begin
      u_apb.write(a, 32'(value), err);
      if (!u_apb.aborted && !rnd_stop && err !== expect_err)
        tb_error($sformatf(
                 "write %0d to 0x%03h gave PSLVERR %0d, expected %0d", value, a, err, expect_err));
    end
  end
  rnd_apb_busy = 0;
endtask

function automatic int rnd_count();
  int n;
  if (!rnd_closed) return rnd_range(1, NUM_PHASES);
  // At least half the phases, because the compensator is tuned for the sample rate and the
  // modulator gain of every built phase. A third of them, as in the closed-loop add and drop,
  // is too slow to follow the ramps and load steps of this traffic without reaching UVP.
  do n = rnd_range(1, NUM_PHASES); while (2 * n < int'(NUM_PHASES));
  return n;
endfunction

function automatic int rnd_period();
  int draw;
  if (rnd_closed) return rnd_range(12000, 16000);
  draw = rnd_range(0, 3);
  case (draw)
    0: return int'(PERIOD_MIN) + rnd_range(0, 200);
    1: return int'(PERIOD_MAX) - rnd_range(0, 200);
    default: return rnd_range(PERIOD_MIN, PERIOD_MAX);
  endcase
endfunction

// Dead times and minimum times, legal or not; the refusal follows the three-way rule on the
// shadow values.
task automatic rnd_timing_write();
  int draw;
  addr_t a;
  int value;
  draw = rnd_range(0, 3);
  case (draw)
    0: begin
      a = ADDR_DT_RISE;
      value = rnd_closed ? rnd_range(60, 220) : rnd_range(8, 400);
    end
    1: begin
      a = ADDR_DT_FALL;
      value = rnd_closed ? rnd_range(60, 220) : rnd_range(8, 400);
    end
    2: begin
      a = ADDR_TOFF_MIN;
      value = rnd_closed ? rnd_range(200, 700) : rnd_range(16, 1023);
    end
    default: begin
      a = ADDR_TON_MIN;
      value = rnd_closed ? rnd_range(100, 500) : rnd_range(0, 1023);
    end
  endcase
  rnd_wr(a, value);
endtask

// HOLD changes keep a few cycles from a commit point, where the order of the copy and the
// write is not given.
task automatic rnd_hold_wr(input logic [31:0] value);
  while (tvr_ref_pkg::ref_cycle >= 0 && tvr_ref_pkg::model.next_commit() - tvr_ref_pkg::ref_cycle < 8)
    @(posedge clk);
  rnd_wr(ADDR_CTRL, value);
endtask

// CTRL with HOLD set, a group of shadowed writes, and HOLD cleared.
task automatic rnd_hold_group(input logic [31:0] ctrl);
  int draw;
  rnd_hold_wr(ctrl | (1 << CTRL_HOLD));
  if (rnd_chance(70)) rnd_table_wr(ADDR_PHASE_CNT, rnd_count());
  if (rnd_chance(50)) rnd_table_wr(ADDR_PERIOD, rnd_period());
  if (rnd_chance(50)) rnd_timing_write();
  if (rnd_chance(50)) rnd_wr(ADDR_LOADLINE, rnd_closed ? rnd_range(0, 100) : rnd_range(0, 1023));
  draw = rnd_range(0, 3);
  repeat (draw) begin
    int periods;
    periods = sys_periods.size();
    while (sys_periods.size() == periods && !rnd_stop) @(posedge clk);
  end
  rnd_hold_wr(ctrl);
endtask

function automatic int rnd_target();
  if (rnd_closed) return rnd_range(1500, 1800);
  return rnd_range(0, int'(rnd_reg(ADDR_VID_MAX)));
endfunction

// A request starts at a falling edge, so that it never meets the driver's release of the
// previous one in the same time step, where the simulator can drop the new request.
task automatic rnd_request(input int code);
  @(negedge clk);
  if (!rnd_stop) u_dvfs.request(12'(code));
endtask

// DVFS request alone, or racing an APB target write by -2 to +2 edges.
task automatic rnd_dvfs(input bit race);
  int offset;
  int apb_code;
  int dvfs_code;
  dvfs_code = rnd_target();
  if (!rnd_closed && rnd_chance(10)) dvfs_code = rnd_range(int'(rnd_reg(ADDR_VID_MAX)), 4095);
  if (!race) begin
    rnd_request(dvfs_code);
    return;
  end
  apb_code = rnd_target();
  offset   = rnd_range(-2, 2);
  @(posedge clk);
  fork
    begin
      if (offset < 0) repeat (-offset) @(posedge clk);
      if (!rnd_stop) begin
        bit err;
        bit expect_err;
        expect_err = rnd_refuse(ADDR_VID_TARGET, 32'(apb_code), 4'hF, -1);
        rnd_apb_busy = 1;
        u_apb.gap = 0;
        u_apb.write(ADDR_VID_TARGET, 32'(apb_code), err);
        rnd_apb_busy = 0;
        if (!u_apb.aborted && !rnd_stop && err !== expect_err)
          tb_error($sformatf("target write %0d in a race gave PSLVERR %0d", apb_code, err));
      end
    end
    begin
      @(posedge clk);
      if (offset > 0) repeat (offset) @(posedge clk);
      rnd_request(dvfs_code);
    end
  join
  rnd_races++;
endtask

task automatic rnd_load_step();
  real per_phase;
  if (rnd_closed) begin
    // steps the loop takes without the transient responder
    per_phase = rnd_real(1.0, 5.0);
    load_ramp(per_phase * NUM_PHASES, rnd_range(1700, 4000));
    return;
  end
  per_phase = rnd_real(0.0, 20.0);
  if (rnd_chance(30)) load_set(per_phase * NUM_PHASES);
  else load_ramp(per_phase * NUM_PHASES, rnd_range(425, 2000));
endtask

// Waits on the clock, in short slices so that a reset can stop it.
task automatic rnd_idle(input int cycles);
  for (int i = 0; i < cycles && !rnd_stop; i += 16) wait_cycles(16);
endtask

// ONE RANDOM OPERATION
// ctrl is the CTRL value the run keeps; only HOLD is toggled.
task automatic rnd_op(input logic [31:0] ctrl);
  int pick;
  pick = rnd_range(0, 99);
  rnd_ops++;
  if (rnd_trace) tb_info($sformatf("trace: operation %0d, pick %0d", rnd_ops, pick));
  if (pick < 12) rnd_read_check(rnd_addr());
  else if (pick < 18) rnd_refused_write();
  else if (pick < 24) rnd_wr(ADDR_VID_TARGET, rnd_target());
  else if (pick < 29) rnd_dvfs(0);
  else if (pick < 34) rnd_dvfs(1);
  else if (pick < 37) rnd_wr(ADDR_VID_SLEW, rnd_closed ? rnd_range(10, 30) : rnd_range(1, 424));
  else if (pick < 42) rnd_table_wr(ADDR_PHASE_CNT, rnd_count());
  else if (pick < 45) rnd_table_wr(ADDR_PERIOD, rnd_period());
  else if (pick < 48) rnd_wr(ADDR_LOADLINE, rnd_closed ? rnd_range(0, 100) : rnd_range(0, 1023));
  else if (pick < 53) rnd_timing_write();
  else if (pick < 56) rnd_wr(ADDR_PWM_MODE, rnd_closed ? 2 * rnd_range(0, 1) : rnd_range(0, 7));
  else if (pick < 58) rnd_bank_switch();
  else if (pick < 62) rnd_config_write();
  else if (pick < 66) rnd_load_step();
  else if (pick < 71) rnd_irq_check(0);
  else if (pick < 73) rnd_hold_group(ctrl);
  else if (pick < 80 && !rnd_closed) rnd_wr(ADDR_DUTY_OL, rnd_duty());
  else if (pick < 84) rnd_read_check(rnd_known_addr());
  else if (pick < 89) rnd_read_check(ADDR_VID_STATUS);
  else rnd_idle(rnd_range(20, 1200));
endtask

function automatic int rnd_duty();
  int draw;
  draw = rnd_range(0, 4);
  case (draw)
    0: return rnd_range(0, 'h0200);
    1: return rnd_range('hD000, 'hFFFF);
    default: return rnd_range(0, 'hFFFF);
  endcase
endfunction

// A register whose value the checks know.
function automatic addr_t rnd_known_addr();
  addr_t known[12] = '{
      ADDR_VID_TARGET,
      ADDR_VID_STATUS,
      ADDR_STATUS,
      ADDR_ACTIVE_PH,
      ADDR_ACTIVE_PERIOD,
      ADDR_COMP_STATUS,
      ADDR_SAMPLE_DROP_CNT,
      ADDR_PERIOD,
      ADDR_PHASE_CNT,
      ADDR_DT_RISE,
      ADDR_COEF_SEL,
      ADDR_CAL_ERR
  };
  if (rnd_chance(20)) return slot(ADDR_DL_SCALE_BASE, rnd_range(0, MAX_PHASES - 1));
  if (rnd_chance(20)) return slot(ADDR_COEF_BASE, rnd_range(0, 14));
  return known[rnd_range(0, 11)];
endfunction

// SETUP
task automatic rnd_begin();
  int seed;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  rnd_seed(seed);
  rnd_mirror_reset();
  rnd_on = 1;
  rnd_stop = 0;
  rnd_expect_run = 0;
  rnd_relatches = 0;
  for (int k = 0; k < NUM_PHASES; k++) dl_tpc[k] = rnd_real(41.0, 62.5);
  tb_info($sformatf("rand: seed %0d, line 0 at %.3f taps per clock", seed, dl_tpc[0]));
endtask

// The model's ramp follows the design from a point where the ramp is at rest on the target.
task automatic rnd_ramp_sync();
  logic [31:0] d;
  bit ok;
  for (int i = 0; i < 4000 && !rnd_stop; i++) begin
    rnd_rd(ADDR_VID_STATUS, d, ok);
    if (!ok) return;
    if (int'(d[11:0]) == rnd_vt_at(longint'(u_apb.last_end) - 2)) begin
      tvr_ref_pkg::model.sp_sync(int'(d[11:0]), 0);
      rnd_sync_edge = tvr_ref_pkg::ref_cycle;
      return;
    end
    rnd_idle(64);
  end
  if (!rnd_stop) tb_error("rand: the ramp never came to rest on the target");
endtask

// Polls STATUS until the rail state is reached; a reset or a timeout ends it.
task automatic rnd_wait_rail(input int state, input int max_wait, output bit reached);
  logic [31:0] d;
  bit ok;
  int start;
  reached = 0;
  start   = int'(cycle);
  while (!rnd_stop && int'(cycle) - start < max_wait) begin
    rnd_rd(ADDR_STATUS, d, ok);
    if (ok && int'(d[2:0]) == state) begin
      reached = 1;
      return;
    end
    rnd_idle(48);
  end
endtask

// Closed-loop bring-up through the random bus, with a DVFS request at a random point between
// the enable and the end of the soft start.
task automatic rnd_bring_up(input logic [31:0] ctrl, input bit dvfs_early, output bit ok);
  int ss_slew;
  int early_code;
  ok = 0;
  iadc_errors_set();
  for (int k = 0; k < NUM_PHASES; k++) begin
    rnd_wr(slot(ADDR_IOFFSET_BASE, k), 32'(IADC_ZERO + int'(iadc_offset[k])) & 32'h3FF);
    rnd_wr(slot(ADDR_IGAIN_BASE, k), 32'(int'(4096.0 * 6.4 / (1.0 + iadc_gain_err[k]))));
  end
  for (int i = 0; i < NUM_COEF; i++)
    rnd_wr(slot(ADDR_COEF_BASE, 8 + i), prot_coef_field(i, rnd_coef(i)));
  rnd_wr(ADDR_COEF_SEL, 1);
  // Above about 120 the reference compensators overshoot into OVP at the end of the ramp.
  ss_slew = rnd_range(40, 100);
  rnd_wr(ADDR_SS_SLEW, ss_slew);
  rnd_wr(ADDR_IRQ_STATUS, 32'h1FF);
  rnd_wr(ADDR_IRQ_ENABLE, rnd_range(0, 511));
  rnd_wr(ADDR_CTRL, ctrl);
  if (rnd_stop) return;
  early_code = rnd_range(1450, 1800);
  fork
    if (dvfs_early) begin
      rnd_idle(rnd_range(100, 6000 + 1600 * 425 / ss_slew));
      if (!rnd_stop) begin
        tb_info($sformatf(
                "rand: DVFS request %0d during the start, ref code %0d", early_code, ref_code));
        rnd_request(early_code);
      end
    end
    rnd_wait_rail(int'(RAIL_RUN), 400_000, ok);
  join
  if (rnd_stop) return;
  if (!ok) begin
    tb_error($sformatf("rand: rail not in run after the enable (vout %.1f mV)", vout * 1000.0));
    return;
  end
  rnd_expect_run = 1;
  rnd_ramp_sync();
endtask

function automatic logic [31:0] rnd_ctrl_closed(input bit hiccup);
  return (1 << CTRL_EN) | (1 << CTRL_CAL_EN) | (1 << CTRL_BAL_EN) | (32'(hiccup) << CTRL_HICCUP_EN);
endfunction

// Error samples in a band around zero over a window, once the loop has settled.
task automatic rnd_settled(input int cycles, input int band, input string what);
  int low;
  int high;
  low  = 127;
  high = -128;
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    if (eadc_valid === 1'b1) begin
      if (int'(eadc_data) < low) low = int'(eadc_data);
      if (int'(eadc_data) > high) high = int'(eadc_data);
    end
  end
  tb_info($sformatf("rand: %s, error samples %0d..%0d mV", what, low, high));
  if (low < -band || high > band)
    tb_error($sformatf("%s: error samples %0d..%0d mV outside +/-%0d mV", what, low, high, band));
endtask

function automatic void rnd_report(input string what);
  tb_info($sformatf(
          "rand: %s: %0d operations, %0d writes (%0d refused as expected), %0d reads, %0d DVFS requests (%0d racing), %0d conflicts, %0d interrupt checks, %0d ramp checks, %0d bank switches",
          what,
          rnd_ops,
          rnd_writes,
          rnd_refused,
          rnd_reads,
          rnd_dvfs_count,
          rnd_races,
          rnd_conflict_edges.size(),
          rnd_irq_checks,
          rnd_ramp_checks,
          rnd_bank_switches
          ));
endfunction

// OPEN LOOP WITH THE EDGE CHECKER
// Every schedule register, the duty, dead times, modes and HOLD groups move at random while
// every gate edge is matched against the reference model.
task automatic rnd_open_run(input int cycles);
  logic [31:0] ctrl;
  int stop_at;
  rnd_closed = 0;
  ref_start_open_loop(rnd_period(), rnd_range(1, NUM_PHASES), rnd_duty());
  if (ref_failed) return;
  rnd_expect_run = 1;
  rnd_ramp_sync();
  rnd_irq_check(1);
  ref_arm();
  ctrl = (1 << CTRL_EN) | (1 << CTRL_OPEN_LOOP) | (1 << CTRL_CAL_EN);
  stop_at = int'(cycle) + cycles;
  while (int'(cycle) < stop_at && error_count == 0) rnd_op(ctrl);
  ref_cycles(2 * int'(PERIOD_MAX) / 32);
  ref_disarm(longint'(cycles / 425 * 2));
  $display("ref: %0d pulses skipped, %0d dual-edge pulses split, %0d on-times at TON_MIN",
           tvr_ref_pkg::model.pulses_skipped, tvr_ref_pkg::model.dual_split,
           tvr_ref_pkg::model.at_ton_min);
  rnd_report("open loop");
endtask

// Names the source of a fault that legal traffic must not cause.
task automatic rnd_fault_report();
  logic [31:0] log_word;
  logic [31:0] stamp;
  bit ok;
  rnd_rd(ADDR_FAULT_LOG, log_word, ok);
  rnd_rd(ADDR_FAULT_TIME, stamp, ok);
  tb_error($sformatf(
           "rand: fault latched under legal traffic, source %0d, phase %0d, at edge %0d",
           log_word[3:0],
           log_word[11:8],
           stamp
           ));
endtask

// CLOSED LOOP WITH STRUCTURAL CHECKS
task automatic rnd_closed_run(input int cycles);
  bit ok;
  int m_first;
  int stop_at;
  logic [31:0] ctrl;
  rnd_closed = 1;
  prot_mon_clear();
  load_set(2.0 * NUM_PHASES);
  ctrl = rnd_ctrl_closed(0);
  rnd_bring_up(ctrl, 1, ok);
  if (!ok) return;
  rnd_irq_check(1);
  sys_struct_clear();
  sys_after_commit();
  sys_mon_start();
  m_first = sys_periods.size() + 1;
  stop_at = int'(cycle) + cycles;
  while (int'(cycle) < stop_at && error_count == 0) begin
    rnd_op(ctrl);
    if (rnd_fault_edges.size() != 0) begin
      rnd_fault_report();
      break;
    end
  end
  sys_mon_on = 0;
  wait_cycles(8);
  sys_check_periods(m_first, sys_periods.size() - 3, -1, "random closed loop");
  sys_struct_report("random closed loop");
  if (sys_ambiguous != 0) tb_error("rand: a count or period write landed in the table time");
  rnd_irq_check(1);
  rnd_report("closed loop");

  // back to a quiet point and regulation
  load_ramp(2.0 * NUM_PHASES, 2000);
  rnd_wr(ADDR_LOADLINE, 0);
  rnd_wr(ADDR_VID_TARGET, BOOT_VID_RESET);
  wait_us(60.0);
  rnd_settled(10 * 425, 10, "settled after the random traffic");
  if (rnd_fault_edges.size() != 0) tb_error("rand: fault latched under legal traffic");
endtask

task automatic rnd_test_mix();
  rnd_begin();
  rnd_open_run(NUM_PHASES == 12 ? 80 * 425 : 120 * 425);
  if (error_count != 0) return;
  rnd_expect_run = 0;
  apply_reset(10);
  plant_precharge(0.0);
  rnd_closed_run(NUM_PHASES == 12 ? 150 * 425 : 200 * 425);
endtask

// FAULT INJECTION
int rnd_cap_edge [$];
int rnd_cap_value[$];
bit rnd_cap_on;

always @(posedge clk) begin
  if (rnd_cap_on && started && eadc_valid === 1'b1) begin
    rnd_cap_edge.push_back(int'(cycle));
    rnd_cap_value.push_back(int'(eadc_data));
  end
end

// Capture edge of the sample that completes a run of debounce samples at or past the
// threshold (sign +1 for e >= thr, -1 for e <= -thr), or -1.
task automatic rnd_qualify(input int sign, input int thr, input int debounce, input int max_wait,
                           output int q);
  int run;
  int seen;
  if (debounce == 0) debounce = 1;
  q = -1;
  run = 0;
  seen = 0;
  for (int i = 0; i < max_wait && q < 0; i++) begin
    @(negedge clk);
    while (seen < rnd_cap_edge.size()) begin
      int e;
      e = rnd_cap_value[seen];
      if ((sign > 0 && e >= thr) || (sign < 0 && e <= -thr)) run++;
      else run = 0;
      if (run == debounce && q < 0) q = rnd_cap_edge[seen];
      seen++;
    end
  end
endtask

// Cuts the last pulse of a phase that the next commit drops and holds its comparator high:
// the cut must come within 3 edges, the low side on for the rest of the pulse, and the
// parked phase must stay tri-stated with no fault.
task automatic rnd_ocp_on_drop();
  int count;
  int from;
  int k;
  int m;
  int lead;
  int last;
  int worst;
  longint s_next;
  sys_after_commit();
  from = sys_active.count;
  if (from <= 1 || 2 * (from - 1) < int'(NUM_PHASES)) return;
  do count = rnd_count(); while (count >= from);
  k = rnd_range(count, from - 1);
  rnd_wr(ADDR_OCP_CNT, 8);
  rnd_table_wr(ADDR_PHASE_CNT, count);
  m = sys_periods.size() - 1;
  lead = int'(sys_start(m, k) >>> 9);
  s_next = (sys_start(m, k) + 16 * sys_periods[m].period) >>> 9;
  while (int'(cycle) < lead - 2) @(posedge clk);
  prot_ocp_cut(k, 1, rnd_range(2, 5), last, worst);
  if (last < 0) return;
  prot_flag_set(k, 1);
  tb_info($sformatf(
          "rand: OCP cut the last pulse of phase %0d at edge %0d (%0d edges), dropping %0d to %0d",
          k,
          last,
          worst,
          from,
          count
          ));
  while (int'(cycle) < int'(s_next) + 4) @(negedge clk);
  if (prot_ls_rise_edge[k] <= last)
    tb_error($sformatf("rand: phase %0d low side not on after the cut of its last pulse", k));
  for (int i = 0; i < 3 * int'(sys_periods[m].period) / 32; i++) begin
    @(negedge clk);
    if (hs_en[k] || ls_en[k]) begin
      tb_error($sformatf(
               "rand: dropped phase %0d switches at edge %0d with its comparator high", k, cycle));
      break;
    end
  end
  prot_flag_set(k, 0);
  if (fault === 1'b1) tb_error("rand: fault from one cut on a dropped phase");
  rnd_wr(ADDR_OCP_CNT, OCP_CNT_RESET);
endtask

// Capture edge of the OVP_DEB-th sample at or below -OVP_THR in a run that ends at most 4 edges
// before the fault edge, or -1.
function automatic int rnd_ovp_reason(input int fault_edge);
  int thr;
  int debounce;
  thr = int'(rnd_reg(ADDR_OVP_CFG) & 32'h7F);
  debounce = int'((rnd_reg(ADDR_OVP_CFG) >> 8) & 32'hFF);
  if (debounce == 0) debounce = 1;
  for (int i = prot_err_hist.size() - 1; i >= debounce - 1; i--) begin
    bit over;
    if (prot_capture_edge[i] > fault_edge) continue;
    if (prot_capture_edge[i] < fault_edge - 4) return -1;
    over = 1;
    for (int j = i - debounce + 1; j <= i; j++) if (prot_err_hist[j] > -thr) over = 0;
    if (over) return prot_capture_edge[i];
  end
  return -1;
endfunction

// Restarts after the latch cleared, until the rail is in run.
// A start from above with FF_GAIN 0, or one whose target moved below the output during the soft
// start, runs in diode emulation, so only the load discharges the output. Below C * dV/dt of the
// ramp OVP may latch again. Such a second OVP is accepted, and the test then writes a nonzero
// FF_GAIN and clears the latch, as a user would. Any other second fault fails the test.
task automatic rnd_restart(input string what, input int faults_in, output bit ok);
  int faults;
  int state;
  int start;
  int entry;
  int level;
  int target;
  int moved_to;
  int rise;
  int q;
  real v_entry;
  real follow;
  bit from_above;
  bit moved;
  logic [31:0] ff_gain;
  logic [31:0] ss_slew;
  logic [31:0] d;
  ok = 0;
  faults = faults_in;
  forever begin
    // soft start entry
    start = int'(cycle);
    state = int'(RAIL_FAULT);
    while (state != int'(RAIL_SOFT) && state != int'(RAIL_RUN) && prot_fault_rise.size() == faults &&
           int'(cycle) < start + 300_000)
    rail_state(state);
    if (state != int'(RAIL_SOFT) && state != int'(RAIL_RUN)) begin
      tb_error($sformatf("%s: no soft start after the latch cleared (rail state %0d)", what, state
               ));
      return;
    end
    entry   = int'(cycle);
    v_entry = vout;
    wait_cycles(8);
    level = int'(ref_code);
    rd("FF_GAIN", ff_gain);
    rd("SS_SLEW", ss_slew);
    rd("VID_TARGET", d);
    target = int'(d[11:0]);
    from_above = level > target;
    follow = c_out * real'(ss_slew) * 500.0;
    tb_info($sformatf(
            "rand: %s, restart at edge %0d into %.1f mV, ramp from code %0d toward %0d, FF_GAIN %0d, SS_SLEW %0d, load %.1f A, C*dV/dt %.1f A",
            what,
            entry,
            v_entry * 1000.0,
            level,
            target,
            ff_gain,
            ss_slew,
            load_now,
            follow
            ));

    // run, or a second latch
    while (state != int'(RAIL_RUN) && prot_fault_rise.size() == faults &&
           int'(cycle) < entry + 300_000) begin
      rail_state(state);
      if (state != int'(RAIL_RUN)) wait_cycles(60);
    end
    if (prot_fault_rise.size() == faults) begin
      if (state != int'(RAIL_RUN))
        tb_error($sformatf("%s: no return to run after the hiccup", what));
      else ok = 1;
      return;
    end

    // judge the second latch
    rise = prot_fault_rise[faults];
    q = rnd_ovp_reason(rise);
    moved_to = rnd_vt_at(longint'(rise) - 4);
    moved = moved_to != target && real'(moved_to) * 0.5e-3 < vout;
    if (state == int'(RAIL_RUN) || q < 0 || !(moved || (from_above && ff_gain == 0)) ||
        load_now >= follow) begin
      tb_error($sformatf(
               "%s: fault latched again at edge %0d during the restart (OVP samples %s, FF_GAIN %0d, start code %0d, target %0d, load %.1f A, C*dV/dt %.1f A)",
               what,
               rise,
               q < 0 ? "missing" : "seen",
               ff_gain,
               level,
               target,
               load_now,
               follow
               ));
      return;
    end
    rnd_relatches++;
    rnd_vt_set(longint'(rise), int'(rnd_reg(ADDR_BOOT_VID)));
    tb_info($sformatf(
            "rand: %s, OVP qualified at %0d and latched again at %0d, %.1f mV over the reference, allowed with FF_GAIN %0d below C*dV/dt",
            what,
            q,
            rise,
            vout * 1000.0 - real'(ref_code) * 0.5,
            ff_gain
            ));
    prot_check_timing_skip(q, 4, $sformatf("%s, second OVP", what));

    // nonzero FF_GAIN, then clear the latch
    if (ff_gain == 0) rnd_wr(ADDR_FF_GAIN, FF_GAIN_RESET);
    rnd_wr(ADDR_FAULT_CLR, 1 << FAULT_CLR_LATCH);
    faults++;
    while (prot_fault_fall.size() < faults && int'(cycle) < rise + 4096) @(negedge clk);
    if (prot_fault_fall.size() < faults) begin
      tb_error($sformatf("%s: latch not cleared by FAULT_CLR after the second OVP", what));
      return;
    end
  end
endtask

// One fault of a random kind, its timing, log, interrupt, hiccup and restart.
task automatic rnd_fault(input int kind, input int hiccup_units);
  int q;
  int w;
  int src;
  int phase;
  int fault_edge;
  int clear_edge;
  int rises;
  int falls;
  int edges;
  int debounce;
  bit ok;
  string what;
  logic [31:0] d;
  logic [31:0] stamp;
  rises = prot_fault_rise.size();
  falls = prot_fault_fall.size();
  rnd_cap_edge.delete();
  rnd_cap_value.delete();
  rnd_cap_on = 1;
  q = -1;
  phase = -1;
  case (kind)
    0: begin
      what = "OVP through the plant";
      src  = int'(FLT_OVP);
      vc += 0.16;
      rnd_qualify(-1, int'(rnd_reg(ADDR_OVP_CFG) & 32'h7F), int'(rnd_reg(ADDR_OVP_CFG) >> 8), 4000,
                  q);
    end
    1: begin
      what = "UVP through the plant";
      src  = int'(FLT_UVP);
      vc -= 0.16;
      rnd_qualify(1, int'(rnd_reg(ADDR_UVP_CFG) & 32'h7F), int'(rnd_reg(ADDR_UVP_CFG) >> 8), 4000,
                  q);
    end
    2: begin
      int seen;
      phase = rnd_range(0, NUM_PHASES - 1);
      what = $sformatf("OTP on sensor %0d", phase);
      src = int'(FLT_OTP);
      tvr_tb_pkg::temp_code[phase] = rnd_range(201, 255);
      seen = 0;
      for (int i = 0; i < 4 * temp_interval && seen < 2; i++) begin
        @(posedge clk);
        if (temp_valid[phase] === 1'b1 && int'(temp_code[phase]) >= int'(rnd_reg(
                ADDR_OTP_CFG
            ) & 32'hFF)) begin
          seen++;
          q = int'(cycle);
        end
      end
    end
    3: begin
      int count;
      int worst;
      phase = rnd_range(0, sys_active.count - 1);
      count = rnd_range(2, 4);
      what  = $sformatf("OCP count %0d on phase %0d", count, phase);
      src   = int'(FLT_OCP);
      rnd_wr(ADDR_OCP_CNT, count);
      prot_ocp_cut(phase, count, rnd_range(2, 5), q, worst);
    end
    default: begin
      debounce = rnd_range(1, 40);
      what = $sformatf("average OCP, debounce %0d", debounce);
      src = int'(FLT_AOCP);
      rnd_wr(ADDR_AOCP_DEB, debounce);
      rnd_wr(ADDR_AOCP_THR, 64);
      w = int'(u_apb.last_end);
    end
  endcase
  rnd_cap_on = 0;
  rnd_expect_run = 0;
  rnd_sync_edge = -1;

  // all gates low within 4 edges of the qualifying edge
  if (kind == 4) begin
    prot_off_edges(w, 60, edges);
    tb_info($sformatf("rand: %s, gates low %0d edges after the threshold write", what, edges - 1));
    if (edges == -1000 || edges - 1 < debounce || edges - 1 > debounce + 3)
      tb_error($sformatf(
               "%s: gates low %0d edges after the threshold write, expected %0d to %0d",
               what,
               edges - 1,
               debounce,
               debounce + 3
               ));
    q = w + debounce;
  end else if (q < 0) begin
    tb_error($sformatf("%s: no qualifying edge seen", what));
    return;
  end else begin
    prot_check_timing(q, 4, what);
  end
  if (kind == 2) tvr_tb_pkg::temp_code[phase] = 60;
  if (kind == 4) rnd_wr(ADDR_AOCP_THR, AOCP_THR_RESET);
  if (prot_fault_rise.size() <= rises) begin
    tb_error($sformatf("%s: o_fault never rose", what));
    return;
  end
  fault_edge = prot_fault_rise[rises];
  rnd_vt_set(longint'(fault_edge), int'(rnd_reg(ADDR_BOOT_VID)));

  // log, stamp, status and interrupt
  prot_expect_fault(src, phase, what);
  rd("FAULT_TIME", stamp);
  if (int'(stamp) < q - 1 || int'(stamp) > fault_edge + 1)
    tb_error($sformatf(
             "%s: FAULT_TIME %0d outside edges %0d to %0d", what, stamp, q - 1, fault_edge + 1));
  rnd_irq_check(0);
  rnd_read_check(ADDR_VID_TARGET);

  // hiccup
  while (prot_fault_fall.size() <= falls && int'(cycle) < fault_edge + hiccup_units * 1024 + 4096)
    @(negedge clk);
  if (prot_fault_fall.size() <= falls) begin
    tb_error($sformatf("%s: latch not cleared by the hiccup", what));
    return;
  end
  clear_edge = prot_fault_fall[falls];
  if (clear_edge - fault_edge < hiccup_units * 1024 - 4 || clear_edge - fault_edge > hiccup_units * 1024 + 16)
    tb_error($sformatf(
             "%s: latch held %0d cycles, HICCUP_TIME gives %0d",
             what,
             clear_edge - fault_edge,
             hiccup_units * 1024
             ));
  rd("PROT_STATUS", d);
  if (d[8:0] != 9'd1) tb_error($sformatf("%s: PROT_STATUS 0x%03h after the restart", what, d));
  // A second latch on the way back is the restart's own fault, so it is judged there and not
  // left to the traffic check that follows.
  rnd_restart(what, rises + 1, ok);
  if (!ok) return;
  expect_reg("PROT_STATUS", 0, 32'h1FF);
  expect_reg("FAULT_LOG", 32'h1_0000 | 32'(src) | ((phase < 0 ? 0 : phase) << 8),
             phase < 0 ? 32'h1_000F : 32'h1_0F0F);
  expect_reg("FAULT_TIME", stamp, '1);
  tb_info($sformatf(
          "rand: %s qualified at %0d, latch %0d to %0d, back in run at %0d",
          what,
          q,
          fault_edge,
          clear_edge,
          cycle
          ));
  rnd_wr(ADDR_FAULT_CLR, 1 << FAULT_CLR_LOG);
  expect_reg("FAULT_LOG", 0, '1);
  rnd_expect_run = 1;
  rnd_ramp_sync();
  wait_us(20.0);
  rnd_settled(5 * 425, 20, $sformatf("after %s", what));
  rnd_irq_check(1);
endtask

task automatic rnd_test_faults();
  bit ok;
  int wait_units;
  int stop_at;
  logic [31:0] ctrl;
  rnd_begin();
  rnd_closed = 1;
  prot_flags_take();
  prot_mon_clear();
  temp_interval = 300;
  load_set(2.0 * NUM_PHASES);
  ctrl = rnd_ctrl_closed(1);
  wait_units = rnd_range(3, 8);
  rnd_wr(ADDR_HICCUP_CFG, (7 << 16) | wait_units);
  rnd_bring_up(ctrl, 0, ok);
  if (!ok) return;
  rnd_irq_check(1);
  for (int f = 0; f < 5 && error_count == 0; f++) begin
    int kind;
    stop_at = int'(cycle) + rnd_range(6, 16) * 425;
    while (int'(cycle) < stop_at && error_count == 0) begin
      rnd_op(ctrl);
      if (prot_fault_rise.size() != f + int'(rnd_relatches)) begin
        rnd_fault_report();
        return;
      end
    end
    load_ramp(2.0 * NUM_PHASES, 1000);
    if (rnd_reg(ADDR_CTRL) != ctrl) rnd_wr(ADDR_CTRL, ctrl);
    // Every built phase is active for the fault, because the compensator is tuned for that
    // sample rate. On half the phases the recovery after the restart missed the settling band,
    // and +FAULT_ANY_COUNT keeps that case in the suite.
    if (!$test$plusargs("FAULT_ANY_COUNT") && rnd_reg(ADDR_PHASE_CNT) != NUM_PHASES)
      rnd_table_wr(ADDR_PHASE_CNT, NUM_PHASES);
    wait_us(10.0);
    kind = rnd_range(0, 5);
    if (kind == 5) begin
      rnd_ocp_on_drop();
      f--;
      continue;
    end
    rnd_fault(kind, wait_units);
  end
  tb_info($sformatf("rand: %0d second OVPs accepted during restarts from above", rnd_relatches));
  rnd_report("faults");
endtask

// RESET UNDER TRAFFIC
// Reads every register after a reset, the ones that change on their own first: calibration
// answers from 64 cycles after the reset and the current filters take their first samples at
// the middle of the first period.
task automatic rnd_reset_values(input int round);
  addr_t early[$];
  bit done[int];
  int bad;
  early.push_back(ADDR_CAL_STATUS);
  early.push_back(ADDR_CAL_ERR);
  for (int k = 0; k < MAX_PHASES; k++) early.push_back(slot(ADDR_DL_SCALE_BASE, k));
  early.push_back(ADDR_STATUS);
  early.push_back(ADDR_ITOTAL);
  for (int k = 0; k < MAX_PHASES; k++) early.push_back(slot(ADDR_IPHASE_BASE, k));
  for (addr_t a = ADDR_TELEM_IOUT; a <= ADDR_TELEM_VOUT_MAX; a += 4) early.push_back(a);
  early.push_back(ADDR_ENERGY_LO);
  early.push_back(ADDR_ENERGY_HI);
  for (int k = 0; k < MAX_PHASES; k++) begin
    early.push_back(slot(ADDR_TELEM_PH_I_BASE, k));
    early.push_back(slot(ADDR_TELEM_PH_MIN_BASE, k));
    early.push_back(slot(ADDR_TELEM_PH_MAX_BASE, k));
  end
  bad = 0;
  u_apb.gap = 0;
  foreach (early[i]) begin
    logic [31:0] d;
    bit err;
    logic [31:0] expect_value;
    u_apb.read(early[i], d, err);
    done[int'(early[i])] = 1;
    expect_value = '0;
    if (early[i] >= ADDR_DL_SCALE_BASE && early[i] < slot(ADDR_DL_SCALE_BASE, NUM_PHASES))
      expect_value = 32'(SCALE_DEFAULT);
    if (err || d !== expect_value) begin
      bad++;
      tb_error($sformatf(
               "reset %0d: 0x%03h reads 0x%08h (err %0d), reset value 0x%08h",
               round,
               early[i],
               d,
               err,
               expect_value
               ));
    end
  end
  foreach (reg_table[i]) begin
    addr_t a;
    logic [31:0] d;
    logic [31:0] expect_value;
    bit err;
    void'(reg_addr(reg_table[i].name, a));
    if (done.exists(int'(a))) continue;
    u_apb.read(a, d, err);
    if (a == ADDR_VID_TARGET) expect_value = 32'(rnd_vt_at(longint'(u_apb.last_end) - 2));
    else if (reg_table[i].access == ACC_RW) expect_value = rnd_mirror[int'(a)];
    else if (reg_table[i].access == ACC_WO) expect_value = '0;
    else expect_value = reg_table[i].reset & reg_table[i].mask;
    if (err || d !== expect_value) begin
      bad++;
      tb_error($sformatf(
               "reset %0d: %s reads 0x%08h (err %0d), expected 0x%08h",
               round,
               reg_table[i].name,
               d,
               err,
               expect_value
               ));
    end
  end
  tb_info($sformatf(
          "rand: reset %0d, %0d registers read, %0d off their reset value",
          round,
          early.size() + reg_table.size(),
          bad
          ));
endtask

// Outputs for the first edges after the reset: the rail is off.
task automatic rnd_outputs_off(input int round);
  for (int i = 0; i < 16; i++) begin
    @(posedge clk);
    if (hs_en !== '0 || ls_en !== '0 || fault !== 1'b0 || pgood !== 1'b0 || irq !== 1'b0 ||
        ref_code !== '0 || eadc_strobe !== 1'b0) begin
      tb_error($sformatf(
               "reset %0d: at edge %0d gates %h/%h, fault %0d, pgood %0d, irq %0d, ref %0d, strobe %0d",
               round,
               cycle,
               hs_en,
               ls_en,
               fault,
               pgood,
               irq,
               ref_code,
               eadc_strobe
               ));
      break;
    end
  end
endtask

// Reset held for a random time, then released with a transfer whose setup phase is the last
// reset cycle, so that its access phase is the first cycle after the reset.
task automatic rnd_reset_pulse(input int round);
  addr_t a;
  logic [31:0] d;
  logic [31:0] back;
  bit err;
  bit do_write;
  rnd_stop = 1;
  rnd_expect_run = 0;
  rst_n <= 0;
  repeat (2) @(posedge clk);
  wait (!rnd_apb_busy);
  repeat (rnd_range(1, 24)) @(posedge clk);
  do_write = rnd_chance(50);
  a = do_write ? ADDR_VID_SLEW : ADDR_ID;
  d = 32'(rnd_range(1, 424));
  u_apb.gap = 0;
  fork
    rst_n <= 1;
    rnd_outputs_off(round);
    begin
      if (do_write) u_apb.write(a, d, err);
      else u_apb.read(a, back, err);
      if (u_apb.last_end != 1 || err)
        tb_error($sformatf(
                 "reset %0d: first transfer ended at edge %0d with PSLVERR %0d",
                 round,
                 u_apb.last_end,
                 err
                 ));
      if (!do_write && back !== ID_VALUE)
        tb_error($sformatf("reset %0d: first read of ID gave 0x%08h", round, back));
    end
  join
  rnd_reset_values(round);
  if (do_write) begin
    u_apb.read(a, back, err);
    if (back !== d) tb_error($sformatf("reset %0d: write in the first cycle lost", round));
    u_apb.write(a, VID_SLEW_RESET, err);
  end
endtask

task automatic rnd_test_rst();
  int ranges[3][2] = '{'{200, 8000}, '{8000, 20000}, '{20000, 50000}};
  rnd_begin();
  rnd_closed = 1;
  for (int k = 0; k < NUM_PHASES; k++) dl_meas_latency[k] = 128;
  load_set(2.0 * NUM_PHASES);
  for (int round = 0; round < 3 && error_count == 0; round++) begin
    int delay;
    int resets;
    delay = rnd_range(ranges[round][0], ranges[round][1]);
    resets = rnd_resets;
    rnd_stop = 0;
    fork
      begin
        bit ok;
        logic [31:0] ctrl;
        ctrl = rnd_ctrl_closed(0);
        rnd_bring_up(ctrl, rnd_chance(50), ok);
        while (!rnd_stop) begin
          rnd_op(ctrl);
          if (rnd_fault_edges.size() != 0 && !rnd_stop) begin
            rnd_fault_report();
            while (!rnd_stop) @(posedge clk);
          end
        end
      end
      begin
        wait_cycles(delay);
        tb_info($sformatf(
                "rand: reset %0d at edge %0d, %0d cycles after the start, output %.1f mV",
                round,
                cycle,
                delay,
                vout * 1000.0
                ));
        rnd_reset_pulse(round);
      end
    join
    if (rnd_resets != resets + 1) tb_error("rand: the reset was not seen by the monitor");
  end
  rnd_report("reset");
endtask

// DUAL EDGE, PERIOD SHORTENED UNDER A LATE PHASE
// Found by sys_random_mix with seed 2 and reduced by hand. With four phases at 250 kHz in
// dual-edge mode, phase 3 starts three quarters into the period and its pulse is centred half
// a period later, so the centre lies after the start of phase 3's first pulse at 2 MHz when
// the next commit shortens PERIOD. The edge checker compares every edge with the model.
task automatic rnd_test_dual_shrink();
  int count;
  count = (NUM_PHASES >= 4) ? 4 : int'(NUM_PHASES);
  ref_wr(ADDR_PWM_MODE, 1 << MODE_DUAL_EDGE);
  ref_start_open_loop(54400, count, 'h1000);
  if (ref_failed) return;
  ref_arm();
  repeat (2) ref_after_commit();
  ref_wr(ADDR_PERIOD, 6800);
  repeat (6) ref_after_commit();

  // the commit of the random run: count, dead times, minimum times and dither as well
  ref_wr(ADDR_PERIOD, 54321);
  ref_wr(ADDR_PHASE_CNT, count);
  repeat (3) ref_after_commit();
  ref_wr(ADDR_PWM_MODE, (1 << MODE_DUAL_EDGE) | (1 << MODE_DITHER));
  ref_wr(ADDR_DUTY_OL, 'h0FD5);
  ref_wr(ADDR_TOFF_MIN, 750);
  ref_wr(ADDR_DT_FALL, 127);
  ref_wr(ADDR_TON_MIN, 500);
  repeat (2) ref_after_commit();
  ref_wr(ADDR_PERIOD, 6916);
  ref_wr(ADDR_PHASE_CNT, (NUM_PHASES >= 8) ? 8 : int'(NUM_PHASES));
  ref_wr(ADDR_DT_RISE, 352);
  repeat (6) ref_after_commit();
  ref_disarm(longint'(8 * count));
endtask

// DISPATCH
task automatic run_rand_test(input string name, output bit found);
  found = 1;
  case (name)
    "sys_random_mix", "sys_random_mix_2": rnd_test_mix();
    "sys_random_faults", "sys_random_faults_2": rnd_test_faults();
    "main_rst_random", "main_rst_random_2": rnd_test_rst();
    "sys_dual_shrink": rnd_test_dual_shrink();
    default: found = 0;
  endcase
endtask
