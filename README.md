# Tuvalu-VRC

Tuvalu-VRC is a digital multiphase voltage-regulator controller for one core
rail, delivered as a hard IP block in SystemVerilog. It runs on one 425 MHz
clock and places PWM edges in 1/32-clock fine steps through per-phase delay
lines. The large build has 12 phases and the small build has 4, both from one
parameter set.

```
            APB4            DVFS valid/ack
              |                  |
        +-----v-----+     +------v-------+  ref code
        | tvr_regs  |---->| tvr_setpoint |-----------------------------> DAC
        +-----------+     +------^-------+
              | cfg              | itotal
   error ADC  v                  |
  ----->+------------+ err +-----+------+ duty +-------------------+
        | tvr_adc_fe |---->| tvr_comp   |----->|                   |--> hs/ls enables
  ----->+------------+     +------------+      |     tvr_dpwm      |--> tap codes
 current  |  |  |          | tvr_transient |-->| timebase, edges,  |
  ADCs    |  |  +--------->| tvr_protect   |-->| output stages     |
          |  +------------>| tvr_telemetry |   |                   |
          +--------------->| tvr_balance   |-->|                   |
                           | tvr_phase_mgr |-->|                   |
   delay lines <---------->| tvr_dl_cal    |-->+-------------------+
   OCP flags ---> tvr_sync -------------------------^
```

## Features

- APB4 register block with shadow registers committed atomically at the master
  period boundary, W1C status and a level interrupt. A C header is in
  `sw/tvr_regs.h`.
- Setpoint sequencer: soft start from the output's present voltage, slew by a
  per-cycle accumulator, DVFS valid/ack port arbitrated against APB target
  writes, load-line subtraction.
- ADC front end: error-ADC strobes at every active phase start, current-ADC
  blanking, shared-multiplier offset and gain correction, per-phase filters and a
  total over every built phase.
- Three-pole, three-zero direct form I compensator with two coefficient banks,
  saturation and anti-windup, one sample every 17 cycles.
- Multiphase DPWM with the commit rule, per-pulse configuration, dead-time
  interlock, overrides and tap conversion.
- Phase manager with the offset table, commanded and automatic phase count.
- Current balancer, protection (cycle-by-cycle OCP, average OCP, OVP, UVP, OTP,
  hiccup, fault log), transient responder, telemetry with a 48-bit energy
  count, and background delay-line calibration.

The specification is in `doc/architecture.rst` (behaviour) and
`doc/interface.rst` (ports and registers). `doc/design_review.rst` lists the
faults found in review and the tests that cover them.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, sby,
Python 3 with NumPy and SciPy, and for synthesis the OpenROAD flow scripts with
the ASAP7 platform in `$FLOW_HOME`. Every target takes `BUILD=large` (default)
or `BUILD=small`.

```
make check                  # lint, elab and test for both builds (what CI runs)
make lint BUILD=small       # Verilator -Wall, slang, Verible format check
make elab                   # Yosys: no latch, loop, undriven or multiply driven net
make test ONLY=comp_unit    # self-checking tests, ending in "N passed, M failed"
make formal                 # SymbiYosys proofs on the small build
make synth                  # synthesis and slow-corner timing, outside the repository
```

`dv/tests.list` names every test, the builds it runs on and whether it is a
known issue. A known issue runs but does not fail `make test`. On the last run
of `make check` from a clean clone, the large build gave 36 passed, 0 failed
and 20 known issues, the small build 34 passed, 0 failed and 21 known issues,
and every proof passed. The whole run took 15 minutes on 8 cores, over the
10 minutes aimed at.

## Results

