# Tuvalu-VRC

Tuvalu-VRC is a digital multiphase voltage-regulator controller for one core
rail, delivered as a hard IP block in SystemVerilog. It runs on one 425 MHz
clock and places PWM edges in 1/32-clock fine steps through per-phase delay
lines. The large build has 12 phases and the small build has 4, both from one
parameter set.

Every feature of the requirements is built, the compensator auto-tuner
included, and the remaining known issues are listed at the end. Two units
miss timing in layout on both builds (Known issues).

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
  ----->+------------+     +--^------+--+      |     tvr_dpwm      |--> tap codes
 current  |  |  |   tuned set |      | u, d    |                   |
  ADCs    |  |  |          +--+------v--+      |                   |
          |  |  |          | tvr_tune   |      |                   |
          |  |  |          +------------+      |                   |
          |  |  |          | tvr_transient |-->| ontime, timebase, |
          |  |  +--------->| tvr_protect   |-->| terms, edges,     |
          |  +------------>| tvr_telemetry |   | output stages     |
          +--------------->| tvr_balance   |-->|                   |
                           | tvr_phase_mgr |-->|                   |
   delay lines <---------->| tvr_dl_cal    |-->+-------------------+
   OCP flags ---> tvr_sync -------------------------^
```

## Features

- APB4 register block with shadow registers committed atomically at the master
  period boundary, W1C status, a level interrupt and a C header (`sw/tvr_regs.h`).
- Setpoint sequencer with soft start from the output's present voltage, slew by
  a per-cycle accumulator, a DVFS valid/ack port arbitrated against APB target
  writes, and load-line subtraction.
- ADC front end: error-ADC strobes at every active phase start, current-ADC
  blanking, shared-multiplier offset and gain correction, per-phase filters and a
  total over every built phase.
- Three-pole, three-zero direct form I compensator with two coefficient banks
  and a tuned set, 32-bit numerators with 16 fraction bits, saturation and
  anti-windup, one sample every 17 cycles.
- Compensator auto-tuner (`tvr_tune`: `tvr_tune_meas`, `tvr_tune_ctrl`,
  `tvr_tune_engine`). It injects a sine into the duty, measures the loop gain
  at that frequency by correlation and a CORDIC, and steps a gain knob (gain
  mode) or a gain and a mix of the two banks (phase mode) until the loop
  crosses over there, in phase mode also at `TUNE_PM_TARGET`. The compensator
  takes a complete tuned set between two samples. A run aborts on a fault,
  `CTRL.EN` or `CTRL.OPEN_LOOP`, a ramp, a responder action, a commit, a
  `COEF_SEL` write, a request, the timeout, a clamped window, a knob limit or
  the iteration limit. Registers 0x400 to 0x44C.
- Multiphase DPWM with the commit rule, per-pulse configuration, dead-time
  interlock, overrides and tap conversion. The output stage keeps every on and
  off interval of a switch at two clock edges or more, except for an immediate
  turn-off by a fault, OCP or a blank.
- Phase manager with the offset table, commanded and automatic phase count.
- Current balancer, protection (cycle-by-cycle OCP, average OCP, OVP, OTP,
  UVP that arms at the power-good window or after `UVP_ARM`, hiccup, fault
  log), transient responder whose overlap and blank end on the error, with
  `TR_OVL_WIDTH` and `TR_BLANK_WIDTH` as bounds, and body braking during the
  release blank, telemetry with a 48-bit energy count, and background delay-line
  calibration.

The specification is in `doc/architecture.rst` (behaviour) and
`doc/interface.rst` (ports and registers). `doc/design_review.rst` lists the
design faults found and their fixes, and `doc/verification.rst` holds the test
plan, the mutation check and the sign-off flow.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`, sby,
`verilator_coverage`, ccache, Python 3 with NumPy and SciPy, and for synthesis
the OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME`. Every target
takes `BUILD=large` (default) or `BUILD=small`.

```
make check                  # what CI runs: see below
make lint BUILD=small       # Verilator -Wall, slang, Verible format check
make elab                   # Yosys: no latch, loop, undriven or multiply driven net
make test ONLY=comp_unit    # self-checking tests, ending in "N passed, M failed"
make test-run ONLY=sys_random_mix SEEDS=3-22   # listed tests again on further seeds
make formal                 # SymbiYosys proofs on the small build, four at a time
make formal-deep            # the one-pulse proof over three periods, outside CI
make coverage BUILD=small   # every test on a testbench with counters, then line, branch and
                            # test-plan cover points over the passing tests
