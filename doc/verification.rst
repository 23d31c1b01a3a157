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
``c_drop_from_N`` for each count above 1. The small build has 52 points and the
large build 76.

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
       after reset, at each commit and in auto mode
     - ``phase_mgr_unit``
   * - ``c_trail_dither``
     - a trailing-edge pulse starts with dither on
     - ``ref_dither``
   * - ``c_dual_dither``
     - a dual-edge pulse starts with dither on
     - none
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
     - excluded on both builds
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

On the small build ``make coverage BUILD=small`` hits all 51 points that are
not excluded, with lines at 99.3% (2,213 of 2,229) and branches at 97.1% (728
of 750).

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

``c_strobe_skip`` is excluded on both builds. The skip rule is a guard that no
specified period and count reaches (see Error sampling in :doc:`architecture`).

Mutation testing
----------------

We plant one-line faults in the RTL and expect the tests to catch each one. The
faults are deliberate test bugs. They are listed in ``dv/mutants/mutants.tsv``
and are only ever applied to a copy of ``rtl/`` and ``dv/``, never to the
repository sources and never through a switch in the design.

The draw
~~~~~~~~

``dv/mutants/draw.py`` lists the candidate lines of every unit file
(``rtl/tvr_*.sv`` except the packages and ``tvr_top``). Comments, blank lines,
declarations, ports, instances, ``begin`` and ``end`` lines, loop headers, the
reset condition itself and everything in the assertion section are skipped.
Each remaining line is classed as control or datapath:

- control: an ``if`` condition, a comparison, a logical operator, a ternary
  select, a constant assignment (reset values and defaults), or an assignment
  to a state, valid, enable, count or select signal;
- datapath: every other line, which is arithmetic or a data move.

The candidates of each class are put in a fixed order and shuffled by
``shuf --random-source``, with the random bytes taken from SHA-256 of a fixed
seed, so the same RTL and seed always give the same draw. Lines are then taken
in shuffled order, at most an even share per unit at first, until there are 15
of each class. A unit is a file, except that the five ``tvr_dpwm*`` files form
the DPWM and ``tvr_regs_read`` belongs to the register block.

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
     - ``if`` condition inverted, else the select of a ternary, else a ``!``
       removed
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
       right-hand side replaced by ``'0``
     - 7
     - 4

Operators skip cast widths, replication counts and the assignment operator,
and an enum target takes no operator that would write a plain number to it.

Each row names the test that must catch its fault. The unit's own test is used
where one exists, otherwise top-level tests with status ``pass`` on both builds
that drive the unit. Where two tests are named, either one failing kills the
fault.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Tests
   * - ``tvr_adc_fe``
     - ``sys_telem``, ``ref_latency``
   * - ``tvr_balance``
     - ``sys_share``
   * - ``tvr_comp``
     - ``comp_unit``
   * - ``tvr_dl_cal``
     - ``prot_cal_wait``, ``ref_edge_ol_frac``
   * - DPWM
     - ``dpwm_unit``
   * - ``tvr_phase_mgr``
     - ``sys_auto_ph``, ``sys_add_drop_low``
   * - ``tvr_protect``
     - ``prot_uvp_timing``, ``prot_ocp_count``
   * - register block
     - ``main_reg_access``, ``main_reg_hold``
   * - ``tvr_setpoint``
     - ``ref_ramp``, ``main_dvfs_race``
   * - ``tvr_sync``
     - ``prot_ocp_cycle``
   * - ``tvr_telemetry``
     - ``sys_telem``
   * - ``tvr_transient``
     - ``prot_tr_detect``, ``prot_coef_transient``

The table has one row per fault with its id, unit, file, line, class, operator,
test, old text, new text and waiver. It is committed before any run. Later
draws take a new seed and only add rows, and lines already in the table are not
drawn again. A row leaves the table only when its fault does not build or its
line is gone.

The run
~~~~~~~

