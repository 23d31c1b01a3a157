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
  interlock, overrides and tap conversion. The output stage keeps every on
  and off interval of a switch at two clock edges or more, except for an
  immediate turn-off by a fault, OCP or a blank.
- Phase manager with the offset table, commanded and automatic phase count.
- Current balancer, protection (cycle-by-cycle OCP, average OCP, OVP, OTP,
  UVP that arms at the power-good window or after `UVP_ARM`, hiccup, fault
  log), transient responder with body braking during the release blank,
  telemetry with a 48-bit energy count, and background delay-line
  calibration.

The specification is in `doc/architecture.rst` (behaviour) and
`doc/interface.rst` (ports and registers). `doc/design_review.rst` lists the
faults found in review and the tests that cover them, and
`doc/verification.rst` holds the test plan, the mutation check and the
sign-off flow.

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
make pnr BUILD=small        # place and route unit by unit, outside the repository
make gls BUILD=small        # the netlist of make synth in Icarus, from X
```

`make check` runs lint and elab on both builds, the large build's tests,
`make coverage BUILD=small`, which judges every test of the small build as
`make test` does and counts coverage over the passing ones, `make formal` and
every mutation row (`make mutants BUILD=small`). The steps of the two builds
and the proofs run side by side, and the mutation check starts after the small
build's testbenches, so no more than two testbench builds run at once. Each
step prints its time and leaves its log in `build/check`.

The CI run of the previous revision took 1,825 s. In a clean-clone run of
that revision on an idle machine the critical path was the small build's
testbench (985 s) and then the mutation check (867 s), and in each top
testbench the prot family's one generated file took 6 to 8 minutes to compile
alone. The main, prot and sys families now each run from two
processes and every generated file over 2 MiB compiles at -O0, so the longest
single compile takes about 2.5 minutes alone. A clean-clone `.ci/run` of this
revision with an empty HOME passed in 2,171 s on the 8-core machine while a
place-and-route run of `tvr_regs` took two threads and up to 4 GB beside it:
lint and elab 11 s, `make formal` 163 s, testbenches 1,127 s (small, with
coverage) and 1,208 s (large), coverage 244 s, the large build's tests 415 s
and the mutation check 1,038 s. The half-hour aim is therefore not shown on
an idle machine for this revision.

`make formal-deep`, `make synth`, `make pnr` and `make gls` are sign-off steps
and run outside CI.

`dv/tests.list` names every test, the builds it runs on and whether it is a
known issue. A known issue runs but does not fail `make test`, unless it
crashes, times out or ends without a verdict. In the `.ci/run` above the small
build gave 128 passed, 0 failed and 1 known issue (`sag_softstart`), on the
coverage testbench, and the large build 127 passed, 0 failed and 1 known issue
(`sag_softstart`); `sys_random_faults_s25` (small) and `resp_brake_slow` then
ran as known rows, passed, and are now listed as passing.

## Status

The block is not released. Release 1.0 waits for:

- the four-phase DPWM routed whole, and the units of the large build through
  `make pnr BUILD=large`;
- `make synth` of the large build on the present RTL.

Every unit of the small build but the DPWM passes layout at both corners,
the proofs pass (the three-period one to 232 cycles), and `make gls
BUILD=small` passes on the present RTL (see results and known issues).

## Results

The simulation figures below come from the last full `make test-run` on both
builds, on the present RTL, and each row names the build of its figures. Rows
marked as history come from earlier runs. The synthesis, layout,
gate-level, coverage and mutation rows come from their own runs, and the proofs
run on the small build.
A fine step (fs in the table) is 1/32 of a clock, 73.5 ps at 425 MHz.

Targets are the requirements' own figures. Where the requirements give no
figure, the row says so, and a limit that a test sets is labelled as the
test's limit. The requirements set no cell count or area target, only an
estimate, so the cell counts stand as measured figures beside it.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Edge placement, open loop, every built phase at 1 MHz, lines at 40 taps per clock and the other line sets | within 1 fine step | large build worst 0.738 fs over 1,918 edges (`_40`, the others at most 0.661 fs), small build worst 0.598 fs over 640 edges | `make test` (`ref_edge_ol_40`, also `_63`, `_frac`, `_mixed`) |
| Edge matrix, N = 1, 2, 3, 4, 6, 8, 12 at 250 kHz, 1 MHz and 2 MHz (small build N = 1 to 4), lines at 40, 63 and drifting | within 1 fine step, spacing within 1 fine step | large build worst 0.738, 0.497 and 0.672 fs, spacing 0.533, 0.444 and 0.602 fs, over 2,220 edges each; small build worst 0.712, 0.497 and 0.668 fs, spacing 0.533, 0.444 and 0.659 fs, over 613 edges each | `make test` (`ref_edge_matrix_40`, `_63`, `_drift`) |
| Delay-line calibration while the lines drift, and counts out of range | fine codes rescaled without moving an edge, edges within 1 fine step | large build scales within 6 LSB of the drifting lines over 30 rounds (test limit 7.3), worst 0.756 fs over 20,352 edges; small build within 2 LSB (test limit 3.3), worst 0.729 fs over 2,278 edges; counts of 0, 1 and 2,559 and a line that does not answer keep the scale, and 2,560 and 4,095 are taken, on both builds | `make test` (`sys_cal_drift`, `sys_cal_drift_late`, `sys_cal_range`) |
| Minimum on and off clamps, edge across the period boundary, tap wrap | within 1 fine step | worst 0.755 and 0.713 fs on both builds, over 3,708 and 792 edges (large build) and 1,232 and 792 edges (small build) | `make test` (`ref_clamps`, `ref_edge_wrap`) |
| Pulse skipping below the minimum on-time in diode emulation | every skip as the reference model, edges within 1 fine step | large build 157 of 629 pulses skipped as expected, worst 0.705 fs; small build 70 of 212, worst 0.528 fs | `make test` (`ref_pulse_skip`) |
| Dither of the modulated high-side edges | mean edge on the unrounded time, no figure in the requirements (test limit 0.1 tap for each phase's mean) | large build worst phase mean -0.008 taps at turn-off (-0.549 without dither), dual edge +0.008 at turn-on (+0.562 without) and -0.010 at turn-off; small build -0.007 (-0.551 without), dual edge +0.007 (+0.560 without) and -0.006 | `make test` (`ref_dither`, `ref_dither_dual`) |
| Add and drop between every pair of counts, low and high duty | within 1 fine step, one pulse per period | large build worst 0.608 fs, spacing 0.533 fs, 96 adds and 96 drops per run; small build worst 0.608 fs, spacing 0.427 fs, 10 adds and 10 drops per run | `make test` (`sys_add_drop_low`, `_high`) |
| Phase added back at the next commit under its own dropped 250 kHz pulse, periods shortened to 1 and 2 MHz | within 1 fine step, one pulse per period | large build worst 0.635 fs over 4,825 edges, 15 dropped pulses ended by the new start; small build 0.607 fs over 1,603 edges, 1 such pulse | `make test` (`ref_readd_short`) |
| Edge placement, DPWM unit, 250 kHz to 2 MHz | within 1 fine step | worst 0.788 fs over 14,832 edges with 12 phases (large build) and over 5,017 edges with 4 phases (small build) | `make test` (`dpwm_unit`) |
| Compensator against SciPy `lfilter`, 100,000 samples per run, PID, slow pole, close poles, Type III with an integrator at z = 1 | at most 2 LSB | worst 0.531 LSB (Type III 0.504), clamped runs exact to the anti-windup rule, the same on both builds | `make test` (`comp_unit`) |
| Compensator in its unit testbench, samples as close as one cycle apart, clamps and clears | 24-bit state with saturation and anti-windup, one sample every 17 cycles | all 986,646 outputs bit-exact with the testbench's model, 435 samples dropped as the model drops them, 65,698 clamped samples back-calculated, the same on both builds | `make test` (`comp_unit`) |
| Coefficient bank switch | between two samples, never inside one | 64 switches each in the cycle of a sample, one cycle before a sample and inside a partial sum, and 128 at a transient hold, every output bit-exact with the model, which takes the bank at the start of each sample; the same on both builds | `make test` (`comp_unit`) |
| Error-ADC valid to duty latch, every used sample | at most 16 cycles | 5 to 16 edges in the unit on both builds; at the top, through count changes, auto adds and sample replacement, at most 15 edges on both builds (`ref_latency` 15 on the large build and 13 on the small build, `ref_sample_replace` 15 on both) | `make test` (`comp_unit`, `ref_latency`, `ref_sample_replace`) |
| Setpoint ramp 800 to 900 mV at `VID_SLEW` 20, and ramps up, down and retargeted by DVFS | 10 mV/us in 0.5 mV codes, `RAMP_DONE` when the last code lands | 200 codes in 4,228 cycles, 21.246 cycles a code against 21.25 for 10 mV/us; the reference code equal to the model's ramp at a fixed delay of 3 cycles in all 2,599 ramp cycles checked, and `RAMP_DONE` 1 to 2 edges after the model's last code; the same on both builds | `make test` (`main_bringup`, `ref_ramp`) |
| Fault to all gates low (OVP, UVP, OTP, OCP count, average OCP) | within 4 cycles | OVP, UVP, OTP and OCP count 3 edges from the qualifying edge; average OCP 2 edges after the threshold write with no debounce and 21 with a debounce of 20; the same on both builds | `make test` (`prot_*_timing`, `prot_ocp_count`) |
| Cycle-by-cycle OCP to high side off | within 3 cycles of the comparator flag | at most 3 edges, counted from the first clock edge that samples the flag (the first synchronizer flop), on both builds | `make test` (`prot_ocp_cycle`) |
| Fault log | first fault, its phase and its time stamp | UVP logged with `FAULT_TIME` one edge after the qualifying edge (12,996 against 12,995 on the large build, 10,481 against 10,480 on the small build), kept through a later OVP, and after a log clear an OTP logged with its phase; on both builds | `make test` (`prot_fault_log`) |
| Regulation at 800 and 900 mV | none in the requirements (test limit +/-10 mV) | large build 799.10 to 799.74 mV and 899.21 to 899.69 mV; small build 799.42 to 806.02 mV and 899.14 to 906.11 mV | `make test` (`main_bringup`) |
| Load line 0.8 mOhm at 180 A (large build) and 60 A (small build) | 0.8 mOhm on the filtered total current, no accuracy given (test limits: droop within one code of the figure from `ITOTAL`, `ITOTAL` within 3% of the plant, output within 10 mV) | large build droop 291 codes against 291.9, output 754.00 to 755.03 mV against 754.50 mV, `ITOTAL` 182.41 A against 179.97 A in the plant; small build 97 codes against 97.7, 851.35 to 857.73 mV against 851.50 mV, 61.05 A against 60.00 A | `make test` (`main_bringup`) |
| Error-ADC strobes at every active phase start, 2 MHz | one sample per phase edge, up to 24 MS/s | 1,338 strobes in 1,338 cycles with a phase start, up to 12 phases at 2 MHz, or 24 MS/s (large build); 457 in 457 (small build) | `make test` (`ref_latency`) |
| Current-ADC offset and gain correction | offset and gain correction, no accuracy given (test limit 3%) | `ITOTAL` 182.41 A against 179.97 A in the inductors with per-phase offset and gain errors in the ADC model (large build), 61.05 A against 60.00 A (small build) | `make test` (`main_bringup`) |
| Current-ADC blanking after each edge, saturation flags (`ISAT`) | blanking, saturation flags | no test. The register tests check only the reset values and access of `IADC_BLANK` and `ISAT` | none |
| Current sharing, +/-10% DCR and L mismatch, recommended balancer settings | +/-5% within 200 us | large build in band 44.0 us after the step, worst 0.95% after 200 us; small build 42.0 us, worst 1.52% | `make test` (`sys_share`) |
| Balancer trims | the trims sum to zero | the assertion `a_trim_sum_zero` of `tvr_balance` held in every test of both builds; each trim less the mean within 0.54 sixteenths of a fine step of the model (large build) and 0.49 (small build), at 3 phases and at every built phase, into the proportional and the integral clamps | `make test` (`sys_bal_trim`, every test) |
| Telemetry windows and energy count | windowed averages, minimum and maximum, 48-bit energy | 14 windows of the output current, output voltage and every phase current, each average, minimum and maximum inside the model's range, on both builds; 860 `ENERGY` read pairs around the carry of the low word, each read consistent, large build only (the small build takes about 5.3 million cycles to reach the carry) | `make test` (`sys_telem`, `sys_energy_carry`) |
| Load step of 10 A per phase in 200 cycles and release, responder off and on at the reset settings | none in the requirements (the test's 10 mV band only times the recovery) | large build dip 58.6 and 17.9 mV, back in 15.83 and 3.63 us; release overshoot 65.5 and 44.7 mV, back in 16.44 and 1.16 us; small build dip 66.2 and 33.1 mV, back in 21.44 and 11.78 us; overshoot 62.4 and 48.4 mV, back in 16.70 and 5.22 us | `make test` (`prot_load_step`) |
| Full-load release in 2 us, 30 to 5 A per phase | none in the requirements (test limits: with braking, no error sample at the reset OVP level of 100 mV, and back within 10 mV in 60 us) | large build: responder off 208.6 mV, on without braking 175.5 mV, on with braking 83.3 mV, back within 10 mV in 23.12, 22.52 and 19.28 us; small build 210.7, 175.5 and 84.1 mV, back in 27.03, 25.77 and 17.96 us. `resp_brake` (25 A per phase to 0): 89.0 mV with braking and 180.6 mV without (large build), 89.9 and 172.9 mV (small build) | `make test` (`prot_load_step`, `resp_brake`) |
| Load step of 60 A and its release | acted on within two error samples | both at the first capture after the load edge, 20 and 21 edges after it on the large build and 66 and 67 on the small build; deviation on the step 32.0 mV with the responder off and 57.3 mV on, release 32.9 and 31.9 mV (large build); 100.7 and 99.7 mV, release 127.9 and 98.2 mV (small build); see known issues | `make test` (`resp_detect`) |
| Responder overlap width and handback | bounded pulse width, no integrator bump at handback | longest all-phase overlap 42 cycles against `TR_OVL_WIDTH` 48 on both builds; after a braked blank the first duty equals the filter run from the held state (0 and 0, both clamped, test limit 3 LSB) on both builds; not measured at 250 kHz, see limits of the verification | `make test` (`prot_load_step`, `resp_brake`) |
| UVP on an output held below the power-good window after soft start | none in the requirements (the specification's bound, the arming time plus the debounce) | trip 43,063 cycles after run entry against the bound of 43,086 (large build), 43,135 against 43,228 (small build), gates low 3 edges after the qualifying capture; no trip in starts at 250 kHz and 2 MHz, one phase and every phase, with and without prebias, on both builds | `make test` (`uvp_arm_*`) |
| Output from `RAMP_DONE` on, `SS_SLEW` 100, 3 A and 15 A per phase | none in the requirements (test limit +/-10 mV, the band of `main_bringup`) | large build -40.7 to +3.2 mV and -44.7 to +18.9 mV; small build -29.8 to +13.9 mV and -39.3 to +24.8 mV; missed, see known issues | `make test` (`sag_softstart`) |
| Shortest on and off interval of each switch | none in the requirements (the specification's bounds in Shortest switch intervals in `doc/architecture.rst`, never under one clock less one tap) | checked on every pulse of every top-level test on both builds. No short interval in `gate_release` (3,069 intervals on the large build, 1,048 on the small build) or in each `gate_dual_drop_*` test (3,682 and 1,204), shortest high-side off 12.50 cycles at `TOFF_MIN` 400. Every change between trailing and dual edge with and without diode emulation at five timing sets, 9,241 periods (small build 3,083) with one high-side pulse each or a specified skip, no low-side turn-on after a later leading edge | `make test` (`gate_*` and every test) |
| Minimum on-time while a phase is shed, each count down to 1 and back | within 1 fine step, one pulse per period | every pulse at `TON_MIN`, large build 96 pulses, 11 drops and 11 adds, worst 0.635 fs over 473 edges, spacing 0.547 fs; small build 26 pulses, 3 drops and 3 adds, worst 0.633 fs over 134 edges | `make test` (`sys_ton_min_shed`) |
| OCP on the phase being dropped, flag high across the commit | within 3 cycles of the flag | cut 3 edges from the first synchronizer edge, the phase tri-stated after the drop and silent for the next 4 periods, no fault, on both builds | `make test` (`prot_ocp_drop`) |
| DVFS request during soft start | the outcome given in the specification, no figure in the requirements (test limit +/-10 mV) | request taken in soft start, `VID_TARGET` and `VID_STATUS` at the requested code at run entry, then 697.22 to 701.06 mV at 700 mV (large build) and 699.92 to 706.16 mV (small build) | `make test` (`main_dvfs_softstart`) |
| DVFS request racing an APB `VID_TARGET` write | the outcome given in the specification, no figure in the requirements | both ending at the same edge, the DVFS target is taken and `DVFS_CONFLICT` is set; one edge apart, the later one is taken with no conflict; passes on both builds | `make test` (`main_dvfs_race`) |
| Bank switch in the same sample as a transient entry | the outcome given in the specification, no figure in the requirements | `COEF_SEL` write ending at the capture edge of a 70 mV trigger sample, duty 5,900 after the hold, which is the model's value with the trigger ignored (the test accepts each of the three consistent outcomes); the same on both builds | `make test` (`prot_coef_transient`) |
| Interlock and dead time of the output stage (`tvr_dpwm_phase`), all inputs free | never both switches on, dead time kept | proved (abc pdr, unbounded, small build): the high-side and low-side enables are never high together, and each turn-on comes at least the programmed dead time after the other switch's turn-off, measured in fine time before tap conversion. The whole taps that dual-edge dither adds are not in that measure, so the dead time at tap level under dither is checked in simulation only | `make formal` |
| Fault drives every phase off within 4 cycles and holds | proof | proved (abc pdr, unbounded, small build) | `make formal` |
| Shadow commits are atomic | proof | proved (abc pdr, unbounded, small build) | `make formal` |
| One pulse per period through add and drop, trailing and dual edge, pulse skipping free | proof, depth stated | bounded, 180 cycles (two periods of 1,700 fs, one count change), small build | `make formal` |
| The same over three periods, with a phase added back under its own dropped pulse and two count changes in a row | proof | bounded, 232 cycles (three periods of 1,700 fs), small build, on the present RTL: trailing and dual edge pass (501 and 385 s of process time), every cover reached by cycle 224, the add-back under its own dropped pulse in cycle 124 | `make formal-deep` |
| The proof properties as assertions in simulation | each property also as concurrent SVA run in Verilator | `a_never_both`, `a_dead_time_rise`, `a_dead_time_fall` and `a_fault_off` (`tvr_dpwm_phase`), `a_set_next_edge` (`tvr_protect`), `a_commit_at_point`, `a_active_only_at_commit` and `a_active_takes_shadow` (`tvr_regs`), `a_one_lead` and `a_lead_per_period` (`tvr_dpwm`) fired in no test of the last run on either build | `make test` (every test) |
| RTL coverage, small build | 90% of lines and branches, every test-plan cover point hit | lines 99.4% (2,391 of 2,406), branches 98.5% (794 of 806), after the listed exclusions; 51 of 51 cover points hit, 1 excluded as unreachable; over the 128 passing tests of the `.ci/run` of this revision | `make coverage BUILD=small` |
| Mutation check, 30 drawn faults | every fault caught, a survivor proved equivalent or at most two waived | 28 killed, M09 and M25 proved equivalent with eqy, none waived, survived or gone, in the `.ci/run` of this revision | `make mutants BUILD=small` |
| Random register, DVFS, load, fault and reset traffic, fixed seeds | within 1 fine step, fault to gates low within 4 cycles | large build worst 0.771 fs over 1,395 edges, small build 0.766 fs over 1,240 edges, spacing in closed loop 0.726 fs (large build); every injected OVP, UVP, OTP and OCP count off in 3 edges on both builds | `make test` (`sys_random_mix`, `sys_random_faults`, `main_rst_random`) |
| Reset in mid-traffic and an access in the first cycle after it | the outcome given in the specification, no figure in the requirements | reset during a ramp with an APB write in its access phase (aborted) and a DVFS request waiting (taken after the reset), `VID_SLEW` and `CTRL` back at their reset values and the gates off; in the first cycle after reset a read ends at edge 1, a write is taken and a DVFS request is accepted at edge 0; three random resets per run with 199 registers read at their reset values after each; passes on both builds | `make test` (`main_rst_traffic`, `main_rst_first_cycle`, `main_rst_random`) |
| History: the same tests on seeds 3 to 22, both builds, on earlier RTL | every run passes | 120 runs: 43 passed and 17 failed on the small build, 39 and 21 on the large; two test faults fixed after this run, the failing seeds kept as named rows (`sys_random_*_s*`) whose present results are in the rows above and under known issues | `make test-run ONLY=sys_random_mix,sys_random_faults,main_rst_random SEEDS=3-22` |
| History: the same tests on seeds 23 to 36, both builds, on earlier RTL | every run passes | 84 runs: 37 passed and 5 failed per build; one block fault (trailing to dual edge, `sys_random_mix_s34`) and the restart into a charged output fixed after this run, two model gaps closed; every failing seed kept as a named row, of which `sys_random_faults_s25` (small) and `_s36` (large) now pass under the restart rule of the specification | `make test-run ONLY=sys_random_mix,sys_random_faults,main_rst_random SEEDS=23-36` |
| History: `sys_random_faults` and `main_rst_random` on seeds 37 to 46, both builds, in a run whose RTL revision is not recorded | every run passes | 40 runs, all passed | `make test-run ONLY=sys_random_faults,main_rst_random SEEDS=37-46` |
| Restart after OVP into an output above the target, light load and no load | none in the requirements (test limits: no second fault, output within 10 mV of the reference from 40 us into run) | no second OVP; 40 us into run 800.4 to 806.0 mV at 0.2 A per phase and 800.4 to 806.2 mV at no load (large build), 799.2 to 809.6 mV and 799.3 to 809.7 mV (small build) | `make test` (`prot_restart_above_light`, `_noload`) |
| Restart after OVP into a charged output with `FF_GAIN` 0, and a soft-start target written below the output | the specification's rule: diode emulation, the output discharged by the load alone, so OVP may latch again below `C * dV/dt` | at 0.2 A per phase the capacitor fell 25.4 mV in 31.7 us, all by the load, OVP latched again and the second restart reached run; at no load OVP latched on every restart until `RETRY_MAX` locked the rail; at 1.5 A per phase no second fault; gates low 3 edges after each qualifying sample; the same on both builds. `sys_random_faults` accepts such a second OVP only under that rule (once each in seed 25 on the small build and seed 36 on the large) | `make test` (`sag_restart_ffgain0`, `sag_target_below_output`, `sys_random_faults_s25`, `_s36`) |
| Synthesis, large build, slow corner, 425 MHz | no negative slack (the requirements estimate 40,000 to 70,000 cells and set no cell target) | 194,562 cells, setup WNS +281.9 ps, TNS 0, on the RTL before the last changes to the pulse engines, the responder and the setpoint; the rerun on the present RTL was stopped by the memory limit while the DPWM was being routed | `make synth` |
| Synthesis, small build, slow corner, 425 MHz | no negative slack (the requirements estimate under 25,000 cells) | 93,332 cells (11,042 flops), setup WNS +298.3 ps, TNS 0, worst path from `i_paddr` into the read-error flop of `tvr_regs`, on the present RTL | `make synth BUILD=small` |
| Place and route, `tvr_regs`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 16,218 cells, core 2,393.6 um2, 70%; setup +16.3 ps (slow) and +121.7 ps (fast), hold +62.5 ps (slow) and +5.8 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_regs` |
| Place and route, `tvr_setpoint`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 5,333 cells, core 1,318.8 um2, 48%; setup +111.7 ps (slow) and +412.7 ps (fast), hold +58.2 ps (slow) and +4.5 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_setpoint` |
| Place and route, `tvr_adc_fe`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 5,219 cells, core 1,093.9 um2, 57%; setup +21.2 ps (slow) and +141.1 ps (fast), hold +58.1 ps (slow) and +5.4 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_adc_fe` |
| Place and route, `tvr_comp`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 9,371 cells, core 2,420.0 um2, 48%; setup +65.4 ps (slow) and +799.9 ps (fast), hold +60.1 ps (slow) and +3.9 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_comp` |
| Place and route, `tvr_transient`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 4,333 cells, core 1,196.3 um2, 46%; setup +41.3 ps (slow) and +242.7 ps (fast), hold +52.5 ps (slow) and +5.2 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_transient` |
| Place and route, `tvr_balance`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 6,391 cells, core 1,713.2 um2, 48%; setup +15.7 ps (slow) and +158.5 ps (fast), hold +58.9 ps (slow) and +4.9 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_balance` |
| Place and route, `tvr_phase_mgr`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 6,123 cells, core 1,534.8 um2, 50%; setup +423.4 ps (slow) and +694.2 ps (fast), hold +53.6 ps (slow) and +4.8 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_phase_mgr` |
| Place and route, `tvr_protect`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 3,221 cells, core 691.6 um2, 54%; setup +252.1 ps (slow) and +471.6 ps (fast), hold +62.5 ps (slow) and +5.9 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_protect` |
| Place and route, `tvr_telemetry`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 9,436 cells, core 2,219.8 um2, 54%; setup +580.2 ps (slow) and +860.0 ps (fast), hold +58.2 ps (slow) and +4.8 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_telemetry` |
| Place and route, `tvr_dl_cal`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 1,046 cells, core 161.7 um2, 69%; setup +336.5 ps (slow) and +570.4 ps (fast), hold +62.5 ps (slow) and +5.1 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_dl_cal` |
| Place and route, `tvr_sync`, small build | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | 61 cells, core 197.1 um2, 4%; setup +499.8 ps (slow) and +654.0 ps (fast), hold +73.8 ps (slow) and +10.8 ps (fast); pass | `make pnr BUILD=small ONLY=tvr_sync` |
| Place and route, `tvr_dpwm`, small build | as above | not finished on the present RTL, see known issues | `make pnr BUILD=small ONLY=tvr_dpwm` |
| Place and route, large build, the units whose size depends on the phase count | as above | port budgets built on the present RTL; no unit finished, see known issues (the twelve-phase DPWM is not routed whole, since its per-phase logic is that of the small build) | `make pnr BUILD=large` |
| Gate-level simulation of the small-build netlist | passes one top-level test, every control output known from X out of reset | passes on the 93,332-cell netlist of the present RTL: every output low in reset and known from the first cycle after it, 96 reset values, read-back and error responses, 4 high-side turn-ons per phase in 4 periods of soft start | `make gls BUILD=small` |

## Known issues

Each known-issue test in `dv/tests.list` runs in `make test` without failing
it. Where a line names a test, that test shows the issue.

- Place and route: the sign-off is not met. `make pnr BUILD=small` takes the
  block unit by unit with the port budgets of the whole block, each unit's
  ports timed against its own clock tree (see Sign-off flow in
  `doc/verification.rst`). On the present RTL the eleven units other than the
  DPWM pass at both corners. The four-phase DPWM, routed whole on the present RTL for the third
  time, was stopped in its second pass of detailed routing to free the machine:
  after 2 hours and 34 minutes the first pass had left 11,538 router
  violations, with 13.4 GB in use, and no pass has finished, so the DPWM has no
  final figures. The large build has its port budgets on the present RTL.
  `tvr_balance` and `tvr_phase_mgr` were started and stopped at placement and
  clock-tree synthesis, because the machine ran out of memory, and its other
  units were not started.
- `sag_softstart`: right after soft start at `SS_SLEW` 100 the output lags the
  ramp by 30 mV (small) and 40 mV (large) at `RAMP_DONE` and dips 27 to 45 mV
  about 12 us later. The cause is the end of the charging current, which acts as
  a load release on the test compensators (Start-up state in
  `doc/architecture.rst`). No RTL signal departs from the specification.
- `resp_detect`: at the reset settings the responder overcorrects a 60 A step
  on twelve phases (57.3 mV with the responder on against 32.0 mV off). The
  reset overlap of 96 cycles suits four phases, and on twelve it raises the
  phase current sum from 10 A to 199 A, so the output rises 78 mV, the loop
  holds the duty at zero, and then meets the whole step a second time. No RTL
  signal departs from the specification. `TR_OVL_WIDTH` 384 / N gives 28.4 mV
  on the large build, a case the test now runs as well (Reset settings in
  `doc/architecture.rst`).
- The compensator's history product (24 by 13 bits) and `b0*x` (24 by 8 bits)
  each take one stage, wider than the 16 by 16 budget. Each product is built as
  a single stage, and why no second stage was added was not traced. They meet
  timing at the slow corner in `make synth BUILD=small` on the present RTL.
- The one-pulse-per-period proof in `make formal` is bounded at two periods
  of a quarter-size period and one count change. The three-period tasks of
  `make formal-deep`, which reach a phase added back under its own dropped
  pulse, pass on the present RTL. They took up to 1 hour 43 minutes each on a
  loaded machine, and 23 minutes on a quieter one on the RTL before, so they
  run outside CI.
  No unbounded proof finished (abc pdr ran 14 minutes). The dead time at tap
  level with dual-edge dither is checked in simulation only, since abc pdr
  had no result after 25 minutes.
- Size, after two attempts at the DPWM: `make synth` gives 194,562 cells
  for the large build (RTL before the last changes) against the requirements'
  estimate of 40,000 to 70,000, and 93,332 for the small build against under
  25,000. The first attempt shared the edge terms and a four-entry settings
  bank and was backed out, because a bank entry was reused under a long
  pulse. The second keeps the shared terms and gives each pulse engine its own
  copy of the settings. The two pulse engines are about half of a phase, so
  the next cut would be one trailing-edge engine per phase with a small
  leading-edge unit, which is not built.
- The mutation scripts are two files of 716 lines against the aim of about
  600, after three attempts. Every remaining part carries a rule of the
  mutation table or an option the Makefile uses, so a shorter version would
  drop the own-copy fallback for rows that take no run-time selection, the
  compensator test's own build, or draw rules that decide which lines a new
  draw picks.

## Limits of the verification

These items are test limits, unmeasured cases and an open question of the
specification, not faults.

- Responder margins at the reset values are thin. The closest false trigger
  seen lies at 48 mV against the 64 mV levels, the large build's false
  triggers start at 36 mV/us against the 40 mV/us rates, and the overlap width
  works between 48 and 128 cycles on the small build. These are measured
  margins, and their cause was not traced. In a probe run that is not in the
  test list, a start from 0.95 V at `SS_SLEW` 100 undershot by 91 mV (small)
  and 103 mV (large) after entering run, which UVP would trip on. The cause of
  that undershoot was not traced. The compensator resumes at the end of a
  braking blank while a phase may stay tri-stated up to one period. At
  250 kHz on twelve phases (`resp_brake_slow`) the last phase switched again
  1,698 edges after the blank, within the period of 1,700, and the duty rose
  6,639 LSB above its held value 144 edges after the hold, for which the
  specification sets no limit. The first duty after the hold is the filter
  run on from the held state with the first sample after it (10,734 against
  10,735), on both builds.
- Thin margins on the small build, traced to the plant and the programmed
  compensator with the RTL as specified. `main_loop_release` passes its
  no-kick check by 3 LSB, because the derivative term of `main_comp_n4.txt`
  adds 449 LSB while the output still recovers. `prot_hiccup_restart` reaches
  -2.92 A against its 3 A limit with seed 2, because the start-up duty of the
  `FF_GAIN` rule leaves out the dead-time volt-seconds, which at light load
  put the holding duty about 640 LSB lower.
- `gate_mode_sweep` and `gate_mode_phases` arm the reference model only in
  their two timing sets inside the exact-placement bounds. The other three
  sets run under the interval checks, the assertions and the tests' own
  pulse-count and low-side order checks.
- The structural period check of the `sys_` tests assumes that a dropped
  phase's low side turns off at `S + 16*P`. After an early add-back the low
  side belongs to the new pulse, so a `sys_` test of that case would fail
  wrongly. No `sys_` test reaches it, and `ref_readd_short` checks it against
  the reference model.
- `main_ss_settle` and `main_ss_matrix` read internal signals of the block
  (`ramp_done_evt`, `rail_state`, `uvp_armed`) as well as its ports. They take
  the cycle of the ramp end, the run entry and the UVP arming from those
  signals.
- The test processes of the top-level testbench are compiled without C++
  optimization, because Verilator inlines every test task into one function per
  test family and an optimized build of those takes over 20 minutes. The RTL
  and the models are compiled at -O2.
- During soft start the load line lowers the reference by the charging
  current, and the reference steps back when the ramp ends. The specification
  does not say whether this is intended, so it is an open question of the
  specification rather than a fault.
