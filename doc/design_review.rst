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
