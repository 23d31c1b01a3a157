Tuvalu-VRC interface specification
==================================

This document gives what is seen at the ports and registers of ``tvr_top``.
The behaviour behind them, with the formulas the reference model implements,
is in :doc:`architecture`. ``N_PH`` below is ``NUM_PHASES`` (12 in the large
build, 4 in the small build). Register addresses do not depend on the build.

Clock and reset
---------------

There is one clock domain. ``i_clk`` runs at 425 MHz and ``i_rst_n`` is a
synchronous active-low reset that is already synchronous to ``i_clk``.
``i_rst_n`` low at one rising edge resets the whole block. Every input except
``i_ocp_flag`` is sampled on the rising edge of ``i_clk``.
``i_ocp_flag`` is asynchronous and passes a two-flop synchronizer.

Every other input may change from 50 ps to 40% of the period after the rising
edge of ``i_clk`` at the block's pin, and every output changes from 50 ps to
60% of the period after it. The registers of the block sit 350 ps after
``i_clk``, and the block gives its input paths the hold delay this needs. The
route from an ``i_ocp_flag`` pin to its first synchronizer flop is at most a
fifth of the period.

While ``i_rst_n`` is low:

- every gate enable, strobe and measurement request is low;
- ``o_pready`` and ``o_dvfs_ack`` are low, so no APB transfer and no DVFS
  request completes, and every ADC, temperature and measurement input is
  ignored;
- ``o_irq``, ``o_fault`` and ``o_pgood`` are low and ``o_ref_code`` is 0.

Edge 0 is the first rising edge at which ``i_rst_n`` is sampled high.
``o_pready`` is high from edge 0 on, so an APB transfer whose setup phase is
the cycle before edge 0 finishes its access phase in the next cycle, with zero
wait states. A DVFS request that is valid at edge 0 is accepted at edge 0. A
reset in the middle of an APB transfer abandons it. Nothing that was written
before the reset survives it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 10 50 16

   * - Port
     - Dir
     - Width
     - Timing and meaning
     - In reset
   * - ``i_clk``
     - in
     - 1
     - 425 MHz clock
     - running
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
     - low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
     - ignored
   * - ``i_paddr``
     - in
     - 12
     - byte address, word aligned
     - ignored
   * - ``i_pwdata``
     - in
     - 32
     - write data
     - ignored
   * - ``i_pstrb``
     - in
     - 4
     - write strobes, must be ``4'hF`` on writes
     - ignored
   * - ``i_pprot``
     - in
     - 3
     - ignored
     - ignored
   * - ``o_pready``
     - out
     - 1
     - high from edge 0 on (zero wait states)
     - 0
   * - ``o_prdata``
     - out
     - 32
     - read data, valid in the access phase
     - 0
   * - ``o_pslverr``
     - out
     - 1
     - error response, valid in the access phase
     - 0
   * - ``o_irq``
     - out
     - 1
     - level interrupt, registered OR of ``IRQ_STATUS & IRQ_ENABLE``
     - 0
   * - ``i_dvfs_valid``
     - in
     - 1
     - DVFS request, held with the code until acknowledged
     - ignored
   * - ``i_dvfs_code``
     - in
     - 12
     - requested target, 0.5 mV/LSB
     - ignored
   * - ``o_dvfs_ack``
     - out
     - 1
     - one-cycle acknowledge, registered
     - 0
   * - ``o_ref_code``
     - out
     - 12
     - reference DAC code for the window ADC, 0.5 mV/LSB
     - 0
   * - ``o_eadc_strobe``
     - out
     - 1
     - one-cycle error-ADC sample strobe
     - 0
   * - ``i_eadc_valid``, ``i_eadc_data``
     - in
     - 1, 8
     - error sample, two's complement mV, reference minus output
     - ignored
   * - ``o_iadc_strobe``
     - out
     - ``N_PH``
     - one-cycle current-ADC strobe per phase
     - 0
   * - ``i_iadc_valid``, ``i_iadc_data``
     - in
     - ``N_PH``, ``N_PH`` x 10
     - current sample per phase, raw unsigned code
     - ignored
   * - ``i_temp_valid``, ``i_temp_code``
     - in
     - ``N_PH``, ``N_PH`` x 8
     - power-stage temperature sample per phase
     - ignored
   * - ``i_ocp_flag``
     - in
     - ``N_PH``
     - asynchronous overcurrent comparator flag per phase
     - ignored
   * - ``o_hs_en``, ``o_ls_en``
     - out
     - ``N_PH`` each
     - high-side and low-side enables, both low is the tri-state
     - 0
   * - ``o_hs_tap``, ``o_ls_tap``
     - out
     - ``N_PH`` x 6 each
     - delay-line tap code of each output
     - 0
   * - ``o_dl_meas_req``
     - out
     - ``N_PH``
     - one-cycle measurement request per delay line
     - 0
   * - ``i_dl_meas_valid``, ``i_dl_meas_count``
     - in
     - ``N_PH``, ``N_PH`` x 12
     - measured taps in 64 clocks per line
     - ignored
   * - ``o_fault``
     - out
     - 1
     - fault latch
     - 0
   * - ``o_pgood``
     - out
     - 1
     - power good
     - 0