``make mutants BUILD=small`` runs every row, and ``make check`` runs it in
full. ``UNITS`` and ``ONLY`` select rows by unit or id, for a shorter run while
a unit's tests are brought up. In ``make check`` the mutation check starts once
the small build's testbenches are built, so it shares the machine with at most
one other testbench build.

The rows share one build. The target copies ``rtl/`` and ``dv/`` once and
rewrites the line of every row so that a selection made at run time picks the
row's new text or its old text. The selection is the row number held in a
package of the copy (``tvr_mutant_pkg``), which reads it from the plusarg
``+MUTANT=M<n>`` at time zero and holds 0 when the plusarg is absent. The
package is listed ahead of the RTL in every file list of the copy, so the top,
DPWM and compensator testbenches all carry it. The repository RTL never carries
a selection. The old text must still be on the row's line, or on exactly one
other line if the line has moved. Each rewrite is derived from the old and new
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

For every row the runner checks that replacing the selection by its new branch
gives back exactly the new line, and its old branch the old line, after
whitespace is normalized, and that no other line of the copy changed. The copy
is then linted with Verilator. A row with no form that fits, a failed check,
or a lint or build error on its line gets a copy of its own with the fault
applied as text and its own testbench build, as every row did before. The
report names these rows in its ``run`` column. ``MUTANT_COPY`` sends chosen
rows (or ``all``) that way too, which shows that both ways agree.

The testbenches of the schemata copy are built once, and every named test runs
there with no row selected. This is the baseline: a test that fails in it
leaves its rows not run, and the target fails. Each row then runs its tests in
order with ``+MUTANT=<id>`` added, and the first failing test kills it. The
compensator test script builds its own testbench and writes its reference
vectors, so the baseline runs the script whole and a row runs only the
script's simulation line, judged by the script's rule. A test of a row may take
5 times its baseline time, and at least 2 minutes, of wall clock. A row starts
as soon as its testbench is built, so its tests can run beside their baseline.
Such a test is held to that limit once its baseline has finished, and the row
is not run if the baseline fails.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - ``killed``
     - a test failed, by an error count, an assertion or the cycle watchdog
   * - ``equivalent``
     - every test passed, and the eqy proof of the row passed
   * - ``survived``
     - every test passed, and there is no passing proof
   * - ``waived``
     - survived, with a reason in the waiver column
   * - ``build-error``
     - the fault does not build, which is no kill
   * - ``timeout``
     - a build or test ran past its wall-clock limit, which is no kill
   * - ``gone``
     - the line is no longer in the file
   * - ``not-run``
     - the test is missing, not ``pass`` on this build, or fails without the
       fault

A survivor with a file ``dv/mutants/equiv/<id>.eqy`` gets an equivalence
proof. The runner copies ``rtl/`` twice, applies the fault as text to the
second copy, writes the file with ``@GOLD@`` and ``@GATE@`` replaced by the
two copies' roots and runs ``eqy`` on it. The row is ``equivalent`` if eqy
exits with 0 and reports ``PASS``, and it then counts as killed, not as a
waiver. Any other eqy result leaves the row ``survived``, with the end of the
eqy log in the detail.

The target fails on any unwaived survivor, any ``timeout`` or ``not-run`` row,
or more than two waivers. A survivor needs a new test, or a proof of
equivalence by eqy or mcy. At most two survivors may be waived, each with its
reason. ``gone`` and ``build-error`` rows are listed so that they can be taken
out of the table.

Simulations run in parallel, up to ``MUTANT_JOBS`` at once, one per core by
default. Rows on their own copy build at most as many at once as the free
memory holds at about 6 GiB each, because a full build of the top testbench
compiles its three largest files at once. Their testbench C++ goes through
ccache with the precompiled header left out, because gcc writes a different
header on every compile and that would miss the cache for every file that
reads it.

Results
~~~~~~~

