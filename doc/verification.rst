Verification
============

The tests in ``dv/tests.list`` check the RTL against the reference model, SciPy
and the limits in :doc:`architecture`. This note covers how we check the tests
themselves: the cover points of the test plan and the mutation check.

Test plan
---------

Each scenario of the test plan is a ``cover property`` in
``dv/coverage/tvr_cover.sv``. The module is bound into ``tvr_top`` and compiled
into the top-level testbench of both builds, so the points are built in every
``make test`` and counted in ``make coverage`` (see Coverage in
:doc:`architecture`). They watch the top-level ports and the nets between the
units, so a unit can be restructured without moving them. The exceptions are
the protection unit's latch set and source (``fault_set``, ``set_src``) and the
setpoint's load line in use (``ll_use_r``), which no port carries.

A point is a plain event or a short run of cycles. Where the event needs a
formula, the module computes it from the specification, not from the unit:

- The on-time clamps apply ``ton = ton_raw + trim(k)`` to the duty in use
  (``DUTY_OL`` in open loop, else the last compensator output) and the active
  period.
- A phase change lasts from a ``PHASE_CNT`` write that differs from the active
  count (outside auto mode) until a dropped phase has finished its last pulse.
- A low-side turn-on lands in the next period when the dead time that follows
  its high-side turn-off spans a period tick.
- Diode emulation is entered when the low side turns off within 6 cycles of a
  current sample below ``DE_THR`` taken after the high-side turn-off. It is left
  at the next high-side turn-on.
- A bank switch and a transient entry count as the same sample when
  ``COEF_SEL`` changes within 4 cycles of the transient event.

The per-count points exist for every built count: ``c_count_N`` for each count
from 1 to ``NUM_PHASES``, ``c_add_from_N`` for each count below it and
``c_drop_from_N`` for each count above 1. The small build has 72 points and the
large build 96.

The table gives the tests that hit each point on the small build, from the
data of one ``make coverage BUILD=small`` run (``cover.txt`` in its folder
lists them all). "All" means every test that brings the rail up.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Event
     - Tests
   * - ``c_count_N``
     - the rail switches with ``N`` active phases
     - ``ref_edge_matrix_*``, ``sys_add_drop_*``, ``ref_latency``; 4 phases
       in all
   * - ``c_add_from_N``
     - the count rises at a commit from ``N``
     - ``ref_edge_matrix_*``, ``sys_add_drop_*``, ``ref_latency``
   * - ``c_drop_from_N``
     - the count falls at a commit from ``N``
     - ``sys_add_drop_*``, ``sys_ton_min_shed``, ``prot_ocp_drop``
   * - ``c_auto_add``, ``c_auto_drop``
     - auto mode raises or lowers the count
     - ``sys_auto_ph``, ``ref_latency`` (add)
   * - none (unit testbench)
     - the phase manager's offset table, reciprocal, count and change event
       after reset, at each commit and in auto mode, also with commits held,
       commits refused by a busy table, and step-ups, soft starts and count
       writes between a commit point and its tick. Six cases at dwell 3 and
       no current check the count in force at every tick against the dwell
       rule
     - ``phase_mgr_unit``
   * - ``c_trail_dither``
     - a trailing-edge pulse starts with dither on
     - ``ref_dither``
   * - ``c_dual_dither``
     - a dual-edge pulse starts with dither on
     - ``ref_dither_dual``, ``sys_dither_skip``, ``sys_dual_shrink``,
       ``sys_random_mix``
   * - ``c_ton_min_clamp``
     - a pulse starts with its on-time raised to ``TON_MIN``
     - ``ref_clamps`` and 34 others
   * - ``c_toff_min_clamp``
     - a pulse starts with its on-time cut to ``P - TOFF_MIN``
     - ``ref_clamps``, ``ref_duty_steps``, ``ref_short_low``
   * - ``c_ton_min_shed``
     - the count falls while a dropped phase's last pulse is at ``TON_MIN``
     - ``sys_ton_min_shed``
   * - ``c_ls_on_next_period``
     - a low-side turn-on lands in the period after its high-side turn-off
     - ``sys_boundary``, ``ref_duty_steps``, ``ref_edge_matrix_*``,
       ``sys_add_drop_fast``
   * - ``c_diode_emu_enter``, ``c_diode_emu_leave``
     - diode emulation tri-states a phase, and the phase leaves it
     - ``sys_diode_emu``, ``prot_aocp_timing``, ``prot_hiccup_lock``,
       ``prot_prebias_high``
   * - ``c_diode_emu_soft_start``
     - diode emulation is entered during soft start
     - ``prot_aocp_timing``, ``prot_hiccup_lock``, ``prot_hiccup_off``,
       ``prot_prebias_high``
   * - ``c_ocp_truncate``
     - cycle-by-cycle OCP truncates a pulse
     - ``prot_ocp_cycle``, ``prot_ocp_count``, ``prot_ocp_drop``
   * - ``c_ocp_shed_phase``
     - the OCP flag of a dropped phase is high during its last pulse
     - ``prot_ocp_drop``
   * - ``c_fault_ovp``
     - OVP sets the fault latch
     - ``prot_ovp_timing``, ``ref_fault_ovp``, ``prot_hiccup_*``,
       ``prot_prebias_high``, ``prot_windup``
   * - ``c_fault_uvp``
     - UVP sets the fault latch
     - ``prot_uvp_timing``, ``prot_fault_log``
   * - ``c_fault_otp``
     - OTP sets the fault latch
     - ``prot_otp_timing``, ``prot_fault_log``
   * - ``c_fault_ocp_count``
     - the OCP count sets the fault latch
     - ``prot_ocp_count``
   * - ``c_fault_aocp``
     - average OCP sets the fault latch
     - ``prot_aocp_timing``, ``prot_fault_overlap``, ``prot_fault_phase_change``
   * - ``c_hiccup_restart``
     - hiccup clears the latch and counts a retry
     - ``ref_fault_ovp``, ``prot_hiccup_lock``, ``prot_windup``
   * - ``c_retry_limit``
     - a fault past ``RETRY_MAX`` locks the latch
     - ``prot_hiccup_lock``
   * - ``c_fault_soft_start``
     - a fault is latched in soft start
     - ``prot_hiccup_lock``, ``prot_prebias_high``
   * - ``c_fault_phase_change``
     - a fault is latched during a phase change
     - ``prot_fault_phase_change``
   * - ``c_fault_overlap``
     - a fault is latched during a transient overlap
     - ``prot_fault_overlap``
   * - ``c_step_up_overlap``
     - a step-up starts the overlap
     - ``prot_tr_detect``, ``prot_coef_transient``, ``prot_fault_overlap``,
       ``sys_share``, ``sys_share_nobal``
   * - ``c_release_blank``
     - a release starts the high-side blank
     - ``prot_blank``, ``prot_tr_detect``
   * - ``c_bank_switch_transient``
     - ``COEF_SEL`` changes in the sample that enters a transient
     - ``prot_coef_transient``
   * - ``c_coef_lock_selected``
     - a coefficient write to the bank of ``COEF_SEL`` is refused
     - ``main_reg_pslverr``
   * - ``c_coef_lock_tuned``
     - a coefficient write is refused only because the tuned set was built from that bank
     - ``tune_ctl_lock``
   * - ``c_coef_write_beside_tuned``
     - a coefficient write is accepted while the tuned set is in use
     - ``tune_ctl_lock``
   * - ``c_tune_converged_gain``, ``c_tune_converged_phase``
     - a gain-mode or phase-mode run converges
     - ``tune_gain_*``, ``tune_load_step``, ``tune_phase_*``, ``tune_ctl_lock``
   * - ``c_tune_refuse_rail``, ``c_tune_refuse_fault``,
       ``c_tune_refuse_freq``, ``c_tune_refuse_denom``
     - a start is refused for the rail state, a latched fault, ``TUNE_FREQ``
       or unequal denominators
     - ``tune_ctl_refuse``, ``tune_ctl_reset`` (rail)
   * - ``c_tune_abort_fault``, ``c_tune_abort_en``, ``c_tune_abort_ramp``,
       ``c_tune_abort_transient``, ``c_tune_abort_commit``,
       ``c_tune_abort_timeout``, ``c_tune_abort_request``
     - a run aborts on a fault, ``CTRL.EN`` or ``OPEN_LOOP``, a ramp, a
       responder action, a commit, the timeout or ``TUNE_CTRL.ABORT``
     - the ``tune_ctl_abort_*`` test of the cause
   * - ``c_tune_abort_clamp``, ``c_tune_abort_limit``,
       ``c_tune_abort_iter``
     - a run aborts on a clamped window, a knob limit or ``TUNE_MAX_ITER``
     - ``tune_ctl_abort_window``, ``tune_ctl_abort_limit_k`` (limit)
   * - ``c_tune_abort_coef_sel``
     - a ``COEF_SEL`` write aborts a run
     - ``tune_ctl_coef_sel``, ``tune_ctl_coef_sel_knob``,
       ``tune_ctl_coef_sel_sweep``
   * - ``c_rail_off``
     - the rail returns to off
     - ``main_reg_irq``, ``prot_fault_log``
   * - ``c_rail_wait_cal``, ``c_rail_search``, ``c_rail_soft_start``,
       ``c_rail_run``
     - the rail is in that state
     - all
   * - ``c_rail_fault``
     - the rail is in fault
     - ``prot_*`` fault tests, ``ref_fault_ovp``
   * - ``c_dvfs_soft_start``
     - a DVFS request is accepted in soft start
     - ``main_dvfs_softstart``
   * - ``c_dvfs_apb_race``
     - a DVFS request and a ``VID_TARGET`` write end at the same edge
     - ``main_dvfs_race``
   * - ``c_loadline_step``
     - the load line in use takes a paced step
     - ``main_bringup``, ``sys_drop_loadline``
   * - ``c_strobe_skip``
     - a period start gets no error strobe
     - excluded on both builds (see Coverage in :doc:`architecture`)
   * - ``c_sample_drop``
     - the compensator drops a sample (``SAMPLE_DROP``)
     - ``ref_latency``, ``ref_sample_replace``
   * - ``c_sample_replaced``
     - a newer sample replaces a waiting one
     - ``ref_sample_replace``
   * - ``c_apb_error``
     - an APB transfer ends with ``PSLVERR``
     - ``main_reg_access``, ``main_reg_pslverr``
   * - ``c_telem_window``
     - a telemetry window is published (``TELEM_DONE``)
     - all
   * - ``c_energy_lo_read``
     - ``ENERGY_LO`` is read
     - ``main_reg_reset``, ``sys_telem``
   * - ``c_scale_change``
     - a calibrated line's scale changes
     - all

The line, branch and cover-point figures of the last ``make coverage
BUILD=small`` are in the results table of the README.

``prot_fault_phase_change`` writes ``PHASE_CNT`` clear of the table time before
a commit point and aims its fault just after that commit, while the dropped
phases still finish their last pulses. It checks that the fault lands there.

A replacement needs three samples queued at the compensator. Strobes are at
least 17 cycles apart and the converter answers within 2 to 12 cycles, so
captures are at least 7 edges apart and a third sample never arrives while a
second one waits. ``ref_sample_replace`` therefore holds the first strobe of
each group in the ADC model until the next one or two have converted, which is
outside the converter's latency range. It runs the replacement and expiry rules over the
compensator's inputs and outputs and checks which samples reach the duty, the
latency bound and ``SAMPLE_DROP_CNT``.

Directed tests
~~~~~~~~~~~~~~