Handshakes
----------

APB4
~~~~

The slave has zero wait states. Read data and the error response are decided in
the setup phase and registered, so they are valid throughout the access phase.
A write takes effect at the edge that ends its access phase, unless it is
refused. A refused write changes nothing. ``i_pprot`` is ignored.

``o_pslverr`` is raised for:

- an unmapped address, including an address with ``i_paddr[1:0]`` not zero and
  an index past 11 in a per-phase block;
- a write to a read-only register;
- a write with ``i_pstrb`` other than ``4'hF``;
- a write of a value outside the legal range given in the register tables;
- a write to a coefficient of a locked bank (see ``COEF_SEL``);
- a tuning-configuration write while a tuning run is busy (see
  ``TUNE_CTRL``).

Reads never fail on a mapped address. Per-phase registers of phases the build
lacks read as zero and ignore writes without an error. Bits outside the defined
fields are ignored on write and read as zero. A range check applies to the
field value.

DVFS
~~~~

The requester raises ``i_dvfs_valid`` with ``i_dvfs_code`` and holds both until
``o_dvfs_ack``. A request is accepted at an edge at which ``i_dvfs_valid`` is
high and ``o_dvfs_ack`` is low, and ``o_dvfs_ack`` is high for the one cycle
after that edge. The requester may present the next request in the cycle after
the acknowledge. A code above ``VID_MAX`` is clamped to ``VID_MAX``. Requests
are accepted in every rail state.

Error ADC
~~~~~~~~~

``o_eadc_strobe`` rises at edge ``coarse(S(m,k))`` of every active phase while
``CTRL.EN`` is set and lasts one cycle. The converter must return exactly one
sample per strobe, with ``i_eadc_valid`` high for one cycle, 2 to 12 cycles
after the strobe. The sample is taken against the ``o_ref_code`` present at the
strobe.

Current ADCs
~~~~~~~~~~~~

``o_iadc_strobe[k]`` is a one-cycle strobe that serves the sample request
each built phase has once per master period. It never comes within
``IADC_BLANK`` cycles after a gate edge of that phase, so a request can wait,
and requests that meet while one waits share one strobe (ADC front end in
:doc:`architecture`). Each converter must return exactly one sample per strobe, with
``i_iadc_valid[k]`` high for one cycle, 2 to 12 cycles after its strobe.

Temperature sensors
~~~~~~~~~~~~~~~~~~~

Each sensor presents ``i_temp_valid[k]`` for one cycle with a new code whenever
it has one. There is no request and no minimum interval.

Delay lines
~~~~~~~~~~~

A gate enable that changes at edge ``c`` reaches its pin ``tap / taps_per_clock``
clocks later, with ``tap`` the code held on that output's tap port across edge
``c``. A tap code never changes at an edge at which its own output's enable
changes. Lines are specified for 40 to 63.98 taps per clock (counts 2560 to
4095).

``o_dl_meas_req[k]`` is a one-cycle request. The line must answer once, 64 to
128 cycles later, with ``i_dl_meas_valid[k]`` for one cycle and the number of
taps it passes in 64 clocks on ``i_dl_meas_count[k]``. At most one request is
outstanding.

Register map
------------

Access types: RW read/write, RO read-only, W1C write one to clear, WO
write-only (reads as zero). *Shadowed* registers are written to a shadow copy
and take effect at the next commit (see :doc:`architecture`). Every other
register takes effect at the edge that ends the write.

Global
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 8 12 42

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x54565243
     - block identifier
   * - 0x004
     - ``BUILD``
     - 3:0, 15:8
     - RO
     - ``N_PH``, 0x01
     - phase count of the build, version
   * - 0x008
     - ``CTRL``
     - 7:0
     - RW
     - 0x08
     - bit 0 ``EN``, 1 ``HOLD``, 2 ``OPEN_LOOP``, 3 ``CAL_EN``, 4 ``TR_EN``,
       5 ``HICCUP_EN``, 6 ``AUTO_PH``, 7 ``BAL_EN``
   * - 0x00C
     - ``STATUS``
     - 7:0
     - RO
     - 0
     - 2:0 rail state (0 off, 1 wait-for-calibration, 2 search, 3 soft start,
       4 run, 5 fault), 3 fault, 4 power good, 5 every line calibrated,
       6 offset table busy, 7 ramping
   * - 0x010
     - ``IRQ_STATUS``
     - 10:0
     - W1C
     - 0
     - 0 ``RAMP_DONE``, 1 ``FAULT``, 2 ``DVFS_CONFLICT``, 3 ``SAMPLE_DROP``,
       4 ``CAL_ERR``, 5 ``ISAT``, 6 ``TELEM_DONE``, 7 ``PH_CHANGE``,
       8 ``TRANSIENT``, 9 ``TUNE_DONE``, 10 ``TUNE_ABORT``
   * - 0x014
     - ``IRQ_ENABLE``
     - 10:0
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x018
     - ``ACTIVE_PH``
     - 3:0
     - RO
     - ``N_PH``
     - active phase count
   * - 0x01C
     - ``ACTIVE_PERIOD``
     - 15:0
     - RO
     - 13600
     - active period, fine steps