make mutants                # every row of dv/mutants/mutants.tsv, on a copy of the sources
make synth                  # synthesis and slow-corner timing, outside the repository
make pnr                    # place and route of all 17 units, 4 at a time, outside the
                            # repository; ONLY=tvr_regs,tvr_comp for some of them
make gls BUILD=small        # the netlist of make synth in Icarus, from X
```

`make check` is what CI runs. `make formal` starts at once. After lint and
elab of its build, each other step runs beside it: the large build's
testbenches and tests, `make coverage BUILD=small` (which judges every
small-build test as `make test` does and counts coverage over the passing
ones) and every mutation row of the small build. The testbench builds draw their compiles from one pool of `CHECK_JOBS` make jobs,
so no more compiles run at once than there are cores, and the mutation check's
schemata testbench leaves out the test families that hold none of its rows'
tests. Each step prints its time and leaves its log in `build/check`. Once a step
fails, `make check` starts no step that has not begun.
`.ci/run` needs GNU Make 4.4 or later, whose job pool reaches the builds that
the mutation runner starts. `make formal-deep`, `make synth`, `make pnr` and
`make gls` are sign-off steps outside CI.

## Results

Targets are the requirements' own figures, and each figure names the make
target and tests that measured it. The simulation,
coverage and mutation figures come from one clean-clone `.ci/run` of this
revision (2,187 s: small build 191 passed and 2 known, large build 190 passed
and 1 known, none failed).
A fine step (fs) is 1/32 of a clock. The proofs, coverage, mutation check and
gate-level simulation run on the small build.

| Figure | Target | Small build | Large build | Make target (test) |
|---|---|---|---|---|
| Edge placement, N = 1 to 4 (small) and 1, 2, 3, 4, 6, 8 and 12 (large) at 250 kHz, 1 MHz and 2 MHz, lines at 40, 63 and drifting | within 1 fine step | 0.712, 0.497, 0.668 fs over 613 edges each, spacing 0.533, 0.444, 0.659 fs | 0.738, 0.497, 0.672 fs over 2,220 edges each, spacing 0.533, 0.444, 0.602 fs | `make test` (`ref_edge_matrix_40`, `_63`, `_drift`) |
| Error-ADC valid to duty latch | at most 16 cycles | 5 to 16 edges (unit), at most 15 (top) | 5 to 16 edges (unit), at most 15 (top) | `make test` (`comp_unit`, `ref_latency`, `ref_sample_replace`) |
| Compensator against SciPy `lfilter`, 100,000 samples per run | at most 2 LSB | 0.532 LSB | 0.532 LSB | `make test` (`comp_unit`) |
| Current sharing, +/-10% DCR and L mismatch | +/-5% within 200 us | in band at 40.0 us, worst 2.94% after 200 us | in band at 41.0 us, worst 1.03% after 200 us | `make test` (`sys_share`) |
| Fault to all gates low, cycle-by-cycle OCP | within 4 cycles, within 3 cycles of the flag | 3 edges (average OCP 2), OCP at most 3 edges | 3 edges (average OCP 2), OCP at most 3 edges | `make test` (`prot_*_timing`, `prot_ocp_*`) |
| Transient responder, 60 A step at the reset settings, deviation off and on | none in the requirements | 90.8 and 29.6 mV | 30.5 and 20.4 mV | `make test` (`resp_detect`) |
| Transient responder, steps on one, half and every phase, deviation off and on | none in the requirements | one phase 10 to 30 A 49.2 and 46.7 mV; two 10 to 30 A 39.1 and 31.1, 10 to 60 A 92.5 and 74.1; four 10 to 70 A 94.4 and 31.8, 20 to 60 A 63.5 and 47.8 mV; 5 to 15 A on one phase meets no rule | six 10 to 70 A 34.2 and 20.7, 30 to 90 A 34.7 and 16.3; twelve 10 to 70 A 30.0 and 20.3, 60 to 180 A 59.3 and 13.6 mV; one phase meets no rule | `make test` (`resp_steps_one`, `_half`, `_all`) |
| Transient responder ending rule, every action against the reference model | the specification's rule | every action as the model; `resp_end_forced` known | every action as the model | `make test` (`resp_end_*`) |
| Transient responder, full-load release, overshoot off, on and braked | none in the requirements | 210.8, 175.5 and 83.9 mV | 207.7, 175.0 and 82.9 mV | `make test` (`prot_load_step`, `resp_brake`) |
| Compensator tuning, gain mode from half and twice the crossover gain, phase mode from both banks | `\|T\|` within 1 dB of unity at the injection frequency, margin within 5 degrees of `TUNE_PM_TARGET` | model `\|T\|` -0.54 to +0.23 dB in all 12 runs, phase-mode margin 60.02 degrees | model `\|T\|` -0.54 to +0.49 dB, phase-mode margin 60.01 and 60.03 degrees | `make test` (`tune_gain_*`, `tune_phase_*`) |
| Load step of 5 A per phase at 1 MHz, responder off, dip before and after tuning | none in the requirements | 63.8 and 48.5 mV | 60.8 and 45.3 mV | `make test` (`tune_load_step`) |
| Proofs: interlock and dead time, fault to every phase off, atomic commits, tuning timeout, tuned set between samples | proof | proved, unbounded | not run | `make formal` |
| Proof: one pulse per period through add and drop | proof, depth stated | bounded, 180 cycles | not run | `make formal` |
| Proof: the same over three periods | proof, depth stated | bounded, 232 cycles | not run | `make formal-deep` |
| RTL coverage | 90% of lines and branches, every test-plan cover point hit | lines 99.2%, branches 98.6%, 71 of 71 points | not measured | `make coverage BUILD=small` |
| Mutation check, 41 drawn faults (31, then 10 for the tuner and the changed compensator lines) | every fault caught, a survivor proved equivalent or at most two waived | 38 killed, M09 and M25 equivalent, M37 waived | not run | `make mutants BUILD=small` |
| Synthesis, slow corner, 425 MHz, registers at the block's 350 ps clock latency | no negative slack | 122,367 cells, WNS +423.7 ps, TNS 0 | 223,369 cells, WNS +423.7 ps, TNS 0 | `make synth BUILD=small`, `make synth` |
| Gate-level simulation from X | passes one top-level test, every control output known from X out of reset | pass | not run | `make gls BUILD=small` |
| Place and route by units (table below) | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 15 of 17 units pass, `tvr_regs` and `tvr_adc_fe` fail | 7 of 9 units pass, `tvr_regs` and `tvr_adc_fe` fail | `make pnr BUILD=small`, `make pnr` |

## Layout

`make pnr` places and routes every unit as its own top with the port budgets
of the whole block and times it at the slow and fast corners. The four-phase
DPWM is past the 40,000 cells at which the requirements allow a block to go
through layout unit by unit, so it is signed off by its sub-units, with one
instance of each per-phase unit. The board ports are timed against the block's
clock latency of 350 ps, and the flow gives each board input that hold delay
as one chain at the port before the resize step (`syn/port_pad.tcl`). Every
row is a layout of this revision's RTL. The output stage (`tvr_dpwm_phase`)
and the units whose port budgets moved by more than a small part of their
slack were laid out again on this revision and timed against its budgets. The
rest keep their layouts timed against the budgets of commit `c5ad319`, and
Unit results in `doc/verification.rst` gives the bound by which this
revision's budgets move each of them, with the units laid out before the port
chain (at commit `cd8e4b0`) and with the chain held fixed (`tvr_protect`
large, at `6616253`). The output stage's layout also meets the large build's
budgets (slow setup +270.1 ps, fast hold +4.3 ps). Slacks are in ps, and cells include the buffers the
flow adds.

| Unit | Cells | Utilisation | Setup slack, slow | Hold slack, fast | Result |
|---|---|---|---|---|---|
| **Small build** | | | | | |
| `tvr_regs` | 20,139 | 51% | -16.8 | -44.5 | fail, slow setup and fast hold|
| `tvr_setpoint` | 5,697 | 50% | +24.3 | +5.6 | pass |
| `tvr_adc_fe` | 6,633 | 64% | +17.4 | -35.9 | fail, fast hold |
| `tvr_comp` | 13,790 | 48% | +69.3 | +5.2 | pass |
| `tvr_tune` | 24,813 | 50% | +32.4 | +4.8 | pass |
| `tvr_transient` | 4,622 | 47% | +44.9 | +7.5 | pass |
| `tvr_protect` | 4,271 | 64% | +191.7 | +5.7 | pass |
| `tvr_balance` | 6,423 | 49% | +17.7 | +4.4 | pass |
| `tvr_phase_mgr` | 6,159 | 51% | +394.0 | +5.0 | pass |
| `tvr_telemetry` | 9,474 | 54% | +258.0 | +4.9 | pass |
| `tvr_dl_cal` | 2,413 | 60% | +273.7 | +5.1 | pass |
| `tvr_sync` | 90 | 6% | +375.6 | +11.0 | pass |
| `tvr_dpwm_ontime` | 1,995 | 51% | +406.1 | +5.6 | pass |
| `tvr_dpwm_timebase` | 1,433 | 64% | +547.0 | +4.2 | pass |
| `tvr_dpwm_terms` | 3,984 | 70% | +502.0 | +3.9 | pass |
| `tvr_dpwm_edge` | 10,818 | 50% | +210.8 | +2.3 | pass |
| `tvr_dpwm_phase` | 3,208 | 48% | +268.6 | +4.3 | pass |
| **Large build** | | | | | |
| `tvr_regs` | 24,354 | 46% | -128.6 | -34.9 | fail, slow setup and fast hold|
| `tvr_adc_fe` | 15,036 | 38% | +20.4 | -33.2 | fail, fast hold |
| `tvr_transient` | 4,451 | 47% | +40.3 | +5.3 | pass |
| `tvr_protect` | 8,547 | 68% | +143.2 | +6.0 | pass |
| `tvr_balance` | 9,632 | 52% | +27.5 | +3.4 | pass |
| `tvr_phase_mgr` | 8,786 | 54% | +382.7 | +2.7 | pass |
| `tvr_telemetry` | 17,056 | 56% | +177.7 | +5.1 | pass |
| `tvr_dl_cal` | 3,080 | 42% | +73.2 | +5.1 | pass |
| `tvr_sync` | 193 | 12% | +380.9 | +10.0 | pass |

## Known issues

The detail of each is in Sign-off flow in `doc/verification.rst`.

- `tvr_regs` misses fast-corner hold at `o_vid_wdata` (-44.5 ps small, -34.9 ps large) and slow-corner setup (-16.8 ps small, -128.6 ps large, against the budgets of commit `c5ad319`, which this revision's tighten by up to 26.5 ps), because its bus inputs cross the unit to registers in other units without a register, and their hold delay for the block's 350 ps latency does not fit the slow-corner budget of the crossing.
- `tvr_adc_fe` misses fast-corner hold on its error ports (-35.9 ps small, -33.2 ps large), because their budget window is narrower than the spread between the slow and fast corners.
- The compensator's history product (32 by 13 bits) and `b0*x` (32 by 8 bits) each take one stage, wider than the 16 by 16 budget. They meet timing in `make synth` on both builds.
- Mutation row M37 (reset value of `last_r` in `tvr_tune_meas`) is waived as equivalent by construction, without a proof.
- `resp_end_forced` (small): after a forced overlap on a saturated error, with OVP and UVP masked, the rail swings about 300 mV for over 1 ms and the responder overlaps on nearly every swing, so the next forced case cannot start. Every action matches the reference model, and the cause is not traced.
- CI run time: the clean-clone `.ci/run` of this revision took 2,187 s, past the half-hour aim. The large build's testbenches (1,570 s) and its tests set the total.
- `sag_softstart`: the output lags the ramp at `RAMP_DONE` and dips below the reference shortly after, because the end of the charging current acts as a load release on the test compensators.
- The one-pulse-per-period proof is bounded and the dead time at tap level under dual-edge dither is checked in simulation only, because abc pdr does not finish on either.
- The mutation scripts are two files of 748 lines against the aim of about 600, because every remaining part carries a rule of the mutation table or an option the Makefile uses.