The table gives the tests that the cover-point table does not name, by the
feature they check. Each runs on both builds unless its row names one. Five of
them, which catch mutation rows, are described further in Mutation testing.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Feature
     - Test
     - Scenario
   * - register map
     - ``regs_header``
     - every address, field position, mask and reset value of
       ``sw/tvr_regs.h`` against ``rtl/tvr_reg_pkg.sv``, the per-phase and
       coefficient macros, and no two registers at one address
   * -
     - ``main_reg_hold``
     - a ``PERIOD`` write lands within two periods. With ``HOLD`` set the
       active period and count stay over many period starts while new values
       are written, and they land together after the release
   * - reset
     - ``main_rst_first_cycle``
     - an APB read and write and a DVFS request in the first cycle after
       reset
   * -
     - ``main_rst_traffic``
     - reset during a ramp, with an APB write in its access phase and a DVFS
       request waiting. The gates are off, the registers at their reset
       values and the request is taken after the reset
   * -
     - ``main_rst_short``, ``main_rst_short_2``
     - reset low at exactly one edge from power-up (two edges in
       ``main_rst_short_2``), then at one and at two edges in run during an
       overlap, during a ``TR_CTRL.TIMED`` blank and while the tuner offers a
       new tuned set. After each reset ``ID`` is read in the first cycle,
       every register but ``ITOTAL``, ``ISAT`` and ``IPHASE`` must read its
       reset value, and the rail must start again and regulate at the boot
       level. The current registers are left out because a conversion
       strobed just before the reset is taken after it
   * - compensator
     - ``comp_unit``
     - the unit against SciPy ``lfilter`` over 100,000 random samples per run
       with the PID, slow-pole, close-pole and Type III sets, with and without
       an injected term, clamped runs exact to the anti-windup rule, runs that
       switch between the banks and tuned copies exact to the reference model,
       clears and switches in flight, and the latency from capture to duty
       latch
   * - loop and open-loop handover
     - ``main_loop_release``
     - reference steps down at the fastest slew that clamp the duty at
       ``DUTY_MIN`` under load. The duty must not rise while every error
       sample is negative, and the output must come back into its band with no
       fault
   * -
     - ``main_ol_handover``
     - ``DUTY_OL`` copied from ``COMP_STATUS`` before ``OPEN_LOOP`` is set, 10
       us into run and from regulation. The output must move by at most 5 mV
       within 1 us
   * - DPWM
     - ``dpwm_unit``
     - the unit against an edge model written from the specification, 250 kHz
       to 2 MHz, with period changes, drops and adds at high duty, override
       releases, OCP truncation, diode emulation, dither and changes from
       trailing to dual edge. Every dithered edge is checked for its exact
       change edge and code. A section on lines of 4050, 4086 and 4095 places
       high-side turn-offs at codes of 63 that take the extra tap, in both
       modes with ``DT_FALL`` 0, 8, 73, 96, 119 and 200, and checks each
       paired low-side turn-on at its own edge, the same edge as the moved
       turn-off or the next one, with its pin dead time. The bench's model
       would drop a dithered high-side pulse of under two clocks whose
       turn-off a code of 64 moves, which the bench does not drive
   * - edge placement
     - ``ref_edge_ol_40``, ``ref_edge_ol_63``, ``ref_edge_ol_frac``,
       ``ref_edge_ol_mixed``
     - every phase at 1 MHz for 40 periods, with lines at 40, 63 and 47.37
       taps per clock and a mix of 40, 63 and 51.73
   * -
     - ``ref_edge_dual``
     - dual-edge duty steps in open loop, every edge against the model
   * -
     - ``ref_dual_commit``
     - dual edge with the on-time changed between the two edges of a pulse,
       at least 32 times
   * -
     - ``ref_period_change``
     - ``PERIOD`` changes between 250 kHz, 1 MHz and 2 MHz with pulses in
       flight. At least one turn-off must be held by the next leading edge
   * -
     - ``ref_first_period``
     - ``PHASE_CNT`` and ``PERIOD`` written in the first edges after reset,
       ahead of the first commit point
   * -
     - ``ref_edge_wrap``
     - ``PERIOD`` 13601 walks every edge through every fine code with odd dead
       times, and a line above 63.02 taps per clock rounds a late turn-on up
       to code 64
   * -
     - ``ref_pulse_skip``
     - duty steps across the ``TON_MIN`` threshold in every mode. Diode
       emulation skips the pulse and synchronous switching clamps it, and every
       pulse decision is compared at the gates
   * -
     - ``ref_readd_short``
     - phases dropped and added back at the next commit under their own
       250 kHz pulse, with the period shortened to 1 or 2 MHz
   * -
     - ``dither_dead_time_64``
     - trailing edge with dither on line counts of 4000 to 4030, ``DT_FALL``
       60 to 200 and ``DUTY_OL`` 0x0800 to 0x3000 at a whole-clock period.
       Besides a grid, duties are picked at which a low-side turn-on rounds
       up to code 63 after a high-side turn-off that took the extra tap.
       Every dead time at the pins, rebuilt from the enables and tap codes,
       must be at least the programmed one, and the run must contain at
       least one such turn-on
   * -
     - ``dither_code64_intervals``
     - open loop without dither on every line count from 4040 to 4095 at a
       whole-clock period. With ``DUTY_OL`` 0, ``DT_RISE`` puts one phase's
       high-side turn-on 505 to 511 of the 512 steps into a clock, and with
       the on-time at ``P - TOFF_MIN``, ``DT_FALL`` does the same for its
       low-side turn-on. Every edge is checked against the reference model
       and against tap rounding of its committed time, every high-side
       on-time must lie within two taps below the committed one, and a line
       with enough taps to reach code 64 must give turn-ons at code 64 on
       both switches
   * -
     - ``dither_carry_dead_time``
     - trailing edge with dither, first at ``PERIOD`` 9466 with 8 phases (4 in
       the small build), ``DT_FALL`` 119 and lines of 4086, then over eight
       rounds of lines from 4040 to 4095 and periods that put every phase at
       one fine position. The duties place the high-side turn-offs 505 to 511
       steps into a clock, and the low-side turn-ons 497 to 503. A turn-off
       that rounds down to 63 and takes the extra tap goes out as code 0 at
       the next edge, and its low-side turn-on must come at its own edge with
       its rounded-up code plus one. Every low-side turn-on must take its
       rounded-up code plus the extra tap of its turn-off, except that one
       stepped onto code 64 or above must only lie within two taps of its
       committed time. Every dead time at the pins must be at least the
       programmed one, and the run must contain at least 20 pairs after a
       carried turn-off
   * -
     - ``dither_carry_pairs``
     - open loop with dither on line counts of 4040 to 4095, where a
       high-side turn-off that rounds down to 63 and takes the extra tap goes
       out as code 0 one edge later. Dual-edge runs at normal dead times pick
       duties at which turn-offs carry and turn-ons round up to 64, runs in
       both modes sweep ``DT_FALL`` from 0 to 40 so that the low-side turn-on
       falls on the moved edge or the next one, and runs with the OCP flag
       forced high around carried turn-offs let the override hold the phase
       when its low-side turn-on falls due. Every scheduled edge must carry
       the code of its committed time with the dither steps of the Tap codes
       rules, a dual-edge turn-on at code 0 keeping it while its leading
       low-side turn-off keeps the tap it took off, every dead time at the
       pins must be at least the programmed one, and each kind of case must
       occur at least 10 times
   * - calibration
     - ``sys_cal_drift``
     - lines drifting by 20 taps per clock per million cycles over 30 rounds
       of visits. Every ``DL_SCALE`` stays within the drift bound and every
       edge is checked against the model
   * -
     - ``sys_cal_drift_late``
     - the same with the schedule written after the first commit point
   * -
     - ``sys_cal_range``
     - with the rail off, counts of 0, 1, 2559 and no answer keep the scale
       and set ``CAL_ERR``, and 2560 and 4095 are taken. A line whose first
       counts are out of range keeps the default scale, and its
       ``CAL_STATUS`` bit stays clear
   * - setpoint
     - ``ref_ramp``
     - a ramp up at ``VID_SLEW`` 20 with a DVFS retarget and down at 424, the
       reference code against the ramp model at a fixed delay, the
       ``RAMP_DONE`` interrupt one or two edges after the last code, and a
       target equal to the ramp code
   * -
     - ``sag_dvfs_enable_edge``
     - ``BOOT_VID`` 1500 with the rail off, and from reset a DVFS request
       accepted at each spacing from 3 edges before to 3 edges after the
       edge ``w`` that ends the ``CTRL`` write setting ``EN``. ``VID_TARGET``
       after the write, the ramp code at run entry and the highest reference
       code of the soft start must all be the requested code from ``w`` on
       and 1500 before it. The test also checks that each request met its
       spacing
   * - start-up
     - ``main_prebias``
     - starts into 0, 0.6 and 0.95 V with no reverse current beyond 6 A, no
       pull-down of the output and regulation afterwards
   * -
     - ``main_prebias_search``
     - the search rule replayed from the port signals for outputs at 0.6, 1.0
       and 1.6 V
   * - protection
     - ``main_pgood_window``
     - UVP and power good while every error sample lies outside ``PG_WIN``
   * -
     - ``sys_otp_restart``
     - the OTP hysteresis of a hiccup restart, and other faults clearing on
       time while the sensors are warm
   * -
     - ``prot_ocp_count_parked``
     - open loop at half duty with only the OCP count enabled and
       ``OCP_CNT`` 2. The last phase's last pulse before a drop and its first
       pulse after the add-back are cut by a short pulse of its OCP flag,
       with four parked periods and with one between them, and neither case
       may fault. Two cuts in consecutive periods must set the OCP fault
       within 4 edges of the second, with that phase in ``FAULT_LOG``
   * - phase management
     - ``sys_step_up_auto``
     - a step-up in auto mode from one phase brings every phase in
   * -
     - ``sys_auto_step_tick``
     - auto mode at ``PERIOD`` 6800 with ``PH_DWELL`` 3 and every phase
       current at zero, where every tick asks for a drop. The error ADC
       answers after 12 cycles, which puts the last capture of a full period
       after its commit point. The count of each period, taken from the error strobes,
       is compared with the dwell rule in five cases: a forced step-up sample
       before a commit point, one between the commit of a drop from the full
       count and its tick, the same with ``HOLD`` over the next commit,
       ``HOLD`` over the commit of a drop decided at the last tick of its
       run, and a drop deferred by a ``PERIOD`` write that keeps the offset
       table busy at its commit point
   * - balancer
     - ``sys_bal_trim``
     - the trim of each phase against the balancer formula iterated in the
       testbench
   * - telemetry
     - ``sys_energy_carry`` (large build)
     - the energy counter driven as fast as the formats allow, so the low
       word carries. A read of ``ENERGY_LO`` latches the high word across the
       carry, and ``TELEM_VOUT`` saturates at 4095
   * - current ADC
     - ``adc_blank_250k_te``, ``adc_blank_250k_dual``, ``adc_blank_1m_te``,
       ``adc_blank_1m_dual``, ``adc_blank_2m_te``, ``adc_blank_2m_dual``
     - open loop at one frequency and mode, with ``IADC_BLANK`` 0, 16 and 255
       at one, half and every phase and four duties. A monitor rebuilds the
       sample requests from the reference model's periods and every gate edge
       at the ports, and checks each phase's strobes edge by edge, with waits,
       joined requests and shed phases
   * -
     - ``adc_blank_long``
     - 2 MHz with a short pulse and ``IADC_BLANK`` 255. No switching phase is
       strobed, ``IPHASE``, ``ITOTAL`` and ``ISAT`` keep their values while the
       codes change, and each phase gets its strobe when it stops switching
       after a drop or when 250 kHz gives it a long enough interval
   * -
     - ``adc_sat_high``, ``adc_sat_low``
     - one phase at code 1023 from the converter model and at code 0 from the
       model's offset. Only its ``ISAT`` bit sets, ``IRQ_STATUS.ISAT`` and
       ``o_irq`` follow ``IRQ_ENABLE``, the clear holds while the phase stays
       saturated, and ``IPHASE``, ``ITOTAL``, the telemetry phase currents and
       an average-OCP trip one LSB under the total take the corrected value
   * -
     - ``adc_blank_write``
     - dual edge at 250 kHz with a short pulse, ``IADC_BLANK`` written
       alternately 255 and 16 while blanks run. The rule takes the new value
       from the edge after the write. The sweep tests accept the old or the new
       value for a blank in progress
   * -
     - ``adc_sat_clear``
     - ``ISAT`` and ``IRQ_STATUS.ISAT`` clears ending from two edges before to
       two edges after the edge at which a saturated sample sets the bit, found
       from ``o_irq`` and from reads. The bit stays set when both meet
   * - tuning control
     - ``tune_ctl_refuse``
     - every refused start (rail off, open loop, a setpoint ramp, a responder
       action, a latched fault, ``TUNE_FREQ`` 0, 32768 and 65535, unequal
       ``a1``, ``a2`` or ``a3`` in phase mode) and the order of the checks.
       Each ends with ``DONE``, its cause, ``IRQ_STATUS.TUNE_ABORT`` and
       ``o_irq``, and leaves the knobs and the set in use, a converged tuned
       set included
   * -
     - ``tune_ctl_abort_*``
     - one test per group of abort causes: ``TUNE_CTRL.ABORT``, ``START`` and
       ``ABORT`` in one write, a ``VID_TARGET`` write, a DVFS request, a
       ``PHASE_CNT`` or ``PERIOD`` commit, a load step with the responder on,
       ``CTRL.EN`` cleared, an OTP fault, ``TUNE_TIMEOUT`` 1, 3 and 12 timed
       by ``o_irq``, ``TUNE_MAX_ITER``, the mix held at 256 (``ABORT_LIMIT``
       at the fourth window) and a clamp in a window. Each ends with its
       cause and interrupt, and the bank of before returns by the next
       partial sum
   * -
     - ``tune_ctl_coef_sel``, ``tune_ctl_coef_sel_knob``
     - ``COEF_SEL`` written in mid-run in both modes, and with its access edge
       from 2 edges before to 2 edges after a knob update, located from the
       window's last output. The coefficient writes to both banks that follow
       are judged from the set in use at their setup edge
   * -
     - ``tune_ctl_coef_sel_sweep``
     - ``COEF_SEL`` written with its access phase ending from 3 edges before
       to 3 edges after the take of a run's first copy and of a stepped copy.
       A copy is taken only before the write edge, the tuned set never comes
       into use without a take, and the written bank, status, interrupts and
       bank locks follow
   * -
     - ``tune_ctl_lock``, ``tune_ctl_pslverr``
     - the bank lock before, during and after gain-mode runs on each bank with
       unequal denominators and phase-mode runs, the denominator and numerator
       of every copy taken, and every ``PSLVERR`` refusal of the tuning
       registers idle and busy
   * -
     - ``tune_ctl_reset``
     - a reset in a phase-mode run with a read in the first cycle after it,
       every tuning register at its reset value and bank 0 in use, then a
       start in the first cycle after a reset
   * -
     - every ``tune_ctl_*`` test
     - the port monitor on ``u_comp``: ``o_set_active`` stable from the edge
       after a sample is accepted to its output, ``i_tuned`` stable while
       ``i_tuned_new`` is high, and every take with ``i_tuned_new`` and
       ``i_tuned_sel`` high
   * - tuning measurement
     - ``tune_meas_unit``
     - ``tvr_tune_meas`` against the window formulas in ``real`` arithmetic,
       with the testbench as the compensator: tones of known amplitude and
       phase with offsets and noise, ``d`` clamped from the unit's own
       ``o_inj``. Nine fixed and 16 random settings of ``TUNE_FREQ`` (150 to
       32767), ``TUNE_AVG`` and ``TUNE_SETTLE``, restarts in mid-window,
       ``i_run`` falling, clamp and saturation flags and a step past the
       16-bit difference. ``MAG_U`` and ``MAG_D`` within ``2^-12`` plus 1 LSB,
       ``MARGIN`` within 8 LSB, ``o_inj`` exact at every output