An event that sets an ``IRQ_STATUS`` bit in the same cycle as a write that
clears it leaves the bit set. ``CAL_ERR`` and ``ISAT`` are set with any of the
per-line and per-phase bits of ``CAL_ERR`` and ``ISAT`` below, and, like every
bit here, cleared only by a write of 1 to the bit itself. Clearing the per-line
or per-phase bits leaves them set.

Setpoint
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 8 10 42

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Range
     - Meaning
   * - 0x020
     - ``VID_TARGET``
     - 11:0
     - RW
     - 0
     - 0 to ``VID_MAX``
     - target code, 0.5 mV/LSB. Reads return the target register, which DVFS
       requests also write
   * - 0x024
     - ``VID_SLEW``
     - 8:0
     - RW
     - 20
     - 1 to 424
     - slew in run, 0.5 mV/us per LSB
   * - 0x028
     - ``BOOT_VID``
     - 11:0
     - RW
     - 1600
     - 0 to ``VID_MAX``
     - soft-start target
   * - 0x02C
     - ``SS_SLEW``
     - 8:0
     - RW
     - 4
     - 1 to 424
     - soft-start slew
   * - 0x030
     - ``VID_MAX``
     - 11:0
     - RW
     - 2800
     - ``BOOT_VID`` to 4095
     - highest target and reference code
   * - 0x034
     - ``VID_STATUS``
     - 11:0, 27:16
     - RO
     - 0
     -
     - ramp code, reference code
   * - 0x038
     - ``LOADLINE``
     - 9:0
     - RW, shadowed
     - 0
     - 0 to 1023
     - load line, 10 uOhm/LSB. In soft start and run a new value reaches the
       droop one LSB every 64 cycles

DPWM
~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 8 14 38

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Range
     - Meaning
   * - 0x040
     - ``PERIOD``
     - 15:0
     - RW, shadowed
     - 13600
     - 6800 to 54400
     - switching period, fine steps
   * - 0x044
     - ``PHASE_CNT``
     - 3:0
     - RW, shadowed
     - ``N_PH``
     - 1 to ``N_PH``
     - commanded phase count
   * - 0x048
     - ``PWM_MODE``
     - 2:0
     - RW, shadowed
     - 0
     -
     - bit 0 dual edge, 1 dither, 2 diode emulation
   * - 0x04C
     - ``DT_RISE``
     - 8:0
     - RW, shadowed
     - 136
     - see ``TOFF_MIN``
     - dead time before a high-side turn-on, fine steps
   * - 0x050
     - ``DT_FALL``
     - 8:0
     - RW, shadowed
     - 136
     - see ``TOFF_MIN``
     - dead time before a low-side turn-on, fine steps
   * - 0x054
     - ``TON_MIN``
     - 9:0
     - RW, shadowed
     - 272
     -
     - minimum on-time, fine steps
   * - 0x058
     - ``TOFF_MIN``
     - 9:0
     - RW, shadowed
     - 544
     - at least ``DT_RISE + DT_FALL``
     - minimum high-side off-time, fine steps
   * - 0x05C
     - ``DE_THR``
     - 15:0
     - RW, shadowed
     - 0
     -
     - diode-emulation current threshold, signed, 1/64 A
   * - 0x060
     - ``DUTY_OL``
     - 15:0
     - RW
     - 0
     -
     - open-loop duty
   * - 0x064
     - ``DUTY_MIN``
     - 15:0
     - RW
     - 0
     - at most ``DUTY_MAX``
     - compensator lower limit
   * - 0x068
     - ``DUTY_MAX``
     - 15:0
     - RW
     - 0xE000
     - at least ``DUTY_MIN``
     - compensator upper limit
   * - 0x06C
     - ``BAL_KP``
     - 7:0
     - RW, shadowed
     - 16
     -
     - balancer proportional gain
   * - 0x070
     - ``BAL_KI``
     - 7:0
     - RW, shadowed
     - 4
     -
     - balancer integral gain
   * - 0x074
     - ``BAL_TRIM_MAX``
     - 12:0
     - RW, shadowed
     - 1024
     - 0 to 4089
     - trim and integrator clamp, 1/16 fs. The limit keeps the trims,
       which can reach twice the clamp, inside their 14-bit format

The three-way rule on ``TOFF_MIN``, ``DT_RISE`` and ``DT_FALL`` is checked on
the shadow values at a write to any of them, and a write that would break it is
refused.

Legal register combinations
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every value of every field is accepted except where the three-way rule above
refuses a write, and for every accepted combination the block keeps the two
enables of a phase apart and never makes an interval of a switch shorter than
one clock less one tap at the pins (see Shortest switch intervals in
:doc:`architecture`). No combination is refused for being short: where
register values would place two changes of one switch on neighbouring clock
edges, the output stage leaves the short pulse out or holds the change one
edge, as that section gives.

