Verification
============

The tests in ``dv/tests.list`` check the RTL against the reference model, SciPy
and the limits in :doc:`architecture`. This note covers how we check the tests
themselves.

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

``make mutants BUILD=small`` runs every row. ``UNITS`` and ``ONLY`` select rows
by unit or id, so a unit's rows can join CI in the change where its own tests
first pass. ``make check`` runs the rows of the compensator and the DPWM, whose
tests have testbenches of their own. Every other row rebuilds the top
testbench, which takes from about 1.5 minutes with ccache to 9 minutes when the
fault changes the model's main header, so those rows run in ``make mutants``
only.

The target first builds the testbenches from an unchanged copy and runs every
named test there. A test that fails without a fault leaves its rows not run.
Each row then gets its own copy. The old text must still be on the row's line,
or on exactly one other line if the line has moved. Otherwise the row is
``gone``. The fault is applied, the testbench is built and the tests are run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - ``killed``
     - a test failed, by an error count, an assertion or the cycle watchdog
   * - ``survived``
     - every test passed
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

The target fails on any unwaived survivor, any ``timeout`` or ``not-run`` row,
or more than two waivers. A survivor needs a new test, or a proof of
equivalence by eqy or mcy. At most two survivors may be waived, each with its
reason. ``gone`` and ``build-error`` rows are listed so that they can be taken
out of the table.

Rows run in parallel, up to ``MUTANT_JOBS`` at once. The default is one row per
core, but no more rows than the free memory holds at about 6 GiB each, because
a full rebuild of the top testbench compiles its three largest files at once.

The testbench C++ goes through ccache with the precompiled header left out,
because gcc writes a different header on every compile and that would miss the
cache for every file that reads it. A fault that keeps the set of model
variables then recompiles only the two or three generated files that changed.
A fault that makes Verilator drop or add a variable changes the model header,
and every generated file is compiled again, including the large test-process
functions. Those rows set the run time.