Gate, start-up and responder tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover the findings on the integrated block in :doc:`design_review`,
by their numbers, and that note keeps each finding's status. The
edge checker also measures every on and off interval of both switches of every
phase in every top-level test against the bounds and the two-edge rule of
Shortest switch intervals in :doc:`architecture`, and checks each dead time
from the real turn-off of the other switch. The assertions named in that
section run in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 58 12

   * - Test
     - Scenario
     - Finding
   * - every top-level test, ``sys_random_mix_2``
     - the interval and two-edge checks on every pulse, random traffic on
       seed 2
     - 17
   * - ``gate_dual_drop_de``, ``gate_dual_drop_sync``
     - dual edge at full duty with ``DT_FALL`` from below to above half of
       ``TOFF_MIN``, drops and add-backs, every edge against the reference
       model
     - 17, 23
   * - ``gate_limits_te``, ``gate_limits_dual``
     - nine dead-time and minimum-time combinations at the limits of the
       legal ranges, synchronous, diode emulation and dither, three duties,
       drops and add-backs, with the interval checks only
     - 17
   * - ``gate_release``
     - OCP flag pulses, blanks with and without braking, overlaps and fault
       clears at random points inside a pulse
     - 7, 17, 21
   * - ``prot_ocp_release``
     - open loop at ``DUTY_OL`` 0 and 0x3000 with ``PROT_EN`` 0. The OCP
       flag of every phase rises 10 edges before its leading edge and falls
       from 8 edges before it to 20 after, each phase taking every offset
       over the rounds. The first high-side turn-on after each flag pulse
       must be the scheduled one of the first leading edge that the flag cannot
       have covered, or the one a period later where the synchronizer leaves
       that open, and no high-side pulse may be shorter than ``TON_MIN``
       less two taps
     - 7
   * - ``resp_blank_release``
     - ``TR_CTRL.TIMED`` blanks without braking, each started by a forced
       release sample and sized to end from 8 edges before to 12 edges after
       the leading edge of one phase, on each phase in turn. Every other
       blank starts a period earlier and covers the leading edge of every
       phase. The reference model must give a timed blank without braking
       of the set width, and the gates in the blank and the high side of
       every phase after it are checked as in ``prot_ocp_release``
     - 7
   * - ``sys_random_mix``, ``sys_random_faults``, ``main_rst_random``,
       ``sys_random_faults_2``, ``main_rst_random_2``
     - random traffic on seed 1, and on seed 2 for the last two. ``make test-run
       ONLY=sys_random_mix,sys_random_faults,main_rst_random SEEDS=3-22``
       runs them on further seeds outside CI
     - 18
   * - ``sys_random_mix_s*``, ``sys_random_faults_s*``,
       ``sys_random_faults_any_s*``, ``main_rst_random_s23``
     - further seeds, one or two per cause, each with its cause in
       ``dv/tests.list``
     - 23 to 27
   * - ``gate_mode_sweep``
     - every change between trailing and dual edge, with and without diode
       emulation, at three duties and five timing sets from well inside the
       exact-placement bounds to the three-way limit, many with a ``PERIOD``
       change, one high-side pulse per period and the low-side order at the pins
     - 17
   * - ``gate_mode_phases``
     - the same mode changes with a drop and add-back in the commit of the
       mode change or the one next to it
     - 17
   * - ``prot_restart_above_light``, ``prot_restart_above_noload``
     - OVP through the plant with the output lifted 160 mV above
       ``BOOT_VID``, hiccup restart at ``SS_SLEW`` 8 at 0.2 A per phase and at
       no load, with no second fault, the mean current of every phase over
       each period against the limit of a start from above, and the output
       within 10 mV of the reference 40 us after ``RAMP_DONE``
     - 26
   * - ``uvp_arm_overload``
     - soft start into an overload held by cycle-by-cycle OCP below the
       window, UVP within the arming time plus the debounce, with its log
     - 19
   * - ``uvp_arm_start_250k``, ``uvp_arm_start_2m``
     - starts on one phase and on every phase, from 0 V and from 0.5 V, with
       no fault for twice the arming time
     - 19
   * - ``uvp_arm_timer``, ``uvp_arm_zero``, ``uvp_arm_write``,
       ``uvp_arm_window``
     - the arming capture for ``UVP_ARM`` 4, 0 and a write while the time
       runs, a hiccup restart with its own arming time, and arming on an
       in-window sample
     - 19
   * - ``main_ss_matrix``
     - starts at ``PERIOD`` 6800 and 54400, one phase and every phase, from
       0 V and from 0.6 V, at the reset settings, with no fault
     - 19
   * - ``sag_softstart``, ``main_ss_settle``
     - output against the reference from ``RAMP_DONE`` on, at 3 A and 15 A
       per phase (``sag_softstart``) and at 3 A and 1.5 A per phase with the
       band from 40 us on (``main_ss_settle``)
     - 20
   * - ``resp_brake``, ``prot_load_step``
     - full-load release in 2 us with braking off and on, gates during the
       blank, runts and the compensator handback, and a braked blank at
       250 kHz (``resp_brake_slow``) whose phases must all switch again within a
       period of its end
     - 21
   * - ``prot_tr_chatter``
     - at most two actions on a full-load step and release and on two
       half-load steps
     - 21, 22
   * - ``resp_no_false_start``, ``resp_no_false_dvfs``,
       ``resp_no_false_phase``
     - ``TR_EN`` set from the enable, no responder action through soft start,
       prebias starts, DVFS ramps at the fastest slew, a bank switch and
       every pair of phase counts
     - 22
   * - ``resp_detect``
     - a 60 A step in 200 cycles and its release at the reset settings, each
       acted on within two error samples. The deviation (the larger of the
       dip and the rise over 40 us) must be smaller with the responder on
       than off
     - 22
   * - ``resp_steps_one``, ``resp_steps_half``, ``resp_steps_all``
     - the step of ``resp_detect``, held to 30 A per active phase, and the 5
       to 15 A per phase step of ``prot_load_step`` on one phase, half the
       built phases and every phase. The responder must act on a step and
       its release exactly where the reference model detects, and the model
       must agree with the steps that Reset settings in :doc:`architecture`
       has the reset rules catch (every step but the 5 to 15 A step at one
       phase and, on the large build, the 10 to 30 A step at one phase). The
       specification does not say whether the release of the 10 to 30 A step
       at one phase of the small build is caught, so the model alone decides
       it. On every step it acts on, the output must deviate less than with
       the responder off
     - 22, 28
   * - ``resp_ovl_width``
     - a forced step-up sample on one phase, half and every phase, and in
       auto mode with one phase left. With ``TR_CTRL.TIMED`` set the overlap
       must last ``max(1, TR_OVL_WIDTH)`` cycles at the reset value and at
       100, and without it the length that the reference model gives
     - 22, 28
   * - ``resp_detect``, ``resp_steps_*``, ``resp_ovl_width``, ``resp_brake``,
       ``resp_brake_slow``, ``prot_load_step``
     - every action after a load step or a forced sample against the
       reference model: its kind and detecting capture, its length at the
       unit's overlap or blank output, its length at the gates for an
       overlap, every capture from the detecting one to the ending one held
       at the compensator and the capture after it taken
     - 28
   * - ``resp_end_forced``
     - forced error sequences on every built phase. Overlaps that end on the
       first capture after the detecting one, at the reset bound and at a
       bound of two spacings, and that reach the bound on a growing, a flat
       (1 mV steps) and a saturated error and with ``TR_CTRL.TIMED``. A
       capture that meets the rule in the last cycle of the bound ends the
       overlap there with no re-arm. Blanks that end on the next capture,
       with braking and without, and that reach ``TR_BLANK_WIDTH`` on a
       falling and a saturated error. The re-armed rule starts a second
       action at the third capture and no third one, and a ``TR_EN`` clear
       during an overlap leaves no re-arm
     - 28
   * - ``resp_end_fault``, ``resp_end_ocp``
     - an average OCP fault that qualifies inside a long overlap ended by the
       rule three captures later, with every gate off from the fault and no
       re-arm, and the cycle-by-cycle OCP of one phase held across the end
       of an overlap, whose high side stays off while the other phases end
       as the model gives
     - 28
   * - ``resp_end_commit``
     - a ``PHASE_CNT`` commit to half the built phases between the detecting
       capture and the ending one. The overlap keeps its detecting mask to
       its end, and the next overlap covers the new count with the dropped
       phases parked
     - 28
   * - ``resp_end_ramp``
     - a full-load step and release in 2 us at the reset settings, and again
       with an overlap bound of two capture spacings, which the rule beats on
       both builds. Every action against the reference model, and the steps
       must show an overlap ended by the rule whose re-armed rule starts the
       next overlap
     - 28

Tuner convergence tests
~~~~~~~~~~~~~~~~~~~~~~~

The ``tune_*`` tests bring the rail up on a case of
``dv/tests/cases/tune_n<N>_<case>.txt``, with the balancer and the responder
off, and run the tuner to convergence.
``tune_coef.py`` writes the cases with the loop model ``dv/tune/loop_model.py``,
which follows the specification and the testbench plant:

- the active phases (150 nH and 0.5 mOhm each) drive the output bank of the
  build (250 uF and 6 mOhm of ESR per built phase),
- an error sample is taken at every phase start, in mV, reference minus output,
- each compensator output moves one high-side turn-off by ``duty * P / 65536``,
  the first whose commit lies ``ONTIME_LAT`` or more after the duty latch, so
  the modulator gives an impulse of ``Vin`` times that change into the switch
  node,
- the compensator is ``lfilter(b / 2^16, [1, a / 2^20])``.

Bank 0 of a gain case holds half and bank 1 twice the numerator that crosses
over at the injection frequency with 55 degrees of margin. The phase case holds
designs with 40 and 80 degrees there over one denominator. The injection is at
50 kHz at 1 MHz, 25 kHz on one phase, 100 kHz at 2 MHz and 40 kHz at 250 kHz.
At 250 kHz the reset ``TUNE_FREQ`` would give 12.5 kHz on four phases, below
the output filter's resonance at 26 kHz, where ``|T|`` crosses unity more than
once. ``TUNE_AMP`` gives an error of 8 mV at crossover. The load is at least
5 A per phase and keeps the inductor current at every switching edge 2 A or
more from zero while the injection runs, or below zero where the ripple alone
takes the valley there. Otherwise the dead times add a duty that follows the
injection, which the loop model leaves out.

After a converged run the test checks the status and interrupt bits, that the
tuned set is in use, and that ``TUNE_B0..B3`` equal the formula of Knobs and the
tuned set for the reported ``K`` and mix, with the banks taken from the case
file. The testbench numbers the outputs of ``u_comp`` and times the windows as
Measurement gives, and two checks follow from that:

- ``o_duty - o_duty_u`` equals the injected term of the specification on
  every output that is not clamped, which checks the numbering,
- ``TUNE_MAG_U`` and ``TUNE_MAG_D`` agree with the testbench's sums of the last
  window within ``2^-12`` of the magnitude plus 2 LSB, and ``TUNE_MARGIN``
  within 9 LSB. These are the CORDIC's figures, with 1 LSB for the floor of the
  shift by ``TUNE_AVG`` and two angles of 4 LSB plus 1 for the difference.

``dv/tune/tune_check.py`` runs the simulation and then checks with the model
that ``|T|`` at the injection frequency lies within 1 dB of unity, that the
margin there lies within 5 degrees of ``TUNE_PM_TARGET`` in phase mode, and that
the tuned loop is stable.

