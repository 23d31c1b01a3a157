Tuvalu-VRC behavioural specification
====================================

Tuvalu-VRC regulates one core rail with up to ``NUM_PHASES`` buck phases (12 in
the large build, 4 in the small build). Everything runs on one 425 MHz clock
``i_clk`` with one synchronous active-low reset ``i_rst_n``. The ports and
registers are in :doc:`interface`. This document gives the behaviour behind
them, with every number that verification needs. Where a rule is given here as
a formula, the reference model implements that formula and the RTL must match
it exactly.

Units
-----

.. code-block:: text

                 +-----------+   cfg / status    +-------------+
   APB4 -------->| tvr_regs  |<----------------->| every unit  |
   irq <---------|           |                   +-------------+
                 +-----------+
   DVFS -------->+-------------+ ref code ---------------------------> DAC
                 | tvr_setpoint|<--- itotal ----+
                 +-------------+                |
   error ADC --->+-------------+ err  +---------+--+   duty   +-----------+
   current ADC ->| tvr_adc_fe  |----->| tvr_comp   |--------->|           |
                 +-------------+      +------------+          |           |--> gates
                   |   |   |          | tvr_transient |------>| tvr_dpwm  |--> taps
                   |   |   +--------->| tvr_protect   |------>|           |
                   |   +------------->| tvr_telemetry |       |           |
                   +----------------->| tvr_balance   |------>|           |
                                      | tvr_phase_mgr |------>|           |
   delay lines <----------------------| tvr_dl_cal    |------>+-----------+
   OCP flags ---> tvr_sync -----------------------------------^

We keep all state in flops. There are no RAMs.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Voltage code (target, ramp, reference, output)
     - 12-bit unsigned, 0.5 mV per LSB
   * - Slew
     - 0.5 mV/us per LSB (one code per microsecond per LSB)
   * - Error sample
     - 8-bit two's complement, 1 mV per LSB, reference minus output.
       -128 and +127 mean the window is saturated
   * - Duty
     - 16-bit unsigned fraction of the switching period
   * - Fine step (fs)
     - 1/32 of a clock, 73.5 ps
   * - Period ``P``
     - 16-bit fine steps, 6,800 (2 MHz) to 54,400 (250 kHz)
   * - Offsets, on-times, trims, edge times
     - carry 4 sub-fine bits (1/16 fs)
   * - Absolute time
     - ``{coarse[23:0], fine[4:0], sub[3:0]}``
   * - Corrected phase current
     - signed 16-bit, 1/64 A per LSB
   * - Filtered total current
     - signed 20-bit, 1/64 A per LSB
   * - Balancer trim
     - signed 14-bit, 1/16 fs per LSB
   * - Delay-line scale
     - 12-bit, taps per clock with 6 fraction bits (default 2048 = 32.0)
   * - Coefficients ``a1..a3``
     - signed 24-bit, 20 fraction bits
   * - Coefficients ``b0..b3``
     - signed 32-bit, 16 fraction bits, duty LSB per mV
   * - Compensator output history
     - 24-bit, 16 integer and 8 fraction bits
   * - Energy
     - 48-bit, see Telemetry

Time base
---------

Edge 0 is the first rising edge of ``i_clk`` at which ``i_rst_n`` is sampled
high. The coarse counter is 0 in reset and holds ``n mod 2^24`` after edge
``n``. A gate event at absolute time ``(c, f, s)`` changes the gate enable at
edge ``c`` and is delayed by the delay line to the ideal pin time
``t(c) + (f + s/16) * Tclk/32``, where ``t(c)`` is the time of edge ``c``.
Times are compared modulo ``2^24`` cycles over a horizon of less than ``2^23``
cycles, so an edge that a fine code or a dead time pushes across a period
boundary needs no special case.

Master period ``m`` starts at ``T0(m)``, in whole fine steps. ``T0(0)`` is
coarse 64, fine 0 (``FIRST_START``). ``T0(m+1) = T0(m) + P(m)``, where ``P(m)``
is the period that was active when period ``m`` started. A period need not be a
whole number of clocks.

The commit point of period ``m`` is the cycle ``coarse(T0(m+1)) -
COMMIT_ADVANCE`` with ``COMMIT_ADVANCE = 48``. The period tick is a one-cycle
pulse at edge ``coarse(T0(m))``. There is no commit point before period 0, so
period 0 runs with the reset values and a write made before ``T0(0)`` lands at
the commit point of period 0.

Shadow registers and the commit
-------------------------------

Registers marked *shadowed* in :doc:`interface` have a shadow copy written over
APB and an active copy used by the logic. At each commit point the register
block copies every shadow to its active copy in that one cycle, unless
``CTRL.HOLD`` is set or the phase manager is still computing a new offset
table. A skipped commit is tried again at the next commit point. The balancer's
new trims and the phase manager's pending table are taken in the same cycle.

- The values committed at the commit point of period ``m`` apply to every phase
  whose leading edge belongs to period ``m+1`` or later. Pulses whose leading
  edge belongs to period ``m`` keep period ``m``'s values, even where their
  leading edge lies after the commit point.
- An APB write whose access phase ends at the commit edge writes the shadow
  after the copy, so it lands at the next commit.
- Reads return the shadow value. ``ACTIVE_PH`` and ``ACTIVE_PERIOD`` show the
  active copy.
- Software sets ``HOLD``, writes a group and clears ``HOLD`` to make the group
  land in one period.

Phase offsets
-------------

With ``N`` active phases, phase ``k < N`` starts its pulse of period ``m`` at
``S(m,k) = T0(m) + off(k)``, where, in 1/16 fs,

.. code-block:: text

   off(k) = (k * P * RECIP[N] + 2^19) >> 20
   RECIP[N] = round(2^24 / N) = 16777216, 8388608, 5592405, 4194304, 3355443,
              2796203, 2396745, 2097152, 1864135, 1677722, 1525201, 1398101

The phase manager builds a pending table from the shadow ``PERIOD`` and
``PHASE_CNT`` (or the auto-mode count), one phase per cycle, whenever either is
written or the auto mode changes the count. It takes at most
``NUM_PHASES + 6`` cycles. The commit waits while it is busy, so the offsets and
the count never commit apart.

On-time
-------

The DPWM keeps a duty register. In closed loop it takes each compensator
output. With ``CTRL.OPEN_LOOP`` set it takes ``DUTY_OL`` one edge after the APB
write (edge ``w+1`` for a write ending at edge ``w``). A duty latched at edge
``d`` is used by every commit decision at edge ``d + ONTIME_LAT`` or later
(``ONTIME_LAT = 4``) and by none before.

The duty register feeds the on-time, trims, clamps and dither in both modes,
and ``COMP_STATUS`` shows the compensator output that it holds in closed loop.
To hand over from closed loop, software copies that duty into ``DUTY_OL`` and
then sets ``OPEN_LOOP``. The output then moves only by the plant's response to
the difference between that one sample's duty and the duty that holds it. A
copy taken while the loop is still recovering from a transient, such as the end
of soft start, carries that transient into the open loop, so the handover is
made from a settled loop. ``main_ol_handover`` bounds the step within 1 us in
both cases. Note that setting ``OPEN_LOOP`` first lets the old ``DUTY_OL`` (0
after reset) drive the DPWM for the length of one APB write.

In 1/16 fs, with ``P`` the active period,

.. code-block:: text

   ton_raw = (duty * P) >> 12
   ton     = clamp(ton_raw + trim(k), 16*TON_MIN, 16*(P - TOFF_MIN))

A pulse whose period differs from the active period (a pulse still in flight
after a commit that changed ``PERIOD``) uses the ``ton_raw`` of the duty
register as it stood in the commit-point cycle of that commit.

Every pulse keeps the settings of the commit that armed it (``PWM_MODE``,
``PERIOD``, the dead times, the minimum times and ``DE_THR``) until its last
edge. The edge terms of each commit are computed once for all phases and reach
the edge units with those settings. A pulse engine copies both when it is
armed, holds its own on-time, and hands the settings to the output stage with
its leading edge. No store of settings is shared between the pulses of
different commits, so no entry can be reused under a pulse in flight and no
commit ever waits for one. This matters because the number of commits with a
pulse still in flight is not small. A dropped phase's last pulse at 250 kHz
ends up to two of its periods after it started, and with 2 MHz periods
following, up to ten commits can have pulses live at once. The pulses in
flight are bounded instead by the engines of each phase, two.

An engine is released at the edge after its pulse's last edge is committed. A
pulse whose phase has a next pulse ends no later than that pulse's start plus
the two dead times. An arming for period ``m+1`` therefore waits at most for
the pulse of its phase before period ``m``, which is released by the start of
the pulse of period ``m`` plus the two dead times, and it is dispatched long
before the terms of the next commit arrive.
``a_arm_in_time`` checks the dispatch and ``a_release_by_successor`` checks
the release in every simulation.

