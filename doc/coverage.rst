Code coverage
=============

``make coverage`` measures how much of the RTL the test suite exercises: line and branch
coverage of every file under ``rtl/``, per unit and in total, and the bins of the testbench
covergroups against the cover points of :doc:`testplan`. It fails when the total line or
branch figure is below 90 %, when the suite fails, or when a report section cannot be made.

.. contents::
   :local:

What is measured
----------------

Every bench of ``dv/*/tests.list`` is rebuilt with Verilator's ``--coverage-line`` added to
the runner's flags (``--coverage-user`` is on there already, so the covergroups and the SVA
cover properties land in the same data files). Each run writes its own coverage data file.
``verilator_coverage --write`` merges them; ``dv/coverage.py`` reads the merged file.
Verilator 5.052 puts a point on every statement block and on every arm of a decision. The
report counts these:

* **Lines**: the source lines inside a point's span (the ``S`` field of the data file). A line
  counts once, and it is covered when any point that spans it was entered in any run.
* **Branches**: every arm of a decision. That is every arm of an ``if``/``else if``/``else``
  chain, including the implied empty ``else`` of an ``if`` without one. It is also both arms
  of every ``?:`` operator, and every ``case`` item, ``default`` included. Verilator files
  these under two types (``branch`` for a plain ``if``/``else`` and a ``?:``, ``line`` with the
  comment ``if``, ``elsif``, ``else`` or ``case`` for chains and case items). The report counts
  both types alike, and a point of any other kind fails the report.

Points are merged over instances, parameterizations, benches and both configurations by
source position (file, line, column, kind). So an arm taken by one instance in one
configuration counts as covered. Only files under ``rtl/`` count: benches, checkers and
models (``dv/``) are left out. Toggle, expression (condition) and FSM-arc coverage are not
measured.

Not measured by the tool:

* Continuous assignments carry no point unless they contain a ``?:``. Packages, interfaces
  and purely structural modules (``idl_funnel``, ``idl_pmu``, ``idl_sys_trace``,
  ``idl_tap_trace``) have no point at all. The report lists every ``rtl/`` file with no point
  and what it holds. A file with an ``always`` block and no point fails the target, because
  no bench elaborates it.
* Functions in packages (``idl_pkg``, ``idl_axi_tracker_pkg``, ``idl_bte_pkg``,
  ``idl_pmu_pkg``) get no point from Verilator 5.052. A small check module confirmed this: a
  package function that a module calls produced no point, and the module's own function did.

How it runs
-----------

``make coverage [COV_BUILD=dir] [JOBS=n]`` first builds the test programs (``make cases``).
It then runs ``python3 dv/coverage.py --build $(COV_BUILD) -j $(JOBS)``, with the default
build folder ``build/coverage``. The script imports ``dv/run_tests.py``, adds
``--coverage-line`` to its Verilator flags and calls it on the whole suite in both
configurations, so the builds, time-outs, xfail handling and pass rules are those of
``make test``. The data files go to ``<build>/<config>/coverage/<test>.dat``. The script then
merges them into ``<build>/coverage_merged.dat`` and writes an lcov file,
``<build>/coverage_merged.info``, for viewers. Its report has these sections:

* lines and branches per unit and in total;
* lines and branches per file;
* every point not hit, as ``file:line kind``;
* the exclusions and how many points each rule removed;
* the ``rtl/`` files with no point;
* covergroup bins hit and total per covergroup, and the bins not hit;
* the SVA cover properties hit and total per checker;
* the test plan's cover-point items with their covergroups.

The last lines are ``FIGURE coverage_line <pct>`` and ``FIGURE coverage_branch <pct>``, then
``coverage: PASSED`` or ``FAILED``. The target fails in any of these cases:

* the suite fails (a pass line fails, or a build fails);
* a data or rule line does not parse;
* the merged data holds no ``rtl/`` point or no covergroup bin;
* an exclusion rule removes no point;
* a test plan map line matches nothing;
* either total is below 90 %.

``--no-run`` reports again from the data files already in the build folder. ``--lists``,
``--filter`` and ``--keep-data`` run the suite in parts into one folder. The target is not in
``.ci/run``, because it rebuilds every bench and reruns the whole suite.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one rule a line: a file glob, a selector (a line range
``L<a>-<b>``, or a regular expression on the source lines of the point's span), optionally
``kind=`` to limit the rule to some point kinds, and a reason. A rule that removes no point
fails the target, so a rule that no longer matches anything gets noticed. The rules:

.. list-table::
   :header-rows: 1

   * - Rule
     - Points
     - Reason
   * - ``rtl/*``, an ``if``/``elsif``/``else`` arm whose lines contain ``return``
     - EXCL_RETURN
     - Verilator 5.052 never counts an arm that ends in a ``return`` inside a function. Three
       small functions checked this: the arm stayed at 0 while the function took it. An arm
       that assigns a result, with the ``return`` after the ``if``, is counted. These are
       false holes (for example ``run_len`` and ``run_bytes`` of ``idl_ite_enc``, ``grp_of``
       of ``idl_funnel_arb``).
   * - ``rtl/top/idl_reg_top.sv`` lines 73 to 79
     - EXCL_ELAB
     - ``sys_frames_present()`` is a constant function that sets the localparam
       ``FRAME_PRESENT``. It runs while the design elaborates, never at run time.
   * - ``rtl/common/idl_rst_sync.sv``, the ``test_mode_i ?`` arm
     - EXCL_DFT
     - The scan test-mode bypass of the reset synchronizer. Functional simulation holds
       ``dft_test_mode_i`` low, and scan tests are the ones that exercise it.
   * - ``rtl/jtag/idl_jtag_tap.sv``, ``default: state_d = TAP_RESET``
     - EXCL_TAP
     - Unreachable: the controller's case lists all 16 codes of the 4-bit state.
   * - ``rtl/funnel/idl_funnel_fmt.sv``, ``default: ;`` (two)
     - EXCL_FMT
     - Unreachable: ``item`` is set to one of the three listed codes in every cycle.

Nothing else is excluded. In particular the unmapped-offset ``default`` arms of the register
blocks and the saturation arms of the counters stay in the figures, because both can be
reached.

Results
-------

RESULTS_TEXT

Cover points
------------

COVER_TEXT

Below target and largest holes
------------------------------

HOLES_TEXT

What was run and what was not
-----------------------------

RUN_TEXT