The table gives one run of each test on each build (``make test``). The
model's ``|T|`` and margin for the tuned set lie within 0.261 dB and 0.97
degrees of the testbench's measurement on every run. The wall clock is only a
guide, because it depends on the load of the shared machine. The 250 kHz runs
take 0.57 to 0.67 million cycles and at most 96 s, so they stay in
``dv/tests.list`` with the others. The longest runs are one phase of the large
build at 1 MHz, 1.07 million cycles and 162 s, because four periods of the
25 kHz injection make each window 160 us long.

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 20 14 14

   * - Test
     - Build
     - ``|T|`` model, measured (dB)
     - margin model, ``TUNE_MARGIN`` (degrees)
     - K, mix, ITER
     - cycles, wall (s)
   * - ``tune_gain_half``
     - small
     - +0.118, +0.145
     - 55.01, 54.94
     - 8303, 0, 6
     - 535,700, 23
   * -
     - large
     - +0.119, +0.163
     - 55.06, 55.26
     - 8303, 0, 6
     - 535,718, 110
   * - ``tune_gain_twice``
     - small
     - +0.223, +0.272
     - 55.02, 55.50
     - 2101, 256, 5
     - 459,200, 23
   * -
     - large
     - +0.220, +0.292
     - 55.01, 55.28
     - 2101, 256, 5
     - 459,218, 100
   * - ``tune_gain_half_one``
     - small
     - +0.118, +0.032
     - 55.02, 55.01
     - 8303, 0, 6
     - 1,071,413, 39
   * -
     - large
     - +0.118, +0.379
     - 55.02, 55.99
     - 8303, 0, 6
     - 1,071,427, 162
   * - ``tune_gain_twice_one``
     - small
     - +0.222, +0.267
     - 55.01, 54.07
     - 2101, 256, 5
     - 918,413, 33
   * -
     - large
     - +0.221, +0.298
     - 54.99, 55.74
     - 2101, 256, 5
     - 918,427, 136
   * - ``tune_gain_half_half``
     - small
     - +0.118, +0.114
     - 55.02, 54.74
     - 8303, 0, 6
     - 535,700, 22
   * -
     - large
     - +0.119, +0.203
     - 55.02, 54.99
     - 8303, 0, 6
     - 535,691, 89
   * - ``tune_gain_twice_half``
     - small
     - +0.223, +0.319
     - 55.02, 54.11
     - 2101, 256, 5
     - 459,200, 19
   * -
     - large
     - +0.223, +0.259
     - 55.02, 55.28
     - 2101, 256, 5
     - 459,191, 88
   * - ``tune_gain_half_2m``
     - small
     - +0.117, +0.002
     - 59.50, 59.56
     - 8303, 0, 6
     - 267,907, 14
   * -
     - large
     - +0.117, +0.174
     - 56.51, 56.56
     - 8303, 0, 6
     - 267,897, 67
   * - ``tune_gain_twice_2m``
     - small
     - +0.222, +0.078
     - 59.50, 60.10
     - 2101, 256, 5
     - 229,657, 14
   * -
     - large
     - +0.221, +0.238
     - 56.50, 56.64
     - 2101, 256, 5
     - 229,647, 58
   * - ``tune_gain_half_250k``
     - small
     - +0.126, +0.117
     - 55.26, 55.54
     - 8303, 0, 6
     - 669,788, 40
   * -
     - large
     - +0.125, +0.204
     - 55.32, 54.77
     - 8303, 0, 6
     - 669,219, 96
   * - ``tune_gain_twice_250k``
     - small
     - +0.228, +0.343
     - 55.19, 54.38
     - 2101, 256, 5
     - 574,163, 25
   * -
     - large
     - +0.228, +0.316
     - 55.24, 55.38
     - 2101, 256, 5
     - 573,736, 79
   * - ``tune_phase_mix0``
     - small
     - -0.540, -0.543
     - 60.02, 60.08
     - 4096, 128, 8
     - 518,700, 23
   * -
     - large
     - -0.541, -0.508
     - 60.01, 60.25
     - 4096, 128, 8
     - 518,718, 76
   * - ``tune_phase_mix256``
     - small
     - -0.540, -0.522
     - 60.02, 60.19
     - 4096, 128, 8
     - 518,700, 25
   * -
     - large
     - +0.485, +0.302
     - 60.03, 60.12
     - 4608, 128, 8
     - 561,218, 66
   * - ``tune_load_step``
     - small
     - +0.118, +0.146
     - 55.01, 54.92
     - 8303, 0, 6
     - 535,700, 27
   * -
     - large
     - +0.119, +0.168
     - 55.06, 55.30
     - 8303, 0, 6
     - 535,718, 70

``tune_load_step`` starts from half the crossover gain and applies a step of
5 A per phase in 200 cycles at 1 MHz on every phase with the responder off,
before the run and again after it. The output dips 63.8 mV before and 48.5 mV
after tuning on the small build, and 60.8 and 45.3 mV on the large build.

Mutation testing
----------------

We plant one-line faults in the RTL and expect the tests to catch each one. The
faults are deliberate test bugs. They are listed in ``dv/mutants/mutants.tsv``
and are only ever applied to a copy of ``rtl/`` and ``dv/``, never to the
repository sources and never through a switch in the design.

The draw
~~~~~~~~

``dv/mutants/draw.py`` lists the candidate lines of every unit file
(``rtl/tvr_*.sv`` except the packages and ``tvr_top``). A candidate is an
``if`` header, an assignment or a ``return`` that stands whole on one line.
Lines inside an ``ifdef SYNTHESIS`` or ``ifndef SYNTHESIS`` block, everything
after the ``// ASSERTIONS`` label, the reset condition itself and assignments
to ``unused_*`` sinks are skipped. Only the condition of an ``if`` header, or
the right-hand side of an assignment or ``return``, is open to a fault. Each
line is classed as control or datapath:

- control: an ``if`` header, a comparison, a logical operator, a ternary
  select, a constant assignment (reset values and defaults), or an assignment
  to a state, valid, enable, count or select signal;
- datapath: every other line, which is arithmetic or a data move.

The candidates of each class are put in a fixed order and shuffled by
``shuf --random-source``, with the random bytes taken from SHA-256 of a fixed
seed, so the same RTL, table and seed always give the same draw. Lines are then
taken in shuffled order, at most an even share per unit at first, until the
asked number of each class is reached (15 and 15 for a first draw). A unit is
a file, except that ``tvr_dpwm`` and the six other ``tvr_dpwm_*`` files that
are not packages form the DPWM, ``tvr_regs_read`` belongs to the register
block, and the four ``tvr_tune*`` files form the tuner.

Each drawn line gets the first operator of its class list that changes it:

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Operator
     - Change
     - Control
     - Datapath
   * - ``rel``
     - ``<`` and ``<=`` swapped, ``>`` and ``>=`` swapped
     - 1
     -
   * - ``eq``
     - ``==`` and ``!=`` swapped
     - 2
     -
   * - ``logic``
     - ``&&`` and ``||`` swapped
     - 3
     -
   * - ``invert``
     - ``if`` condition inverted, else the select of a ternary at the top
       level, else a ``!`` removed
     - 4
     -
   * - ``reset``
     - constant of a non-blocking assignment flipped (``1'b0`` to ``1'b1``,
       ``'0`` to ``'1``)
     - 5
     -
   * - ``arith``
     - binary ``+`` and ``-`` swapped
     -
     - 1
   * - ``const``
     - first literal off by one
     - 6
     - 2
   * - ``bitsel``
     - first bit or part select off by one
     -
     - 3
   * - ``drop``
     - last operand of the first binary operator removed, or the whole
       right-hand side of an assignment replaced by ``'0``
     - 7
     - 4

Operators skip cast widths and replication counts, and an enum target takes
no operator that would write a plain number to it.

Each row names one to five tests that must catch its fault, and any one
failing kills it. They are the unit's own test or top-level tests with status
``pass`` on both builds that drive the unit. Of the phase manager rows only M32
and M33 name ``phase_mgr_unit``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Tests
   * - ``tvr_adc_fe``
     - ``sys_telem``, ``ref_latency``
   * - ``tvr_balance``
     - ``sys_share``, ``sys_bal_trim``
   * - ``tvr_comp``
     - ``comp_unit``
   * - ``tvr_dl_cal``
     - ``prot_cal_wait``, ``ref_edge_ol_frac``
   * - DPWM
     - ``dpwm_unit``
   * - tuner
     - ``tune_meas_unit``, ``tune_engine_unit``, ``tune_ctl_abort_window``,
       ``tune_ctl_coef_sel``, ``tune_ctl_abort_limit_k``
   * - ``tvr_phase_mgr``
     - ``sys_auto_ph``, ``sys_add_drop_low``, ``phase_mgr_unit``
   * - ``tvr_protect``
     - ``prot_uvp_timing``, ``prot_ocp_count``, ``sys_otp_restart``,
       ``main_pgood_window``
   * - register block
     - ``main_reg_access``, ``main_reg_hold``
   * - ``tvr_setpoint``
     - ``ref_ramp``, ``main_dvfs_race``, ``main_prebias_search``
   * - ``tvr_sync``
     - ``prot_ocp_cycle``
   * - ``tvr_telemetry``
     - ``sys_telem``
   * - ``tvr_transient``
     - ``prot_tr_detect``, ``prot_coef_transient``, ``sys_step_up_auto``

The table has one row per fault with its id, unit, file, line, class, operator,
test, old text, new text and waiver. It is committed before any run. Later
draws take a new seed and only add rows, and lines already in the table are not
drawn again. A row leaves the table only when its fault does not build or its
line is gone, and a later draw keeps half of the whole table in control logic.

Each draw note in the table names its seed and the RTL revision it was drawn
at. Rows M01 to M33 come from the draw script as of ``68a3462``, which also
takes case items, one-line ``if`` statements and the lines of expressions that
span several lines. That script, run with ``--dry-run`` on the RTL of each draw
note and the table before that draw, prints the same lines, operators and new
texts as the table. The script in the tree gives the same schemata rewrite for
every row.

When the RTL moves a row's line, ``python3 dv/mutants/run.py --renumber``
rewrites the line column of every row whose old text it finds elsewhere, by the
rule of the run below, and lists the rows it cannot place.

The run
~~~~~~~

``make mutants BUILD=small`` runs every row, and ``make check`` runs it in
full. ``ONLY`` selects rows by id, for a shorter run while a unit's tests are
brought up. On a shared machine ``MUTANT_WRAP`` names a command that every
testbench build runs under (a wait for a build slot, for example), and
``MUTANT_JOBS`` limits the simulations at once. Each build holds its slot only
while it runs. Because the wait counts against a build's time limit, a wrapped
build gets three times the limit.

Each row's old text is looked for on the row's line first. When it is not
there, the row takes the one line within 100 lines that holds it, and failing
that the one line of the whole file that holds it. Whitespace and comments are
ignored. A row that moved is run, and its detail names the old and new line. A
row whose text is nowhere in its file is ``gone``, and a row whose text is on
several other lines is ``ambiguous``. Both fail the check with the row named,
so a row is never skipped.

The rows share one build. ``dv/mutants/run.py`` copies ``rtl/`` and ``dv/``
once and rewrites the line of every row so that a selection made at run time
picks the row's new text or its old text. The selection is the row number held in a
package of the copy (``tvr_mutant_pkg``), which reads it from the plusarg
``+MUTANT=M<n>`` at time zero and holds 0 when the plusarg is absent. The
package is listed ahead of the RTL in every file list of the copy, so the top,
DPWM, phase manager and compensator testbenches all carry it. The repository
RTL never carries a selection. Each rewrite is derived from the old and new
text and keeps the line on one line:

- an ``if`` condition that holds the change becomes
  ``((sel) ? (new) : (old))``;
- a whole procedural statement (a non-blocking or blocking assignment, or a
  ``return``) becomes ``if (sel) begin new end else begin old end``, so each
  branch keeps its own widths and signs;
- the right-hand side of a continuous assignment becomes
  ``((sel) ? (type(L)'(new)) : (type(L)'(old)))``, where ``L`` is its target.
  The cast is evaluated as an assignment to ``L``, so neither branch takes the
  width or sign of the other;
- a single literal inside a longer expression becomes
  ``((sel) ? (new) : (old))`` when both literals have the same width and sign.

Each form is used only when putting the new text in place of the selection
gives back the new line, and the old text the old line, after whitespace is
normalized. The target fails if any other line of the copy changed. A row with
no form that fits, or with a build error on its line, goes back to its old text
in the schemata copy and gets a copy of its own with the fault applied as text
and its own testbench build. These copies run one at a time. The report names
such rows in its ``run`` column. ``MUTANT_COPY`` sends chosen rows (or ``all``)
that way too, which shows that both ways agree. The target fails when a
schemata testbench does not build once the rows on its error lines have left.

The testbenches of the schemata copy are built one after another, and every
named test then runs there with no row selected. This is the baseline: a test
that fails in it leaves its rows not run, and the target fails. Once every
baseline has finished, each row runs its tests in order with ``+MUTANT=<id>``
added, and the first failing test kills it. The compensator test script builds
its own testbench and writes its reference vectors, so the baseline runs the
script whole under ``MUTANT_WRAP`` and a row runs only the script's simulation
line, judged by the script's rule. A test of a row may take 5 times its
baseline time, and at least 2 minutes, of wall clock. A process past its limit
is ended with its whole process group.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - ``killed``
     - a test failed, by an error count, an assertion or the cycle watchdog
   * - ``equivalent``
     - every test passed, and the eqy proof of the row passed
   * - ``waived``
     - survived, with a reason in the waiver column
   * - ``survived``
     - every test passed, and there is no passing proof or waiver
   * - ``gone``, ``ambiguous``
     - the old text is in no line, or in several lines, of the file
   * - ``build-error``
     - the fault does not build, which is no kill
   * - ``timeout``
     - a build or test ran past its wall-clock limit, which is no kill
   * - ``not-run``
     - the test is missing, not ``pass`` on this build, or fails without the
       fault

A survivor with a file ``dv/mutants/equiv/<id>.eqy`` gets an equivalence
proof. The runner copies ``rtl/`` with the fault applied as text, writes the
file with ``@GOLD@`` replaced by the repository root and ``@GATE@`` by the
copy's root, and runs ``eqy`` on it. The row is ``equivalent`` if eqy exits
with 0 and reports ``PASS``, and it then counts as killed, not as a waiver. Any
other eqy result leaves the row ``survived``, with the end of the eqy log in
the detail.

Only ``killed``, ``equivalent`` and ``waived`` pass. The target fails on every
other result, on more than two waivers, on a waiver without its reason, and
when ``make``, ``verilator`` or (with a proof among the rows) ``eqy`` is
missing. A survivor needs a new test, or a proof of equivalence by eqy or mcy.
At most two survivors may be waived, each with its reason. A ``gone`` or
``build-error`` row leaves the table in a commit of its own, and an
``ambiguous`` row gets its line by hand.

Testbench C++ goes through ccache with the precompiled header left out,
because gcc writes a different header on every compile and that would miss the
cache for every file that reads it. An error in the runner while it handles a
row leaves that row not run.

Results
~~~~~~~