The schedule of the Edge schedule sections is placed exactly, with no pulse
left out and no edge held by the two-edge rule, when, in fine steps,

.. code-block:: text

   TON_MIN  >= 65
   TOFF_MIN >= DT_RISE + DT_FALL + 65
   TOFF_MIN >= 2*DT_FALL + 130        only for a phase drop in dual-edge mode and
                                      for a change from dual-edge to trailing-edge
                                      mode
   3*TOFF_MIN >= 4*DT_RISE + 2*DT_FALL + 130
                                      only for a change from trailing-edge to
                                      dual-edge mode

65 fine steps are two clocks and one fine step: two edges plus the margin for
an edge whose tap code of 64 moves it one edge later. A ``PERIOD``
shrink or an earlier offset in dual-edge mode can cut a high-side pulse to
fewer than two edges with any values (see On-time). Outside these bounds the
block does the following, and the reference model does the same:

- ``TON_MIN`` below 65: a high-side pulse whose two change edges are
  neighbours is left out together with the low-side turn-on of its pulse, and
  the phase stays tri-stated from that pulse's leading edge to the next.
- ``TOFF_MIN - DT_RISE - DT_FALL`` below 65: a low-side pulse between two
  pulses whose change edges are neighbours is left out with the next leading
  edge's turn-off. A high-side turn-on one edge after the previous high-side
  turn-off (``TOFF_MIN`` below 65) is held to the second edge.
- ``TOFF_MIN`` below ``2*DT_FALL + 130`` in dual-edge mode: the last
  low-side pulse of a dropped phase is left out when its turn-on's change edge
  is at, after or one before that of ``S + 16*P``, and the phase is tri-stated
  from its last high-side turn-off. At a change from dual-edge to
  trailing-edge mode the last dual-edge pulse's low-side pulse is left out in
  the same way against the first trailing-edge leading edge.
- ``3*TOFF_MIN`` below ``4*DT_RISE + 2*DT_FALL + 130`` at a change from
  trailing-edge to dual-edge mode: the low-side pulse between the last
  trailing-edge pulse and the first dual-edge one lasts at least
  ``1.5*TOFF_MIN - 2*DT_RISE - DT_FALL``, and exactly that with the on-time at
  its bound. Where its change edges are neighbours it is left out as above. Where
  ``1.5*TOFF_MIN <= 2*DT_RISE + DT_FALL`` the turn-on lies at or after the
  first dual-edge leading edge. The block then leaves the turn-on out and
  commits the leading edge at its own time, so the phase is tri-stated from the
  last trailing-edge high-side turn-off and the dual-edge pulse turns its high
  side on as scheduled. ``TOFF_MIN`` 459, ``DT_RISE`` 289 and ``DT_FALL`` 136
  (on-time at its bound) is an example.
- A scheduled change one edge after a change of the same switch that is not a
  runt pair (a high-side turn-on one edge after the previous turn-off, with
  ``TOFF_MIN`` below 65 or at a change of mode) is held to the second edge and
  made there with tap code 0. With ``TOFF_MIN`` below 32 the high-side
  turn-off at the bound and the next pulse's turn-on can fall in one cycle:
  the turn-off goes out on time, the turn-on one edge later with fine code 0
  and is then held to the second edge, so the high side is off for two edges
  (``DT_RISE`` 8, ``DT_FALL`` 8, ``TOFF_MIN`` 16, ``TON_MIN`` 0 at full duty
  is an example).

Balancer settings
^^^^^^^^^^^^^^^^^

The reset values of the balancer gains are safe starting points, not tuned
values. The transient-responder blank width resets to the value below. A trim of one LSB (1/16 fs,
4.6 ps) moves a phase current by ``Vin * 4.6 ps / L`` per master period, about
0.37 mA at 12 V and 150 nH, so the gains scale with ``L / Vin``. For a stage of
12 V, 150 nH and 0.5 mOhm per phase (with +/-10% spread) at 1 MHz and
``IFILT_SHIFT`` 3 we program the values below. ``sys_share`` runs with them.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Value
     - Reason
   * - ``BAL_KP``
     - 64
     - the proportional path removes about 9% of a current error per period
       (2.4% at the reset value, a time constant of about 40 us)
   * - ``BAL_KI``
     - 8
     - integral zero at about 128 periods, well below the crossover
   * - ``BAL_TRIM_MAX``
     - 1024
     - reset value, enough for the DCR spread at full load
   * - ``TR_OVL_WIDTH``
     - 96
     - reset value, the bound on every count. The ending rule ends the overlap
       first wherever the captures lie closer than 96 cycles
   * - ``TR_BLANK_WIDTH``
     - 425
     - with ``TR_CTRL.BRAKE`` set, the reset value. A braked phase loses
       about 10 A per us and stops at zero, so the blank ends near the new
       load after a 10 A per phase release. Without braking we program 48

