Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a worked failing case.
The plan and the specification carry every fix. The last column names the test,
assertion or run that covers the finding, or says that it has not landed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A smaller on-time moves a trailing edge behind its commit cycle, so an
       equality match never fires and the high side stays on.
     - high
     - Recompute the edge every cycle, commit at the first cycle it lies within
       ``COMMIT_LEAD``, place a late edge at commit plus ``COMMIT_LEAD``.
     - ``dpwm_unit`` and ``ref_duty_steps`` (101 edges placed at
       ``c + COMMIT_LEAD``), maximum on-time assertion
   * - 2
     - ``COMMIT_LEAD`` of about 4 against 9 stages behind the commit, so edges
       reach the gate 5 cycles late.
     - high
     - Everything up to the absolute edge time runs ahead of the commit.
       ``COMMIT_LEAD`` is the stage count from commit to output register.
     - lead assertion in the DPWM, ``ref_edge_ol_*``
   * - 3
     - A period change scales a pulse in flight by the new period, doubling or
       halving it.
     - medium
     - A pulse in flight keeps the last on-time of its own period.
     - ``dpwm_unit`` period change, ``ref_period_change``
   * - 4
     - Adding a phase at high duty delayed the new leading edge, and the phase
       never regained its offset.
     - medium
     - Leading edges sit exactly on the new offset. The old pulse's trailing
       edge is clamped to keep the minimum off-time.
     - ``dpwm_unit`` drop and add at high duty, ``ref_period_change`` (S'
       clamp), ``sys_add_drop_*``, ``a_lead_per_period``, the bounded
       one-pulse proof ``tvr_one_pulse``
   * - 5
     - A 12 to 6 drop halves the summed current, steps the load-line
       reference and trips the transient responder.
     - high
     - The total sums every built phase, and shed phases stay sampled.
     - ``sys_drop_loadline``
   * - 6
     - A restart into a charged output starts the reference at 0, trips OVP
       and blanks the high sides, so every retry fails.
     - high
     - Soft start searches for the output level with phases tri-stated and
       ramps from it, with OVP, transient and synchronous rectification masked
       until the first step.
     - ``main_prebias``, ``prot_hiccup_restart`` (known issue on the restart
       duty, see the README)
   * - 7
     - A blank or fault that ends inside a scheduled pulse leaves a runt pulse.
     - medium
     - After an override that turned the high side off, the phase waits for
       its next scheduled leading edge.
     - ``dpwm_unit`` override release, ``prot_ocp_cycle``
   * - 8
     - Whole-count calibration and whole-step offsets spend the one-step edge
       budget before the delay line.
     - high
     - Lines of 40 to 63 taps per clock, counts with 6 fraction bits, 4
       sub-fine bits down to the tap conversion, a drift bound between visits.
     - ``ref_edge_ol_40``, ``_63``, ``_frac``, ``_mixed``, ``sys_cal_drift``
   * - 9
     - OVP took 5 flops from capture to gate, one over budget.
     - high
     - The latch sets straight from the qualified condition on the first
       capture register. The log is captured in parallel.
     - ``prot_uvp_timing``, ``prot_otp_timing``, ``prot_ocp_count``, proof
       ``tvr_fault_off``
   * - 10
     - A transposed compensator with 24-bit state misses the 2 LSB target.
     - high
     - Direct form I with 24-bit output history and one rounding per sample.
     - ``comp_unit`` against SciPy, including a pole at 0.999

Second review
-------------

A second reading of the plan found these cases. Each is settled in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - The compensator integrates while the rail is off, so a restart begins at
       full duty.
     - high
     - The compensator is cleared while the rail is off, searching, waiting for
       calibration or in a fault. Its input history is then zero and its output
       history holds the start-up duty from ``FF_GAIN`` and the start level.
     - ``comp_unit`` clear case, ``prot_windup``, ``prot_hiccup_restart``
   * - 12
     - Before its first calibration a line runs at scale 32, so real dead time
       is up to half the programmed value.
     - high
     - The rail waits until every built line has an in-range scale.
     - ``prot_cal_wait``
   * - 13
     - In auto mode a full-load step from one phase cannot be met, and UVP
       trips.
     - high
     - A step-up in auto mode overlaps every built phase and sets the pending
       count to ``N_PH`` at once.
     - ``prot_auto_step`` (known issue on the small build, see the README)
   * - 14
     - A bank switch mixes old-bank history products with a new-bank ``b0``.
     - high
     - The bank is sampled when the partial sum starts and serves every term.
     - ``comp_unit`` bank switch cases, ``prot_coef_transient``
   * - 15
     - The early commit cancels old-period pulses that start after it.
     - high
     - Committed values apply only to pulses whose leading edge is in the new
       period.
     - ``dpwm_unit``, ``a_lead_per_period`` in every simulation
   * - 16
     - A restart above ``BOOT_VID`` ramps down and never leaves pre-bias, so
       OVP stays masked.
     - medium
     - Pre-bias ends at the ramp's first step in either direction, or at once
       with no step.
     - ``prot_prebias_high``