Every row runs on the small build, and every row took a run-time selection in
the schemata copy, so no row needed a copy of its own. The table gives the
mutation step of the clean-clone ``.ci/run`` of this RTL (``make mutants
BUILD=small`` in ``make check``, eight simulations at once). Every one of the
26 baselines passed, and the rows gave 38 killed, M09 and M25 equivalent and
M37 waived, with no survivor and no row gone, ambiguous, not built, timed out or
not run.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Rows
     - Result
     - Test that failed, or the reason
   * - M01, M18
     - killed
     - ``sys_share``
   * - M03, M20, M42, M43
     - killed
     - ``comp_unit``
   * - M05, M21, M22, M31
     - killed
     - ``dpwm_unit`` (M05 by the assertion ``a_max_on`` of ``tvr_dpwm_phase``,
       M31 by the cycle watchdog)
   * - M06, M23
     - killed
     - ``sys_auto_ph`` (M23 by an assertion of ``tvr_phase_mgr``)
   * - M07
     - killed
     - ``sys_add_drop_low`` (an assertion of ``tvr_dpwm``)
   * - M08
     - killed
     - ``prot_uvp_timing``
   * - M10, M11, M26
     - killed
     - ``main_reg_access`` (M26: ``AOCP_THR`` reads 0x3FFFF after reset)
   * - M12, M27
     - killed
     - ``main_prebias_search``
   * - M13, M14, M16, M17, M29, M30
     - killed
     - ``sys_telem``
   * - M15
     - killed
     - ``sys_step_up_auto``
   * - M19
     - killed
     - ``sys_bal_trim``
   * - M24
     - killed
     - ``main_pgood_window``
   * - M28
     - killed
     - ``ref_ramp``
   * - M32, M33
     - killed
     - ``phase_mgr_unit``
   * - M34, M35, M36
     - killed
     - ``tune_ctl_abort_window`` (M35 by an assertion of ``tvr_tune_ctrl``)
   * - M38
     - killed
     - ``tune_ctl_abort_limit_k``
   * - M39, M40
     - killed
     - ``tune_engine_unit``
   * - M41
     - killed
     - ``tune_meas_unit``
   * - M09, M25
     - equivalent
     - eqy proof, see below
   * - M37
     - waived
     - equivalent by construction, not proved (see Known issues)

The step took 780 s in the clean-clone ``.ci/run`` of this revision.

M33 inverts the load condition of the phase manager's table registers, so they
follow the count and period in every cycle except the load cycle. The table
then takes its first product from the inputs one cycle before the load. In
auto mode the count changes in the load cycle, which only moves the low half of
the running sum and so an offset by one LSB. Neither ``sys_auto_ph`` nor
``sys_add_drop_low`` checks the offsets to the LSB, so the row names
``phase_mgr_unit``, which compares every offset with its own model, as M32
does.

Five tests check rules that the mutation rows reach and no other test checks:

- ``main_prebias_search`` starts the rail into outputs charged to 0.6, 1.0 and
  1.6 V, records the reference code and the error samples at the ports, and
  replays the search rule of :doc:`architecture`. The search must take exactly
  4, 7 and 12 steps of 250 codes and start the ramp at 1200, 2000 and 2800
  (``VID_MAX``).
- ``sys_step_up_auto`` sheds to one phase in auto mode, sets ``PH_DWELL`` to
  200 and forces one error sample above ``TR_UP_LVL``. ``ACTIVE_PH`` must read
  ``NUM_PHASES`` within two periods.
- ``sys_bal_trim`` holds the current ADCs at fixed codes, so that every
  ``Ifilt(k)`` is constant, and iterates the balancer formula in the testbench.
  The mean high-side width of each phase over 128 periods, less the mean over
  the active phases, must match the trim within 4 LSB (1/16 fs) for N = 3 and
  N = ``NUM_PHASES``, with the proportional and the integral path each driven
  into the clamp. The worst deviation is 0.49 LSB on the small build and
  0.54 LSB on the large build (``make test``).
- ``main_pgood_window`` restarts in open loop with every error sample forced
  to +60 mV. UVP must not trip and power good must stay low until a sample
  falls inside ``PG_WIN``. Single samples at +/-25 and +/-15 mV against a
  window of 20 mV then drive ``o_pgood``, and two samples at +60 mV trip UVP.
- ``sys_otp_restart`` checks that a fault other than OTP clears after
  ``HICCUP_TIME`` with every sensor between ``OTP_THR - OTP_HYST`` and
  ``OTP_THR``, that an OTP latch holds while any sensor stays at or above
  ``OTP_THR - OTP_HYST`` and clears at the sample that brings the last one
  below it, and that the next fault clears on time again.

Equivalence proofs are kept in ``dv/mutants/equiv``, one eqy file per row.
Each file reads the unit on the small build with ``SYNTHESIS`` defined, so the
assertions are left out. Every input is free in every cycle. eqy compares a
port bit wherever the original drives a defined value, and matched internal
nets are cut points whose partitions see them as free but equal on both sides,
which only adds behaviour. Only eqy's sby strategy with abc pdr is used,
because the sat strategy of the installed Yosys passes a partition that holds a
register without checking it, a fault that makes ``PROT_EN.OTP`` read 0 after
reset among them.

- M25 moves the reset value of ``otp_en`` from bit 3 to bit 2 of
  ``PROT_EN_RESET``, which is 0x1F. The proof needs no assumption on the reset,
  because after elaboration both register files hold the same logic. The same
  proof fails when the reset bit is also inverted.
- M09 flips the reset value of the OTP episode flag. A wrapper holds the unit's
  reset low in the first cycle and leaves ``i_rst_n`` free afterwards. Every
  register of ``tvr_protect`` is reset, so every port is compared from the
  second cycle on. The flag and the latch loop that reads it are left
  unmatched, and the latch is proved together with every block that reads it.
  PDR finds that the two latches agree and that the two flags agree while the
  latch is set. The same proof fails when, in addition, the flag is written
  only while the latch is already set.

M32 sets the phase manager's table load flag in reset, which is not equivalent
at the unit's ports. The first cycle after reset then starts a table build from
that cycle's shadow inputs, with ``o_table_busy`` low, and the next commit
takes the result. With ``i_shadow_cnt`` at 1 in that cycle and a commit in
cycle 5, the count, reciprocal and table change to those of one phase with a
change event, where the specification keeps the reset values until a request.
In ``tvr_top`` the shadow still holds its reset values in that cycle, so no
top-level test can see the difference. The unit testbench ``phase_mgr_unit``
drives that case and random inputs from the first cycle after reset, and
catches M32.

``sys_otp_restart`` also covers the search that follows an OTP latch on the
large build. The settle count starts at the search entry, so the search never
judges a sample taken against the run reference during the fault.

The table holds 41 rows from five draws:

- seed ``tuvalu-vrc-mutants-1``, 13 control and 15 datapath rows (M01 to M30).
  The lines of M02 (the operation sequence of the compensator) and M04 (a
  low-side block of the DPWM edge stage) are gone, so those rows have left;
- seed ``tuvalu-vrc-mutants-2``, M31 in the DPWM output stage and M32 in the
  phase manager, and seed ``tuvalu-vrc-mutants-3``, M33 in the phase manager,
  all three control rows;
- seed ``tuvalu-vrc-mutants-4``, four control and four datapath rows in the
  tuner (M34 to M41);
- seed ``tuvalu-vrc-mutants-5``, one control and one datapath row in the
  compensator lines changed since ``56f0200`` (M42 and M43).

The text of M05 (the valid bit of the pulse engine's high-side turn-off event)
also stands on two other lines near its own, and the row keeps its drawn line
426. The old texts of M24 and M31 are each on two lines of their files, and
both rows give the line that holds their original statement (362 and 529).
Every other row whose text has moved carries the line that ``--renumber``
set.

Sign-off flow
-------------

Sign-off adds ``make formal-deep``, ``make synth`` on both builds, ``make pnr``
on both builds and ``make gls BUILD=small``. None of them runs in ``make
check``. ``make pnr`` runs ``PNR_JOBS`` units at once (2 by default) on
``PNR_THREADS`` threads each (2 by default), in the order of ``PNR_UNITS``. A unit takes
from a few minutes to about an hour and a half, and the detailed router of the
largest units holds up to 9.7 GB (``tvr_tune`` of the large build), so two at
once fit a machine of 24 GB.

Sign-off status
~~~~~~~~~~~~~~~

The table gives what stands on this revision. Every figure in these notes
names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Check
     - Done
     - Not done
   * - Proofs (``make formal``, ``make formal-deep``, small build)
     - every task of ``make formal`` passes: interlock and dead time of the
       output stage, fault to every phase off within 4 cycles, atomic shadow
       commits, the tuning run's timeout and the compensator's set changing
       only between samples unbounded (abc pdr); one pulse per period
       through add and drop bounded to 180 cycles (two periods, one count
       change), every cover reached. ``make formal-deep`` passes: one pulse
       per period bounded to 232 cycles (three periods), the dead time at the
       pins after a moved turn-off bounded to 30 cycles
     - no unbounded one-pulse proof; the dead time at tap level under
       dual-edge dither only in simulation
   * - Simulation (``make test``, both builds)
     - every test of ``dv/tests.list`` with the assertions on, the reference
       model and the checkers, in a clean-clone ``.ci/run`` of this revision
       (2,187 s): 191 passed and 2 known on the small build, 190 passed and 1
       known on the large build, none failed
     - closed-loop duty steps are not checked edge by edge against the
       reference model
   * - Coverage (``make coverage BUILD=small``)
     - lines 99.2% (3,238 of 3,263) and branches 98.6% (1,057 of 1,072) after
       the listed exclusions, 71 of 71 cover points hit and 1 excluded, in the
       same run
     - the large build is not measured
   * - Mutation (``make mutants BUILD=small``)
     - 41 rows: 38 killed, M09 and M25 proved equivalent with eqy, M37 waived,
       none survived or gone, in the same run
     - no eqy proof of M37
   * - Synthesis (``make synth``)
     - both builds meet setup at the slow corner
     - none
   * - Layout (``make pnr``)
     - 17 of 17 units (small) and 16 of 17 (large) pass at both corners, every
       one a layout of this revision timed against its budgets
     - ``tvr_regs`` (large) fails slow setup by 152.5 ps on the paths behind
       the hold chains of its bus inputs (Unit results)
   * - Gate-level simulation (``make gls BUILD=small``)
     - passes on the netlist of this revision
     - the large build's netlist

Place and route
~~~~~~~~~~~~~~~

``make pnr`` takes the stock OpenROAD flow scripts of the ASAP7 platform through
floorplan, placement, clock-tree synthesis, global and detailed routing and the
final report. Both builds are past 40,000 cells, so we build the controller unit
by unit, each unit synthesized, placed and routed as its own top from one
configuration (``syn/config.mk``, with the unit in ``UNIT``) and one constraint
file (``syn/tvr.sdc``), with the port budgets described below. The units are:

- ``tvr_regs``, ``tvr_setpoint``, ``tvr_adc_fe``, ``tvr_comp``, ``tvr_tune``,
  ``tvr_transient``, ``tvr_protect``, ``tvr_balance``, ``tvr_phase_mgr``,
  ``tvr_telemetry``, ``tvr_dl_cal`` and ``tvr_sync`` (built ``N_PH`` wide);
- ``tvr_dpwm_ontime`` (the duty register and the on-time multiplier),
  ``tvr_dpwm_timebase``, ``tvr_dpwm_terms``, ``tvr_dpwm_edge`` and
  ``tvr_dpwm_phase``, which hold every cell of the DPWM, with one instance of
  each per-phase unit, because every phase is built alike.

The four-phase DPWM, at about 45,000 cells, is past the 40,000 cells at which
the requirements allow a block to go through layout unit by unit, and the flow
does not finish detailed routing on it whole, so we sign it off by its
sub-units.

Both builds lay out all seventeen units, and ``make pnr`` with no ``BUILD``
is the twelve-phase build. Only the two cells of glue in ``tvr_top`` lie
outside every unit. The twelve-phase ``tvr_regs`` has 3,041 ports, which the
die perimeter of a 45% core cannot place, so its core utilisation is set to
28% in ``syn/config.mk``.

The clock is 425 MHz on ``i_clk`` with 50 ps of uncertainty. The controller's
own ports have the board-level budgets against ``i_clk``: a maximum input delay
of 40% of the period and a minimum of 50 ps, a maximum output delay of 40% and
a minimum of -50 ps, with a ``BUFx2`` driver and a 2 fF load. The clock
distribution of the block brings the registers of every unit to one latency of
350 ps after ``i_clk`` (``block_clock_latency`` in ``syn/tvr.sdc``), which is
longer than the tree of any unit. The board ports are timed against it, so the
block itself gives its inputs the hold delay of that latency. ``make synth``
places every register at 350 ps, and a unit layout moves the delays of its
board ports by 350 ps against its own tree (below).

The comparator flags (``i_ocp_flag`` at the top, ``i_d`` of ``tvr_sync``) are
asynchronous and only the two-flop synchronizer samples them, so they have zero
delays, the driver of the other inputs and no hold check. Their route to the
first synchronizer flop is bounded to a fifth of the period (470.6 ps) with
clock latency excluded (``set_max_delay -ignore_clock_latency``, the OpenSTA
form of ``-datapath_only``), because a longer route would cost the
cycle-by-cycle OCP an edge, differently on each phase. There is no other
exception.

The flow repairs setup with 20 ps and hold with 5 ps of margin inside a unit.
Port paths get 25 ps more hold margin, because the flow repairs on estimated
wires and registered unit outputs can come out of routing short of their
minimum at the fast corner. A larger margin everywhere would buffer thousands
of endpoints in the DPWM and congest the router. ``syn/hold_repair.tcl`` wraps
the repairs of the clock-tree and global-route steps. It lowers the port
minimum delays by the extra margin for one more hold repair and sets them
back, and it raises the cap on hold buffers to as many as the unit has cells.
A small unit with many board inputs (``tvr_dl_cal``) needs more hold buffers
than that in one call, so a repair that stops at the cap runs again from the
cells the unit then has, up to four times. No budget is moved.

Before the resize step, ``syn/port_pad.tcl`` gives every board input of a unit
its hold delay as one buffer chain at the port. Left to the hold repair, a
reset or bus input gets a chain at each register it reaches, and a valid input
gets chains at every level of its enable logic, which a slow-corner path then
crosses several times. The chain grows until the port's worst path at the fast
corner meets the hold margin with the port margin (30 ps), and it stops where
the worst path at the slow corner would fall below the setup margin. The hold
repairs of the later steps take what the estimate misses.

Unit port budgets
^^^^^^^^^^^^^^^^^

A unit port takes its maximum delay from the timing of the whole block. Before
the first unit, ``make pnr`` synthesizes the controller with every module kept
whole (``SYNTH_HIERARCHICAL``, in ``budgets`` under ``PNR_DIR``), and
``syn/unit_budgets.tcl`` reads that netlist with the slow-corner libraries. At
each unit pin it takes the latest arrival A and the earliest required time R
of the paths through the pin, with T the period:

- an input gets a maximum delay of (A + R) / 2 + 50 ps;
- an output gets a maximum delay of T - 50 ps - (A + R) / 2 - 50 ps, where the
  first 50 ps is the clock uncertainty that the unit's own check applies again.

The driving side of a pin must be done by the point where the receiving side
starts, so a path cut by several unit boundaries still fits in one period, and
each side keeps half of the slack the whole block has at that pin. A port
driven straight from a flop in the next unit arrives early, and an output
captured straight into a flop gets a small output delay, while a port with
logic on the other side gets as much as that logic needs. The 50 ps added at
each boundary stands for the unit's own clock tree.

Some ports keep the board-level budget: a unit input driven by a controller
input (``i_rst_n`` among them), and a port with no timed path through it in
the whole block, such as a bit tied to a constant or one that nothing reads. A
controller output is one more load of the net that drives it, so the unit
output behind it shares the board budget's slack with the wiring to the pin. A
module built more than once (``tvr_dpwm_edge``, ``tvr_dpwm_phase``) takes the
largest budget over its instances.

Once a unit has its clock tree, its ports are timed against the tree
(``syn/unit_ports.tcl``, used by the repairs of the flow and by the final
timing of ``syn/pnr_sta.tcl``), at the clock pin of the unit's register with
the median latency. In the block every unit's registers sit at the block's
latency, so a launch in the unit driving a port and a capture in the unit
receiving it happen at the same latency as the unit's own registers. A port
between two units therefore has the 50 ps taken back out of its budget.
Relative to that clock an input arrives at (A + R) / 2 and an output must be
done by the same point, so the two sides still add up to the period. A port on
a net of a controller port (``i_rst_n``, the APB, converter, temperature,
delay-line and DVFS inputs, the strobe, request, reference, fault, power-good
and gate outputs) keeps its board budget against ``i_clk``, moved by the
block's 350 ps: an input arrives 350 ps earlier and an output must be done
350 ps earlier against the unit's registers, as they would be in the block.
Before the clock tree the same shift applies against the ideal clock
(``syn/tvr.sdc``). The budget file marks the board ports and carries the
latency, and ``figures.txt`` of each unit gives its tree latency, which
``syn/pnr_check.py`` fails when it exceeds 350 ps.

The minimum delays are those of the board moved by the same 50 ps, so 100 ps at
a unit input and -100 ps at a unit output, because the earliest change at a
unit port also comes from a flop behind a clock tree. An input driven by a
controller input keeps the board minimum of 50 ps. The reset is left out of the
whole-block timing, as in ``make synth``, because it is one unbuffered net
before placement. ``syn/tvr.sdc`` stops with an error for a unit without a
budget file or for a port without a budget. The budgets are rebuilt whenever
the RTL or the constraint files are newer than they are.

The kept-hierarchy netlist behind the budgets of this revision has a setup WNS
of +249.3 ps (small build) and +329.9 ps (large build), TNS 0, at the slow
corner before placement (``sta.log`` of the budgets in ``make pnr``).

``tvr_comp`` selects the b0 of a head load without the bank restart, and the
start product (``a1`` of the next set times the low half of ``y1``) has a
multiplier of its own. A restart needs an idle compensator with no sample
accepted or waiting, and the head is loaded only with such a sample, so the b0
of a head load never depends on the restart. The restart then only selects, at
the product register, between the start product and the shared multiplier's
product (and the term that goes with it). This keeps the path from the error
register of ``tvr_adc_fe`` through the hold logic of ``tvr_transient``
(``o_comp_hold``), which crosses two unit boundaries, out of the operands of
every multiply.

Error ports of the front end
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The error sample leaves ``tvr_adc_fe`` straight from its register, so
``o_err`` and ``o_err_valid`` need hold buffers to hold for 100 ps at the fast
corner. The register and every buffer are about 2.2 times slower at the slow
corner than at the fast one, so these buffers take a port to about 220 ps at
the slow corner. The logic behind the ports in ``tvr_transient`` and
``tvr_comp`` sets how early they must be done at the slow corner, and the
resizer inserts a hold buffer only where the setup slack, less the setup
margin, exceeds both the hold shortfall with its margin and the delay of the
buffer. With the transient hold kept out of the multiplier operands (above),
the ports must be done by about 540 ps (small build) and 600 ps (large build)
after the clock at the unit's registers (the tightest output budgets of
``o_err``, 1,762.9 and 1,706.5 ps), which leaves room for the buffers at both
corners.