Compensator
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 8 8 46

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x078
     - ``FF_GAIN``
     - 15:0
     - RW
     - 11185
     - start-up duty per reference code, ``2^-12`` duty LSB. The reset value
       suits a 12 V input. 0 starts every soft start from zero duty
   * - 0x07C
     - ``COEF_SEL``
     - 0
     - RW
     - 0
     - coefficient bank for the following samples
   * - 0x080 + 0x20*b + 4*i
     - ``COEF_B<b>_<name>``
     - 23:0 (``A``), 31:0 (``B``)
     - RW
     - 0
     - bank ``b`` (0, 1), coefficient ``i`` = 0 ``A1``, 1 ``A2``, 2 ``A3``,
       3 ``B0``, 4 ``B1``, 5 ``B2``, 6 ``B3``. Signed. ``A`` is 24 bits with
       20 fraction bits, ``B`` is 32 bits with 16 fraction bits in duty LSB
       per mV. Reads return the field
   * - 0x0C0
     - ``COMP_STATUS``
     - 1:0, 31:16
     - RO
     - 0
     - set in use by the compensator (0 bank 0, 1 bank 1, 2 tuned set),
       newest duty
   * - 0x0C4
     - ``SAMPLE_DROP_CNT``
     - 15:0
     - RO
     - 0
     - error samples dropped by the compensator, saturating at 0xFFFF

A write to bank ``b`` is refused while any of these holds:

- ``COEF_SEL = b``;
- ``COMP_STATUS[1:0] = b``;
- ``b`` is a bank the tuned set was built from, and a tuning run is busy or
  the tuned set is selected or in use (``COMP_STATUS[1:0] = 2``). A gain-mode
  run builds it from the start bank and a phase-mode run from both.

The selection and the set in use differ only for the few cycles after a change
of selection in which the compensator finishes the sample in progress and
restarts its partial sum.

``SAMPLE_DROP_CNT`` is cleared by the write that clears
``IRQ_STATUS.SAMPLE_DROP``. A drop in the cycle of that write counts as 1.

Compensator tuning
~~~~~~~~~~~~~~~~~~

Angles are signed 16-bit values with ``2^16`` per turn (one LSB is
0.0055 degrees). The behaviour is in Compensator tuning in :doc:`architecture`.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 8 8 50

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x400
     - ``TUNE_CTRL``
     - 0, 1, 2, 16:8
     - WO, WO, RW, RW
     - 0
     - bit 0 ``START``, bit 1 ``ABORT`` (both read as 0), bit 2 ``MODE``
       (0 gain, 1 gain and phase), 16:8 ``MIX``, the mix a phase-mode run
       starts from, 0 to 256
   * - 0x404
     - ``TUNE_FREQ``
     - 15:0
     - RW
     - 819
     - phase step per compensator sample, ``2^16`` per turn. A start needs 1
       to 32767
   * - 0x408
     - ``TUNE_AMP``
     - 10:0
     - RW
     - 64
     - injection amplitude, duty LSB
   * - 0x40C
     - ``TUNE_AVG``
     - 2:0
     - RW
     - 2
     - a window is ``2^TUNE_AVG`` perturbation periods
   * - 0x410
     - ``TUNE_SETTLE``
     - 7:0
     - RW
     - 4
     - perturbation periods of settling before a window
   * - 0x414
     - ``TUNE_PM_TARGET``
     - 15:0
     - RW
     - 10923
     - phase margin target, angle (60 degrees)
   * - 0x418
     - ``TUNE_GTOL``
     - 3:0
     - RW
     - 4
     - gain tolerance, ``||U| - |D|| <= |D| >> TUNE_GTOL``
   * - 0x41C
     - ``TUNE_PTOL``
     - 15:0
     - RW
     - 546
     - phase tolerance, angle (3 degrees)
   * - 0x420
     - ``TUNE_MAX_ITER``
     - 7:0
     - RW
     - 32
     - windows without convergence before an abort, 1 to 255
   * - 0x424
     - ``TUNE_TIMEOUT``
     - 15:0
     - RW
     - 4096
     - run time limit, units of 1024 cycles
   * - 0x428
     - ``TUNE_STATUS``
     - 15:0
     - RO
     - 0
     - bit 0 ``BUSY``, 1 ``DONE``, 2 ``CONVERGED``, 3 ``TUNED`` (the tuned set
       is in use by the compensator), 7:4 ``CAUSE``, 15:8 ``ITER``
   * - 0x42C
     - ``TUNE_K``
     - 15:0
     - RO
     - 0
     - gain of the newest tuned set, 12 fraction bits
   * - 0x430
     - ``TUNE_MIX``
     - 8:0
     - RO
     - 0
     - mix of the newest tuned set, 1/256
   * - 0x434
     - ``TUNE_MAG_U``
     - 31:0
     - RO
     - 0
     - ``|U|`` of the newest window
   * - 0x438
     - ``TUNE_MAG_D``
     - 31:0
     - RO
     - 0
     - ``|D|`` of the newest window
   * - 0x43C
     - ``TUNE_MARGIN``
     - 15:0
     - RO
     - 0
     - ``angle(U) - angle(D)`` of the newest window, angle
   * - 0x440 + 4*i
     - ``TUNE_B<i>``
     - 31:0
     - RO
     - 0
     - numerator ``b0..b3`` of the newest tuned set, format of ``COEF_B``

