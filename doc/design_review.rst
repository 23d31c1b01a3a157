Design findings
===============

Each finding below is a fault of the design, shown by a worked failing case,
and the specification carries every fix. The test column names the test,
assertion, proof or run that covers the finding, and the status is that of its
rows in ``dv/tests.list``. The small build has 4 phases and the large build 12.
A test runs on both builds unless its row names one build.

.. list-table::
   :header-rows: 1
   :widths: 4 24 7 25 24 16

   * - #
     - Fault
     - Severity
     - Fix
     - Test or run
     - Status
   * - 1
     - A smaller on-time moves a trailing edge behind its commit cycle, so an
       equality match never fires and the high side stays on.
     - high
     - Recompute the edge every cycle, commit at the first cycle it lies within
       ``COMMIT_LEAD``, place a late edge at commit plus ``COMMIT_LEAD``.
     - ``dpwm_unit``, ``ref_duty_steps`` (trailing edge, 123 turn-offs
       placed at ``c + COMMIT_LEAD`` on the large build and 41 on the small
       build), ``ref_edge_dual`` (dual edge), ``a_max_on``
     - pass in open loop. Closed-loop steps are not covered: every test that
       arms the model starts in open loop, and the closed-loop random
       traffic runs without the edge checker
   * - 2
     - ``COMMIT_LEAD`` of about 4 against 9 stages behind the commit, so edges
       reach the gate 5 cycles late.
     - high
     - Everything up to the absolute edge time runs ahead of the commit.
       ``COMMIT_LEAD`` is the stage count from commit to output register.
     - ``a_commit_lead`` in the DPWM, ``ref_edge_ol_*``
     - pass
   * - 3
     - A period change scales a pulse in flight by the new period, doubling or
       halving it.
     - medium
     - A pulse in flight keeps the last on-time of its own period.
     - ``dpwm_unit`` period change, ``ref_period_change``
     - pass
   * - 4
     - Adding a phase at high duty delayed the new leading edge, and the phase
       never regained its offset.
     - medium
     - Leading edges sit exactly on the new offset. The old pulse's trailing
       edge is clamped to keep the minimum off-time.
     - ``dpwm_unit`` drop and add at high duty, ``ref_period_change`` (S'
       clamp), ``sys_add_drop_*``, ``a_lead_per_period``, proof
       ``tvr_one_pulse``
     - pass, proof bounded (two periods in ``make formal``, three in
       ``make formal-deep``)
   * - 5
     - A 12 to 6 drop halves the summed current, steps the load-line
       reference and trips the transient responder.
     - high
     - The total sums every built phase, and shed phases stay sampled.
     - ``sys_drop_loadline`` (12 to 6 on the large build, 4 to 2 on the
       small build), ``adc_blank_*`` (every shed phase strobed once per
       period under the blanking rule, at 1, half and every phase)
     - pass
   * - 6
     - A restart into a charged output starts the reference at 0, trips OVP
       and blanks the high sides, so every retry fails.
     - high
     - Soft start searches for the output level with phases tri-stated and
       ramps from it, with OVP, transient and synchronous rectification masked
       until the first step. UVP is masked for the whole soft start and arms
       only in run (finding 19).
     - ``main_prebias`` (0, 0.6 and 0.95 V), ``main_prebias_search``,
       ``prot_hiccup_restart``, and above ``BOOT_VID`` ``prot_prebias_high``,
       ``prot_restart_above_light`` and ``prot_restart_above_noload``
     - pass, with a thin current margin in ``prot_hiccup_restart`` on the
       small build (see Limits of the verification in the verification notes)
   * - 7
     - A blank or fault that ends inside a scheduled pulse leaves a runt pulse.
     - medium
     - After an override that turned the high side off, the phase waits for
       its next scheduled leading edge.
     - ``dpwm_unit`` override release, ``prot_ocp_cycle``, ``gate_release``,
       ``a_hs_on_min`` (trailing edge)
     - pass
   * - 8
     - Whole-count calibration and whole-step offsets spend the one-step edge
       budget before the delay line.
     - high
     - Lines of 40 to 63 taps per clock, counts with 6 fraction bits, 4
       sub-fine bits down to the tap conversion, a drift bound between visits.
     - ``ref_edge_matrix_40``, ``_63`` and ``_drift`` at 250 kHz, 1 MHz and
       2 MHz (N = 1 to 4 on the small build, N = 1, 2, 3, 4, 6, 8 and 12 on
       the large build), ``sys_cal_drift``. ``ref_edge_ol_40``, ``_63``,
       ``_frac`` and ``_mixed`` run 1 MHz at the full count only
     - pass
   * - 9
     - OVP took 5 flops from capture to gate, one over budget.
     - high
     - The latch sets straight from the qualified condition on the first
       capture register. The log is captured in parallel.
     - ``prot_ovp_timing``, ``prot_uvp_timing``, ``prot_otp_timing``,
       ``prot_ocp_count``, proof ``tvr_fault_off``, ``a_fault_off`` (the
       last edge, from the fault input of each phase to its gates)
     - pass, proof unbounded
   * - 10
     - A transposed compensator with 24-bit state misses the 2 LSB target.
     - high
     - Direct form I with 24-bit output history and one rounding per sample.
     - ``comp_unit`` against SciPy, including a pole at 0.999
     - pass