Review of the integrated block
------------------------------

A code review of the integrated block and its random tests found these cases.
Each fix is in the specification, the RTL and the reference model together.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The last pulse of a phase dropped in dual-edge mode with ``DT_FALL``
       above half of ``TOFF_MIN`` turns its low side on after its own
       turn-off at ``S + 16*P``, a low-side pulse under one clock.
     - high
     - The shortest on and off interval of each switch is specified for every
       mode and event (Shortest switch intervals in :doc:`architecture`). The
       output stage keeps two changes of one enable at least two edges apart,
       leaves a scheduled one-edge pulse out and holds any other change one
       edge, with immediate turn-offs (fault, OCP, blank) as the only
       exception. The legal register combinations are in :doc:`interface`.
     - interval and two-edge checks of the edge checker in every top-level
       test, ``a_hs_two_edge``, ``a_ls_two_edge`` and the interval assertions
       of ``tvr_dpwm_phase``, ``sys_random_mix_2``, ``gate_dual_drop_de``,
       ``gate_dual_drop_sync``, ``gate_release``, ``gate_limits_te`` and
       ``gate_limits_dual`` (known, see the README)
   * - 18
     - Further seeds of the random tests: a high-side pulse at ``TON_MIN``
       below two clocks and a dual-edge low-side pulse under one clock leave
       on neighbouring edges with one tap code, and a restart after OVP into
       an output above the target latches OVP again.
     - high
     - The first two are settled by the two-edge rule of finding 17. A soft
       start above its target switches synchronously from the start-up duty
       of its start level, so the phases discharge the output along the ramp
       (Setpoint and soft start in :doc:`architecture`).
     - ``sys_random_mix_s4``, ``_s8``, ``_s10``, ``sys_random_faults_s11``,
       ``_s22``, ``_s25``, ``_s29``, ``_s35``, ``_any_s6``, ``_any_s13``,
       ``main_rst_random_s23``, ``prot_restart_above_light``,
       ``prot_restart_above_noload``; ``make test SEEDS=3-22``
   * - 19
     - An overload that holds the output below the power-good window after
       soft start never arms UVP.
     - high
     - UVP arms at the first in-window sample or ``1024*UVP_ARM`` cycles
       after the rail enters run, whichever comes first.
     - ``uvp_arm_overload``, ``uvp_arm_timer``, ``uvp_arm_zero``,
       ``uvp_arm_write``, ``uvp_arm_window``, ``uvp_arm_start_250k``,
       ``uvp_arm_start_2m``, ``main_ss_matrix``
   * - 20
     - The output sags 23 to 32 mV below the reference about 10 us after soft
       start at 3 A per phase.
     - medium
     - No RTL fault. The end of the soft-start charging current acts as a load
       release, and the shipped test compensators ring at about 50 kHz with a
       damping of 0.4 (Start-up state in :doc:`architecture`).
     - ``sag_softstart`` (known), ``main_ss_settle``
   * - 21
     - A full-load release in 2 us reaches OVP, because the blanked phases
       keep their low sides on and each current falls at Vout/L.
     - high
     - Body braking: with ``TR_CTRL.BRAKE`` (on after reset) a blank
       tri-states the blanked phases, so a positive current falls through the
       body diode at (Vout + Vdiode)/L and stops at zero.
     - ``prot_load_step``, ``prot_tr_chatter``, ``resp_brake``
   * - 22
     - The reset step-up level lies 17 mV above the error after soft start on
       twelve phases, and a DVFS ramp at the fastest slew triggers the
       responder.
     - medium
     - New reset levels, rates and widths, a slope check over the last sample
       spacing, and no detection while the setpoint ramps.
     - ``resp_no_false_start``, ``resp_no_false_dvfs``,
       ``resp_no_false_phase``, ``resp_detect``, ``prot_tr_chatter``