Unit results
^^^^^^^^^^^^

Slacks are in ps, with the register-to-register slack in parentheses, cells
include the buffers the flow adds, and the utilisation is the cell area over
the core area as the final report gives it. WC is the slow corner and BC the
fast one. A unit passes with every net routed, no router violation, no
negative slack at either corner and a clock tree no longer than the block's
350 ps latency (``syn/pnr_check.py``). The trees reach from 65.2 ps
(``tvr_sync``, small) to 184.0 ps (``tvr_tune``, large).

Every row is a layout of the RTL of this revision by ``make pnr`` (large build)
and ``make pnr BUILD=small``, timed against this revision's port budgets. The
runs used three jobs (large) and two (small) before the default became two.
The large ``tvr_tune`` was ended for lack of memory in the first run and laid
out again by itself (``make pnr ONLY=tvr_tune``). A plain ``make pnr`` with the
default of two jobs has not been run through.

.. list-table::
   :header-rows: 1
   :widths: 18 7 8 7 14 12 14 12 8

   * - Unit
     - Build
     - Cells
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Result
   * - ``tvr_regs``
     - small
     - 19,940
     - 48%
     - +5.9 (+1355.0)
     - +65.1 (+65.1)
     - +124.3 (+1870.6)
     - +7.9 (+7.9)
     - pass
   * - ``tvr_setpoint``
     - small
     - 5,686
     - 50%
     - +23.5 (+838.5)
     - +60.6 (+60.6)
     - +306.7 (+1595.3)
     - +5.3 (+5.3)
     - pass
   * - ``tvr_adc_fe``
     - small
     - 6,633
     - 64%
     - +187.1 (+958.9)
     - +56.9 (+56.9)
     - +348.8 (+1659.6)
     - +5.0 (+5.0)
     - pass
   * - ``tvr_comp``
     - small
     - 15,940
     - 48%
     - +38.4 (+144.8)
     - +59.4 (+59.4)
     - +613.9 (+1246.3)
     - +4.7 (+4.7)
     - pass
   * - ``tvr_tune``
     - small
     - 24,799
     - 50%
     - +34.6 (+492.6)
     - +58.9 (+58.9)
     - +108.0 (+1415.1)
     - +4.5 (+4.8)
     - pass
   * - ``tvr_transient``
     - small
     - 4,625
     - 47%
     - +34.3 (+437.8)
     - +52.0 (+74.2)
     - +189.8 (+1403.7)
     - +7.8 (+7.8)
     - pass
   * - ``tvr_protect``
     - small
     - 4,192
     - 63%
     - +293.7 (+1235.0)
     - +62.2 (+62.2)
     - +368.3 (+1801.2)
     - +5.7 (+5.7)
     - pass
   * - ``tvr_balance``
     - small
     - 6,366
     - 49%
     - +1.4 (+683.3)
     - +59.3 (+59.3)
     - +117.1 (+1522.3)
     - +3.9 (+3.9)
     - pass
   * - ``tvr_phase_mgr``
     - small
     - 6,178
     - 51%
     - +402.5 (+1043.1)
     - +58.9 (+58.9)
     - +734.1 (+1686.7)
     - +4.4 (+4.4)
     - pass
   * - ``tvr_telemetry``
     - small
     - 9,450
     - 54%
     - +321.9 (+1229.3)
     - +55.1 (+55.1)
     - +877.8 (+1769.5)
     - +4.3 (+4.3)
     - pass
   * - ``tvr_dl_cal``
     - small
     - 2,413
     - 60%
     - +266.9 (+1641.9)
     - +62.6 (+62.6)
     - +356.0 (+1980.6)
     - +5.3 (+5.3)
     - pass
   * - ``tvr_sync``
     - small
     - 87
     - 6%
     - +397.8 (+2129.3)
     - +73.7 (+73.7)
     - +435.7 (+2222.7)
     - +10.7 (+10.7)
     - pass
   * - ``tvr_dpwm_ontime``
     - small
     - 1,994
     - 51%
     - +408.2 (+1133.1)
     - +69.7 (+71.6)
     - +567.1 (+1742.2)
     - +7.1 (+7.1)
     - pass
   * - ``tvr_dpwm_timebase``
     - small
     - 1,427
     - 64%
     - +523.9 (+1609.0)
     - +57.1 (+57.1)
     - +690.0 (+1969.9)
     - +4.0 (+4.0)
     - pass
   * - ``tvr_dpwm_terms``
     - small
     - 3,996
     - 70%
     - +474.3 (+1547.7)
     - +58.3 (+58.6)
     - +644.9 (+1937.8)
     - +2.6 (+2.6)
     - pass
   * - ``tvr_dpwm_edge``
     - small
     - 10,861
     - 50%
     - +207.6 (+661.9)
     - +58.9 (+58.9)
     - +561.9 (+1456.9)
     - +1.7 (+1.7)
     - pass
   * - ``tvr_dpwm_phase``
     - small
     - 3,215
     - 48%
     - +269.3 (+864.7)
     - +53.9 (+59.2)
     - +358.2 (+1623.8)
     - +4.8 (+4.8)
     - pass
   * - ``tvr_regs``
     - large
     - 24,834
     - 45%
     - -152.5 (+1433.9)
     - +57.4 (+68.8)
     - +146.5 (+1869.6)
     - +1.1 (+1.1)
     - fail, slow setup
   * - ``tvr_setpoint``
     - large
     - 5,706
     - 50%
     - +23.1 (+837.2)
     - +57.3 (+64.3)
     - +335.4 (+1595.8)
     - +7.1 (+7.1)
     - pass
   * - ``tvr_adc_fe``
     - large
     - 14,947
     - 38%
     - +141.4 (+685.9)
     - +62.2 (+62.2)
     - +353.6 (+1515.7)
     - +5.3 (+5.3)
     - pass
   * - ``tvr_comp``
     - large
     - 16,159
     - 48%
     - +27.5 (+120.8)
     - +59.2 (+59.2)
     - +599.6 (+1222.2)
     - +4.7 (+4.7)
     - pass
   * - ``tvr_tune``
     - large
     - 24,897
     - 50%
     - +33.2 (+485.4)
     - +53.6 (+53.6)
     - +108.5 (+1395.9)
     - +3.0 (+3.0)
     - pass
   * - ``tvr_transient``
     - large
     - 4,450
     - 47%
     - +52.2 (+483.9)
     - +54.6 (+61.7)
     - +203.3 (+1438.0)
     - +6.1 (+6.1)
     - pass
   * - ``tvr_protect``
     - large
     - 8,550
     - 68%
     - +257.2 (+1176.1)
     - +57.3 (+62.2)
     - +350.8 (+1769.5)
     - +6.3 (+6.3)
     - pass
   * - ``tvr_balance``
     - large
     - 9,679
     - 52%
     - +30.2 (+467.1)
     - +57.3 (+57.3)
     - +186.7 (+1420.3)
     - +3.6 (+3.6)
     - pass
   * - ``tvr_phase_mgr``
     - large
     - 8,799
     - 54%
     - +400.4 (+1047.5)
     - +58.3 (+58.3)
     - +720.0 (+1696.4)
     - +4.4 (+4.4)
     - pass
   * - ``tvr_telemetry``
     - large
     - 17,089
     - 56%
     - +174.9 (+788.3)
     - +61.1 (+61.1)
     - +826.9 (+1550.2)
     - +5.1 (+5.1)
     - pass
   * - ``tvr_dl_cal``
     - large
     - 6,294
     - 72%
     - +235.5 (+1560.4)
     - +64.3 (+64.3)
     - +356.2 (+1935.8)
     - +6.0 (+6.0)
     - pass
   * - ``tvr_sync``
     - large
     - 191
     - 12%
     - +401.4 (+2122.4)
     - +74.0 (+74.0)
     - +437.6 (+2220.4)
     - +9.9 (+9.9)
     - pass
   * - ``tvr_dpwm_ontime``
     - large
     - 1,994
     - 51%
     - +406.8 (+1145.2)
     - +67.3 (+70.5)
     - +565.1 (+1750.2)
     - +8.7 (+8.7)
     - pass
   * - ``tvr_dpwm_timebase``
     - large
     - 1,428
     - 64%
     - +530.3 (+1607.0)
     - +57.1 (+57.1)
     - +698.9 (+1969.1)
     - +3.7 (+3.7)
     - pass
   * - ``tvr_dpwm_terms``
     - large
     - 3,997
     - 70%
     - +491.4 (+1548.5)
     - +58.7 (+58.7)
     - +655.3 (+1942.3)
     - +3.3 (+3.3)
     - pass
   * - ``tvr_dpwm_edge``
     - large
     - 10,861
     - 50%
     - +211.7 (+718.5)
     - +58.9 (+58.9)
     - +567.4 (+1537.3)
     - +4.8 (+4.8)
     - pass
   * - ``tvr_dpwm_phase``
     - large
     - 3,215
     - 49%
     - +266.2 (+905.2)
     - +49.6 (+55.8)
     - +358.9 (+1639.8)
     - +4.0 (+4.0)
     - pass