Specification cases
-------------------

Each of these cases is settled in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 24 7 25 24 16

   * - #
     - Fault
     - Severity
     - Fix
     - Test or run
     - Status
   * - 11
     - The compensator integrates while the rail is off, so a restart begins at
       full duty.
     - high
     - The compensator is cleared while the rail is off, searching, waiting for
       calibration or in a fault, and holds the start-up duty (Start-up state
       in :doc:`architecture`).
     - ``comp_unit`` clear case, ``prot_windup``, ``prot_hiccup_restart``
     - pass
   * - 12
     - Before its first calibration a line runs at scale 32, so real dead time
       is up to half the programmed value.
     - high
     - The rail waits until every built line has an in-range scale.
     - ``prot_cal_wait``
     - pass
   * - 13
     - In auto mode a full-load step from one phase cannot be met, and UVP
       trips.
     - high
     - A step-up in auto mode overlaps every built phase and sets the pending
       count to ``N_PH`` at once.
     - ``prot_auto_step``, ``sys_step_up_auto``
     - pass
   * - 14
     - A bank switch mixes old-bank history products with a new-bank ``b0``.
     - high
     - The bank is sampled when the partial sum starts and serves every term.
     - ``comp_unit`` bank switch cases, ``prot_coef_transient``
     - pass
   * - 15
     - The early commit cancels old-period pulses that start after it.
     - high
     - Committed values apply only to pulses whose leading edge is in the new
       period.
     - ``dpwm_unit``, ``a_lead_per_period`` in every simulation
     - pass
   * - 16
     - A restart above ``BOOT_VID`` ramps down and never leaves pre-bias, so
       OVP stays masked.
     - medium
     - Pre-bias ends at the ramp's first step in either direction, or at once
       with no step.
     - ``prot_prebias_high``
     - pass

Integrated block
----------------

These cases concern the integrated block and its random tests. Each fix is in
the specification, the RTL and the reference model together,
except where the status says otherwise. Rows 23 to 27 are the causes of the
failing seeds of finding 18 and take its severity.

