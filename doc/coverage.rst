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

* the suite fails (a build fails, or a run listed as ``pass`` fails);
* a run listed as ``pass`` leaves no data file;
* an ``rtl/`` file with an ``always`` block has no point;
* a data or rule line does not parse;
* the merged data holds no ``rtl/`` point or no covergroup bin;
* an exclusion rule removes no point, or removes a point that was hit;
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
fails the target, so a rule that no longer matches anything gets noticed. A rule that
removes a point that was hit also fails it, because every reason in the file says that its
points are never hit. The rules:

.. list-table::
   :header-rows: 1

   * - Rule
     - Points
     - Reason
   * - ``rtl/*``, an ``if``/``elsif``/``else`` arm whose lines contain ``return``
     - 9
     - Verilator 5.052 never counts an arm that ends in a ``return`` inside a function. Three
       small functions checked this: the arm stayed at 0 while the function took it. An arm
       that assigns a result, with the ``return`` after the ``if``, is counted. These are
       false holes (for example ``run_len`` and ``run_bytes`` of ``idl_ite_enc``, ``grp_of``
       of ``idl_funnel_arb``).
   * - ``rtl/top/idl_reg_top.sv`` lines 73 to 79
     - 4
     - ``sys_frames_present()`` is a constant function that sets the localparam
       ``FRAME_PRESENT``. It runs while the design elaborates, never at run time.
   * - ``rtl/common/idl_rst_sync.sv``, the ``test_mode_i ?`` arm
     - 1
     - The scan test-mode bypass of the reset synchronizer. Functional simulation holds
       ``dft_test_mode_i`` low, and scan tests are the ones that exercise it.
   * - ``rtl/jtag/idl_jtag_tap.sv``, ``default: state_d = TAP_RESET``
     - 1
     - Unreachable: the controller's case lists all 16 codes of the 4-bit state.
   * - ``rtl/funnel/idl_funnel_fmt.sv``, ``default: ;`` (two)
     - 2
     - Unreachable: ``item`` is set to one of the three listed codes in every cycle.
   * - ``rtl/pmu/idl_pmu_regs.sv`` lines 227 and 266, the ``default`` of ``case (win_fld)``
       (write and read)
     - 2
     - Unreachable: ``win_fld`` is 2 bits, and all four window fields are listed arms.

Nothing else is excluded. In particular, the ``default`` arms of the other register decodes
and the saturation arms of the counters stay in the figures, because nobody has shown that
they cannot be reached.

Results
-------

The figures below come from ``make coverage COV_BUILD=build_cov JOBS=3`` on the tree this
page belongs to. That tree predates the cross-trigger and run-control unit and the power
controller (:doc:`known_issues`, Features not yet built), so none of their RTL is counted.
The whole suite ran end to end in 17 minutes on a shared machine. The benches were already
built in that folder by a first run, so Verilator found its output up to date and the build
step took seconds. The report was then made again with ``--no-run`` on the same data, after
the last changes to the report code (the data-file check and the check of hit points under an
exclusion). The figures and bins did not change.

That first run was stopped after 11 runs of ``dv/bus``, because the runner starts the
top-level runs first and on the loaded machine they then took about a minute each. Its
remaining runs were made in four parts into the same folder, with ``--keep-data``: the unit
benches, the ``jtag``, ``msink``, ``pmu`` and ``trig`` lists, ``dv/tb``, and the rest of
``dv/bus``. Its report gave the same figures, per unit and in total, and the same covergroup
bins as this run. The two monitor-decode exclusions were added while this run was under way,
and both reports use them.

Of the 275 listed runs, 272 left a data file, and every run listed as ``pass`` passed. The
three runs with no data file are xfail runs that stop on their error, so their coverage is not
counted: ``top_bus_itrace_fsm_m`` and ``top_noovf_bt_m`` (main), and ``top_wrap_s``
(smallest). Twenty points were excluded (`Exclusions`_: 9, 4, 1, 1, 2 and 2).

.. list-table:: Lines and branches per unit (``rtl/<unit>/``), both configurations merged
   :header-rows: 1

   * - Unit
     - Lines
     - Lines (%)
     - Branches
     - Branches (%)
   * - ``bte``
     - 803 / 809
     - 99.3
     - 250 / 263
     - 95.1
   * - ``common``
     - 201 / 201
     - 100.0
     - 82 / 82
     - 100.0
   * - ``funnel``
     - 415 / 415
     - 100.0
     - 172 / 173
     - 99.4
   * - ``ite``
     - 619 / 625
     - 99.0
     - 217 / 222
     - 97.7
   * - ``jtag``
     - 218 / 218
     - 100.0
     - 134 / 134
     - 100.0
   * - ``msink``
     - 481 / 481
     - 100.0
     - 188 / 189
     - 99.5
   * - ``pktz``
     - 96 / 96
     - 100.0
     - 42 / 42
     - 100.0
   * - ``pmu``
     - 248 / 248
     - 100.0
     - 104 / 106
     - 98.1
   * - ``reg``
     - 198 / 198
     - 100.0
     - 96 / 98
     - 98.0
   * - ``sink``
     - 239 / 239
     - 100.0
     - 90 / 91
     - 98.9
   * - ``syssrc``
     - 149 / 151
     - 98.7
     - 54 / 58
     - 93.1
   * - ``tap``
     - 422 / 422
     - 100.0
     - 167 / 167
     - 100.0
   * - ``top``
     - 50 / 50
     - 100.0
     - 4 / 4
     - 100.0
   * - ``trig``
     - 327 / 329
     - 99.4
     - 121 / 126
     - 96.0
   * - ``ts``
     - 75 / 75
     - 100.0
     - 26 / 26
     - 100.0
   * - **total**
     - **4541 / 4557**
     - **99.6**
     - **1747 / 1781**
     - **98.1**

``FIGURE coverage_line 99.6`` and ``FIGURE coverage_branch 98.1`` (``make coverage``): the
90 % target is met for lines and for branches, in total and in every unit.

Cover points
------------

The covergroups are those of the testbenches, sampled with ``--coverage-user``. The report
reads their bins from the merged data file, because ``get_coverage()`` returns 0 in Verilator.
A bin counts as hit when any instance hit it in any run. ``ignore``, ``illegal`` and
``default`` bins are not counted. Every cross is counted as its full product: the covergroups
have no ``ignore_bins`` or ``binsof``, and Verilator would ignore ``binsof`` anyway. So a
total can also count combinations that cannot occur; a mode paired with itself in a
transition cross is probably one. No bin is excluded.

.. list-table:: Covergroup bins hit / total, by covergroup file
   :header-rows: 1

   * - File (bench)
     - Covergroups
     - Bins hit / total
   * - ``dv/ite/ite_cov.sv`` (``tb_ite``)
     - 17
     - 218 / 220 (``cg_miss``: 33 / 35, a MISS with 3 or 4 branch slices and no target slice;
       the rest full)
   * - ``dv/pktz/pktz_cov.svh`` (``tb_pktz``)
     - 3
     - 52 / 52
   * - ``dv/ts/ts_cov.svh`` (``tb_ts``)
     - 2
     - 23 / 23
   * - ``dv/funnel/funnel_cov.sv`` (``tb_funnel``)
     - 10
     - 181 / 181
   * - ``dv/bte/bte_cov.sv`` (``tb_bte``)
     - 4
     - 134 / 212 (``cg_mode`` 74 / 122, ``cg_msg`` 17 / 29, ``cg_sizeof`` 31 / 49,
       ``cg_trk`` 12 / 12)
   * - ``dv/tb/dts_coverage.sv`` (``tb_dts``)
     - 10
     - 153 / 154 (``cg_slices``: no ``TRAP`` with 0 handler slices, which cannot occur, as
       the file says)
   * - ``dv/tb/bus_coverage.sv`` (``tb_dts``, bus lists)
     - 8
     - 272 / 324 (``cg_rec`` 67 / 101, ``cg_trans`` 38 / 47, ``cg_prog`` 29 / 34, ``cg_txn``
       38 / 41, ``cg_switch`` 34 / 35; the others full)
   * - ``dv/tb/trig_coverage.sv`` (``tb_dts``, trigger list)
     - 5
     - 119 / 153 (``cg_cause`` 9 / 12, ``cg_cmp`` 48 / 62, ``cg_seq`` 29 / 34,
       ``cg_sys_pkt`` 17 / 29, ``cg_tc`` 16 / 16)
   * - ``dv/tb/pmu_coverage.sv`` (``tb_dts``, monitor list)
     - 3
     - 84 / 84
   * - ``dv/agents/jtag_tap_model.sv`` (``tb_dts``, debug-access list)
     - 1
     - 50 / 50 (``cg_tap``)

The bins not hit, by covergroup (from the report's "bins not hit" section):

* ``bte_cov``: ``cg_mode`` misses the pairs of a mode with itself and most forced changes
  (each pair of modes with the forced flag). ``cg_msg`` misses ``MODE``, ``OVERFLOW`` and
  ``SYNC`` messages of any length class other than 1 to 8 bytes. ``cg_sizeof`` misses sizes 3
  and 6 to 8 bytes in two of the four difference fields and 2 to 6 bytes in the other two.
* ``bus_coverage``: ``cg_rec`` misses record kinds 11 to 15, and kind 8 in four of the five
  modes. ``cg_prog`` misses mode ``off`` programmed per tap. ``cg_txn`` misses the long
  burst-length class. ``cg_trans`` misses the pairs of a mode with itself and the pair
  ``fc`` to ``bt``, and forced changes to ``bt``, ``ft`` and ``mt``.
* ``trig_coverage``: ``cg_cmp`` misses the reserved match modes against each source, and
  ``gt`` and ``lt`` without a hit. ``cg_sys_pkt`` misses system packets of the types
  ``OVERFLOW``, ``SEQ``, ``SYNC`` and ``TRIGGER`` with most stimulus lengths. ``cg_seq``
  misses five sequencer transitions (1 to 1, 1 to 3, 2 to 1, 2 to 2, 3 to 3). ``cg_cause``
  misses state 1 as the final state, and two combinations of cause.

Some of these combinations cannot occur, because the crosses are full products: a mode
paired with itself, and probably the fixed-length packet types at other lengths. Which ones
cannot occur was not worked out here, and no bin was checked against the RTL for
reachability.

**Test plan items.** The report matches each cover-point item of :doc:`testplan` (the bullets
of its Cover points section, and the "Cover points" paragraphs of the unit sections) to the
covergroups it names. A name can be a covergroup file, a covergroup, or a bench whose folder
holds one. ``dv/coverage/testplan_map.txt`` maps four items that name none: Messages and
Forwarding (``ite_cov``), Funnel at the top level and Sink (``dts_coverage``). With that map,
every item gets its bins hit / total in the report, except five that have no covergroup (the
report's ``NO COVERGROUP`` lines). The tests check those five by counting, and fail when a
point is not reached, or through SVA cover properties:

* Memory sink (the paragraph "Cover points (the tests fail when they are not reached)"): the
  tests check these points. The cover properties of ``idl_m_axi_chk``, ``idl_sink_mem_chk``
  and ``idl_repl_chk`` were all reached (4 / 4, 4 / 4 and 2 / 2).
* Debug access, four items: instruction codes and IR lengths; DPACC captures OK, BUSY and
  ERROR with their causes; TRST*, five TMS ones and system reset; TCK frequencies and stopped
  TCK. The ``jtag_*`` tests count and check these. ``cg_tap`` covers only the TAP states and
  arcs.

Below target and largest holes
------------------------------

No unit is below target. Of the 34 branch points and 16 lines still not hit (the report's
"points not hit" section), these are the largest groups, where new tests would go:

* **Register writes with byte lanes off** (13 arms): the bus encoder's registers in
  ``idl_bte_regs`` (6), ``idl_ite_regs`` (2), ``idl_pmu_regs`` (2: the high words of a
  window's base and limit), ``idl_sys_src_regs`` (1) and ``idl_trig_regs`` (2: counter
  control). No test writes these registers with the byte strobe of that field low.
* **The bus encoder's clock-gate register** (``OFS_CLKGATE`` in ``idl_bte_regs``, 3 points):
  no test writes it, so its hold time and enable are never programmed.
* **Saturating counters at their limit** (12 arms): the byte counter of ``idl_bte_buf``, the
  gap count of ``idl_bte_front`` and the idle count of ``idl_bte_msg``; ``BTE_*`` statistics
  in ``idl_bte_regs``; the funnel's byte count in ``idl_funnel_fmt``; the encoder's idle
  count (``idl_ite_enc``) and overflow counts (``idl_ite_filter``, ``idl_ite_regs``); the
  system source's drop counts (``idl_sys_src``, ``idl_sys_src_regs``); ``CMP_HITS`` in
  ``idl_trig_regs``. The runs are too short to fill these counters. :doc:`testplan` already
  lists saturation of ``CMP_HITS``, ``TRIG_COUNT`` and ``SYS_DROP_COUNT`` as not tested.
* **Register decodes** (2 ``default`` arms of ``idl_trig_regs``): a counter-block write to
  ``CNT_VALUE``, and a comparator-block write to its status or hit-count word.
* **Single arms** (4):

  * The bridge time-out programmed below its minimum (``idl_id_regs``, the ``TMO_MIN``
    clamp) and set to 0 (``idl_reg_bridge``).
  * An on-chip sink readout that waits for the RAM port (``idl_sink_sram_regs``, ``ST_RAM``
    without a grant).
  * A memory-sink trigger in the cycle of a store (``idl_sink_mem_pack``, the
    ``store ? acc_next`` arm of the trigger pointer).

Not counted at all, so not a hole in these figures: functions in packages (above), and the
RTL of the units not built yet.

What was run and what was not
-----------------------------

* Run: ``make coverage`` once on the whole suite, that is every line of every
  ``dv/*/tests.list``: 275 runs in both configurations, 272 passed and the 3 xfail runs
  failed as listed (`Results`_). Then ``dv/coverage.py --no-run`` made the report from the same
  data. Before that, the same suite ran once in parts, with the same figures. The lists of the
  units not built yet (``dv/ctm``, ``dv/pwr``) are empty.
* Not run: ``make coverage`` of this tree in CI (it is not in ``.ci/run``); toggle,
  expression and FSM coverage; coverage of the gate-level netlist; coverage of the
  cross-trigger, run-control and power units, which are not built.
* Not checked: whether the covergroup bins that were not hit can be reached, and whether
  ``default`` arms kept in the figures can be reached (other than those excluded above).