.. list-table:: ``TUNE_STATUS.CAUSE``
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - no cause, or converged
   * - 1
     - ``REFUSE_RAIL``
     - start refused: rail not regulating at its target
   * - 2
     - ``REFUSE_FAULT``
     - start refused: fault
   * - 3
     - ``REFUSE_FREQ``
     - start refused: ``TUNE_FREQ`` outside 1 to 32767
   * - 4
     - ``REFUSE_DENOM``
     - start refused: phase mode with ``a1..a3`` unequal in the two banks
   * - 5
     - ``ABORT_FAULT``
     - fault
   * - 6
     - ``ABORT_EN``
     - ``CTRL.EN`` cleared or ``CTRL.OPEN_LOOP`` set
   * - 7
     - ``ABORT_RAMP``
     - rail left run, or a soft start or setpoint ramp began
   * - 8
     - ``ABORT_TRANSIENT``
     - transient responder action
   * - 9
     - ``ABORT_COMMIT``
     - active phase count or period changed
   * - 10
     - ``ABORT_CLAMP``
     - duty clamped or compensator saturated during a window
   * - 11
     - ``ABORT_LIMIT``
     - two successive steps of ``K`` or ``a`` ended at a limit
   * - 12
     - ``ABORT_ITER``
     - ``TUNE_MAX_ITER`` windows without convergence
   * - 13
     - ``ABORT_TIMEOUT``
     - ``TUNE_TIMEOUT`` reached
   * - 14
     - ``ABORT_REQUEST``
     - ``TUNE_CTRL.ABORT`` written
   * - 15
     - ``ABORT_COEF_SEL``
     - ``COEF_SEL`` written

While ``TUNE_STATUS.BUSY`` is set, a write to any register from ``TUNE_FREQ``
to ``TUNE_TIMEOUT`` is refused, and so is a ``TUNE_CTRL`` write without
``ABORT``. A ``TUNE_CTRL`` write with ``MIX`` above 256 and a ``TUNE_MAX_ITER``
write of 0 are refused at any time. A ``TUNE_CTRL`` write with ``ABORT`` set
never changes ``MODE`` or ``MIX``. A ``TUNE_CTRL`` write with ``START`` and ``ABORT`` both set aborts a
busy run and otherwise does nothing. ``START`` while not busy begins a run or a
refusal, and the write itself completes without an error in both cases.

Phase manager
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 8 8 50

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0D0
     - ``PH_DWELL``
     - 7:0
     - RW
     - 4
     - auto-mode dwell, master periods (0 acts as 1)
   * - 0x0D4
     - ``PH_ADD_THR``
     - 15:0
     - RW
     - 2560
     - add a phase above this current per active phase, signed 1/64 A
   * - 0x0D8
     - ``PH_DROP_THR``
     - 15:0
     - RW
     - 1920
     - drop a phase below this current per remaining phase, signed 1/64 A

ADC front end
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 8 8 10 36

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Range
     - Meaning
   * - 0x100
     - ``IADC_BLANK``
     - 7:0
     - RW
     - 16
     -
     - blanking after a gate edge, cycles
   * - 0x104
     - ``IFILT_SHIFT``
     - 3:0
     - RW
     - 3
     - 0 to 10
     - phase current filter shift
   * - 0x108
     - ``ISAT``
     - ``N_PH``-1:0
     - W1C
     - 0
     -
     - per-phase current-ADC saturation seen
   * - 0x10C
     - ``ITOTAL``
     - 19:0
     - RO
     - 0
     -
     - filtered total current, signed 1/64 A
   * - 0x140 + 4k
     - ``IOFFSET<k>``
     - 9:0
     - RW
     - 0
     -
     - current-ADC offset, signed codes
   * - 0x180 + 4k
     - ``IGAIN<k>``
     - 15:0
     - RW
     - 4096
     -
     - current-ADC gain, unsigned, 12 fraction bits
   * - 0x1C0 + 4k
     - ``IPHASE<k>``
     - 15:0
     - RO
     - 0
     -
     - filtered phase current, signed 1/64 A