Every row runs on the small build, and every row took a run-time selection in
the schemata copy, so no row needed a copy of its own. The table gives the
result of ``make mutants BUILD=small`` with ``MUTANT_JOBS=2`` on the present
RTL, where many lines have moved since the draw.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Rows
     - Result
     - Test that failed, or the reason
   * - M01, M18
     - killed
     - ``sys_share``
   * - M03, M20
     - killed
     - ``comp_unit``
   * - M04, M21, M22, M31
     - killed
     - ``dpwm_unit`` (M04 by an assertion of ``tvr_dpwm_pulse``, M31 by the
       cycle watchdog)
   * - M06, M23
     - killed
     - ``sys_auto_ph``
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
   * - M09, M25
     - waived
     - equivalent, see below
   * - M32
     - survived
     - see below

The run took 720 seconds on a machine that other builds were sharing (load
about 9 to 14 on 8 cores). The top testbench took 538 seconds of it to build
with an empty ccache, the DPWM testbench 80 seconds and the compensator script
115 seconds, all three at once, and the tests of the 30 rows ran for 292
seconds in sum. A run with the ccache of an earlier one built the top
testbench in 70 seconds and took 232 seconds in all. The top testbench build
sets the run time. A row starts as soon as its testbench is built, so on an
idle machine with one simulation per core the target should take the build
time plus the longest row, M19, which runs ``sys_share`` (20 seconds) and then
``sys_bal_trim`` (65 seconds without a fault). That was not measured. M04
(killed by the same assertion) and M32 (survived) give the same result on a
copy of their own (``MUTANT_COPY``) as in the schemata build.

The new tests check rules that no test checked before:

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
  into the clamp. ``sys_bal_trim`` measured a worst deviation of 0.49 LSB on
  the small build and 0.54 LSB on the large build.
- ``main_pgood_window`` restarts in open loop with every error sample forced
  to +60 mV. UVP must not trip and power good must stay low until a sample
  falls inside ``PG_WIN``. Single samples at +/-25 and +/-15 mV against a
  window of 20 mV then drive ``o_pgood``, and two samples at +60 mV trip UVP.
- ``sys_otp_restart`` checks that a fault other than OTP clears after
  ``HICCUP_TIME`` with every sensor between ``OTP_THR - OTP_HYST`` and
  ``OTP_THR``, that an OTP latch holds while any sensor stays at or above
  ``OTP_THR - OTP_HYST`` and clears at the sample that brings the last one
  below it, and that the next fault clears on time again.

