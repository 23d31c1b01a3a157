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
known issue. A known issue runs but does not fail `make test`.

## Results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