Protection
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 8 12 44

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x200
     - ``PROT_EN``
     - 4:0
     - RW
     - 0x1F
     - bit 0 OVP, 1 UVP, 2 average OCP, 3 OTP, 4 OCP count
   * - 0x204
     - ``OVP_CFG``
     - 6:0, 15:8
     - RW
     - 100, 2
     - threshold mV above the reference, debounce samples
   * - 0x208
     - ``UVP_CFG``
     - 6:0, 15:8
     - RW
     - 100, 2
     - threshold mV below the reference, debounce samples
   * - 0x20C
     - ``AOCP_THR``
     - 18:0
     - RW
     - 0x7FFFF
     - total current threshold, 1/64 A
   * - 0x210
     - ``AOCP_DEB``
     - 15:0
     - RW
     - 425
     - debounce, cycles
   * - 0x214
     - ``OTP_CFG``
     - 7:0, 15:8, 23:16
     - RW
     - 200, 20, 2
     - threshold code, restart hysteresis, debounce samples
   * - 0x218
     - ``OCP_CNT``
     - 7:0
     - RW
     - 4
     - consecutive truncated periods that make a fault
   * - 0x21C
     - ``HICCUP_CFG``
     - 15:0, 23:16
     - RW
     - 415, 3
     - hiccup wait in units of 1024 cycles, retry limit
   * - 0x220
     - ``FAULT_LOG``
     - 3:0, 11:8, 16
     - RO
     - 0
     - first fault source (1 OVP, 2 UVP, 3 OCP, 4 average OCP, 5 OTP), phase,
       valid
   * - 0x224
     - ``FAULT_TIME``
     - 31:0
     - RO
     - 0
     - cycle counter value when the first fault latched
   * - 0x228
     - ``FAULT_CLR``
     - 1:0
     - WO
     - 0
     - bit 0 clears the fault latch, the lock and the retry count, bit 1 clears the log
   * - 0x22C
     - ``PG_WIN``
     - 6:0
     - RW
     - 50
     - power-good window, mV
   * - 0x230
     - ``PROT_STATUS``
     - 7:0, 8
     - RO
     - 0
     - hiccup retries, latch locked after the retry limit
   * - 0x234
     - ``UVP_ARM``
     - 11:0
     - RW
     - 42
     - UVP arming time after each entry to run, units of 1024 cycles. UVP arms
       at the end of it or at the first sample within ``PG_WIN``, whichever
       comes first. 0 arms UVP at the run entry

Transient responder
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 8 8 48

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x240
     - ``TR_UP_LVL``
     - 6:0
     - RW
     - 64
     - step-up error level, mV
   * - 0x244
     - ``TR_UP_SLOPE``
     - 7:0
     - RW
     - 40
     - step-up rate of rise over one and over two sample spacings, mV/us
   * - 0x248
     - ``TR_DN_LVL``
     - 6:0
     - RW
     - 64
     - release error level, mV
   * - 0x24C
     - ``TR_DN_SLOPE``
     - 7:0
     - RW
     - 40
     - release rate of fall over one and over two sample spacings, mV/us
   * - 0x250
     - ``TR_OVL_WIDTH``
     - 11:0
     - RW
     - 96
     - overlap bound, cycles on every phase count (0 acts as 1). The overlap
       ends earlier by the ending rule (see Ending rule in :doc:`architecture`)
   * - 0x254
     - ``TR_BLANK_WIDTH``
     - 11:0
     - RW
     - 425
     - blank bound, cycles (0 acts as 1). The blank ends earlier by the ending
       rule
   * - 0x258
     - ``TR_CTRL``
     - 1:0
     - RW
     - 1
     - bit 0 ``BRAKE``, a release blank turns both switches of every phase
       off. Bit 1 ``TIMED``, every action lasts its bound, with no ending rule
       and no re-arm. Both are taken when the action is detected

Telemetry
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 8 8 42

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x280
     - ``TELEM_CFG``
     - 3:0
     - RW
     - 4
     - window of ``2^n`` master periods. A write applies from the next window,
       and the window in progress keeps its length
   * - 0x284, 0x288, 0x28C
     - ``TELEM_IOUT``, ``_MIN``, ``_MAX``
     - 19:0
     - RO
     - 0
     - total current average, minimum, maximum, signed 1/64 A
   * - 0x290, 0x294, 0x298
     - ``TELEM_VOUT``, ``_MIN``, ``_MAX``
     - 11:0
     - RO
     - 0
     - output voltage, 0.5 mV/LSB
   * - 0x2A0
     - ``ENERGY_LO``
     - 31:0
     - RO
     - 0
     - energy bits 31:0. The read latches bits 47:32
   * - 0x2A4
     - ``ENERGY_HI``
     - 15:0
     - RO
     - 0
     - energy bits 47:32 as latched by the last ``ENERGY_LO`` read
   * - 0x2C0 + 4k
     - ``TELEM_PH_I<k>``
     - 15:0
     - RO
     - 0
     - phase current average, signed 1/64 A
   * - 0x300 + 4k
     - ``TELEM_PH_MIN<k>``
     - 15:0
     - RO
     - 0
     - phase current minimum
   * - 0x340 + 4k
     - ``TELEM_PH_MAX<k>``
     - 15:0
     - RO
     - 0
     - phase current maximum

