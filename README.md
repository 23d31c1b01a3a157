# Tuvalu-VRC

Tuvalu-VRC is a digital multiphase voltage-regulator controller for one core
rail, delivered as a hard IP block in SystemVerilog. It runs on one 425 MHz
clock and places PWM edges in 1/32-clock fine steps through per-phase delay
lines. The large build has 12 phases and the small build has 4, both from one
parameter set.

Every feature of the requirements is built, the compensator auto-tuner
included, and the remaining known issues are listed at the end. The register
file of the large build misses slow-corner setup in layout (Known issues).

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
make pnr                    # place and route of all 17 units, two at a time, outside the
                            # repository (ONLY=tvr_regs,tvr_comp for a few)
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
| Place and route by units (table below) | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners, clock tree within the block's 350 ps latency | 17 of 17 units pass | 16 of 17 units pass, `tvr_regs` fails slow setup | `make pnr BUILD=small`, `make pnr` |

## Layout

`make pnr` places and routes every unit of the large build as its own top
with the port budgets of the whole block and times it at the slow and fast
corners, and `make pnr BUILD=small` does the same for the small build. Both
builds are past the 40,000 cells at which the requirements allow a block to go
through layout unit by unit, and so is the four-phase DPWM, which is laid out
by its five sub-units, with one instance of each per-phase unit. Only
two glue cells of `tvr_top` lie outside every unit. The board ports are timed
against the block's clock latency of 350 ps, and the flow gives each board
input that hold delay as one chain at the port before the resize step
(`syn/port_pad.tcl`). Two units run at once, because the detailed router of
the largest units holds up to 9.7 GB, and `make pnr` fails when any unit
misses. Every row is a layout of this revision's RTL, timed against its port
budgets, from runs of three jobs (large) and two (small), with the large
`tvr_tune` laid out again by itself after the first run ran out of memory. A
plain `make pnr` with the default of two jobs has not been run through. Slacks are in ps, and cells include the buffers the flow adds.

| Unit | Cells | Utilisation | Setup slack, slow | Hold slack, fast | Result |
|---|---|---|---|---|---|
| **Small build** | | | | | |
| `tvr_regs` | 19,940 | 48% | +5.9 | +7.9 | pass |
| `tvr_setpoint` | 5,686 | 50% | +23.5 | +5.3 | pass |
| `tvr_adc_fe` | 6,633 | 64% | +187.1 | +5.0 | pass |
| `tvr_comp` | 15,940 | 48% | +38.4 | +4.7 | pass |
| `tvr_tune` | 24,799 | 50% | +34.6 | +4.5 | pass |
| `tvr_transient` | 4,625 | 47% | +34.3 | +7.8 | pass |
| `tvr_protect` | 4,192 | 63% | +293.7 | +5.7 | pass |
| `tvr_balance` | 6,366 | 49% | +1.4 | +3.9 | pass |
| `tvr_phase_mgr` | 6,178 | 51% | +402.5 | +4.4 | pass |
| `tvr_telemetry` | 9,450 | 54% | +321.9 | +4.3 | pass |
| `tvr_dl_cal` | 2,413 | 60% | +266.9 | +5.3 | pass |
| `tvr_sync` | 87 | 6% | +397.8 | +10.7 | pass |
| `tvr_dpwm_ontime` | 1,994 | 51% | +408.2 | +7.1 | pass |
| `tvr_dpwm_timebase` | 1,427 | 64% | +523.9 | +4.0 | pass |
| `tvr_dpwm_terms` | 3,996 | 70% | +474.3 | +2.6 | pass |
| `tvr_dpwm_edge` | 10,861 | 50% | +207.6 | +1.7 | pass |
| `tvr_dpwm_phase` | 3,215 | 48% | +269.3 | +4.8 | pass |
| **Large build** | | | | | |
| `tvr_regs` | 24,834 | 45% | -152.5 | +1.1 | fail, slow setup |
| `tvr_setpoint` | 5,706 | 50% | +23.1 | +7.1 | pass |
| `tvr_adc_fe` | 14,947 | 38% | +141.4 | +5.3 | pass |
| `tvr_comp` | 16,159 | 48% | +27.5 | +4.7 | pass |
| `tvr_tune` | 24,897 | 50% | +33.2 | +3.0 | pass |
| `tvr_transient` | 4,450 | 47% | +52.2 | +6.1 | pass |
| `tvr_protect` | 8,550 | 68% | +257.2 | +6.3 | pass |
| `tvr_balance` | 9,679 | 52% | +30.2 | +3.6 | pass |
| `tvr_phase_mgr` | 8,799 | 54% | +400.4 | +4.4 | pass |
| `tvr_telemetry` | 17,089 | 56% | +174.9 | +5.1 | pass |
| `tvr_dl_cal` | 6,294 | 72% | +235.5 | +6.0 | pass |
| `tvr_sync` | 191 | 12% | +401.4 | +9.9 | pass |
| `tvr_dpwm_ontime` | 1,994 | 51% | +406.8 | +8.7 | pass |
| `tvr_dpwm_timebase` | 1,428 | 64% | +530.3 | +3.7 | pass |
| `tvr_dpwm_terms` | 3,997 | 70% | +491.4 | +3.3 | pass |
| `tvr_dpwm_edge` | 10,861 | 50% | +211.7 | +4.8 | pass |
| `tvr_dpwm_phase` | 3,215 | 49% | +266.2 | +4.0 | pass |

## Known issues

The detail of each is in Sign-off flow in `doc/verification.rst`.

- `tvr_regs` (large build) misses slow-corner setup by 152.5 ps in `make pnr`, because the hold chain at each bus input is sized by its direct path into the access and write-data registers and also delays the address decode, read multiplexer and write checks. A coefficient output misses by 20.0 ps behind its hold buffers.
- The compensator's history product (32 by 13 bits) and `b0*x` (32 by 8 bits) each take one stage, wider than the 16 by 16 budget. They meet timing in `make synth` on both builds.
- Mutation row M37 (reset value of `last_r` in `tvr_tune_meas`) is waived as equivalent by construction, without a proof.
- `resp_end_forced` (small): after a forced overlap on a saturated error, with OVP and UVP masked, the rail swings about 300 mV for over 1 ms and the responder overlaps on nearly every swing, so the next forced case cannot start. Every action matches the reference model, and the cause is not traced.
- CI run time: the clean-clone `.ci/run` of this revision took 2,187 s, past the half-hour aim. The large build's testbenches (1,570 s) and its tests set the total.
- `sag_softstart`: the output lags the ramp at `RAMP_DONE` and dips below the reference shortly after, because the end of the charging current acts as a load release on the test compensators.
- The one-pulse-per-period proof is bounded and the dead time at tap level under dual-edge dither is checked in simulation only, because abc pdr does not finish on either.
- The mutation scripts are two files of 748 lines against the aim of about 600, because every remaining part carries a rule of the mutation table or an option the Makefile uses.