Every figure below was measured on the current RTL by the make target named in
its row. Targets are those of the requirements.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Edge placement, open loop, N = 12 at 1 MHz, lines at 40, 63 and 50.4 taps per clock | within 1 fine step | worst 0.74 fs over 1,915 edges per run | `make test` (`ref_edge_ol_*`) |
| Edge placement with drifting lines and calibration | within 1 fine step | worst 0.76 fs over 20,352 edges | `make test` (`sys_cal_drift`, large) |
| Edge placement, DPWM unit, 12 and 4 phases, 250 kHz to 2 MHz | within 1 fine step | worst 0.79 fs over 8,933 edges | `make test` (`dpwm_unit`) |
| Duty steps across the commit window, period changes | within 1 fine step | worst 0.60 and 0.61 fs | `make test` (`ref_duty_steps`, `ref_period_change`) |
| Compensator against SciPy `lfilter`, 100,000 samples per run | at most 2 LSB | 0.76 (PID), 1.50 (poles 0.999, 0.68, 0.68), 1.24 (close poles) | `make test` (`comp_unit`) |
| Error-ADC valid to duty latch | at most 16 cycles | 5 to 14 edges in the unit, 4 at the top in steady state | `make test` (`comp_unit`, `ref_latency`) |
| Fault to all gates low (UVP, OTP, OCP count) | 4 edges | 3 edges each | `make test` (`prot_*_timing`, `prot_ocp_count`) |
| Cycle-by-cycle OCP to high side off | 3 edges | 3 edges | `make test` (`prot_ocp_cycle`) |
| Slew at `VID_SLEW` 20 | 10 mV/us | 21.246 cycles per code, every step on the accumulator pattern | `make test` (`main_bringup`, `ref_ramp`) |
| Regulation at 900 mV, 60 A, 12 phases | band of +/-10 mV chosen by the test | 899.22 to 899.68 mV | `make test` (`main_bringup`, large) |
| Current sharing, +/-10% DCR and L mismatch | +/-5% within 200 us | not met, see known issues | `make test` (`sys_share`) |
| Interlock and dead time, output stage, all inputs free | proof | proved (abc pdr, unbounded) | `make formal` |
| Fault drives every phase off within 4 cycles and holds | proof | proved (abc pdr, unbounded) | `make formal` |
| Shadow commits are atomic | proof | proved (abc pdr, unbounded) | `make formal` |
| One pulse per period through add and drop | proof | undecided, see known issues | not in `make formal` |
| Synthesis, large build, slow corner, 425 MHz | no negative slack | 237,531 cells, setup WNS +230 ps, TNS 0 | `make synth` |
| Synthesis, small build | | 104,657 cells, setup WNS +316 ps | `make synth BUILD=small` |

## Known issues

Each known-issue test in `dv/tests.list` runs in `make test` without failing
it. Where a line names a test, that test shows the issue.

- `sys_share`: the current-sharing target is missed. With +/-10% DCR and L
  mismatch the phases enter the +/-5% band about 400 us after a full-load step
  on the large build (target 200 us), and the small build faults during the
  step.
- `main_bringup` (large): after `wr LOADLINE 80` and a ramp to 180 A the rail
  faults and `ITOTAL` reads 0. The small build passes the same sequence.
- `main_prebias`, `prot_hiccup_restart`: a start into an output charged above
  `BOOT_VID` sinks up to 6.4 A (large) and 8.6 A (small) per phase, and a
  hiccup restart 3.3 A, against the tests' limits of 6 A and 3 A. The
  compensator starts from a cleared history when pre-bias ends. On the small
  build a spurious fault follows the hiccup restart.
- `prot_ovp_timing`, `prot_aocp_timing`: after one injected -110 mV sample, or
  after a restart by `FAULT_CLR`, every gate enable stays low for several
  periods while the rail reports run. The cause is not found.
- `prot_fault_softstart`: a fault latches on +110 mV samples in soft start,
  where UVP is masked. The source is not yet identified.
- `prot_fault_overlap`, `prot_blank`, `prot_auto_step`: with `TR_EN` set at
  enable the rail faults before it reaches run, so the overlap, blank and
  auto-mode step cases do not run.
- `prot_load_step`: after a load release the output is not back within 10 mV
  within the test's 60 us, and it faults on the large build.
- `prot_ocp_drop`: with `PHASE_CNT` lowered while the dropped phase's
  comparator is held, the low side stays on. The specification does not yet
  order an OCP override against the tri-state of an inactive phase.
- `prot_fault_log` (small): an OTP fault is logged as UVP.
- `sys_add_drop_low`, `sys_add_drop_high`, `sys_ton_min_shed`,
  `sys_boundary`, `sys_add_drop_cl`, `sys_drop_loadline`: the edge checker
  finds missing or unscheduled low-side edges after count changes, and a
  dropped phase turns its low side on again. Not yet triaged between the
  reference model and the DPWM.
- `ref_edge_dual` (large), `sys_cal_drift` (small), `sys_share_nobal`
  (small): edge errors in dual-edge mode and with drifting lines on one build.
- `main_reg_irq`: the test raises `RAMP_DONE` with a target write while the
  rail is off. The specification now says nothing ramps and `RAMP_DONE` is not
  raised outside soft start and run, so the test needs another interrupt
  source.
- The one-pulse-per-period proof is undecided: bounded runs reached depth 53
  (about 720 needed) and abc pdr did not finish. The property runs as SVA
  (`a_lead_per_period` in `tvr_dpwm`) in every simulation.
- Latency rises above 16 edges (up to 28) when samples arrive closer than 17
  cycles, which happens only when a phase-count change bunches period starts.
- The 2 LSB compensator figure holds for varying input. With an exact
  integrator pole the open-loop rounding error random-walks to about 3 LSB over
  100,000 samples.
- Dither covers the high-side turn-off only. The dual-edge turn-on is not
  dithered.
- Cell counts are far above the planned 40,000 to 70,000 (large) and 25,000
  (small). `make pnr`, hold repair and the gate-level simulation are not built,
  and Icarus cannot read the RTL's concurrent assertions.
- `make coverage` and `make mutants` are not built.
- The top-level testbench is compiled without C++ optimization, because
  Verilator inlines every test task into one process and an optimized build
  takes over 20 minutes.