Calibration
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 8 8 44

   * - Addr
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x380
     - ``CAL_INTERVAL``
     - 15:0
     - RW
     - 256
     - cycles between line visits
   * - 0x384
     - ``CAL_STATUS``
     - ``N_PH``-1:0
     - RO
     - 0
     - line has an in-range scale
   * - 0x388
     - ``CAL_ERR``
     - ``N_PH``-1:0
     - W1C
     - 0
     - line count out of range or no answer
   * - 0x3C0 + 4k
     - ``DL_SCALE<k>``
     - 11:0
     - RO
     - 2048
     - line scale, taps per clock with 6 fraction bits

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - APB write to a shadowed register ending at the commit edge
     - The copy takes the old shadow value. The write lands at the next commit.
   * - ``HOLD`` set at a commit point
     - No commit. Shadows keep collecting writes and all land together at the
       first commit point after ``HOLD`` is cleared.
   * - ``PERIOD`` or ``PHASE_CNT`` written shortly before a commit point
     - The commit waits while the new offset table is computed (at most
       ``N_PH + 6`` cycles after the write), so the count, period and offsets
       always commit together, possibly one period later.
   * - ``VID_TARGET`` write and DVFS request accepted at the same edge
     - The DVFS code is written, the APB write completes without error but is
       dropped, and ``IRQ_STATUS.DVFS_CONFLICT`` is set.
   * - ``VID_TARGET`` write and DVFS request at different edges
     - The later one wins. During soft start the target is the end point of the
       soft-start ramp.
   * - DVFS request at the edge ``CTRL.EN`` rises
     - The request wins over the ``BOOT_VID`` load.
   * - ``VID_TARGET`` write or DVFS request taking effect at the edge the
       fault latch sets
     - The new target wins over the ``BOOT_VID`` reload of the fault state.
   * - ``COEF_SEL`` write against a sample
     - A sample uses the bank sampled when its partial sum started, for every
       term. The order of a switch and a sample in one cycle is free, and
       neither mixes banks.
   * - Coefficient write to a locked bank, including a bank that the tuned set
       in use was built from
     - Refused with ``o_pslverr``.
   * - ``TUNE_CTRL`` write with ``START`` and ``ABORT`` in one write
     - A busy run aborts with ``ABORT_REQUEST``. Outside a run nothing happens.
   * - ``COEF_SEL`` write in the cycle of a knob update
     - The run aborts with ``ABORT_COEF_SEL``. The new tuned set is dropped
       whether or not it was complete, and the written bank is used from the
       next partial sum.
   * - Fault in the cycle of a convergence
     - The run aborts with ``ABORT_FAULT``. ``CONVERGED`` stays clear and the
       compensator returns to the bank of ``COEF_SEL``.
   * - Abort cause and window result in one cycle
     - The abort wins. The result is not counted.
   * - Tuned set change against a sample
     - A sample uses the copy in use when its partial sum started, for every
       term. A new copy or a change of selection applies from the next
       partial sum.
   * - Reset of the block in a tuning run
     - The run ends with no status and no interrupt. Bank 0 is in use after
       reset and every tuning register has its reset value.
   * - Calibration update against an edge
     - A new scale is used only for transitions whose tap code is loaded after
       it arrives. A transition in flight keeps its code.
   * - Override release against the schedule
     - After fault, OCP or blank the high side stays off until the phase's next
       scheduled leading edge, and after a braking blank both switches stay
       off until then. After an overlap the schedule resumes at once.
   * - ``IRQ_STATUS``, ``ISAT`` or ``CAL_ERR`` clear against a new event
     - The bit stays set.
   * - Capture that meets the ending rule in the last cycle of the bound
     - The action ends once, at its bound, and counts as ended by its bound, so
       it makes no re-arm.
   * - Capture that meets the ending rule in the cycle a fault qualifies, or
       during a fault
     - The action ends by its rule as in run. The fault override holds every
       gate from its own timing. A capture in the first cycle of the fault is
       still judged as in run, so it can re-arm its rule, and the fault
       disarms both rules from the next cycle.
   * - Capture that meets the ending rule with OCP active on a phase
     - The action ends by its rule. The OCP of that phase keeps its high side
       off cycle by cycle during the overlap and after it.
   * - Capture that meets the ending rule at a commit that changes the count
     - The capture is judged by its value alone and the action ends there.
       The overlap keeps the mask of its detecting capture to its end, and the
       next action takes the new count.
   * - ``TR_OVL_WIDTH``, ``TR_BLANK_WIDTH`` or ``TR_CTRL`` written during an
       action
     - The action keeps the bound and the bits of its detecting capture. The
       write applies to the next detection.
   * - ``CTRL.TR_EN`` cleared during an action
     - The action ends by its rule or its bound, with no re-arm. The rules
       arm by their count as usual, whatever ``TR_EN``.
   * - Current sample request in the cycle after the phase's strobe
     - The request gets a strobe of its own, one cycle later than blanking
       alone allows, because a strobe lasts one cycle.
   * - ``IADC_BLANK`` write while a phase's blank runs
     - The blank keeps the length it started with. The new value applies from
       the phase's next gate edge.
   * - ``FAULT_CLR`` log clear against a new fault
     - The new fault is logged.
   * - ``ENERGY_LO`` read against an accumulation
     - The high word latched by the read belongs to the same 48-bit value as
       the low word returned.