A dropped phase's last pulse has no next pulse and keeps its engine until its
low-side turn-off at ``S + 16*P``. With short periods following, the phase can
be added back at a commit whose pulse starts before that turn-off, by
``PHASE_CNT`` or by a step-up in auto mode (a drop at 250 kHz together with a
change to 2 MHz is an example). When ``coarse(S') <= coarse(S + 16*P)``, with
``S'`` the start of the re-added pulse, the dropped pulse takes that pulse as
its next one, as though the phase had never been dropped:

- the low-side turn-off at ``S + 16*P`` is left out, and the leading edge at
  ``S'`` turns the low side off,
- the high-side turn-off bound of the edge schedule uses ``S'``,
- the engine is released after the dropped pulse's own last edge.

A phase added back later is parked by then, and its first pulse starts from
tri-state. In dual-edge mode with ``DT_RISE`` above ``TOFF_MIN/2`` the first
leading edge of that pulse can come before ``S + 16*P``. The turn-off at
``S + 16*P`` is then left out when it comes in a later cycle than that leading
edge, so it never parks the phase under its new pulse. In both cases the
dropped pulse ends by the start of the re-added one plus the two dead times, so
the rule above holds and no arming waits into the next commit.

In dual-edge mode a pulse is centred half its own period after its start, so a
commit that shortens ``PERIOD`` can start the phase's next pulse before the
centre of the pulse in flight. Its high-side turn-off bound
``min(S + 16*P, S') - 8*TOFF_MIN`` (see Edge schedule, dual-edge mode) then
lies before its own turn-on. Such a pulse is left out:

- it issues no low-side turn-off and no high-side edge, and the skip test is
  not made,
- the phase keeps the state that the previous pulse left (low side on, or
  tri-state after diode emulation or a skipped pulse) until the next pulse's
  leading edge,
- the engine is released at the next edge.

The decision is taken at the first edge ``c`` at which the leading low-side
edge or the bound meets the commit rule. The pulse is left out when its
turn-on, the committed leading edge plus ``16*DT_RISE``, is at or after the
bound. A bound that meets the commit rule before the leading edge always lies
before the turn-on. A pulse whose turn-on lies before the bound is issued and
its turn-off is cut to the bound as usual. The bound lies ``8*TOFF_MIN``
before ``S'``, so the engine is free before the next pulse starts. Every pulse
of the new period is issued, so each phase keeps exactly one pulse per period
of the new ``PERIOD``, and no high side overlaps that of the next pulse.

In diode emulation a pulse that is too short is skipped rather than stretched
to the minimum on-time. Diode emulation here means ``PWM_MODE.DIODE_EMU`` in
the pulse's own settings, or the rail in soft start at the decision edge. At
the edge ``c`` of its high-side turn-on decision (given for each mode below) a
pulse is skipped when

.. code-block:: text

   ton_raw + trim(k) < 16*TON_MIN

where ``ton_raw`` is the value that the commit rule uses at ``c`` and
``TON_MIN`` is the pulse's own. A skipped pulse keeps its start and its
leading edge, so the low side turns off there as usual, but its high-side
turn-on, high-side turn-off and low-side turn-on are left out. The phase then
stays tri-stated until its next leading edge. A pulse that is not skipped at
``c`` runs to its end with the clamped on-time, whatever its on-time does
later. In synchronous switching no pulse is skipped and the clamp applies.

Edge schedule, trailing-edge mode
---------------------------------

For the pulse of phase ``k`` starting at ``S``, with ``S'`` the next pulse's
start on that phase (``S + 16*P`` if the next start is not yet known, or if the
phase is dropped and not added back before ``S + 16*P`` as given in On-time), and
this pulse's own configuration:

.. list-table::
   :header-rows: 1

   * - Event
     - Time (1/16 fs)
   * - Low side off (leading edge)
     - ``S``
   * - High side on
     - ``S + 16*DT_RISE``
   * - High side off
     - ``H``, from the commit rule below, with
       ``H <= min(S + 16*P, S') + 16*(DT_RISE - TOFF_MIN)``
   * - Low side on
     - ``H + 16*DT_FALL``

The upper bound on ``H`` is the maximum on-time and, when an offset moves
earlier at a phase add, the clamp that keeps the minimum off-time before the
new leading edge. The bound wins over the minimum on-time.

The high-side turn-on decision of a pulse is the commit of its high-side
turn-on, at edge ``coarse(S + 16*DT_RISE) - COMMIT_LEAD`` (later only when the
pulse was armed late or the older pulse's edge held the channel, see The commit
rule, and never before its leading edge is committed). The
skip test there compares ``S + 16*DT_RISE + ton_raw + trim(k)``, the trailing
edge before clamping, with ``S + 16*(DT_RISE + TON_MIN)``.

A low-side turn-on whose coarse cycle is at most one before the coarse cycle of
the phase's next leading edge is left out, and so is the low-side turn-off at
that leading edge. The low side then stays off through the gap. A low-side
pulse of about one clock or less could not be placed, because a tap code never
changes at an edge at which its own output changes. This happens only when
``TOFF_MIN - DT_RISE - DT_FALL`` is below two clocks and the on-time is at its
bound. The same holds for the turn-off at ``S + 16*P`` that ends the last pulse
of a dropped phase, in both modes, also where the dead time puts the turn-on
at or after that turn-off: the turn-on is left out, the turn-off still parks
the phase, and the phase is tri-stated from its last high-side turn-off. Both
are cases of the runt pair rule of Shortest switch intervals, which the output
stage applies to every pair of changes of one switch, on change edges.

Edge schedule, dual-edge mode
-----------------------------

The high-side pulse is centred on ``C = S + 8*P``. With ``h = ton >> 1``, the
high side turns on at ``C - h`` and off at ``C + ton - h``, each with the
on-time current at its own commit decision. The low side turns off at
``HS_on - 16*DT_RISE`` and on at ``HS_off + 16*DT_FALL``. The high side turns
off no later than ``min(S + 16*P, S') - 8*TOFF_MIN``.

The low-side turn-off and the high-side turn-on are one commit decision, taken
when the low-side edge ``C - h - 16*DT_RISE`` first meets the commit rule. A
low-side edge moved to ``c + COMMIT_LEAD`` takes the high-side edge with it, so
the dead time before the turn-on is always ``DT_RISE``. The turn-off is decided
on its own, so a pulse whose on-time changes between the two decisions is no
longer centred on ``C``.

This shared decision is the high-side turn-on decision of the skip rule. It is
taken at the first edge ``c`` at which the low-side edge, with ``h`` from the
on-time clamped at ``c``, meets the commit rule, and the skip test uses the
same on-time before the clamp. A skipped pulse turns its low side off at that
committed edge and issues no high-side edge.

The commit rule
---------------

Every edge that depends on the on-time is recomputed every cycle from the
newest on-time. At each edge ``c`` the edge unit checks its pending edge ``E``.
The first time ``coarse(E) <= c + COMMIT_LEAD`` (``COMMIT_LEAD = 4``) the edge
is committed as ``max(E, (c + COMMIT_LEAD, 0, 0))`` and frozen. So an edge
that a smaller on-time has moved into the commit window, or into the past,
lands at ``c + COMMIT_LEAD`` with fine code 0.

A pulse's high-side turn-off is decided no earlier than the edge after the
edge that commits its high-side turn-on, even where it is already in the
commit window there (an on-time of a few clocks). The turn-on is committed at
its decision edge in trailing-edge mode, and in dual-edge mode at the edge
``c + coarse(HS_on) - coarse(LS_off)``, with ``c`` the edge that commits the
leading low-side turn-off. The low-side turn-on follows the committed
turn-off, ``DT_FALL`` after it.

Each switch of a phase takes one committed edge per cycle. Where the pulse in
flight and the next pulse of the phase commit an edge of the same switch in
one cycle, the older pulse's edge is committed and the younger one's waits:

- a low-side turn-on of the older pulse in the cycle of the younger pulse's
  leading edge is left out instead (both fall on one change edge, a runt pair,
  see Shortest switch intervals), and the leading edge is committed as usual;
- a low-side turn-on of the older pulse in a later cycle than the younger
  pulse's leading edge is left out as well, because the low side must not turn
  on again after that edge has turned it off (see Which rule wins);
- any other edge of the younger pulse is committed at the next edge as
  ``(c + 1 + COMMIT_LEAD, 0, 0)``, and a turn-on or turn-off paired with it by
  a dead time follows it as usual.

This happens only where a scheduled interval between two pulses is below one
clock, for instance a high-side turn-off at the bound and the next pulse's
turn-on with ``TOFF_MIN`` below 32.

``COMMIT_LEAD`` equals the number of stages from the commit register to the
gate output register. An assertion checks that every committed edge reaches the
output stage before its coarse time.

Output stage
------------

Each phase has an output stage with the states tri-state, low side on, dead
time, high side on and dead time. It owns the interlock: it records the time of
every turn-off and delays any turn-on to at least that time plus ``DT_RISE``
(high side) or ``DT_FALL`` (low side), whatever requested the turn-on. The two
enables of a phase are never high together.

Overrides enter at the output register in this priority order:

#. Fault: both switches off on every phase.
#. Transient blank with braking (``TR_CTRL.BRAKE`` set): both switches off on
   every phase.
#. Cycle-by-cycle OCP of phase ``k``: high side off, low side on after
   ``DT_FALL``.
#. Transient blank without braking: high side off on every phase, low side on
   after ``DT_FALL``.
#. Transient overlap: low side off, high side on after ``DT_RISE``, on every
   phase in the overlap mask.
#. The schedule.

An override turn-off happens at the output register edge with the tap code the
line already holds. The interlock records it as the next edge, fine 0, which is
never earlier than the real pin time. An override turn-on is made at the first
clock edge at least the dead time after the recorded turn-off, also with the
tap code the line already holds. When an override that turned the high
side off ends, the high side stays off until the phase's next scheduled leading
edge, so a release never produces a runt pulse. A phase that a braking blank
tri-stated likewise stays tri-stated until its next scheduled leading edge,
unless an overlap turns its high side on first, and a positive inductor
current keeps falling through the low-side body diode until it reaches zero. When an overlap ends, the phase follows the schedule
again. A phase that is not active, and every phase while
the rail is not switching, is tri-stated.

A dropped phase is parked from the low-side turn-off that ends its last pulse
until its first leading edge after it is added again.
Cycle-by-cycle OCP still truncates that last pulse, and
the low side comes on after ``DT_FALL`` for the rest of it as usual. Once the
phase is parked, tri-state outranks OCP and transient blank, so a comparator
flag that stays high, or a high side held off by an override, never turns its
low side on again. Only an overlap in auto mode, which covers every built phase,
switches a parked phase. A built phase that has not switched since the rail
started is treated the same way.

In dual-edge mode the first pulse of a phase added back can be left out for
lack of room (see On-time), for instance when the phase is added back at a long
period and the next commit shortens ``PERIOD``. That pulse issues no leading
edge, so the phase stays parked and tri-stated until the leading edge of the
pulse after it, which then finds the low side off and changes nothing.

With dither, the low-side edge paired with a dithered high-side edge takes the
same step, apart from a dual-edge turn-on at code 0 (see Dither), so the dead
time at the pins is that of the rounded codes. The
low-side turn-on after a turn-off that took an extra tap takes one tap more. In
dual-edge mode, the leading low-side turn-off of a pulse whose turn-on takes one
tap off takes one tap off as well, and the step is taken only when the low-side
code is at least 1. The turn-on then still lies at least ``DT_RISE`` after the
clock edge of that low-side turn-off, so a low side that an override turned off
at an earlier edge, which the interlock records at the next edge with fine code
0, keeps its dead time as well.

A high-side turn-off that the extra tap carries to code 64 goes out as code 0
at the next edge, less than half a fine step after its committed time (see Tap
codes). The interlock records it at that committed time, on the edge before
and at its own fine code. The paired low-side turn-on takes the same extra tap,
and a low-side turn-on at fine 0 (an override or a held change) lies on the
whole-fine-step grid of ``DT_FALL``, so both keep the dead time at the pins.

Diode emulation (``PWM_MODE.DIODE_EMU``, and forced during soft start): after
the high side turns off, the low side turns off when a corrected current sample
of that phase is below ``DE_THR``, and the phase stays tri-stated until its next
leading edge.
A pulse skipped under the minimum on-time (see On-time) leaves the phase
tri-stated from its leading edge to the next.

Shortest switch intervals
~~~~~~~~~~~~~~~~~~~~~~~~~

An *on interval* of a switch runs from its turn-on to its next turn-off, and an
*off interval* from its turn-off to its next turn-on. Tri-state counts as off
for both switches. Below, ``Tr = 16*DT_RISE``, ``Tf = 16*DT_FALL``,
``Ton = 16*TON_MIN`` and ``Toff = 16*TOFF_MIN``, all in 1/16 fs, taken from the
settings of the pulse that the edge belongs to, and one clock is 512.

**The change edge.** A gate event changes its enable at one clock edge, its
*change edge*: the coarse cycle of its committed time, or the next edge when its
tap code is above 63 (see Tap codes). An override changes its enable at the
output register edge at which it acts. A change at edge ``c`` with tap code
``t`` reaches the pin at ``t(c)`` plus the delay of ``t`` taps.

**The two-edge rule.** After an enable changes at edge ``c``, it does not change
again before edge ``c + 2``. The only exception is an *immediate turn-off*: a
turn-off at an edge at which the fault latch is set, the rail is not switching,
the phase's synchronized OCP flag is high or the transient blank is active
(with or without ``BRAKE``). It may come at ``c + 1``. Every other change that
would break the rule is resolved at the output stage, in this order:

#. *Runt pair.* No turn-on, whatever requests it, is made at an edge ``e``
   when the next scheduled change of the same switch is a turn-off with change
   edge ``e + 1``. A scheduled turn-on with change edge ``e`` so refused is
   left out together with that turn-off, which then finds the switch off and
   changes nothing (it still counts as the pulse's leading edge, or as the
   turn-off at ``S + 16*P`` that parks a dropped phase). So is a scheduled
   turn-on whose change edge is that of the next scheduled turn-off (a code of
   64 moved the turn-on onto it), and a scheduled turn-on whose change edge is
   that of the scheduled turn-off before it (a code of 64 moved that turn-off
   onto it). A left-out high-side turn-on also leaves out the low-side turn-on
   of the same pulse, so the phase stays tri-stated from that pulse's leading
   edge to the next, as a skipped pulse does. An override turn-on (OCP, blank,
   an override that still holds the high side off, overlap) so refused is made
   at a later edge if it is still requested there.
#. *Hold.* Any other turn-on requested at ``c + 1``, and any turn-off requested
   at ``c + 1`` that is not immediate, is not made at ``c + 1``. It is made at
   ``c + 2`` if it is still requested there, as an unscheduled change with tap
   code 0 (set at ``c + 1``, so its pin time is ``t(c + 2)``): fine 0 for the
   interlock, which records a turn-off made so at edge ``c + 3``, fine 0. This
   covers a diode-emulation turn-off one edge after the low side turned on, an
   overlap that starts one edge after a low-side turn-on or ends one
   edge after its high-side turn-on, a turn-on one edge after an override
   turn-off, and a scheduled change one edge after any change, which only
   register values outside the bounds of Legal register combinations
   (:doc:`interface`) or a change of ``PWM_MODE`` or ``PERIOD`` produce.

The interlock applies after both, so a held or refused change never brings the
two enables on together, and a turn-on made later than scheduled keeps its dead
time from the real turn-off of the other switch. Neither rule ever delays a
turn-off past the edge after it was requested.

At the pins, a change at ``c + 1`` keeps the tap code of the change at ``c``
(a tap code never changes at an edge at which its own output changes), so an
interval cut by an immediate turn-off at the next edge lasts exactly one
clock. Two changes two or more edges apart lie more than one clock less one
tap apart. So **no on interval and no off interval of any switch is shorter
than one clock less one tap at the pins**, in any mode and for every register
value.

**Scheduled intervals.** Where both of its changes are scheduled changes made
at their own change edges, an interval is at least the value below, in 1/16 fs of
committed time (before tap rounding and dither; with dither a pin edge moves
by up to one tap on the high side and two on the low side). Between two pulses
the bound takes each pulse's own settings, the earlier pulse's (``Toff``,
``Tr``, ``Tf``) and the later pulse's (``Toff'``, ``Tr'``), so it holds across
a commit that changes ``PWM_MODE``, ``PERIOD``, the dead times or the minimum
times:

.. code-block:: text

   A  = Toff - Tr       earlier pulse in trailing-edge mode: its high side turns
                        off at least A before the next start S'
   A  = Toff/2          earlier pulse in dual-edge mode (bound min(S+16P, S') - Toff/2)
   B' = 0               later pulse in trailing-edge mode: its leading edge at S'
   B' = Toff'/2 - Tr'   later pulse in dual-edge mode: its leading edge at least
                        B' after S'

   high side off, one pulse to the next          A + B' + Tr'
   low side on, to the next pulse's leading edge A + B' - Tf
   low side on, to S + 16*P of a dropped phase   A - Tf

With one setting in force these give ``Toff`` for the high side off and
``Toff - Tr - Tf`` for the low side on in both modes, and for a dropped phase
``Toff - Tr - Tf`` (trailing edge) or ``Toff/2 - Tf`` (dual edge). After a
change from dual-edge to trailing-edge mode they are ``Toff/2 + Tr'`` and
``Toff/2 - Tf``. After a change from trailing-edge to dual-edge mode they are
``3*Toff/2 - Tr`` and ``3*Toff/2 - 2*Tr - Tf``. Within one pulse, in
trailing-edge mode, the high side is on for at least
``min(Ton, 16*(P - TOFF_MIN))`` and the low side is off from the leading edge
to the low-side turn-on for at least ``Tr`` plus that plus ``Tf``. A low-side
on interval that comes out at or below zero is a turn-on at or after the
turn-off that ends it. An on interval whose two change edges are
the same or neighbours is left out by the runt pair rule, and an off interval
that short is lengthened to two edges by the hold rule, so neither reaches the
pins.

The table names the events that make an interval shorter than these bounds, or
end it otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Mode or event
     - High side on
     - High side off
     - Low side on
     - Low side off
     - Shorter when
   * - Trailing edge, synchronous
     - ``Ton``
     - ``Toff``
     - ``Toff - Tr - Tf`` (on-time at its bound)
     - ``Tr + Ton + Tf``
     - never; a pair on neighbouring change edges is left out (only with
       ``TON_MIN`` or ``TOFF_MIN - DT_RISE - DT_FALL`` below 65)
   * - Dual edge, synchronous
     - ``Ton``
     - ``Toff``
     - ``Toff - Tr - Tf``
     - ``Tr + Ton + Tf``
     - high side on: a ``PERIOD`` shrink or an earlier offset cuts the
       turn-off to ``min(S+16P, S') - Toff/2``, down to two change edges
       (more than 512). A pulse whose turn-on is at or after that bound is
       left out (see On-time), and so is one of neighbouring change edges.
       Low side off shrinks with it
   * - Change of ``PWM_MODE`` from dual to trailing edge
     - as the mode
     - ``Toff/2 + Tr'``
     - ``Toff/2 - Tf``
     - as the mode
     - runt pair and hold rules where these are below two clocks
   * - Change of ``PWM_MODE`` from trailing to dual edge
     - as the mode
     - ``3*Toff/2 - Tr``
     - ``3*Toff/2 - 2*Tr - Tf``
     - as the mode
     - runt pair and hold rules where these are below two clocks. A low-side
       turn-on at or after the first dual-edge leading edge is left out
   * - Diode emulation (both modes)
     - ``Ton``
     - ``Toff``
     - two change edges (a current sample below ``DE_THR`` ends it)
     - ``Tr + Ton + Tf``, or to the next leading edge
     - a diode-emulation turn-off one edge after the turn-on is held to the
       second edge
   * - Pulse skipped (diode emulation)
     - none
     - at least one period
     - as before the skipped pulse
     - from its leading edge to the next pulse's low-side turn-on
     - never
   * - Last pulse of a dropped phase, trailing edge
     - ``Ton``
     - until the phase is added again
     - ``Toff - Tr - Tf`` to the turn-off at ``S + 16P``
     - as the mode
     - runt pair rule leaves the low-side pulse out, and the phase is
       tri-stated from the high-side turn-off
   * - Last pulse of a dropped phase, dual edge
     - ``Ton``
     - until the phase is added again
     - ``Toff/2 - Tf`` to the turn-off at ``S + 16P``; when ``Tf > Toff/2``
       the turn-on lies after ``S + 16P``
     - as the mode
     - the low-side turn-on is left out when its change edge is after, at or
       one before the change edge of ``S + 16P``; the turn-off at
       ``S + 16P`` still parks the phase
   * - Phase added back before ``S + 16P``
     - as the mode
     - as the mode, with ``S'``
     - as the mode, with ``S'``
     - as the mode
     - as the mode
   * - Phase added back later, first pulse
     - as the mode
     - from the park to the turn-on
     - as the mode
     - from the park (tri-state)
     - never
   * - Fault entry
     - cut to one change edge (exactly one clock at the pins)
     - until restart
     - cut to one change edge
     - until restart
     - immediate turn-off
   * - Restart after a fault or a stop
     - as the mode, from the phase's next leading edge
     - from the fault to that turn-on
     - as the mode
     - from the fault
     - never
   * - Cycle-by-cycle OCP
     - cut to one change edge
     - to the next pulse's turn-on (held off until the next leading edge)
     - two change edges (low side on ``Tf`` after the cut, to the next
       leading edge or later)
     - two change edges
     - immediate turn-off; an override low-side turn-on one edge before a
       scheduled low-side turn-off is refused
   * - Transient blank, no ``BRAKE``
     - cut to one change edge
     - to the next pulse's turn-on
     - two change edges
     - two change edges
     - as OCP
   * - Transient blank with ``BRAKE``
     - cut to one change edge
     - to the next pulse's turn-on
     - cut to one change edge
     - to the phase's next scheduled low-side turn-on after its next leading
       edge
     - immediate turn-off of both switches
   * - Transient overlap
     - two change edges (entry ``Tr`` after the low-side turn-off, release
       held to the second edge)
     - two change edges
     - two change edges
     - two change edges
     - hold rule at entry and release
   * - Dither steps
     - as the mode, at the pins within one tap
     - as the mode, within one tap
     - as the mode, within two taps
     - as the mode, within two taps
     - a step moves a pin edge, and a change edge only through a code of 64,
       where the runt pair and hold rules apply to the moved edge

**Which rule wins.** The interlock wins over everything that turns a switch on.
An immediate turn-off wins over the two-edge rule. The two-edge rule wins over
the schedule, over diode emulation and over the overlap: a scheduled pulse of
neighbouring change edges is left out, and any other change is held one edge.
The high-side turn-off bound wins over the minimum on-time, as given in Edge
schedule. Where the dead times and ``TOFF_MIN`` place a low-side turn-on at or
after the turn-off that ends it, the order of the two is not kept. This
happens for the last pulse of a dropped phase in dual-edge mode with
``DT_FALL > TOFF_MIN/2``, at a change from dual-edge to trailing-edge mode with
the same values, and at a change from trailing-edge to dual-edge mode with
``1.5*TOFF_MIN <= 2*DT_RISE + DT_FALL``. The turn-on is left out, the turn-off
finds the low side off, and the phase is tri-stated from the high-side
turn-off of that pulse until its next leading edge or, for a dropped phase,
until it is added again. The turn-off at ``S + 16*P`` still parks a dropped
phase and is committed no earlier than the edge after the left-out turn-on
would have been. A dual-edge leading edge is committed at its own time, and
the turn-on of the older pulse is left out when it comes in the cycle of that
edge or later, so the high side of the new pulse turns on as scheduled.

``a_hs_two_edge`` and ``a_ls_two_edge`` check the two-edge rule at the gate
enables, and ``a_hs_on_min``, ``a_hs_off_min``, ``a_ls_on_min`` and
``a_ls_off_min`` check the scheduled bounds above (the within-pulse ones in
trailing-edge mode), in every simulation. ``a_older_ls_before_lead`` checks
that the edge unit issues no low-side event of a pulse after the leading edge
of the next pulse of its phase.

Tap codes
---------

Each phase drives one dual-output delay line of 64 taps. With ``x`` the fine
part of an edge in 1/16 fs (0 to 511) and ``s`` the line's scale,

.. code-block:: text

   tap = ceil(x * s / 2^15)    turn-on edges
   tap = floor(x * s / 2^15)   turn-off edges

A tap code above 63 is issued at the next edge. A rounded-up code of 64, and a
turn-off's code of 63 with the extra dither tap, go out there as code 0. Only a
line of more than 63 taps per clock reaches them, so that edge lies less than
half a fine step after the committed time. A low-side turn-on that the extra
dither tap carries past 63 takes there the code rounded up from one tap past
its unrounded time less one clock, so it lands one to two taps after its
unrounded time like any other low-side turn-on with the extra tap.

A tap code never changes at an edge at which its own output changes, so a
transition is never in flight while its code moves. The code for a transition
at edge ``c`` is set at an earlier edge. A new scale from calibration is used
only for transitions whose code is loaded after it arrives.

Dither (``PWM_MODE.DITHER``) applies a first-order sigma-delta to the modulated
high-side edges, so the average edge lands on the unrounded time. Each phase
keeps one sum for its turn-offs and, in dual-edge mode, one for its turn-ons.

- A turn-off adds the fractional remainder of its rounded-down code to its sum.
  When the sum overflows a whole tap, the edge takes one tap more.
- A dual-edge turn-on adds the amount by which its code was rounded up. Once the
  sum holds a whole tap, the next pulse takes one tap off its turn-on and the sum
  drops by one tap. The step is decided at that pulse's leading low-side
  turn-off and is taken only when the low-side code is at least 1. A turn-on
  whose rounded-up code is 0 keeps it, and its low-side turn-off keeps the tap
  it took off, so that pulse's dead time is one tap longer than that of the
  rounded codes. A step not taken stays in the sum for a later pulse, and the
  sum saturates at two taps.
- A pulse skipped under the minimum on-time has no turn-on, so a step decided at
  its leading edge is not taken and the sum is left as it was. The skip is not
  known to the output stage at that edge, so the low-side turn-off keeps the tap
  it took off. This is harmless because no high-side turn-on follows it. The next
  pulse decides its own step at its own leading edge.

In trailing-edge mode the turn-on is not modulated and is not dithered. The
low-side edges move with the dithered high-side edges, as the Output stage
section describes, so a dithered high-side edge lands within one tap of its
unrounded time and its paired low-side edge within two.

Phase count changes
-------------------

The count changes only at a commit, by ``PHASE_CNT`` or by the auto mode, and
active phases are always ``0..N-1``.

- A dropped phase finishes the pulse whose leading edge belongs to the old
  period, then stays tri-stated. Its low side turns on ``DT_FALL`` after the
  high side turns off, as in every pulse, and turns off at ``S + 16*P``, where
  the phase's next leading edge would have been. A low-side turn-on whose
  change edge is at, after or one before that of ``S + 16*P`` is left out (see
  Edge schedule, trailing-edge mode, and Shortest switch intervals).
- An added phase starts from tri-state at its new offset in the first period
  after the commit. Its low side is already off, so its first edge is the
  high-side turn-on at ``S + 16*DT_RISE``.
- Every new leading edge sits exactly on its new offset. The previous pulse's
  high-side turn-off is clamped by the ``S'`` term above.
- Every active phase gets exactly one pulse per master period while the
  transient responder is idle.

Auto mode (``CTRL.AUTO_PH``) compares the filtered total current at each period
tick (``ITOTAL`` as it stands in the tick cycle) with the current count ``N``.
If it exceeds ``N * PH_ADD_THR`` for
``PH_DWELL`` consecutive periods, the count rises by one (up to
``NUM_PHASES``). If it is below ``(N - 1) * PH_DROP_THR`` for ``PH_DWELL``
consecutive periods, the count falls by one (down to 1). The periods are
counted against the count in force, and the run of periods starts again after
every change of ``N``, so two changes are at least ``PH_DWELL`` periods apart. A
step-up detected by the transient responder sets the count to ``NUM_PHASES`` at
once, bypassing the dwell, and so does soft start, which holds the count at
``NUM_PHASES`` until run. The soft-start charging current says nothing about
the load, and the loop is tuned for one error sample per built phase, so a soft
start on the one phase left from the idle rail would lag its ramp far more than
on every phase. ``prot_auto_step`` fails an auto-mode soft start that lags its
ramp by 127 mV, where the error ADC saturates (``make test``).

Main control path
-----------------

Error sampling
~~~~~~~~~~~~~~

While ``CTRL.EN`` is set, the front end raises ``o_eadc_strobe`` for one cycle
at edge ``coarse(S(m,k))`` of every active phase ``k``, whether or not the
phase is switching. The ADC returns one sample per strobe. The edge at which
``i_eadc_valid`` is sampled high is the capture edge ``E0`` of that sample. The
compensator, transient responder, protection, telemetry and setpoint all take
the captured sample.

A period start less than ``COMP_INTERVAL`` (17) cycles after the previous strobe
gets no strobe, so with a fixed ADC latency every sample finds the compensator
free. The rule is a guard, and it never triggers at the specified periods.
Within a period the starts are ``P/N`` apart, and the last start of a period
lies ``P/N`` of that period before the next ``T0``, where phase 0 starts. A
commit that changes the count or the period therefore never brings two starts
closer than that. With ``P`` at least 6,800 and ``N`` at most 12 the starts are
at least 17.7 cycles apart, so their strobe edges are at least 17 cycles apart
(53 on the small build).

Compensator
~~~~~~~~~~~

The compensator is a direct form I filter, matching SciPy
``lfilter(b, [1, a1, a2, a3], x)``:

.. code-block:: text

   acc  = sum(b[i] * x[n-i], i = 0..3) * 2^12 - sum(a[i] * y[n-i], i = 1..3) + e[n-1]
   r    = (acc + 2^19) >>> 20
   e[n] = acc - r * 2^20
   y[n] = sat(r, 256*DUTY_MIN, 256*DUTY_MAX + 255)
   u[n] = min((y[n] + 128) >> 8, DUTY_MAX)

``x`` is in mV, ``y`` in 1/256 duty LSB, ``acc`` in ``2^-28`` duty LSB. ``u``
is the compensator output. The DPWM takes ``d[n]``, which is ``u[n]`` with the
injected term of Injection added and clamped to the limits, and equals ``u[n]``
outside a tuning run. During each sample interval two pipelined
multipliers sum the six history products at full width into a partial sum, so
only ``b0 * x[n]`` plus that sum lies between the sample and the duty.

The shared multiplier takes a 32-bit coefficient and a 13-bit history operand (an
``a*y`` product is formed from the two 12-bit halves of ``y``), and ``b0 * x``
is a product of 32 by 8 bits. Each takes one stage. The partial sum keeps
``2^-16`` duty LSB, the resolution of ``b0 * x``, and the low 12 bits of the
accumulator go to the residue. The first product of a partial sum, ``a1``
times the low half of ``y1`` from the set it starts with, has a second
multiplier of the same size, and the shared one forms every other history
product. A restart waits on the transient hold, which is logic of the error
sample, so it selects only between the two products.

The output is rounded once per sample, and the rounding residue ``e[n]``
(``-2^19 <= e[n] < 2^19``, before saturation) is added to the next sum. This
first-order error feedback puts a zero at ``z = 1`` in the path from rounding
error to output. With a pole at exactly ``z = 1`` (an integrator, as in a
Type III design) the rounding error then stays bounded instead of walking.
``e`` is zero after reset, while the compensator is cleared and after a
clamped sample.

- The new duty is latched in the DPWM at most 16 edges after ``E0``
  (``DUTY_LAT_MAX``).
- A sample that arrives while the previous one is in progress waits. A newer
  sample replaces a waiting one. The next sample's partial sum and output
  stages take 13 cycles after an output, so a waiting sample is used only if
  it arrived in the cycle before that output. Any other waiting sample is
  dropped, so every sample that reaches the duty meets ``DUTY_LAT_MAX``.
- Each sample that is dropped, whether replaced or expired, sets
  ``IRQ_STATUS.SAMPLE_DROP`` and counts once in ``SAMPLE_DROP_CNT``. A sample
  ignored during a transient hold or while the compensator is cleared is not
  counted.
- The selection is the tuned set while ``tvr_tune`` selects it, and otherwise
  the bank of ``COEF_SEL``. The compensator starts a partial sum after each
  output, in the first cycle after a clear, and again whenever the selection
  differs from the set of the current partial sum, or a new tuned copy waits,
  while no sample is in progress. It samples the selection when the partial
  sum starts, takes a waiting tuned copy then, and a sample uses that one copy
  of that set for every term, ``b0`` included. So a switch never lands inside a
  sample, and a switch during a transient hold is in force for the first
  sample after the hold. While cleared, the set in use follows the selection.
- While the transient responder holds it, the compensator ignores samples and
  keeps its histories.
- While the rail is off, searching, waiting for calibration or in a fault, the
  compensator is cleared and its histories are held at the start-up state
  described below. A sample that arrives in the first cycles after the clear
  waits for the partial sum of that state, which still meets
  ``DUTY_LAT_MAX``.

Anti-windup
^^^^^^^^^^^

A sample whose ``r`` lies outside the limits drives the duty with the clamped
``y[n]``, and the filter state is then made consistent with that clamped
output. The clamped ``y[n]`` enters the output history, and in place of
``x[n]`` the input history takes the error that would have produced exactly
``y[n]`` from the same history:

.. code-block:: text

   P    = ((acc + 2^19) >>> 12) - b0 * x[n]    history sum in 2^-16 duty LSB, residue included
   d    = 256 * y[n] - P                       2^-16 duty LSB
   q    = min(floor(16 * |d| / |b0|), 4095)    q = 4095 when b0 = 0
   xb   = sign(d) * sign(b0) * q / 16          sign(b0) = +1 when b0 = 0
   x history takes xb, y history takes y[n], e[n] = 0

``b0`` is in ``2^-16`` duty LSB per mV, so ``q`` is in 1/16 mV. ``P`` is exactly
the partial sum of the sample, because ``b0 * x[n] * 2^12`` has no bits below
``2^12``. The input history therefore holds errors in 1/16 mV over ``-256`` to
``+255.9375`` mV. An error sample that is not clamped enters as ``16 * x[n]``,
so an output that stays inside the limits is bit-exact to the formula above.
``xb`` is truncated toward zero. When ``|d| >= 256 * |b0|``, with ``d`` in
``2^-16`` duty LSB as above, it is held at ``+/-4095/16`` mV, and the state then
differs from a consistent one until the next clamped sample corrects it.

We back-calculate the input rather than hold the state or shift in the clamped
output alone, for these reasons:

- The state stays a real state of the linear filter, with ``y[n]`` as its last
  output. Holding the whole state keeps the history from before the clamp, so
  the first sample that is not held meets a stale error history and the lead
  term lifts the duty. Shifting in ``y[n]`` with the large ``x[n]`` leaves a
  state that no input could produce and that winds the duty far past the
  limit.
- While an error holds the duty at a limit, the state follows the input that
  keeps the output exactly at the limit. When the error falls back, the duty
  leaves the limit as the linear filter would from that state, with no stored
  step in the error history.
- A held state keeps the integrator at its level from before the clamp. After
  a load release the duty at zero error is then the full-load duty, and the
  output stays high for as long as the integrator takes to walk it down.

Unlike a held state, a back-calculated one can move the duty off a limit while
the error stays constant, because the back-calculated input follows the inverse
of the filter, which rings where the filter has zeros near ``z = 1`` or on the
negative axis. The Type III bank of ``comp_unit`` shows this at constant errors
of 60 to 127 mV (``make test``). ``comp_unit`` checks every clamped run bit-exactly against the
formula above, and in its windup runs it checks that after an error step whose
first sample reaches a limit, the duty stays on the limit's side of its level
before the step, within 1 LSB, for as long as the error keeps its sign.

``q`` is found by a radix-4 restoring divider of six steps after the sample's
output, which ends before the ``b1`` product of the next partial sum is issued.
It adds nothing to the path from the sample to the duty.

Start-up state
^^^^^^^^^^^^^^

While the compensator is cleared, its output history is held at the start-up
duty and its input history and residue at zero:

.. code-block:: text

   ff   = (R * FF_GAIN) >> 12
   y    = clamp(256 * ff, 256*DUTY_MIN, 256*DUTY_MAX + 255)     all three taps

``R`` is the ramp code. It is the start level ``L`` from the soft-start entry
on, and the clear is held for three cycles after the entry so that the last
start-up duty is the one for ``L``. ``FF_GAIN`` is the duty per reference code
in ``2^-12`` duty LSB, ``65536 / (2000 * Vin)`` for an input of ``Vin`` volts
(11185 for 12 V, the reset value). A soft start that begins at a charged output,
including the restart after a hiccup, then starts from about the duty that
holds the output at ``L``, whichever side of the target ``L`` lies on, and the
loop corrects only the losses. From 0 V the start-up duty is zero. With
``FF_GAIN`` at 0 every start begins from zero.

Compensator tuning
~~~~~~~~~~~~~~~~~~

Firmware starts a tuning run while the rail regulates at its target.
``tvr_tune`` then adds a small sine to the duty, measures the loop gain at
that frequency from the duty before and after the injection, and adjusts a
tuned coefficient set until the loop crosses over at the injection frequency,
in phase mode also with the programmed phase margin. ``tvr_tune`` holds two
units. ``tvr_tune_meas`` has the phase accumulator, the sine table, the
injected term, the correlators and the CORDIC. ``tvr_tune_ctrl`` has the start
checks, the aborts, the knob rules, the coefficient engine and the pending copy
of the tuned set. The copy in use sits in ``tvr_comp``.

Injection
^^^^^^^^^

Compensator outputs are numbered ``n = 0, 1, ...`` from the first output whose
partial sum was started with the tuned set of the run. Output ``n`` carries
the phase ``phi[n]``, with ``phi[0] = 0`` and
``phi[n+1] = (phi[n] + TUNE_FREQ) mod 2^16``. The injection frequency is
therefore ``TUNE_FREQ / 2^16`` of the sample rate, which is ``N`` times the
switching frequency.

.. code-block:: text

   S[k] = round(2^14 * sin(2*pi*(k + 0.5) / 1024))     k = 0..1023, stored for k < 256
   s(phi) = S[phi >> 6]        c(phi) = s((phi + 16384) mod 2^16)
   p[n] = (TUNE_AMP * s(phi[n]) + 2^13) >>> 14           duty LSB, signed
   d[n] = min(max(u[n] + p[n], DUTY_MIN), DUTY_MAX)

``u[n]`` is the compensator's own output, which alone enters its histories and
its anti-windup, and ``d[n]`` is the duty that the DPWM latches. The half-step
offset of the table makes the quarter wave exactly symmetric, so 256 entries
give sine and cosine. ``p`` and the clamp are formed in the compensator's
output stage, so the injection adds no cycle to ``DUTY_LAT_MAX``. Outside a
run, and from the edge at which a run ends, ``p`` is 0.

Measurement
^^^^^^^^^^^

A period boundary follows output ``n`` when ``phi[n] + TUNE_FREQ >= 2^16``.
After the tuned set of a run first comes into use, and again each time a new
tuned set comes into use, the measurement restarts. It lets ``TUNE_SETTLE + 1``
boundaries pass (the first ends the partial period), and a window then spans
the outputs up to and including the one that is followed by the
``2^TUNE_AVG``-th boundary after that. Windows follow each other back to back
until the next restart. Over a window

.. code-block:: text

   du[n] = sat16(u[n] - u[n-1])       dd[n] = sat16(d[n] - d[n-1])
   U = sum(du[n] * s(phi[n])) + j * sum(du[n] * c(phi[n]))
   D = sum(dd[n] * s(phi[n])) + j * sum(dd[n] * c(phi[n]))
   MAG_U = |U| >> TUNE_AVG      MAG_D = |D| >> TUNE_AVG      saturated to 32 bits
   MARGIN = angle(U) - angle(D)                               2^16 per turn, wrapped

``sat16`` saturates to a signed 16-bit value, and each of the four sums is a
48-bit accumulator that saturates. The first difference removes the DC duty and
scales both signals by the same factor at the injection frequency, so the ratio
is unchanged. The loop gain is ``T = -U/D``, so crossover is ``MAG_U = MAG_D``
and the phase margin is ``angle(U) - angle(D)``. One multiplier of 16 by 16
bits forms the four products of each output and the next ``p`` within the
sample interval. A shift-and-add CORDIC in vectoring mode gives magnitude and
angle, with its gain taken out, to within ``2^-12`` of the magnitude plus
1 LSB and 4 LSB of angle (0.022 degrees).

Knobs and the tuned set
^^^^^^^^^^^^^^^^^^^^^^^

The gain ``K`` has 4 integer and 12 fraction bits and the mix ``a`` runs from
0 to 256 in 1/256 steps. The tuned set has the denominator ``a1..a3`` of the
bank that ``COEF_SEL`` selects at the start, copied then, and the numerator

.. code-block:: text

   m[i] = (256 - a) * b[i](bank 0) + a * b[i](bank 1)
   b[i](tuned) = sat32((K * m[i] + 2^19) >>> 20)        i = 0..3

A run starts with ``K = 4096`` (1.0). In gain mode ``a`` is ``256 * COEF_SEL``
and stays there, so the tuned set starts equal to the start bank. In phase mode
``a`` starts at ``TUNE_CTRL.MIX``, and bank 1 must hold the design with more
phase lead at crossover, so the tuner raises ``a`` when the margin is below
target. A serial engine with one multiplier computes the four numerators after
every knob change into the pending copy. The compensator takes a complete
pending copy when a partial sum starts, and it samples the selection of the
tuned set at the same point, so every sample uses one copy for every term.
``TUNE_K``, ``TUNE_MIX`` and ``TUNE_B0..B3`` show the knobs and the numerator
of the newest complete copy.

Control
^^^^^^^

A start is refused unless, in the cycle of the write, there is no fault
(``REFUSE_FAULT``), ``CTRL.EN`` is set, the rail is in run and not ramping,
its ramp code equals its target, ``CTRL.OPEN_LOOP`` is clear and the
responder holds no action (``REFUSE_RAIL``), ``TUNE_FREQ`` lies in 1 to 32767
(``REFUSE_FREQ``), and in phase mode ``a1..a3`` are equal in the two banks
(``REFUSE_DENOM``). The first failing check in that order gives the cause. A
refused start ends at once with ``DONE`` and its cause and raises
``IRQ_STATUS.TUNE_ABORT``. It clears
``CONVERGED`` and changes neither ``ITER``, the knobs, the result registers nor
the set in use.

An accepted start sets ``BUSY`` and clears ``DONE``, ``CONVERGED``, the cause
and ``ITER``. The engine computes the first tuned set and the set is selected.
Each window result then goes through these steps:

1. The gain test holds when ``|MAG_U - MAG_D| <= MAG_D >> TUNE_GTOL``. The
   phase test holds when ``|MARGIN - TUNE_PM_TARGET|``, wrapped, is at most
   ``TUNE_PTOL``. When the gain test holds, and in phase mode the phase test
   too, the run has converged. The injection stops, ``BUSY`` falls, ``DONE``
   and ``CONVERGED`` are set and ``IRQ_STATUS.TUNE_DONE`` is raised. The tuned
   set stays selected.
2. Otherwise ``ITER`` counts the window, and when it reaches
   ``TUNE_MAX_ITER`` the run aborts (``ABORT_ITER``).
3. Otherwise the window makes a step. In gain mode every window makes a gain
   step. In phase mode the windows alternate, the first of the run making a
   gain step. A step whose own test already holds changes nothing, and the
   next window follows without a restart.
4. A gain step lowers ``K`` when ``MAG_U > MAG_D`` and raises it otherwise.
   The shift ``s`` starts at 3 and grows by one, up to 10, whenever the
   direction differs from that of the previous gain step of the run. Then
   ``K = K - (K >> s)`` or ``K + (K >> s)``, clamped to 256 (1/16) and
   65535.
5. A phase step raises ``a`` when the wrapped ``MARGIN - TUNE_PM_TARGET`` is
   negative and lowers it otherwise. The step starts at 32 and halves, down to
   1, whenever the direction differs from that of the previous phase step. Then
   ``a`` moves by the step, clamped to 0 and 256.
6. A step that the clamp stops short, or that starts at the limit it pushes
   against, ends at a limit. Two successive steps of one knob that end at a
   limit abort the run (``ABORT_LIMIT``).
7. After a step the engine computes the new set, and the measurement restarts
   when the compensator takes it.

A busy run aborts, in this order of priority when several causes meet in one
cycle, on a fault (``ABORT_FAULT``), ``CTRL.EN`` cleared or ``CTRL.OPEN_LOOP``
set (``ABORT_EN``), the
rail leaving run or a ramp, whether a soft start, a DVFS request or a
``VID_TARGET`` write (``ABORT_RAMP``), a responder action (``ABORT_TRANSIENT``),
an active count or period other than at the start (``ABORT_COMMIT``), a
``COEF_SEL`` write (``ABORT_COEF_SEL``), ``TUNE_CTRL.ABORT``
(``ABORT_REQUEST``), ``TUNE_TIMEOUT * 1024`` cycles since the start edge
(``ABORT_TIMEOUT``) and an output inside a window whose ``u`` was saturated or
whose ``d`` was clamped (``ABORT_CLAMP``). ``ABORT_LIMIT`` and ``ABORT_ITER``
come from a window result, after every other cause, and any abort wins over a
convergence in the same cycle. A ``TUNE_TIMEOUT`` of 0 aborts a run in its
first cycle. A ``VID_TARGET`` write or a DVFS request equal to the present
target starts no ramp and so aborts nothing. Window results that come while a
new set is computed or waits to be taken are dropped and not shown, because
they belong to the set before the step.

An abort clears ``BUSY``, sets ``DONE`` and the cause, and raises
``IRQ_STATUS.TUNE_ABORT``. From that edge the injection is off, a pending copy
that was not taken is dropped and the tuned set is no longer selected, so the
compensator returns to the bank that ``COEF_SEL`` selects at its next partial
sum start, between two samples. After a ``COEF_SEL`` write that is the written
bank, as for any bank switch. A partial sum that starts at the edge of an abort
can still take a complete pending copy, and its sample then uses that copy.
A ``COEF_SEL`` write drops a pending copy at the edge that ends its access
phase, and the compensator refuses a take during that access phase, so the
copy is never taken. The tuned set comes into use only with a take, so a
selection whose copy is refused leaves the compensator on its bank. The
compensator reads the access phase from a flop of the register block directly,
not through the tuner, because a path through the tuner cannot fit the
crossing of its die into the period. The withdrawal never
depends on an abort cause, which keeps the APB inputs and the error port off
the compensator's products.

While a run is busy, and while the tuned set is selected or in use, the banks
it was built from are locked against writes. In gain mode that is the start
bank and in phase mode both banks. A ``COEF_SEL`` write outside a run
deselects the tuned set. A reset of the block ends a run with no status, and
bank 0 is in use after it.

A window at 1 MHz on four phases with a 50 kHz injection over four periods is
80 us, so a run of 20 windows with their settling takes about 2.4 ms
(1.0 M cycles). The measurement needs an injected error of at least 3 mV
(about 44 duty LSB at 1 MHz and 12 V), because the 1 mV quantization of the
error ADC biases ``|U|`` by 20% at 1.5 mV, and ``TUNE_GTOL`` must be at least
4 to stay within 1 dB of crossover.

Ports between the tuning units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Types are those of ``tvr_pkg``. Pulses last one cycle. Every unit has
``i_clk`` and ``i_rst_n``.

.. list-table:: ``tvr_comp``, tuning ports
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_tuned``
     - in
     - ``coef_bank_t``
     - pending copy of the tuned set, stable while ``i_tuned_new`` is high
   * - ``i_tuned_new``
     - in
     - 1
     - the pending copy is complete and not yet taken
   * - ``i_tuned_sel``
     - in
     - 1
     - the tuned set is selected, sampled when a partial sum starts
   * - ``i_coef_sel_due``
     - in
     - 1
     - an accepted ``COEF_SEL`` write is in its access phase, from a flop of
       its setup phase in ``tvr_regs``
   * - ``i_inj``
     - in
     - ``tune_inj_t``
     - injected term ``p`` of the next output, sampled in its sum stage
   * - ``o_duty``
     - out
     - ``duty_t``
     - ``d``, the duty with the injection, as before with ``o_duty_valid``
   * - ``o_duty_u``
     - out
     - ``duty_t``
     - ``u``, the compensator output, with ``o_duty_valid``
   * - ``o_duty_clamp``
     - out
     - 1
     - with ``o_duty_valid``: ``u`` was saturated or ``d`` was clamped
   * - ``o_set_active``
     - out
     - ``coef_set_e``
     - set of the current partial sum (replaces ``o_bank_active``)
   * - ``o_tuned_taken``
     - out
     - 1
     - pulse at the edge where a partial sum starts with a newly taken copy

The compensator takes the pending copy at a partial sum start when
``i_tuned_sel`` and ``i_tuned_new`` are high and ``i_coef_sel_due`` is low,
and raises ``o_tuned_taken`` at that edge. A partial sum also starts, with no
sample in progress, when the selection (``i_tuned_sel``, or else
``COEF_SEL``) differs from the current set or a new copy can be taken.

.. list-table:: ``tvr_tune``, ports to the rest of the block
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_cfg``
     - in
     - ``tune_cfg_t``
     - tuning registers
   * - ``i_start``, ``i_abort``
     - in
     - 1 each
     - pulses of an accepted ``TUNE_CTRL`` write with ``START`` or ``ABORT``
       (both may be high)
   * - ``i_coef_sel_wr``
     - in
     - 1
     - pulse of an accepted ``COEF_SEL`` write
   * - ``i_coef_sel``
     - in
     - 1
     - ``COEF_SEL``
   * - ``i_bank0``, ``i_bank1``
     - in
     - ``coef_bank_t``
     - coefficient banks
   * - ``i_en``, ``i_open_loop``
     - in
     - 1 each
     - ``CTRL.EN``, ``CTRL.OPEN_LOOP``
   * - ``i_rail_state``, ``i_ramping``
     - in
     - ``rail_state_e``, 1
     - rail state and ``STATUS.RAMPING`` of the setpoint sequencer
   * - ``i_vid_target``, ``i_ramp_code``
     - in
     - ``vid_t`` each
     - target and ramp code
   * - ``i_fault``
     - in
     - 1
     - fault latch
   * - ``i_tr_active``
     - in
     - 1
     - the responder holds the compensator (an action is in progress)
   * - ``i_active_cnt``, ``i_period``
     - in
     - ``ph_cnt_t``, ``period_t``
     - active count and active period
   * - ``i_duty_valid``, ``i_duty``, ``i_duty_u``, ``i_duty_clamp``
     - in
     - 1, ``duty_t``, ``duty_t``, 1
     - compensator outputs
   * - ``i_set_active``, ``i_tuned_taken``
     - in
     - ``coef_set_e``, 1
     - compensator set in use and take pulse
   * - ``o_inj``
     - out
     - ``tune_inj_t``
     - ``p`` of the next output, at most 4 cycles after each output, 0 outside
       a run
   * - ``o_tuned``, ``o_tuned_new``, ``o_tuned_sel``
     - out
     - ``coef_bank_t``, 1, 1
     - pending copy and selection, to the compensator
   * - ``o_bank_lock``
     - out
     - 2
     - bank ``b`` is locked by the tuned set (see ``COEF_SEL`` in
       :doc:`interface`)
   * - ``o_status``
     - out
     - ``tune_status_t``
     - ``TUNE_STATUS`` and the result registers, except ``TUNED``
   * - ``o_done_evt``, ``o_abort_evt``
     - out
     - 1 each
     - interrupt events: convergence, and an abort or a refused start

.. list-table:: ``tvr_tune_meas``, ports to ``tvr_tune_ctrl``
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_run``
     - in
     - 1
     - injecting. Low clears the phase, the sums and ``o_inj``. The first
       output after it rises is ``n = 0``
   * - ``i_restart``
     - in
     - 1
     - pulse: start settling anew (with the first take of a run and every
       later take)
   * - ``i_freq``, ``i_amp``, ``i_avg``, ``i_settle``
     - in
     - from ``tune_cfg_t``
     - injection and window settings
   * - ``i_duty_valid``, ``i_duty``, ``i_duty_u``, ``i_duty_clamp``
     - in
     - as above
     - compensator outputs
   * - ``o_inj``
     - out
     - ``tune_inj_t``
     - ``p`` of the next output
   * - ``o_clamp_evt``
     - out
     - 1
     - pulse: an output inside a window with ``i_duty_clamp``
   * - ``o_result_valid``
     - out
     - 1
     - pulse: the window results below are new
   * - ``o_mag_u``, ``o_mag_d``, ``o_margin``
     - out
     - ``tune_mag_t``, ``tune_mag_t``, ``tune_angle_t``
     - ``MAG_U``, ``MAG_D`` and ``MARGIN`` of the last window, held

``tvr_tune_ctrl`` raises ``i_run`` of the measurement unit at the first take of
a run, together with ``i_restart``, so ``phi[0] = 0`` falls on the first output
computed with the tuned set. The timeout counter takes a parameter
``TIMEOUT_SHIFT`` (default ``TUNE_TIMEOUT_SHIFT``) so that a proof can run
with a short unit.

Setpoint and soft start
~~~~~~~~~~~~~~~~~~~~~~~

The sequencer has the states off, wait-for-calibration, search, soft start, run
and fault (``STATUS.RAIL``). The target register ``T`` takes APB
``VID_TARGET`` writes and DVFS requests.

#. Off: ``CTRL.EN`` clear. Phases tri-stated, reference code 0.
#. Wait-for-calibration: entered when ``EN`` rises or a fault clears. ``T`` is
   loaded with ``BOOT_VID`` when ``EN`` rises. The phases stay tri-stated until
   every built delay line has returned its first in-range measurement.
#. Search: phases tri-stated. The reference code starts at 0. A sample that
   arrives less than 17 cycles after the search starts or after a change of
   ``o_ref_code`` is ignored, because it may have been taken against the old
   reference. A restart after a fault leaves the run reference on
   ``o_ref_code`` for a few cycles into the search, so the count starts at the
   search entry as well. The next sample is judged. A judged sample of -128 raises the reference by 250 codes (125 mV), up to
   ``VID_MAX``. Any other sample, or -128 with the reference already at
   ``VID_MAX``, ends the search with the start level
   ``L = clamp(ref - 2*e, 0, VID_MAX)``.
#. Soft start: the ramp code starts at ``L`` and slews to ``T`` at
   ``SS_SLEW``. Until its first code step, or at once if ``L = T``, the rail is
   in pre-bias and OVP is masked. From the first code step on, OVP compares
   the output against the reference, as in run. Phases run in diode emulation
   for the whole soft start, because a phase that switched synchronously before
   the loop has settled could sink current from a charged output. A start from
   above is the exception (see below). The compensator starts from the
   start-up duty for ``L`` (see Start-up state). UVP and
   the transient responder are masked for the whole soft start. The ramp reaching ``T`` raises ``RAMP_DONE`` and enters run.
#. Run: a new ``T`` slews at ``VID_SLEW`` from the present ramp code.
#. Fault: entered when the fault latch sets. Phases off. ``T`` is reloaded
   with ``BOOT_VID``. When the latch clears, the sequencer goes to
   wait-for-calibration. The rail state follows the fault latch by one cycle,
   on entry and on exit.

A start from above is a soft start whose start level lies above its target,
such as the restart after an OVP. Diode emulation cannot discharge the output,
so only the load does, which is slow at light load and never happens at no load.
A ramp that stepped down faster would leave the output behind until the gap
reached ``OVP_THR``. We let the phases discharge the output along the ramp
instead, as they do for a reference step down in run:

- The ramp starts at ``L`` and slews to ``T`` at ``SS_SLEW``, as in every soft
  start. ``L`` is the output the search measured, so the ramp meets the output
  from its first code on, and no phase sinks toward a reference the output has
  not yet met.
- The compensator starts from the start-up duty for ``L``, which holds the
  output where it is. Once the clear has ended, every phase switches
  synchronously, so the phases sink the current that moves the output along
  the ramp and no more. No phase switches synchronously while the compensator
  is cleared.
- OVP compares the output against the reference from the first code step on.
  The output follows the ramp, so OVP trips only on a real overvoltage.
- The rail enters run when the ramp lands, and the compensator keeps its
  state. No second start-up duty is loaded.

A start from above whose start-up duty is zero (``FF_GAIN`` at 0) runs in
diode emulation like any other soft start, because synchronous switching from
zero duty would sink current from the charged output at once. The choice is
made in the last cleared cycle, and a target write during the soft start does
not change it. Such a start, and a soft start whose target is moved below
the output after the choice, is discharged by the load alone, so at light load
OVP can latch again as described above. A rail that can restart into a charged
output therefore needs a nonzero ``FF_GAIN``.

Averaged over any switching period of a start from above, the current of a
phase is at least ``-(C * dV/dt + dI/2)``. ``C`` is its share of the output
capacitor, ``dV/dt`` the ramp rate at ``SS_SLEW`` (0.5 mV/us per LSB) and
``dI`` the peak-to-peak ripple of a phase at the start level. The ripple term
is there because a phase that begins synchronous switching from zero current
carries ``dI/2`` on average over its first periods. That lifts the output above
the ramp, and the loop then takes about as much back. With the testbench plant
(250 uF and 150 nH per phase, 12 V, ``PERIOD`` 13600) a start from 0.96 V at
``SS_SLEW`` 8 gives a limit of -3.9 A.

The slew uses a per-cycle accumulator and no divider. While the ramp code
``R`` differs from ``T``, every cycle adds the slew to the accumulator. When
the sum reaches 425 the code steps one LSB toward ``T`` and 425 is subtracted.
The accumulator is cleared when a ramp starts from rest and kept when ``T``
moves during a ramp. In soft start and run, ``RAMP_DONE`` reads as set from
the edge after the one at which the last code lands, or at which a target write
equal to ``R`` takes effect.
A code lands when it equals ``T`` as written at the same edge. A step onto the
old ``T`` at the edge of a write that moves ``T`` elsewhere is part of the ramp
toward the new ``T`` and does not set ``RAMP_DONE``.
In the other states nothing ramps, ``R`` holds, and ``RAMP_DONE`` is not
raised.

The end of a soft start is a load release for the loop. While the ramp runs,
the phases carry the load and the charging current of the output capacitor,
``C * dV/dt``, which is 12.5 A per phase at ``SS_SLEW`` 100 (50 mV/us) with the
250 uF per phase of the testbench plant. This current runs down within a few
microseconds after the ramp lands. With the compensator cases of the testbench
(``main_comp_n4.txt``, ``main_comp_n12.txt``) the output lags the ramp, rises
above the reference about 2.5 us after ``RAMP_DONE`` and then sags below it
about 10 us after, before it settles. This is the response of those
coefficients to the release. In these starts the compensator begins from zero
histories (the start-up duty for 0 V), keeps its state through the run entry,
``LOADLINE`` is 0 and the last ramp step is an ordinary one, so neither the
start-up state nor the load line takes part. The charging current, and with it
the transient, scales with ``SS_SLEW``.

``main_ss_settle`` measures the output against the reference from
``RAMP_DONE`` on, after a start from 0 V at ``SS_SLEW`` 100 (``make test-run
ONLY=main_ss_settle``). The figures are instantaneous and include the
switching ripple.

.. list-table::
   :header-rows: 1

   * - Build
     - Load per phase
     - Lowest, at ``RAMP_DONE``
     - Highest
   * - small
     - 3 A
     - -30.1 mV
     - +13.8 mV at 2.5 us
   * - small
     - 1.5 A
     - -32.8 mV
     - +13.0 mV at 2.5 us
   * - large
     - 3 A
     - -40.7 mV
     - +3.2 mV at 2.8 us
   * - large
     - 1.5 A
     - -43.7 mV
     - +3.0 mV at 32 us

At 3 A per phase the sag after the first rise reaches 27.0 mV (small
build) and 33.9 mV (large build) below the reference about 12 us after
``RAMP_DONE``. From 40 us after ``RAMP_DONE`` on the test requires the output
within 10 mV of the reference.

The reference code output is

.. code-block:: text

   droop    = (max(itotal, 0) * LL * 1311) >> 22     about itotal[A] * LL * 0.02
   ref_code = clamp(R - droop, 0, VID_MAX)

``o_ref_code`` follows ``R``, the search reference, the rail state and
``itotal`` by 3 cycles, and a ``VID_MAX`` write clamps it from the next cycle.
``LL`` is the load line in use. Outside soft start and run it equals the
active ``LOADLINE``. In soft start and run it moves one LSB toward
``LOADLINE`` every 64 cycles, so a load-line change under load moves the
reference as a ramp and not as a step.
Taken at once, ``LOADLINE`` 80 written at 60 A would drop the reference by
about 50 mV in one cycle and drive the compensator into its lower limit.

DVFS requests and APB target writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DVFS request is accepted at an edge at which ``i_dvfs_valid`` is high and
``o_dvfs_ack`` is low. ``o_dvfs_ack`` is high for the following cycle. The code
is clamped to ``VID_MAX``. A request and an APB ``VID_TARGET`` write that end
at the same edge both complete, the DVFS code is written, and
``IRQ_STATUS.DVFS_CONFLICT`` is set. Otherwise the later one wins. Requests
are accepted in every rail state. During soft start a new target becomes the
end point of the soft-start ramp, which keeps ``SS_SLEW``.

ADC front end
~~~~~~~~~~~~~

Each built phase has a sample request once per master period (at
``S(m,k) + 8*P`` for an active phase, at ``T0(m) + 8*P`` for a shed one). Like
a gate event, the request counts at the edge of its coarse time. The front end
strobes that phase's current ADC at the first edge from the request on at which
no gate edge of that phase has occurred in the last ``IADC_BLANK`` cycles. Because the front end learns of a gate edge one cycle
after it, a strobe that waits for blanking comes ``IADC_BLANK + 1`` cycles
after the edge. Shed phases keep being sampled, so the current still
decaying in a dropped phase stays in the total.

A request waits until blanking allows its strobe. A request that arrives
while the phase's previous one still waits joins it, so both are served by one
strobe and one sample. The phase is therefore strobed at most once per
request and never loses a request that an edge-free window follows. A waiting
request is cleared only by reset.

Blanking can outlast every edge-free interval of a phase. At 2 MHz (212.5
cycles per period) the longest interval is about ``P`` less the on-time and
both dead times, and the largest ``IADC_BLANK`` of 255 cycles is longer than
that at any duty. While no interval of ``IADC_BLANK + 1`` cycles occurs the
phase gets no strobe. Its corrected current, its filter and the total keep the
values of its last sample, and ``ISAT`` is not touched. The first edge-free
interval long enough ends the wait with one strobe, and a phase that stops
switching (shed, a fault or the tri-state) is strobed ``IADC_BLANK + 1``
cycles after its last edge. To sample every period, ``IADC_BLANK`` must stay
below the shortest of the longest edge-free intervals that the programmed
period, duty range and dead times give.

.. code-block:: text

   I(k)     = sat16(((raw - IOFFSET(k)) * IGAIN(k)) >>> 12)          1/64 A
   F(k)    += ((I(k) << 8) - F(k)) >>> IFILT_SHIFT                  per sample
   Ifilt(k) = F(k) >>> 8
   itotal   = sum of Ifilt(k) over every built phase

A raw code of 0 or 1023 sets the phase's bit in ``ISAT``, and the sample is
otherwise corrected and filtered like any other.

The offset and gain correction uses one shared pipelined multiplier with
per-phase holding registers. Samples of several phases that arrive together
are taken one per cycle in round-robin order. Two strobes of one phase can be
as close as two cycles, which is shorter than a full round. A phase whose held
sample is still waiting when its next strobe has gone out is taken ahead of
the round, so no sample is lost. A current sample that no other sample delays
is in ``IPHASE`` 5 cycles after the edge at which ``i_iadc_valid`` is sampled
high, and in ``ITOTAL`` 2 cycles later on the small build and 4 on the large
build.

Current balancer
~~~~~~~~~~~~~~~~

Once per master period, over the ``N`` active phases:

.. code-block:: text

   mean     = (sum(Ifilt(k), k < N) * RECIP[N]) >>> 24
   e(k)     = mean - Ifilt(k)
   int(k)   = clamp(int(k) + ((BAL_KI * e(k)) >>> 8), -TRIM_MAX, TRIM_MAX)
   raw(k)   = clamp(((BAL_KP * e(k)) >>> 4) + int(k), -TRIM_MAX, TRIM_MAX)
   mt       = (sum(raw(k)) * RECIP[N]) >>> 24
   trim(k)  = raw(k) - mt             k >= 1
   trim(0)  = -sum(trim(k), k >= 1)
   int(k)   = clamp(int(k) - mt, -TRIM_MAX, TRIM_MAX)       after the trims

The trims sum to exactly zero and land at the commit. The last line keeps the
sum of the integrators near zero. Without it the floor in the integral term
and the clamps let the integrators drift together, because only their
differences reach the trims, until the raw trims of some phases sit at the
clamp and stop responding to their errors. Phases at or above ``N``
have zero trim and zero integrator, so a phase that is added or dropped starts
or leaves with a zero integrator. A commit that changes ``N`` makes every trim
zero, because the pending trims were balanced over the old count. The next
computation lands at the following commit. The inputs (``Ifilt``, ``N`` and
the gains) are taken in the period-tick cycle. With ``CTRL.BAL_EN`` clear every trim and
integrator is zero.

Transient responder
-------------------

The responder judges every captured sample ``e[n]`` by its level and by its
rise over the last sample spacing and over the last two. The rise limits are
rates, so a step is judged by how fast the output moves and not by how many
samples the DPWM gives at the present phase count and period. With ``t1[n]``
and ``t2[n]`` the number of cycles from the capture edge of ``e[n-1]`` and of
``e[n-2]`` to that of ``e[n]``, and a rate ``R`` in mV/us, the limits are

.. code-block:: text

   limit(R, t) = ceil(min(R * 154 * t, 2^24) / 2^16)      mV, 154 / 2^16 = 1 / 425.6

   rise1[n] = e[n] - max(e[n-1], 0)       fall1[n] = min(e[n-1], 0) - e[n]
   rise2[n] = e[n] - max(e[n-2], 0)       fall2[n] = min(e[n-2], 0) - e[n]

- step-up if ``e[n] >= TR_UP_LVL``, or ``rise1[n] >= limit(TR_UP_SLOPE, t1[n]) + 1``,
  or ``rise2[n] >= limit(TR_UP_SLOPE, t2[n])``;
- release if ``e[n] <= -TR_DN_LVL``, or ``fall1[n] >= limit(TR_DN_SLOPE, t1[n]) + 1``,
  or ``fall2[n] >= limit(TR_DN_SLOPE, t2[n])``, and the sample does not meet
  the step-up rule.

The two level terms start no action during the level hold-off after an
action (see Level hold-off below). They still count everywhere else a rule is
met, in the arming band and in the step-up test of a release.

The last spacing alone catches a step that starts between two captures at
the second capture after it, which two spacings do not on twelve phases. Its
limit takes 1 mV more than the rate gives, because the 1 mV rounding of the
error ADC weighs twice as much against half the window.

A rise counts from the reference at the lowest, so an overshoot on its way
back to the reference is never taken for a load step, and a fall likewise.
Without that, the full-load step of ``prot_tr_chatter`` on the small build
put a second overlap on an error of -11 mV on its way back from -51 mV, and
the output reached OVP.

Each limit is an accumulator that adds ``R * 154`` per cycle from the capture
one or two samples back and saturates at 256 mV, so the decision needs no
multiplier or divider after the sample and follows every spacing, including a
count or period change and a skipped strobe. A rate register write takes
effect in the next cycle and counts for the cycles after it. At 1 MHz one
spacing is about 35 cycles on twelve phases and 106 on four, so the reset rate
of 40 mV/us asks for a rise of 5 mV and 11 mV over one spacing, and of 7 mV
and 21 mV over two.

A step-up asserts the overlap on every active phase, or on every built phase in
auto mode, and a release blanks every high side. Each action ends on the error
by the ending rule below, and at the latest at its bound:

.. code-block:: text

   Wovl   = max(1, TR_OVL_WIDTH)      cycles, on every phase count
   Wblank = max(1, TR_BLANK_WIDTH)    cycles

The action starts at most 3 edges after ``E0`` of the detecting sample. The
compensator is held from the detecting sample, which it never takes, to the
end of the action, the sample that ends it included, and on exit the loop
resumes from the held state with the next sample. Taking the detecting sample would leave the step in
the history and kick the duty at the first sample after the hold.

The rules judge a sample in the cycle of its capture, so a load step is acted
on at the capture of the first sample that meets a rule, with no cycle added
between the sample and the action or the hold. To keep the error port off
long paths, the levels and the rail qualifiers are registered at the unit's
ports:

- a ``TR_UP_LVL`` or ``TR_DN_LVL`` write, like a rate write, takes effect in
  the next cycle;
- run, a fault and ``STATUS.RAMPING`` reach the rules one cycle after they
  change, so a capture in the first cycle of a ramp or a fault is still judged
  as in run. The fault override of the output stage outranks any action it
  starts.

An action takes ``TR_OVL_WIDTH``, ``TR_BLANK_WIDTH`` and ``TR_CTRL`` as they
stand at its detecting capture, so a write that takes effect at edge ``E``
applies to a detecting sample captured at ``E`` or later, and an action keeps
them to its end. The overlap mask follows the count from the commit edge ``E``
in the same way, and an overlap keeps the mask of its detecting capture to its
end.

The hold reaches the compensator in the cycle of the sample. Its copy of the
rules looks the sample up in hit masks for the rates and for the levels, which
are computed a cycle ahead from the next history, limits and levels. An
assertion keeps both copies equal in every simulation.

Ending rule
~~~~~~~~~~~

An overlap ends once the phase currents have caught up with the load, which
shows as the first capture at which the error has stopped growing. A blank ends
likewise once the output has stopped rising. For an action whose detecting
sample ``e[d]`` has capture edge ``E0``, the captures ``e[k]`` at edges ``Ek``
with ``E0 < Ek <= E0 + W`` are judged in order, where ``W`` is ``Wovl`` or
``Wblank``:

.. code-block:: text

   overlap:  peak[k]   = max(e[d], ..., e[k-1])     ends at e[k] <= peak[k] - 2
   blank:    trough[k] = min(e[d], ..., e[k-1])     ends at e[k] >= trough[k] + 2

The first capture that meets its line ends the action. The action then lasts
``Ek - E0`` cycles, and ``W`` cycles when no capture meets it. A capture at
``E0 + W`` ends the action at its bound either way. The sample at ``Ek`` is held
as well, and the compensator takes the one after it.

The margin is 2 mV because the error ADC rounds to 1 mV, so a flat error can
read 1 mV lower at the next capture. A flat run, or an error saturated at
-128 or +127 mV, therefore never ends an action, and the bound ends it. The rule
looks only at the values of the captures and not at their spacing, so a
capture that a count change brings early or late, or a strobe that is skipped,
is judged like any other, and the bound still counts in cycles.

The rule keeps running whatever the rail does. A fault or a cycle-by-cycle OCP
during an action leaves its timing unchanged, and the fault override and the
OCP of a phase outrank the action at the output stage. A ``TR_EN`` clear
during an action also leaves it to end by its rule or its bound, with no
re-arm.

An action that ends by its rule, before its bound, leaves its own rule armed
(see Arming), because the step may still be under way. A full-load step in
2 us on twelve phases is caught 0.09 us into its ramp, and one capture spacing
later the overlap has added about 74 A and the output is above its level, so
the overlap ends with less than a third of the step in the phase currents. The
rest of the ramp keeps meeting the rate limit, so the rule could not arm again
by its own count, and the output reached UVP. With the rule left armed a second
overlap follows two captures later. The re-arm is made once per step:

- it is made in the cycle after ``Ek`` when the action ended at ``Ek`` by its
  ending rule with ``Ek < E0 + W``, the rules were live (run, no fault, no ramp,
  as they reach the rules) and ``TR_EN`` was set for the capture at ``Ek``,
  ``TR_CTRL.TIMED`` was clear at ``E0``, and the action was not itself started
  by a re-armed rule;
- a re-armed rule behaves as an armed rule in every other respect, and it is
  disarmed by the same conditions;
- it counts as re-armed until its arming count completes (1 us of samples
  inside its band), after which it is armed as usual. An action started by a
  rule that is still re-armed makes no re-arm when it ends.

A ``CTRL.TR_EN`` write that takes effect at edge ``E`` counts for captures at
``E`` and later, for detection and for the re-arm.

The other rule stays disarmed and arms by its count.

With ``TR_CTRL.TIMED`` set at the detecting capture the action has no ending
rule and makes no re-arm, so it lasts its bound. The bit
serves tests that measure the bounds and systems that prefer a fixed charge.

Body braking
~~~~~~~~~~~~

With ``TR_CTRL.BRAKE`` set (the reset value), a release turns both switches of
every phase off for the blank instead of leaving the low sides on. Each phase
then stays tri-stated until its next scheduled leading edge (see Output stage),
so the braking lasts the blank plus up to one period for each phase, and no
runt pulse follows. The bit is taken when the release is
detected, so a ``TR_CTRL`` write during a blank applies from the next one. A
step-up is not affected by the bit.

With the low side on, a positive inductor current falls at ``Vout / L``, about
5.3 A/us at 0.8 V and 150 nH. Through the low-side body diode it falls at
``(Vout + Vdiode) / L``, about 10 A/us with a 0.7 V diode, and it stops at zero
as in diode emulation, so a long blank cannot drive a phase into reverse
current. A full-load release of 25 A per phase in 2 us (12.5 A/us) still
outruns both rates, so the overshoot is set by how early the release is
detected and by the output capacitance.

The handback to the loop is the same with and without braking. The
compensator holds its histories and its last duty from the detecting sample to
the end of the blank, and resumes from them. The held duty is that of the load
before the release. It is not adjusted after a braked release, because the duty
that holds the output depends on the load only through the resistive drop
(0.5 mOhm x 25 A = 12.5 mV per phase, about 0.1% of duty at 12 V), while the
overshoot that the release leaves drives the duty down from the first sample
after the hold.

Arming
~~~~~~

The step-up and release rules are armed separately, and only an armed rule
starts an action. A rule arms once every sample for 1 us (425 cycles) has lain
inside half of its own level without meeting the rule:

- the step-up rule counts a sample with ``2 * e[n] < TR_UP_LVL`` that does not
  meet it;
- the release rule counts a sample with ``2 * e[n] > -TR_DN_LVL`` that does
  not meet it.

The count restarts in each cycle in which a sample outside the band is judged
(the cycle after its capture edge) or a disarming condition below holds, and a
rule whose count reaches 425 is armed from the next edge. A capture 427 cycles
after the last sample outside the band therefore finds the rule armed.

Both rules are disarmed and their counts restart outside run, during a fault,
while the setpoint ramps in run (``STATUS.RAMPING``, after a target write or
a DVFS request) and for the whole of every action. So the first arming in run
waits for the soft-start tracking error (about 60 mV at ``SS_SLEW`` 100 with
the reference compensators) to settle, and a DVFS ramp arms again 1 us after
its last code once its tracking error has settled. A ramp at the fastest
``VID_SLEW`` (424, 212 mV/us) moves the error faster than any rate limit that
still detects a load step, and its tracking error and the overshoot after it
would pass for a step-up and a release. The load-line droop does not count as
a ramp, because it follows the load itself. After an action the samples that follow still meet
the rule that started it, because the compensator has not yet responded to
the step. Acting on each of them would keep the compensator held until the
step was over, and a second overlap while the output recovers from the first
adds charge that the output no longer needs. The band and the time are in
error and in time, not in samples, so the hold-off is the same on both
builds. After an overlap the samples of the step still under way lie inside
the release band, so an overlap that overshoots can be followed by a blank
from 1 us after it ends, and the reverse, through a rate limit (a level only
after the hold-off below). Every sample captured while a rule is disarmed goes
to the compensator as usual. The one exception to the disarming is the re-arm
of an action that ends by its ending rule, given under Ending rule.

Level hold-off
~~~~~~~~~~~~~~

For 20 us (8500 cycles) after the last cycle of every action, ``TR_UP_LVL``
and ``TR_DN_LVL`` start no action, and only the rate limits over one and two
spacings can. The hold-off restarts with every action and runs in every rail
state. Arming is unchanged.

The hold-off is there because the loop swings past the reference while it
recovers from an action. After a full-load release in 2 us with braking off,
the held duty and the 5.3 A/us that each phase loses through its low side
leave an overshoot of about 175 mV. The compensator then drives the output
below the reference. Without the hold-off the swing would meet ``TR_UP_LVL``
about 10 us after the blank and draw an overlap into an output that needs
none, and on the large build the exchange would run to several actions and
keep the output outside 10 mV for the whole 60 us. With the hold-off the loop
takes the swing alone. The swing moves the error more slowly than the reset
rates of 40 mV/us, while the load steps of the reset settings meet
a rate limit at the first or second capture. So the hold-off leaves their detection as it was. A load step slow
enough to reach a level without meeting a rate inside the hold-off is left
to the loop and to UVP and OVP. The hold-off covers the first swing of the
reference compensators, which ring at about 50 kHz with a damping of 0.4, so
the next swing is about a quarter of the first.

With the hold-off the release takes one action on both builds.
``prot_load_step`` gives these figures for a full-load release, 30 to 5 A per
phase in 2 us (``make test``):

.. list-table::
   :header-rows: 1

   * - Build
     - Responder off
     - On, braking off
     - On, braking on
   * - small
     - 210.8 mV, 27.02 us
     - 175.5 mV, 26.02 us
     - 83.9 mV, 17.96 us
   * - large
     - 207.7 mV, 23.28 us
     - 175.0 mV, 22.61 us
     - 82.9 mV, 19.53 us

Each entry is the overshoot and the time until the output stays within
10 mV of its level before the release.

With the reset settings a load step must give at most 2 actions, the first one
on the first sample that meets a rule. ``prot_tr_chatter`` checks this on both
builds on a full-load step and release in 2 us and on two half-load steps
10 us apart.

Reset settings
~~~~~~~~~~~~~~

The reset levels and rates come from the plant of the testbench (per phase
150 nH, 0.5 mOhm, 250 uF and 6 mOhm of output ESR, 12 V in), whose output ESR
scales as ``1/N`` and capacitance as ``N``, so a per-phase load step gives the
same error waveform on both builds.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Reset
     - Reason
   * - ``TR_UP_SLOPE``, ``TR_DN_SLOPE``
     - 40 mV/us
     - A 60 A step in 0.47 us is 5 A per phase on twelve phases and drives
       the error at 6 mOhm x 10.6 A/us = 64 mV/us through the ESR alone. The
       rate must catch it within two captures there, over the last spacing
       of 35 cycles. A full-load release in 2 us (75 mV/us through the ESR)
       must be caught as early, because every 0.1 us of delay leaves 1.25 A
       per phase more to remove. Lower rates take the settling
       after a soft start into a charged output, and the drop from eight
       phases to one at 60 A, for load steps
   * - ``TR_UP_LVL``, ``TR_DN_LVL``
     - 64 mV
     - The level backs the rate up for a step too slow for it. It lies
       above the error that the loop leaves while it settles after a soft
       start at ``SS_SLEW`` 100, and 36 mV below OVP. The arming band of 32 mV lies
       well outside the steady-state error of a few mV
   * - ``TR_OVL_WIDTH``
     - 96 cycles
     - The bound of an overlap. Where the captures lie closer than 96 cycles
       (six phases and more at 1 MHz) the ending rule ends the overlap first.
       At fewer phases the bound ends it, after about ``0.18 A * n * 96``,
       17 A per active phase, which suits the step that one phase carries
   * - ``TR_BLANK_WIDTH``
     - 425 cycles
     - The bound of a blank. With braking each phase then loses about 10 A
       in the blank and more until its next leading edge, and stops at zero.
       A full-load release in 2 us outruns the braked phases, so its blank
       lasts the bound, and a shorter release ends it on the error
   * - ``TR_CTRL.TIMED``
     - 0
     - Actions end on the error

The reset values must hold on both builds with the reference compensators.
There must be no action through a soft start at ``SS_SLEW`` 4 or 100 from
0 V at 1 to 30 A per phase, a soft start into an output charged to 0.5 V,
``VID_SLEW`` 424 ramps between 600, 800 and 1000 mV at 5 and 25 A per phase,
a change between every pair of phase counts at 5 A per phase with at most
30 A on each active phase, and a ``COEF_SEL`` switch between two stable
banks. A 60 A step in 200 cycles and its release must each start an action
at the first or second capture after the load starts to move.

The rules are meant to catch the steps that the loop alone lets past about
30 mV, at the first or second capture. At one phase and 1 MHz the captures are
1 us apart, so a rate rule then asks for a rise of 41 mV over one spacing or
80 mV over two, and the level for 64 mV. The 10 to 30 A step at one phase of
the large build peaks at 25 mV through its 0.5 mOhm of ESR, and the 5 to 15 A
step at one phase at 14 mV on the large build and 28 mV on the small build, so
these steps meet no rule at the reset settings and the loop takes them alone.
The 10 to 30 A step at one phase of the small build (1.5 mOhm) meets the rate.
Lower limits would take the settling after a soft start and the drop of the
phase count for load steps, as given above.

Each phase in an overlap gains about ``(Vin - Vout) / L`` per cycle, 17 A in
96 cycles, so an overlap of ``W`` cycles on ``n`` phases adds about
``0.18 A * n * W``. One capture spacing at 1 MHz is ``425 / n`` cycles, so an
overlap that runs from one capture to the next adds about 75 A at every count.
On twelve phases the first capture after the detecting one already shows the
error falling, because the added current pulls the output up through the ESR
at once. The 60 A step of ``resp_detect`` then ends after 33 cycles with the
phase currents at 72 A against a load of 70 A.

An ending at the first capture back inside the reference (``e[k] <= 0`` for
an overlap, ``e[k] >= 0`` for a blank) would end at the same capture as the
rule above wherever the captures lie inside the bound, because both end at the
first capture after the detecting one. The rule above is used because it needs
no level of its own and a saturated error never ends an action early. Neither
ending acts where the captures lie farther apart than the bound, as on two
phases of the small build, whose captures lie 212 cycles apart.

The bound therefore decides where the captures are sparse. No bound scaled as
``1 / sqrt(n)`` serves both builds (deviation with the responder
on, in mV, against 39.1 mV off for the 20 A step):

.. list-table::
   :header-rows: 1

   * - Bound
     - 10 to 30 A step, two phases of the small build
     - Full-load step from one phase in auto mode, large build
     - Same, small build
   * - 141 / sqrt(n)
     - 31.2
     - UVP (41 cycles)
     - pass (71 cycles)
   * - 180 / sqrt(n)
     - 36.2
     - UVP (52 cycles)
     - pass (90 cycles)
   * - 260 / sqrt(n)
     - 109.9
     - pass (75 cycles)
     - pass (130 cycles)
   * - 333 / sqrt(n)
     - 176.6
     - pass (96 cycles)
     - OVP (167 cycles)
   * - 96
     - 31.1
     - pass
     - pass
   * - 120
     - 31.0
     - pass
     - pass

In auto mode the overlap covers every built phase while the captures still
come at the spacing of the one active phase, so the bound alone sets the
charge there. A bound in cycles that does not fall with the count gives about
17 A per phase in the overlap, so the charge follows the number of phases that
carry the step, and the ending rule cuts it short where the captures are
dense. The bound is 96 cycles rather than 120, because the 20 to 60 A step on
four phases of the small build deviates 47.8 mV with it against 55.9 mV.

``resp_detect`` and ``resp_steps`` at one, half and every built phase give the
figures with the responder off and at the reset settings (``make test``). Each
entry gives the larger of dip and rise in mV, for the step-up and then for its
release, with the responder off, with a width of ``216 / sqrt(n)`` cycles and
no ending rule, and with the reset settings above. Every step takes 200
cycles.

.. list-table::
   :header-rows: 1

   * - Build, phases
     - Step
     - Off
     - 216 / sqrt(n)
     - Reset settings
   * - large, 12
     - 60 A from 10 A
     - 30.5, 30.4
     - 46.0, 20.3
     - 20.4, 20.6
   * - large, 12
     - 10 to 70 A
     - 30.0, 30.1
     - 43.2, 18.1
     - 20.3, 18.2
   * - large, 12
     - 60 to 180 A
     - 59.3, 63.9
     - 34.1, 40.3
     - 13.6, 45.8
   * - large, 6
     - 10 to 70 A
     - 34.2, 44.3
     - 23.0, 22.1
     - 20.7, 22.2
   * - large, 6
     - 30 to 90 A
     - 34.7, 39.0
     - 16.2, 25.1
     - 16.3, 25.2
   * - large, 1
     - 10 to 30 A, 5 to 15 A
     - no rule
     - no rule
     - no rule
   * - small, 4
     - 60 A from 10 A
     - 90.8, 116.5
     - 32.0, 79.8
     - 29.6, 79.8
   * - small, 4
     - 10 to 70 A
     - 94.4, 113.5
     - 31.8, 77.0
     - 31.8, 77.0
   * - small, 4
     - 20 to 60 A
     - 63.5, 64.2
     - 57.6, 43.7
     - 47.8, 43.3
   * - small, 2
     - 10 to 60 A
     - 92.5, 147.4
     - 74.1, 84.5
     - 74.1, 85.4
   * - small, 2
     - 10 to 30 A
     - 39.1, 35.8
     - 65.2, 28.3
     - 31.1, 28.0
   * - small, 1
     - 10 to 30 A
     - 49.2, 78.1
     - 46.7, 55.4
     - 46.7, 42.2
   * - small, 1
     - 5 to 15 A
     - no rule
     - no rule
     - no rule

The full-load step in 2 us of ``prot_tr_chatter`` on twelve phases takes two
overlaps, because the first ends by the rule after one spacing and the re-arm
starts the second. Without the re-arm the output would reach UVP. In auto mode
the full-load step from one phase of ``prot_auto_step`` needs the 96-cycle
bound, and a 62-cycle overlap (``216 / sqrt(12)``) reaches UVP.

Protection
----------

.. list-table::
   :header-rows: 1

   * - Source
     - Condition
     - Qualified on
   * - OVP
     - ``e <= -OVP_THR`` on ``OVP_DEB`` consecutive samples, in run or soft
       start after pre-bias
     - error capture edge
   * - UVP
     - ``e >= UVP_THR`` on ``UVP_DEB`` consecutive samples, in run once armed
       (see below)
     - error capture edge
   * - Average OCP
     - ``itotal > AOCP_THR`` for ``AOCP_DEB`` consecutive cycles, in soft
       start or run
     - total current register
   * - OTP
     - code ``>= OTP_THR`` on ``OTP_DEB`` consecutive samples of one sensor
     - temperature capture edge
   * - OCP count
     - ``OCP_CNT`` consecutive periods truncated on one phase
     - output register edge of the truncation that completes the count

Each error sample is judged against the threshold in force at its capture edge.
A debounce count of 0 acts as 1. Counted from the qualifying edge as edge 1,
every gate enable is low after at most 4 edges. The fault latch is set directly
from the qualified condition and the fault log is captured in parallel.

UVP is masked for the whole soft start and arms in run at whichever comes
first:

- the first sample captured in run within ``+/-PG_WIN``, after which every
  later sample is judged;
- the end of the arming time. Counted from the edge at which the rail enters
  run as edge 0, every sample captured after edge ``1024 * UVP_ARM`` is judged.

With ``UVP_ARM`` at 0, UVP judges every sample captured after the run entry
edge. The arming time restarts at every entry to run, so a restart after a
hiccup has its own. Once armed, UVP stays armed until the rail leaves run, and
a write to ``UVP_ARM`` changes only an arming time still running. Arming does
not depend on ``PROT_EN``, so UVP enabled in run after the arming has ended
judges the next sample. The debounce count starts with the first judged
sample, and a UVP is logged as any other (source 2 and its cycle count).

The window rule keeps UVP off while the output recovers from the soft-start
tracking error in the first samples after the ramp lands, and arms it as soon
as the output has arrived. The arming time covers an output that never
arrives, such as a rail held low by an overload after the soft start, which
would otherwise be left to OCP alone.

The reset ``UVP_ARM`` of 42 (about 101 us) lies far beyond the settling of a
normal start. ``main_ss_matrix`` starts the rail at ``PERIOD`` 6800 and 54400,
on one phase and on every phase, from 0 V and from a 0.6 V prebias, at the
reset ``SS_SLEW`` and protection settings (``make test-run
ONLY=main_ss_matrix``). None faulted. Every start but one armed UVP on an
in-window sample at most 1698 cycles (4 us) after the run entry. The
exception, one phase at ``PERIOD`` 54400 from 0 V on the large build, runs the
twelve-phase compensator at 1/48 of its sample rate, so its output still lagged
the reference by more than 60 mV when UVP armed by time. Its highest error
after that was 67 mV, below the ``UVP_THR`` of 100 mV. The lag at the end of the ramp
grows with ``SS_SLEW`` and falls with the loop gain, so a much shorter arming
time would trip such starts.

Cycle-by-cycle OCP passes the comparator flag through two synchronizer flops to
the output register, so the high side is off after at most 3 edges counted from
the first synchronizer flop. While the synchronized flag is high the high side
cannot turn on.

The fault log holds the first fault since it was last cleared: source, phase
(for OCP and OTP) and the value of a free-running 32-bit cycle counter at the
edge the latch set.

With ``CTRL.HICCUP_EN`` set, the latch clears after ``HICCUP_TIME * 1024``
cycles and, for OTP, once every sensor reads below ``OTP_THR - OTP_HYST``. The
rail then restarts through wait-for-calibration and search. Each restart
counts a retry. A fault that would exceed ``RETRY_MAX`` retries locks the
latch, which then needs ``FAULT_CLR.LATCH``. The retry count clears when the
rail reaches run. With hiccup off, the latch holds until ``FAULT_CLR.LATCH``.
Clearing ``CTRL.EN`` clears the latch and the retry count, not the log.

Power good is set in run, with no fault, while the newest error sample lies
within ``+/-PG_WIN`` mV.

Telemetry
---------

At each period tick the telemetry unit samples every ``Ifilt(k)``, ``itotal``
and the output voltage ``V = max(ref_code - 2*e, 0)`` (codes, with ``e`` the
newest sample). Over a window of ``2^TELEM_CFG`` ticks it keeps the sum,
minimum and maximum of each. At the end of the window it publishes the averages
(sum shifted right by the window, floor), minima and maxima, and raises
``TELEM_DONE``. ``V`` can exceed the 12-bit register field when ``VID_MAX`` is
above 3839, so the published voltage figures saturate at 4095. The energy uses
the unsaturated value. The energy accumulator adds ``V * max(itotal, 0) * P`` at every
period tick into a 72-bit sum, and ``ENERGY`` is bits 71 to 24 of that sum.
One LSB of ``ENERGY`` is ``2^24 * 0.5 mV * (1/64) A * Tclk/32``, about 9.6 nJ.
Reading ``ENERGY_LO`` latches the upper word for the next ``ENERGY_HI`` read.

A tick's term is in ``ENERGY`` at most 32 cycles after the tick, and every
published window is complete at most 32 cycles after the tick that ends it.
We form the energy product on one radix-4 shift-add multiplier (about 20
cycles per tick) and run the per-phase statistics through one adder and one
pair of comparators, a phase per cycle, because ticks are at least 212 cycles
apart.

Delay-line calibration
----------------------

While ``CTRL.CAL_EN`` is set, the calibration unit visits the built lines in
turn. It raises the line's request for one cycle and waits for its count, which
is the number of taps the line passes in 64 clocks, so taps per clock with 6
fraction bits. A count from 2560 to 4095 (40.0 to 63.98 taps per clock)
becomes the line's scale. A count out of range, or no answer within 256
cycles, sets the line's ``CAL_ERR`` bit and keeps the old scale. After each
visit the unit waits ``CAL_INTERVAL`` cycles, as the register stands at the end
of the visit, and clearing ``CTRL.CAL_EN`` ends the wait. A visit that is under
way when ``CAL_EN`` is cleared completes, and its answer or time-out is taken
as in any visit, with no wait after it. The first visit after ``CAL_EN`` is set
again is to line 0. Until its first in-range count a
line's scale is 2048 (32.0), which makes the tap code equal the fine code, and
the rail waits for every built line before it starts.

Reset
-----

While ``i_rst_n`` is low every gate enable is low, ``o_pready`` and
``o_dvfs_ack`` are low, every strobe and request is low, and the ADC, DVFS and
measurement inputs are ignored. After reset the rail is off until software sets
``CTRL.EN``. All control state is reset. No logic relies on initial values.

Formal verification
-------------------

``make formal`` runs the SymbiYosys proofs on the small build, and ``make
formal-deep`` runs the one-pulse proof over three periods, which is too slow
for ``make check``. A run passes only when its log ends in ``DONE (PASS``, and
a run that is undecided or reaches its time-out fails. The harnesses are in
``dv/formal``.

.. list-table::
   :header-rows: 1

   * - Proof (task)
     - Units
     - Engine
     - Result
   * - ``tvr_phase_interlock`` (``free``, ``spec``)
     - output stage
     - abc pdr
     - unbounded
   * - ``tvr_fault_off`` (``prove``)
     - protection and every output stage
     - abc pdr
     - unbounded
   * - ``tvr_regs_commit`` (``prove``)
     - register block
     - abc pdr
     - unbounded
   * - ``tvr_tune`` (``timeout``, ``timeout_one``, ``set``)
     - tuner and compensator
     - abc pdr
     - unbounded
   * - ``tvr_one_pulse`` (``trail``, ``dual``)
     - time base, generation terms, edge unit and its two pulse engines
     - abc bmc3
     - bounded, 180 cycles (two periods)
   * - ``tvr_one_pulse`` (``trail3``, ``dual3``), in ``make formal-deep``
     - time base, generation terms, edge unit and its two pulse engines
     - abc bmc3
     - bounded, 232 cycles (three periods)
   * - ``tvr_phase_interlock`` (``pins``), in ``make formal-deep``
     - output stage, dead time at the pins in taps after a moved turn-off
     - smtbmc yices
     - bounded, 30 cycles

``make formal`` also runs the cover tasks of ``tvr_phase_interlock``
(``cover``), ``tvr_fault_off``, ``tvr_regs_commit``, ``tvr_tune``
(``timeout_cover``, ``set_cover``) and ``tvr_one_pulse`` (``cover``), 15 tasks
in all, four at a time
(``FORMAL_JOBS``). ``make formal-deep`` runs ``trail3``, ``dual3``,
``cover3`` and ``pins`` at once.

One pulse per period
~~~~~~~~~~~~~~~~~~~~

The one-pulse proof states that an active phase gets exactly one pulse start in
every master period, that an inactive phase gets none, and that no pulse starts
before the first period. A period runs from one
period tick to the next, and the phase is due a pulse when it is active at the
opening tick. The start is counted where ``o_phase_start`` is, three registers
after the edge unit. The same rule is ``a_one_lead`` and ``a_lead_per_period``
in ``tvr_dpwm``, which every simulation checks at the full period on both
builds. Those assertions leave out the cycles before the first period tick.

The time base, the generation terms (``tvr_dpwm_terms``) and the edge unit
handle every period with the same control logic, so we prove them at a quarter
of the minimum period. The harness holds ``PERIOD`` at 1700 fine steps (53
cycles and 4 fine steps, so successive period starts fall on different fine
codes) and keeps these inputs free:

- the phase under proof, any of the four, fixed for the run,
- the phase count, any of 1 to 4 for the first period and again at each
  commit, which may also be skipped,
- ``DT_RISE`` and ``DT_FALL`` up to 127, ``TON_MIN`` and ``TOFF_MIN`` up to 255
  with ``TOFF_MIN`` at least ``DT_RISE + DT_FALL`` (the register ranges divided
  by four), changed only at a commit,
- the phase's trim over its full 14-bit range, changed only at a commit,
- ``ton_raw`` in every cycle, from 0 to ``16*P``,
- ``PWM_MODE.DIODE_EMU`` with the other settings, and the soft-start flag in
  every cycle, so skipped pulses are included.

The offsets are the phase-manager formula evaluated for the small period. Reset
is applied in the first cycle only. Every register of these units is reset, so a
later reset only repeats the states from the start.

The ``trail`` task proves trailing-edge mode and ``dual`` proves dual-edge mode,
each to a depth of 180 cycles. The first period starts at cycle 64
(``FIRST_START``) and a period is 53.125 cycles, so the checks at the ends of
the first three periods fall in cycles 118, 171 and 224. A depth of 180 cycles
holds two whole periods with their checks and one count change, and the pulses
of the second period start while those of the first are still in flight.

The ``trail3`` and ``dual3`` tasks prove the same modes to 232 cycles, which
holds three whole periods with their checks and two commits that each change
the count. Only there can a phase be dropped at one commit and added back at
the next while its dropped pulse still holds its engine, so the release of that
engine and the first pulse after the add-back are checked only at this depth.

The ``cover`` task shows that an added phase and a dropped phase each reach the
check at the end of their first period within 180 cycles, and that both pulse
engines of a phase are busy at once. The ``cover3`` task shows in addition, within
232 cycles:

- an add-back under the phase's own dropped pulse (``c_readd_held``). In the
  trace that sby found, phase 2 runs in the first period with a count of 4. The
  commit in cycle 70 drops it (count 2), and the commit in cycle 123 adds it
  back (count 3) while engine 1 still holds the dropped pulse. The new pulse is
  armed on engine 0 in cycle 130, and engine 1 is released in cycle 142;
- the check at the end of the first period after such an add-back, with the
  held engine released before it (``c_readd_checked``, cycle 224);
- two count changes in a row, each at a commit, with the check at the end of
  the second period they set (``c_two_changes``, cycle 224).

A ``cover`` task stops when every cover statement is reached, in cycle 171
for ``cover`` and 224 for ``cover3``. The three-period tasks run in ``make
formal-deep`` with a limit of two hours per task (``FORMAL_DEEP_TIMEOUT``),
not in ``make check``, because each needs several minutes of process time and,
beside the builds of a shared machine, over an hour of wall clock.

What the small period leaves out:

- ``COMMIT_ADVANCE`` and ``FIRST_START`` keep their full values. At 53 cycles
  the commit point falls 5 cycles after the period tick and the arming 4 cycles
  after the commit point, so most armings wait for a pulse engine, which at the
  full period happens only with many phases.
- A fourth period in ``make formal-deep``, and a third in ``make formal``.
- Periods other than 1700, and commits that change ``PERIOD``. With one period
  every generation takes the live on-time, so the on-time that a pulse engine
  holds for its own period is not exercised.
- The upper bits of the 24-bit time counters, which stay zero within the depth,
  and with them the wrap of the time base.
- The full ranges of dead time, minimum times, on-time and offset, and their
  rounding at the full size.
- The output stage and the overrides, which have their own proofs.

The proof is bounded, because abc pdr does not finish on this harness and
smtbmc k-induction at depth 20 fails its induction step without helper
invariants.

Coverage
--------

``make coverage`` measures how much of the RTL the passing tests reach. It
rebuilds the top-level testbench with Verilator's ``--coverage-line`` and
``--coverage-user`` in its own folder (``COV_DIR``, by default
``build/<build>/coverage``), runs every test that ``dv/tests.list`` marks
``pass`` for the build, and merges the data with ``verilator_coverage``. The
target fails when a test fails, when a step cannot run, when the line total or
the branch total is below 90%, or when a cover point of the test plan that is
not excluded is never hit. ``dv/coverage/report.py`` prints both figures for
each unit and in total, and every cover point with its count, and it writes
every cover point with the tests that hit it to ``cover.txt`` in that folder.
The sources annotated by ``verilator_coverage --annotate`` in ``annotate/``
mark every line and branch that no test reached, excluded ones included.

Lines and branches are counted in ``rtl/*.sv`` only, and the testbench is
compiled without line counters (``dv/coverage/coverage.vlt``). We count as
follows:

- A line is a source line under a line or branch point, taken from the DA
  records that ``verilator_coverage --write-info`` writes. It is covered when
  any test executes it once. Continuous assignments carry no line point, so
  ``tvr_top`` has no figure.
- A branch is a branch point: each arm of an ``if`` and its ``else``, which is
  counted even when it is not written, and each arm of a ``?:``. Verilator
  counts the earlier arms of an ``if`` and ``else if`` chain and the items of a
  ``case`` as line points, so those appear under lines only.
- We count branch points rather than the BRDA records of the lcov file, because
  lcov lists a branch again on every line of a branch nested inside it. The
  count is checked against ``verilator_coverage --report summary``.
- The generate instances of a unit share their points, so a line of the phase
  units is covered when any phase reaches it.
- The cover points of the test plan are the ``cover property`` statements of
  ``dv/coverage/tvr_cover.sv``, counted through ``--coverage-user``. The module
  is bound into ``tvr_top`` in both builds and is described in
  :doc:`verification`. A point counts every cycle in which its event holds. A
  ``cover property`` in the RTL is not counted.

The exclusions and their reasons are listed in ``dv/coverage/exclusions.txt``:

- The ``ifndef SYNTHESIS`` block at the end of each module. It holds the
  assertions and the counters and functions that only feed them, none of which
  is taped out.
- The ``default`` items of the balancer and calibration state machines. Their
  ``case`` names every state, and the state register takes no other value.
  The rail sequence's ``default`` item is counted, because a random power-up
  state reaches it before reset (``sys_random_faults_s22``).
- The constant function that builds the reset offset table of the phase
  manager, which is evaluated during elaboration only.
- The cover point ``c_strobe_skip`` on both builds, because no period start
  comes within ``COMP_INTERVAL`` of the previous strobe (see Error sampling).

A cover point is excluded only where the specification makes it unreachable in
that build. A point that no passing test reaches needs a test, and the target
also stops when an excluded point is hit.

A rule names the text it matches rather than a line number, so it follows the
source as it changes. The target stops when a rule matches nothing, when an
unreachable rule matches more than one line, or when a test reaches a line
excluded as unreachable. It also stops when a line of the data or of the lcov
files cannot be read, when ``verilator_coverage`` fails, or when a cover point
of ``tvr_cover.sv`` is missing from the data. Code that a build does not
elaborate carries no points and needs no rule.

The unit tests are not included. The DPWM testbench holds the unit under
another hierarchy, so each of its branches would be counted twice, and the
compensator test builds its own model.