``tvr_regs`` of the large build fails slow-corner setup by 152.5 ps on the
paths from its bus inputs. A board input needs about 300 ps of delay at the
fast corner for the block's 350 ps latency, and ``syn/port_pad.tcl`` sizes the
chain at each port by the shortest path from it, which runs into the write-data
or access register with no logic on the way. The same chain then lies in front
of the address decode and the read multiplexer (``i_paddr`` to ``o_prdata``)
and of the write checks (``i_pwdata`` and ``i_paddr`` to the write strobe,
``o_pslverr`` and ``o_coef_sel_due``), which are registered in the setup
phase. The chain takes about 1,180 ps at the slow corner and the logic behind
it about 650 ps, against about 1,690 ps that the input budget leaves, so 26
register inputs miss, the worst at ``o_coef_sel_due`` (-152.5 ps) and
``o_prdata`` (-136.1 ps). One coefficient output (``o_coef_bank1[136]``)
misses by 20.0 ps behind the hold buffers that bring it to its -100 ps
minimum. These paths have 70 to 135 ps of fast-corner hold slack to spare
after routing, against 35 to 39 ps on the direct paths, so hold delay placed
at the access and write-data registers instead of at the port would shorten
them. That change to the port chain was not made. The four-phase ``tvr_regs``
has the same bus paths with fewer registers behind them and passes with
+5.9 ps.

The register file registers an accepted write and its data at the edge that
ends the setup phase (``wr_r`` and ``wdata_r``). Every internal write takes its
strobe and data from these registers, and so do ``o_vid_wr``,
``o_vid_wdata``, the ``TUNE_CTRL`` fields of ``o_tune_cfg``, the fault clears
and the tuning start and abort, which leave the unit in the access phase. A
write still lands at the edge that ends its access phase, so the cycle of a
write and the unit ports are unchanged, and no bus input crosses the unit to a
register in another unit. The address decodes straight to one bit per
register (``decode_hit`` in ``tvr_regs_sel_pkg``), and ``tvr_regs_read`` forms
the read data as an AND-OR of one slot per register under that one-hot select.
The read data is gated by a hit of the decode alone, not by the error checks,
and the ``ENERGY_HI`` latch of an ``ENERGY_LO`` read and the ``COEF_SEL`` flag
for the compensator (``o_coef_sel_due``) take their register's bit of the
one-hot select.

``tvr_dl_cal`` has a board input on nearly every port, and their hold delay for
the block's latency more than doubles its cells, so its floorplan is set to a
core utilisation of 20% (``CORE_UTILIZATION``), and the table gives the
utilisation after layout, with the hold buffers. The hold buffers of the bus inputs of the four-phase ``tvr_regs`` and the
chains of the twelve-phase converter inputs of ``tvr_adc_fe`` congest the
global router at a 45% core, so these units get 30% and 25%, and the
twelve-phase ``tvr_regs`` keeps its 28% core for its pins (``syn/config.mk``).

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls BUILD=small`` simulates the netlist of ``make synth BUILD=small``
(``1_2_yosys.v``) in Icarus with the ASAP7 cell models of the flow and the
testbench ``dv/gls/tvr_gls_tb.sv``. The models need no change. Icarus ignores
their timing checks and connects the delayed clock and data of each flop to the
pins, and the three paths it cannot read belong to a flop with asynchronous set
and reset that the netlist does not use.

Every flop and every input starts at X. Reset is held for 8 cycles with every
other input still X, and every output must then be low. From the first cycle
after reset every output port must be known at every falling edge to the end of
the test, while address, write data and every converter and measurement input
stay X whenever they are not valid. The test then:

- reads register slots of the small build, every per-phase slot of
  ``IOFFSET`` and ``IGAIN`` and the tuner's registers among them, and checks
  their reset values against :doc:`interface`;
- writes and reads back registers, with bits outside the fields, a shadowed
  register, a coefficient of the idle bank and a per-phase register;
- checks ``o_pslverr`` and an unchanged value for a read-only register, an out
  of range value, the bank in use, a misaligned address, a partial strobe, an
  unmapped address, an index past 11 and a phase the build lacks;
- enables the rail in open loop at a quarter duty with lines that answer 40
  taps per clock and an error ADC that returns zero, and counts the turn-ons of
  every phase over four periods of soft start, with both enables of a phase
  never high together.

``make gls BUILD=small`` passes on the netlist of this revision: every
output low in reset and known after it, the register checks done at cycle 437,
soft start 512 cycles after the enable, and 4 high-side turn-ons of every phase
in 4 periods.

Synthesis
~~~~~~~~~

``make synth`` synthesizes the controller flat and times it at the slow corner
at 425 MHz, with every register at the block's clock latency of 350 ps and the
board ports at the controller's clock pin. The cell count, the flop count and
the setup WNS are printed at the end of its timing step. Both builds meet
setup on this revision:

- small build: 122,367 cells, 13,390 flops, setup WNS +423.7 ps, TNS 0;
- large build: 223,369 cells, 26,423 flops, setup WNS +423.7 ps, TNS 0.

On both builds the worst setup path is the route of an ``i_ocp_flag`` to its
first synchronizer flop against its 470.6 ps bound. On the small build the
rate comparisons of ``tvr_transient`` follow (+469.3 ps), then the set select
of the compensator into its products (+474.5 ps). On the large build the rail
state of ``tvr_setpoint`` through the compensator's restart into its product
register follows (+529.1 ps). The hold WNS that ``make synth`` prints with an
ideal clock, -334.1 ps on both builds, lies on the board inputs, whose hold
delay for the block's latency comes from layout.

Measured figures
~~~~~~~~~~~~~~~~

The simulation figures of this revision come from one clean-clone ``.ci/run``
(``make check``) of its RTL, whose test logs give them. The first table lists
each simulation figure with its target and the make target and tests that
measure it, and the results table of the README gives the measured values per
build. The second table gives the proof, coverage, mutation, synthesis and
gate-level results. The layout figures are in Unit results above. A fine step
(fs) is 1/32 of a clock, 73.5 ps at 425 MHz.