M25 moves the reset value of ``otp_en`` from bit 3 to bit 2 of
``PROT_EN_RESET``, which is 0x1F, so both bits are 1 and the register is
unchanged. Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` prove
the faulty ``tvr_regs`` equal to the original on the small build, and the same
script fails on a fault that reads a zero bit.

M09 flips the reset value of the OTP episode flag. The flag is read only while
the fault latch is set, and the latch can only be set in a cycle that also
writes the flag, so its reset value never reaches a port. ``sys_otp_restart``
passes with the fault, as it must. The argument was made by reading
``tvr_protect``. A SymbiYosys proof of a miter of the two versions (abc pdr)
was stopped after 30 minutes without a result, so the waiver rests on the
argument.

``sys_otp_restart`` found a fault in the search on the large build. After the
OTP latch cleared, the search judged a sample of +95 mV that had been taken
against the run reference, because the settle count had run out during the
fault and the reference of the search reached ``o_ref_code`` only a few cycles
after the search began. The ramp then started from 0 into an output charged
to 705 mV, and OVP tripped at the first code step. The settle count now starts
at the search entry, and the test passes on both builds.

Later RTL changes removed the lines of two rows. M02 (the operation sequence of
the compensator) and M05 (the valid bit of a pulse engine event, now on two
lines) are ``gone`` and have left the table. A second draw (seed
``tuvalu-vrc-mutants-2``, two control lines) added M31 in the DPWM output stage
and M32 in the phase manager. ``make mutants BUILD=small ONLY=M31`` killed M31
through the cycle watchdog of ``dpwm_unit``, and M32 survived. M32 sets the phase manager's table load flag
after reset, so the offset table that reset already holds is computed again
for the reset count and period and committed unchanged. We see no port that
can differ, but this is an argument and not a proof, and the two waivers are
used by M09 and M25, so ``make mutants BUILD=small`` fails on M32.

Sign-off flow
-------------

A release also passes ``make pnr`` and ``make gls``. Neither runs in ``make
check``. On a shared machine at two threads a unit took from 4 minutes
(``tvr_sync``) to 36 minutes (``tvr_comp``), so ``make pnr`` takes hours.

Place and route
~~~~~~~~~~~~~~~

``make pnr`` takes the stock OpenROAD flow scripts of the ASAP7 platform through
floorplan, placement, clock-tree synthesis, global and detailed routing and the
final report. Both builds are past 40,000 cells, so we build the controller unit
by unit, each unit synthesized, placed and routed as its own top from one
configuration (``syn/config.mk``, with the unit in ``UNIT``) and one constraint
file (``syn/tvr.sdc``). The units are:

- ``tvr_regs``, ``tvr_setpoint``, ``tvr_adc_fe``, ``tvr_comp``,
  ``tvr_transient``, ``tvr_protect``, ``tvr_balance``, ``tvr_phase_mgr``,
  ``tvr_telemetry``, ``tvr_dl_cal`` and ``tvr_sync`` (built ``N_PH`` wide);
- the DPWM as its time base ``tvr_dpwm_timebase`` and one of each per-phase
  module, ``tvr_dpwm_edge`` (with its two pulse engines) and
  ``tvr_dpwm_phase``. ``make pnr ONLY=tvr_dpwm`` routes the DPWM whole.

The constraints are those of the whole block. The clock is 425 MHz on ``i_clk``
with 50 ps of uncertainty. Every other input has a maximum input delay of 40% of
the period and a minimum of 50 ps, and every output a maximum output delay of
40% and a minimum of -50 ps, with a ``BUFx2`` driver and a 2 fF load. The
comparator flags (``i_ocp_flag`` at the top, ``i_d`` of ``tvr_sync``) have
zero delays and a false path, because they are asynchronous and only the
two-flop synchronizer samples them. There is no other exception. The flow
repairs setup and hold with 20 ps of margin, because it repairs on estimated
wires and the extracted ones differ by a few picoseconds.

After each unit, ``syn/pnr_sta.tcl`` reads the final database with the
extracted parasitics and the slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V,
25 C) libraries, and ``syn/pnr_check.py`` prints one line per unit. A unit
passes when:

- every signal net with two or more pins has routing;
- the detailed router's last iteration reports no violation, and its report
  lists the same number;
- setup and hold slack are not negative at either corner.

A missing report, an unparsed line or a unit whose flow stopped counts as a
failure, and the target fails if any unit fails. Each line also gives the
register-to-register slack in parentheses, which does not depend on the port
budgets.

The port budgets are those of the board, and they do not fit every unit
boundary:

- A path from a flop in one unit to a flop in another is given 60% of the
  period on each side, so the two halves can add up to more than one period.
  Paths between units are timed whole only by ``make synth``, before placement
  and at the slow corner.
- A path that starts at a unit input and needs more than 60% of the period
  fails, although at the top it starts at a flop early in the cycle. The worst
  path of the block is of this kind. It runs from the error register of
  ``tvr_adc_fe`` into the product register ``mul_prod_r`` of ``tvr_comp`` and
  has 149.3 ps of slack in ``make synth BUILD=small``.
- A unit output that is logic of a unit input keeps only a fifth of the
  period. ``o_comp_hold`` of ``tvr_transient`` is such an output.

Budgets taken from the timing of the whole block at each unit port would fix
this, and are not built. The duty register and the on-time product in
``tvr_dpwm`` itself are in none of the DPWM sub-units.

The last run of ``make pnr BUILD=small`` reached the units below. Slacks are in
ps, with the register-to-register slack in parentheses, and cells include the
buffers the flow adds.

.. list-table::
   :header-rows: 1
   :widths: 22 8 9 15 12 15 12 7

   * - Unit
     - Cells
     - Area um2
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Result
   * - ``tvr_sync``
     - 51
     - 6.3
     - 1087.1 (2105.3)
     - 65.1 (100.0)
     - 1229.0 (2210.9)
     - 22.6 (22.6)
     - pass
   * - ``tvr_dl_cal``
     - 638
     - 82.3
     - 1009.1 (1742.6)
     - 15.0 (62.7)
     - 1184.9 (2019.8)
     - 5.4 (5.4)
     - pass
   * - ``tvr_dpwm_timebase``
     - 946
     - 141.8
     - 914.4 (1613.3)
     - 15.4 (57.4)
     - 1151.9 (1970.2)
     - 5.3 (5.3)
     - pass
   * - ``tvr_dpwm_phase``
     - 3,011
     - 380.9
     - 448.8 (1115.7)
     - 21.9 (59.9)
     - 931.3 (1729.3)
     - 3.7 (3.7)
     - pass
   * - ``tvr_transient``
     - 814
     - 87.3
     - -165.0 (1424.5)
     - 14.4 (61.9)
     - 140.9 (1873.9)
     - 5.0 (5.0)
     - fail
   * - ``tvr_comp``
     - 7,769
     - 903.0
     - -141.8 (434.7)
     - 34.2 (59.5)
     - 637.4 (1399.8)
     - 4.8 (4.8)
     - fail
   * - ``tvr_regs``
     - 10,046
     - 1226.9
     - 56.8 (1444.5)
     - 71.8 (76.2)
     - 245.7 (1902.1)
     - 10.3 (10.3)
     - pass
   * - ``tvr_setpoint``
     - 5,288
     - 631.2
     - 134.1 (844.7)
     - 43.6 (56.3)
     - 780.7 (1610.8)
     - 4.3 (4.3)
     - pass
   * - ``tvr_protect``
     - 2,839
     - 336.9
     - 457.7 (1238.7)
     - 26.3 (60.9)
     - 931.0 (1793.7)
     - 4.7 (4.7)
     - pass

Every unit that ran has every net routed and no router violation. Both
failures are port paths of the kind described above, with the
register-to-register paths well inside the period:

- ``tvr_transient``: ``i_err`` to ``o_comp_hold``, about a dozen gates
  between the 40% input and output budgets;
- ``tvr_comp``: ``i_err_valid`` to the product register ``mul_prod_r``. At
  the top this input comes from a flop of ``tvr_adc_fe``.

The rows come from two states of the RTL. ``tvr_regs``, ``tvr_setpoint`` and
``tvr_protect`` ran on the present RTL. The other six ran before the present compensator
anti-windup, the responder's re-arm rule and the dual-edge turn-on dither, so
their figures are not those of the present ``tvr_comp``, ``tvr_transient`` and
``tvr_dpwm_phase``. ``tvr_balance``, ``tvr_phase_mgr``, ``tvr_telemetry``,
``tvr_adc_fe`` and ``tvr_dpwm_edge`` have not run to the end
of the flow, and the DPWM has not been routed whole. ``tvr_sync`` ran with a
hold repair margin of 20 ps, and the others with the present 5 ps.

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

- reads 96 register slots on the small build, every per-phase slot of
  ``IOFFSET`` and ``IGAIN`` among them, and checks their reset values against
  :doc:`interface`;
- writes and reads back registers, with bits outside the fields, a shadowed
  register, a coefficient of the idle bank and a per-phase register;
- checks ``o_pslverr`` and an unchanged value for a read-only register, an out
  of range value, the bank in use, a misaligned address, a partial strobe, an
  unmapped address, an index past 11 and a phase the build lacks;
- enables the rail in open loop at a quarter duty with lines that answer 40
  taps per clock and an error ADC that returns zero, and counts the turn-ons of
  every phase over four periods of soft start, with both enables of a phase
  never high together.

On the netlist of the present RTL (85,972 cells) ``make gls BUILD=small``
passes in about 3 minutes. Every output is low in reset and known from the
first cycle after it, the register checks pass, the rail reaches soft start 320
cycles after the enable, and every phase turns its high side on 4 times in 4
periods. A copy of the testbench with the reset left out reports every output
unknown, which shows that the flops do start at X.