.. list-table::
   :header-rows: 1
   :widths: 4 24 7 25 24 16

   * - #
     - Fault
     - Severity
     - Fix
     - Test or run
     - Status
   * - 17
     - The last pulse of a phase dropped in dual-edge mode with ``DT_FALL``
       above half of ``TOFF_MIN`` turns its low side on after its own
       turn-off at ``S + 16*P``, a low-side pulse under one clock.
     - high
     - The shortest on and off interval of each switch is given for every
       mode and event, with the two-edge rule of the output stage (Shortest
       switch intervals in :doc:`architecture`). No register combination is
       refused for being short (Legal register combinations in
       :doc:`interface`).
     - the edge checker's interval and two-edge checks on every pulse of every
       top-level test, ``a_hs_two_edge``, ``a_ls_two_edge``,
       ``a_hs_on_min``, ``a_hs_off_min``, ``a_ls_on_min`` and
       ``a_ls_off_min`` in ``tvr_dpwm_phase``, the reference model,
       ``sys_random_mix_2``, ``gate_dual_drop_de``, ``gate_dual_drop_sync``,
       ``gate_release``, ``gate_limits_te``, ``gate_limits_dual``,
       ``gate_mode_sweep``, ``gate_mode_phases``
     - pass. ``gate_mode_*`` arm the reference model in two of their five
       timing sets
   * - 18
     - Further seeds of the random tests fail on cases that the fixed seeds
       do not reach.
     - high
     - ``sys_random_mix``, ``sys_random_faults`` and ``main_rst_random`` run
       on 20 further seeds per build outside CI. A seed that reaches a new
       case is kept as a named row of ``dv/tests.list`` with its cause.
     - ``make test-run ONLY=sys_random_mix,sys_random_faults,main_rst_random
       SEEDS=3-22`` on both builds, and seeds 23 to 36
     - pass. The list keeps one or two seeds per cause (findings 23 to 27),
       some on one build only, and every kept seed passes
   * - 19
     - An overload that holds the output below the power-good window after
       soft start never arms UVP.
     - high
     - UVP arms in run at the first in-window sample or at the end of the
       arming time, whichever comes first (Protection in
       :doc:`architecture`). ``UVP_ARM`` sets the time and resets to 42.
     - ``uvp_arm_overload``, ``uvp_arm_start_250k`` and
       ``uvp_arm_start_2m`` (one phase and every phase, from 0 V and from
       0.5 V), ``uvp_arm_timer``, ``uvp_arm_zero``, ``uvp_arm_write``,
       ``uvp_arm_window``, ``main_ss_matrix``
     - pass
   * - 20
     - At 3 A per phase the output dips 27 mV (small build) and 34 mV (large
       build) below the reference about 12 us after ``RAMP_DONE``.
     - medium
     - Traced with no RTL fault. The end of the soft-start charging current
       acts as a load release for the testbench compensators (Start-up state
       in :doc:`architecture`).
     - ``sag_softstart`` (3 A and 15 A per phase from ``RAMP_DONE``),
       ``main_ss_settle``
     - ``sag_softstart`` known on both builds. It holds the 10 mV band of
       ``main_bringup`` from ``RAMP_DONE`` on, and the specification sets no
       band for the first 40 us
   * - 21
     - A full-load release in 2 us reaches OVP, because the blanked phases
       keep their low sides on and each current falls at Vout/L.
     - high
     - Body braking: with ``TR_CTRL.BRAKE`` set (the reset value) a release
       blank turns both switches of every phase off (Body braking in
       :doc:`architecture`).
     - ``prot_load_step`` (braking off and on), ``resp_brake``,
       ``prot_tr_chatter``, ``gate_release``
     - pass. With the responder's level hold-off of 20 us after an action,
       the unbraked release takes one action on both builds
   * - 22
     - The reset step-up level lies 17 mV above the error after soft start on
       twelve phases, and a DVFS ramp at the fastest slew triggers the
       responder.
     - medium
     - New reset levels, rates and widths, a rise over the last sample spacing
       and over the last two, and no arming while the setpoint ramps
       (Transient responder, Arming and Reset settings in
       :doc:`architecture`). ``CTRL.TR_EN`` is clear after reset.
     - ``resp_no_false_start``, ``resp_no_false_dvfs`` and
       ``resp_no_false_phase`` with ``TR_EN`` set from the enable,
       ``resp_detect`` (60 A step within two samples, smaller deviation with
       the responder on than off), ``resp_steps_one``, ``_half`` and
       ``_all`` (the same at one, half and every phase), ``resp_ovl_width``
       (overlap bound at each count), ``prot_tr_chatter``
     - pass. The overlap width is finding 28. The tests run part of the
       cases of Reset settings: no start at 30 A, no ramp at 25 A and none to
       600 mV
   * - 23
     - A pulse of one edge (a high-side pulse at ``TON_MIN`` below 65, a
       low-side pulse between two dual-edge pulses with ``TOFF_MIN -
       DT_RISE - DT_FALL`` below 65) is left out by the block and expected
       by the reference model.
     - high
     - The reference model applies the runt-pair rule of finding 17 to every
       pulse, also after the interlock moves a turn-on.
     - ``sys_random_mix_s4``, ``_s10`` and ``_s27`` (the last two on the
       small build only), ``gate_dual_drop_de``, ``gate_dual_drop_sync``
     - pass
   * - 24
     - The first pulse of a parked phase added back in dual-edge mode is left
       out when the next commit shortens ``PERIOD``, and the reference model
       expects the next leading edge to turn a low side off.
     - high
     - The phase stays tri-stated until the leading edge of the pulse after
       it (Output stage in :doc:`architecture`), and so does the reference
       model.
     - ``sys_random_mix_s8``
     - pass
   * - 25
     - A commit from trailing edge with diode emulation to dual edge puts the
       last trailing pulse's low-side turn-on one edge after the leading
       low-side turn-off of the first dual-edge pulse, and the period loses
       its high-side pulse.
     - high
     - The pulse engines leave out an older low-side turn-on at or after the
       younger pulse's leading edge, and a dropped phase's turn-off at
       ``S + 16*P`` after the leading edge of the phase added back
       (Scheduled intervals and Which rule wins in :doc:`architecture`).
       ``a_older_ls_before_lead`` checks it.
     - ``sys_random_mix_s34``, ``dpwm_unit`` (trailing to dual edge),
       ``gate_mode_sweep``, ``gate_mode_phases``
     - pass
   * - 26
     - A restart after OVP, or after a reset in run, into an output still at
       820 to 950 mV latches OVP again during soft start, or enters run from
       zero start-up duty, sinks current and trips UVP.
     - high
     - A soft start above its target switches synchronously from the
       start-up duty of its start level once the compensator clear ends, so
       the phases discharge the output along the ramp (Setpoint and soft
       start in :doc:`architecture`). With ``FF_GAIN`` at 0 the start stays
       in diode emulation.
     - ``prot_restart_above_light``, ``prot_restart_above_noload``,
       ``sag_restart_ffgain0``, ``sag_target_below_output`` and
       ``sys_random_faults_s29`` on both builds, ``sys_random_faults_s11``,
       ``_s25``, ``_s35`` and ``_s36`` on the large build,
       ``sys_random_faults_s22``, ``_s25`` and ``main_rst_random_s23`` on the
       small build
     - pass. In ``sys_random_faults_s25`` (small) and ``_s36`` (large) the
       traffic had written ``FF_GAIN`` 0, read back at the restart, and OVP
       latched again below ``C * dV/dt`` as the specification allows, so the
       test accepts that second OVP and restarts with a nonzero ``FF_GAIN``
   * - 27
     - With the faults injected at half the phase count, the restart misses
       the 20 mV settling band or reaches UVP.
     - high
     - None in the block. The testbench compensators are tuned for one error
       sample per built phase, so ``sys_random_faults`` brings every phase in
       before a fault unless ``+FAULT_ANY_COUNT`` is given.
     - ``sys_random_faults_any_s6``, ``_any_s13`` (small build only)
     - pass on the small build with the start from above of finding 26, not
       traced further. The large build has no row for this finding
   * - 28
     - A width set by the count alone cannot serve both a 60 A step and the
       full-load step. With a width of ``216 / sqrt(n)`` cycles and no
       ending rule, the 60 A step on twelve phases rises 46.0 mV with the
       responder on against 30.5 mV off, and the full-load step from one
       phase in auto mode reaches UVP (Reset settings in
       :doc:`architecture`).
     - high
     - The overlap and blank end on the error with the width as bound. Each
       action ends at the first capture past the error peak (2 mV margin) or
       at ``TR_OVL_WIDTH`` or ``TR_BLANK_WIDTH``, an action ended by the rule
       re-arms its own rule once, and ``TR_CTRL.TIMED`` keeps the fixed
       lengths (Ending rule and Reset settings in :doc:`architecture`). The
       reference model runs the rule edge by edge.
     - ``resp_end_forced``, ``resp_end_fault``, ``resp_end_ocp``,
       ``resp_end_commit``, ``resp_end_ramp``, and the model check in
       ``resp_detect``, ``resp_steps_*``, ``resp_ovl_width``, ``resp_brake``,
       ``resp_brake_slow`` and ``prot_load_step``
     - pass, except ``resp_end_forced`` (small), known. Every action of
       these tests matches the reference model in its detecting capture and
       its length at the unit port and, for overlaps, at the gates. On the
       small build the forced overlap on a saturated error leaves the rail,
       with OVP and UVP masked, in a swing of about 300 mV that the responder
       meets with an overlap on nearly every cycle for over 1 ms, so the
       next case cannot start. Not traced to an RTL departure