Targets are the requirements' own figures. Where the requirements give no
figure, the row says so, and a limit that a test sets is labelled as the test's
limit.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Figure
     - Target
     - Make target (test)
   * - Edge placement, open loop, every built phase at 1 MHz, lines at 40 taps
       per clock and the other line sets
     - within 1 fine step
     - ``make test`` (``ref_edge_ol_40``, also ``_63``, ``_frac``, ``_mixed``)
   * - Edge matrix, N = 1, 2, 3, 4, 6, 8, 12 at 250 kHz, 1 MHz and 2 MHz (small
       build N = 1 to 4), lines at 40, 63 and drifting
     - within 1 fine step, spacing within 1 fine step
     - ``make test`` (``ref_edge_matrix_40``, ``_63``, ``_drift``)
   * - Delay-line calibration while the lines drift, and counts out of range
     - fine codes rescaled without moving an edge, edges within 1 fine step
     - ``make test`` (``sys_cal_drift``, ``sys_cal_drift_late``,
       ``sys_cal_range``)
   * - Minimum on and off clamps, edge across the period boundary, tap wrap
     - within 1 fine step
     - ``make test`` (``ref_clamps``, ``ref_edge_wrap``)
   * - Pulse skipping below the minimum on-time in diode emulation
     - every skip as the reference model, edges within 1 fine step
     - ``make test`` (``ref_pulse_skip``)
   * - Dither of the modulated high-side edges
     - mean edge on the unrounded time, no figure in the requirements (test
       limit 0.1 tap for each phase's mean)
     - ``make test`` (``ref_dither``, ``ref_dither_dual``)
   * - Add and drop between every pair of counts, low and high duty
     - within 1 fine step, one pulse per period
     - ``make test`` (``sys_add_drop_low``, ``_high``)
   * - Phase added back at the next commit under its own dropped 250 kHz pulse,
       periods shortened to 1 and 2 MHz
     - within 1 fine step, one pulse per period
     - ``make test`` (``ref_readd_short``)
   * - Edge placement, DPWM unit, 250 kHz to 2 MHz
     - within 1 fine step
     - ``make test`` (``dpwm_unit``)
   * - Compensator against SciPy ``lfilter``, 100,000 samples per run, PID,
       slow pole, close poles, Type III with an integrator at z = 1
     - at most 2 LSB
     - ``make test`` (``comp_unit``)
   * - Compensator in its unit testbench, samples as close as one cycle apart,
       clamps and clears
     - 24-bit state with saturation and anti-windup, one sample every 17 cycles
     - ``make test`` (``comp_unit``)
   * - Coefficient bank switch
     - between two samples, never inside one
     - ``make test`` (``comp_unit``)
   * - Tuned set, switches between banks and tuned copies
     - one copy of one set for every term of a sample
     - ``make test`` (``comp_unit``)
   * - Tuner convergence from half and twice the crossover gain at 1 MHz on
       one, half and every phase, at 2 MHz and 250 kHz, and in phase mode from
       both banks
     - ``|T|`` within 1 dB of unity at the injection frequency by the loop
       model, margin within 5 degrees of ``TUNE_PM_TARGET`` in phase mode
     - ``make test`` (``tune_gain_*``, ``tune_phase_*``)
   * - Load step of 5 A per phase in 200 cycles at 1 MHz, responder off, before
       and after tuning from half the crossover gain
     - none in the requirements
     - ``make test`` (``tune_load_step``)
   * - Tuner start checks, abort causes, ``COEF_SEL`` lock and register errors
     - the outcome given in the specification, no figure in the requirements
     - ``make test`` (``tune_ctl_*``)
   * - Tuner measurement and coefficient engine in their unit testbenches
     - CORDIC magnitude within ``2^-12`` plus 1 LSB, angle within 4 LSB;
       numerators by the formula of Knobs and the tuned set
     - ``make test`` (``tune_meas_unit``, ``tune_engine_unit``)
   * - Error-ADC valid to duty latch, every used sample
     - at most 16 cycles
     - ``make test`` (``comp_unit``, ``ref_latency``, ``ref_sample_replace``)
   * - Setpoint ramp 800 to 900 mV at ``VID_SLEW`` 20, and ramps up, down and
       retargeted by DVFS
     - 10 mV/us in 0.5 mV codes, ``RAMP_DONE`` when the last code lands
     - ``make test`` (``main_bringup``, ``ref_ramp``)
   * - Fault to all gates low (OVP, UVP, OTP, OCP count, average OCP)
     - within 4 cycles
     - ``make test`` (``prot_*_timing``, ``prot_ocp_count``)
   * - Cycle-by-cycle OCP to high side off
     - within 3 cycles of the comparator flag
     - ``make test`` (``prot_ocp_cycle``)
   * - Fault log
     - first fault, its phase and its time stamp
     - ``make test`` (``prot_fault_log``)
   * - Regulation at 800 and 900 mV
     - none in the requirements (test limit +/-10 mV)
     - ``make test`` (``main_bringup``)
   * - Load line 0.8 mOhm at 180 A (large build) and 60 A (small build)
     - 0.8 mOhm on the filtered total current, no accuracy given (test limits:
       droop within one code of the figure from ``ITOTAL``, ``ITOTAL`` within
       3% of the plant, output within 10 mV)
     - ``make test`` (``main_bringup``)
   * - Error-ADC strobes at every active phase start, 2 MHz
     - one sample per phase edge, up to 24 MS/s
     - ``make test`` (``ref_latency``)
   * - Current-ADC offset and gain correction
     - offset and gain correction, no accuracy given (test limit 3%)
     - ``make test`` (``main_bringup``)
   * - Current-ADC blanking after each edge, saturation flags (``ISAT``)
     - every strobe as the blanking rule gives, ``ISAT`` of the saturated phase
       alone
     - ``make test`` (``adc_blank_*``, ``adc_sat_*``)
   * - Current sharing, +/-10% DCR and L mismatch, recommended balancer
       settings
     - +/-5% within 200 us
     - ``make test`` (``sys_share``)
   * - Balancer trims
     - the trims sum to zero
     - ``make test`` (``sys_bal_trim``, every test)
   * - Telemetry windows and energy count
     - windowed averages, minimum and maximum, 48-bit energy
     - ``make test`` (``sys_telem``, ``sys_energy_carry``)
   * - Load step of 10 A per phase in 200 cycles and release, responder off and
       on at the reset settings
     - none in the requirements (the test's 10 mV band only times the recovery)
     - ``make test`` (``prot_load_step``)
   * - Full-load release in 2 us, 30 to 5 A per phase
     - none in the requirements (test limits: with braking, no error sample at
       the reset OVP level of 100 mV, and back within 10 mV in 60 us)
     - ``make test`` (``prot_load_step``, ``resp_brake``)
   * - Load step of 60 A and its release
     - acted on within two error samples
     - ``make test`` (``resp_detect``)
   * - Responder overlap width and handback
     - bounded pulse width, no integrator bump at handback
     - ``make test`` (``prot_load_step``, ``resp_brake``)
   * - Responder ending rule on forced error sequences, faults, OCP, commits
       and full-load ramps
     - the specification's rule, every action as the reference model gives it
     - ``make test`` (``resp_end_*``)
   * - UVP on an output held below the power-good window after soft start
     - none in the requirements (the specification's bound, the arming time
       plus the debounce)
     - ``make test`` (``uvp_arm_*``)
   * - Output from ``RAMP_DONE`` on, ``SS_SLEW`` 100, 3 A and 15 A per phase
     - none in the requirements (test limit +/-10 mV, the band of
       ``main_bringup``)
     - ``make test`` (``sag_softstart``)
   * - Shortest on and off interval of each switch
     - none in the requirements (the specification's bounds in Shortest switch
       intervals in ``doc/architecture.rst``, never under one clock less one
       tap)
     - ``make test`` (``gate_*`` and every test)
   * - Minimum on-time while a phase is shed, each count down to 1 and back
     - within 1 fine step, one pulse per period
     - ``make test`` (``sys_ton_min_shed``)
   * - OCP on the phase being dropped, flag high across the commit
     - within 3 cycles of the flag
     - ``make test`` (``prot_ocp_drop``)
   * - DVFS request during soft start
     - the outcome given in the specification, no figure in the requirements
       (test limit +/-10 mV)
     - ``make test`` (``main_dvfs_softstart``)
   * - DVFS request racing an APB ``VID_TARGET`` write
     - the outcome given in the specification, no figure in the requirements
     - ``make test`` (``main_dvfs_race``)
   * - Bank switch in the same sample as a transient entry
     - the outcome given in the specification, no figure in the requirements
     - ``make test`` (``prot_coef_transient``)
   * - The proof properties as assertions in simulation
     - each property also as concurrent SVA run in Verilator
     - ``make test`` (every test)
   * - Random register, DVFS, load, fault and reset traffic, fixed seeds
     - within 1 fine step, fault to gates low within 4 cycles
     - ``make test`` (``sys_random_mix``, ``sys_random_faults``,
       ``main_rst_random``)
   * - Reset in mid-traffic and an access in the first cycle after it
     - the outcome given in the specification, no figure in the requirements
     - ``make test`` (``main_rst_traffic``, ``main_rst_first_cycle``,
       ``main_rst_random``)
   * - Restart after OVP into an output above the target, light load and no
       load
     - none in the requirements (test limits: no second fault, output within 10
       mV of the reference from 40 us into run)
     - ``make test`` (``prot_restart_above_light``, ``_noload``)
   * - Restart after OVP into a charged output with ``FF_GAIN`` 0, and a soft-
       start target written below the output
     - the specification's rule: diode emulation, the output discharged by the
       load alone, so OVP may latch again below ``C * dV/dt``
     - ``make test`` (``sag_restart_ffgain0``, ``sag_target_below_output``,
       ``sys_random_faults_s25``, ``_s36``)

The figures below stand on this revision.

.. list-table::
   :header-rows: 1
   :widths: 24 20 38 18

   * - Figure
     - Target
     - Measured
     - Make target
   * - Interlock and dead time of the output stage (``tvr_dpwm_phase``), all
       inputs free
     - never both switches on, dead time kept
     - proved (abc pdr, unbounded, small build): the high-side and low-side
       enables are never high together, and each turn-on comes at least the
       programmed dead time after the other switch's turn-off, measured in fine
       time before tap conversion. A scheduled low-side turn-on is measured
       from the committed high-side turn-off, and any other low-side turn-on
       from the edge where the high-side enable fell. A scheduled low-side
       turn-on whose gap covers ``DT_FALL`` is made at its own edge
       (``a_ls_on_when_due``), a moved high-side turn-off comes only with the
       dither carry on a line above 63 taps per clock, and a low-side
       turn-off is never moved. The ``cover`` task reaches a paired turn-on
       after a moved turn-off. The ``pins`` task of ``make formal-deep``
       checks the dead time in taps after a moved turn-off, bounded to 30
       cycles (smtbmc), because pdr does not finish on it. Under the load of
       ``make check`` it needs more than the 1,800 s time-out, so it is not in
       ``make formal``. The whole taps that dual-edge dither adds are not in
       the unbounded measure, so the dead time at tap level under dual-edge
       dither is checked in simulation only
     - ``make formal``
   * - Fault drives every phase off within 4 cycles and holds
     - proof
     - proved (abc pdr, unbounded, small build)
     - ``make formal``
   * - Shadow commits are atomic
     - proof
     - proved (abc pdr, unbounded, small build)
     - ``make formal``
   * - A tuning run ends within ``TUNE_TIMEOUT`` (``tvr_tune``), all inputs
       free but a constant ``TUNE_TIMEOUT`` and no ``START`` alone while busy
     - proof
     - proved (abc pdr, unbounded, small build) with ``TIMEOUT_SHIFT`` 2 and
       ``TUNE_TIMEOUT`` 3 and 1: busy lasts at most ``TUNE_TIMEOUT << 2``
       cycles, and a run that lasts exactly that long is covered
     - ``make formal``
   * - The compensator's set in use changes only between samples
       (``tvr_comp``), all inputs free
     - proof
     - proved (abc pdr, unbounded, small build): ``o_set_active`` keeps its
       value from the edge after a sample is accepted to the edge of its
       output. A sample that arrives while another is in progress is not
       followed, and every followed sample has its output or a clear within
       24 cycles
     - ``make formal``
   * - One pulse per period through add and drop, trailing and dual edge, pulse
       skipping free
     - proof, depth stated
     - bounded, 180 cycles (two periods of 1,700 fs, one count change), small
       build, every cover reached
     - ``make formal``
   * - The same over three periods, with a phase added back under its own
       dropped pulse and two count changes in a row
     - proof, depth stated
     - bounded, 232 cycles (three periods), every cover reached
     - ``make formal-deep``
   * - RTL coverage, small build
     - 90% of lines and branches, every test-plan cover point hit
     - lines 99.2%, branches 98.6%, 71 of 71 cover points
     - ``make coverage BUILD=small``
   * - Mutation check, 41 drawn faults
     - every fault caught, a survivor proved equivalent or at most two waived
     - 38 killed, M09 and M25 proved equivalent with eqy, M37 waived, none
       survived or gone
     - ``make mutants BUILD=small``
   * - Synthesis, large build, slow corner, 425 MHz
     - no negative slack
     - 223,369 cells (26,423 flops), setup WNS +423.7 ps, TNS 0, worst path
       the route of ``i_ocp_flag`` against its bound
     - ``make synth``
   * - Synthesis, small build, slow corner, 425 MHz
     - no negative slack
     - 122,367 cells (13,390 flops), setup WNS +423.7 ps, TNS 0, worst path
       the route of ``i_ocp_flag`` against its bound
     - ``make synth BUILD=small``
   * - Gate-level simulation of the small-build netlist
     - passes one top-level test, every control output known from X out of
       reset
     - pass: every output low in reset and known after it, the register
       checks done at cycle 437, soft start 512 cycles after the enable, and
       4 high-side turn-ons of every phase in 4 periods
     - ``make gls BUILD=small``

Test counts
~~~~~~~~~~~

A known issue in ``dv/tests.list`` runs but does not fail ``make test``, unless
it crashes, times out or ends without a verdict. ``dv/tests.list`` holds 191
rows for the small build and 189 for the large build. Of these,
``sag_softstart`` is a known issue on both builds and ``resp_end_forced`` on
the small build. In ``make check`` the small build's tests run on the
testbenches of ``make coverage``, which judge them as ``make test`` does. The
clean-clone ``.ci/run`` of this RTL gave these counts. Each known issue ended in
a failing verdict of the kind that its entry under Known issues describes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Build
     - Rows
     - Passed
     - Failed
     - Known
   * - small
     - 191
     - 189
     - 0
     - 2
   * - large
     - 189
     - 188
     - 0
     - 1

CI run time
~~~~~~~~~~~

``make check`` starts ``make formal`` at once and every other step after the
lint and elab of its build. The steps of the two builds, the mutation check and
the proofs run side by side, and every testbench compile draws from one pool of
``CHECK_JOBS`` make jobs, one per core by default. A generated
test file takes up to 2.7 GB at -O0, so a job count per build would let three
builds start more of them than the memory holds. The mutation check builds its
schemata testbench without the test families that hold none of its rows'
tests, and each row starts as soon as the baselines of its own tests are in.
``.ci/run`` needs GNU Make 4.4 or later, because only its named-pipe job pool
reaches the builds that the mutation runner starts from Python.

A clean-clone ``.ci/run`` of this revision with an empty ``HOME`` passed in
2,187 s on the 8-core machine with nothing else running. The table gives the
time of each step and the time from the start at which it ended. The large
build's testbenches, ready 1,580 s after the start, and its tests set the
total, so the run misses the half-hour aim by 387 s and the ten-minute aim.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Time (s)
     - Ended after (s)
   * - Lint and elab, small build
     - 3
     - 3
   * - Lint and elab, large build
     - 5
     - 5
   * - ``make formal``
     - 143
     - 143
   * - Mutation check
     - 780
     - 783
   * - Small build's testbenches, with coverage counters
     - 1,281
     - 1,284
   * - Large build's testbenches
     - 1,570
     - 1,580
   * - Small build's tests and coverage report
     - 427
     - 1,738
   * - Large build's tests
     - 607
     - 2,187

Known issues
~~~~~~~~~~~~

Where an item names a test, that test is a known row of ``dv/tests.list``,
which runs in ``make test`` without failing it. The README gives each item
in one line.

``sag_softstart`` (both builds). Right after soft start at ``SS_SLEW`` 100 the
output lags the ramp at ``RAMP_DONE`` and dips below the reference shortly
after, outside the band of ``main_bringup``. The cause is the end of the
charging current, which acts as a load release on the test compensators
(Start-up state in :doc:`architecture`). No RTL signal departs from the
specification.

``resp_end_forced`` (small build). After the forced overlap on a saturated
error at 1 A per phase, with OVP and UVP masked, the rail keeps swinging by
about 300 mV for over 1 ms, and the responder overlaps from the step-up rate on
nearly every swing back through the reference. The next forced case then never
finds both rules armed and cannot start. Every action up to that case matches
the reference model. The swing was not traced to an RTL departure, and the
specification does not say whether the rules may sustain it.

Layout sign-off. ``tvr_regs`` of the large build misses slow-corner setup by
152.5 ps in ``make pnr``, because the hold chain that each bus input gets at
its port for the block's latency is sized by the direct path into the access
and write-data registers and also lies in front of the address decode, the
read multiplexer and the write checks. One coefficient output misses by
20.0 ps behind its hold buffers. Both are described under Unit results.

The history product (32 by 13 bits) and ``b0*x`` (32 by 8 bits) of the
compensator each take one stage, wider than the 16 by 16 budget. Both builds
meet setup in ``make synth`` with them.

Mutation row M37, the reset value of ``last_r`` in ``tvr_tune_meas``, is
waived as equivalent by construction without a proof. The flop is loaded at
every sample that can set ``acc_en_r``, and ``window_end`` reads it only with
``acc_en_r``.

Proof depth. The one-pulse-per-period proof in ``make formal`` is bounded at
two periods of a quarter-size period and one count change. The three-period
tasks of ``make formal-deep`` (232 cycles) reach a phase added back under its
own dropped pulse. They run outside CI, with a limit of two hours per task.
The one-pulse proof has no unbounded form, because abc pdr does not finish on
its harness. The dead time at tap level with dual-edge dither is checked in
simulation only, because abc pdr does not finish on it either.

Mutation scripts. The two files hold 748 lines against the aim of about 600.
Every remaining part carries a rule of the mutation table or an option the
Makefile uses. A shorter version would drop the own-copy fallback for rows
that take no run-time selection, the compensator test's own build, or the draw
rules that decide which lines a new draw picks.

Limits of the verification
~~~~~~~~~~~~~~~~~~~~~~~~~~

These items are test limits, unmeasured cases and an open question of the
specification, not faults.

- At one active phase the error strobe falls on the phase's own leading edge,
  so the start of an overlap on a load step does not show at the gates.
  ``resp_steps_one`` checks its end at the unit port and the compensator only,
  and ``resp_ovl_width`` delays the capture to see it.
- The reference model does not model ``STATUS.RAMPING``, so it counts every
  target write and DVFS request, and no test that compares the responder
  against it ramps in run.
- The ``resp_no_false_*`` tests check that the reset levels and rates of the
  responder give no false trigger, but they do not measure the margin to one.
- A start from 0.95 V at ``SS_SLEW`` 100 is not in the test list. It can
  undershoot by more than the UVP level after entering run, and the cause is
  not traced.
- The compensator resumes at the end of a braking blank while a phase may stay
  tri-stated up to one period. At 250 kHz on twelve phases
  (``resp_brake_slow``) the duty can rise well above its held value after the
  hold, for which the specification sets no limit.
- Two tests of the small build pass with little room, which was traced to the
  plant and the programmed compensator with the RTL as specified.
  ``main_loop_release`` passes its no-kick check narrowly, because the
  derivative term of ``main_comp_n4.txt`` adds to the duty while the output
  still recovers. ``prot_hiccup_restart`` comes close to its 3 A limit,
  because the start-up duty of the ``FF_GAIN`` rule leaves out the dead-time
  volt-seconds.
- ``gate_mode_sweep`` and ``gate_mode_phases`` arm the reference model only in
  their two timing sets inside the exact-placement bounds. The other three
  sets run under the interval checks, the assertions and the tests' own
  pulse-count and low-side order checks.
- The structural period check of the ``sys_`` tests assumes that a dropped
  phase's low side turns off at ``S + 16*P``. After an early add-back the low
  side belongs to the new pulse, so a ``sys_`` test of that case would fail
  wrongly. No ``sys_`` test reaches it, and ``ref_readd_short`` checks it
  against the reference model.
- ``main_ss_settle`` and ``main_ss_matrix`` read internal signals of the block
  (``ramp_done_evt``, ``rail_state``, ``uvp_armed``) as well as its ports. They
  take the cycle of the ramp end, the run entry and the UVP arming from those
  signals.
- The test processes of the top-level testbench are compiled without C++
  optimization, because Verilator inlines every test task into one function
  per test family and an optimized build of those takes over 20 minutes. The
  RTL and the models are compiled at -O2.
- During soft start the load line lowers the reference by the charging
  current, and the reference steps back when the ramp ends. The specification
  does not say whether this is intended, so it is an open question of the
  specification rather than a fault.