Compensator tuner
-----------------

These faults concern the compensator tuner. Each fix is in the specification
and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 24 7 25 24 16

   * - #
     - Fault
     - Severity
     - Fix
     - Test or run
     - Status
   * - A1
     - Gain mode on bank 1 ran on bank 0's denominator.
     - high
     - The tuned set is a whole set, with its denominator copied from the
       start bank. Writes to every coefficient the tuned set was built from
       are refused while a run is busy or the set is selected or in use.
     - ``tune_ctl_lock`` (gain-mode runs on each bank with unequal
       denominators, every coefficient of both banks written before, during
       and after each run, the denominator and numerator of every copy the
       compensator takes), ``tune_ctl_refuse``, ``tune_ctl_coef_sel``
     - pass
   * - A2
     - A run had no time limit. ``CTRL.EN`` cleared in mid-run stops the
       strobes, so the run stays busy for ever.
     - high
     - Start checks, aborts on ``CTRL.EN`` cleared, a soft start or a ramp,
       and ``TUNE_TIMEOUT``.
     - ``tune_ctl_refuse`` (every refusal cause), ``tune_ctl_abort_*`` (every
       abort cause, each ending with its cause, its interrupt and the bank of
       before), ``tune_ctl_abort_timeout`` (``TUNE_TIMEOUT`` 1, 3 and 12),
       proof ``tvr_tune`` ``timeout`` and ``timeout_one``
     - pass, proofs unbounded with ``TIMEOUT_SHIFT`` 2 and ``TUNE_TIMEOUT``
       3 and 1
   * - A3
     - Eight fraction bits in the tuned numerator broke the search on 12
       phases.
     - medium
     - Numerators carry 16 fraction bits.
     - ``comp_unit`` against SciPy at the new format, and gain-mode runs on
       twelve phases from half and twice the crossover gain (``tune_gain_*``)
     - ``comp_unit`` pass. ``tune_gain_half`` and ``tune_gain_twice`` on
       the large build start from 0.5 and 2 times the crossover gain and
       pass. Runs from 0.4 and 2.5 times are not in the suite
   * - A4
     - The serial engine rewrote the tuned set in use.
     - medium
     - A double buffer. The compensator takes a complete pending copy when a
       partial sum starts.
     - proof ``tvr_tune`` ``set`` (the set in use changes only while no
       sample is in progress), the port monitor of the ``tune_ctl_*`` tests
       (``i_tuned`` stable while offered, ``o_set_active`` stable inside
       every sample, every take with ``i_tuned_new`` and ``i_tuned_sel``)
     - pass, proof unbounded. The duty around each knob update is not
       checked by these tests
   * - A5
     - An abort by a ``COEF_SEL`` write contradicted itself.
     - medium
     - A ``COEF_SEL`` write aborts the run, and the written bank takes effect
       at the next partial sum. The refusal of coefficient writes follows the
       set actually in use.
     - ``tune_ctl_coef_sel`` (writes in mid-run in both modes, then to both
       banks), ``tune_ctl_coef_sel_knob`` (writes from 2 edges before to 2
       edges after the knob update), ``tune_ctl_coef_sel_sweep`` (writes
       from 3 edges before to 3 after the take of a first and a stepped copy)
     - pass. The compensator refuses a take while the write is in its access
       phase, and the tuned set comes into use only with a take, so neither a
       withdrawn copy nor an earlier one is used at the abort edge
