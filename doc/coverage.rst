Code coverage
=============

``make coverage`` measures how much of the RTL the test suite exercises: line and branch
coverage of every file under ``rtl/``, per unit and in total, and the bins of the testbench
covergroups against the cover points of :doc:`testplan`. It reads the data files of
``make test``'s own runs, so the suite runs once. It fails when the total line or branch
figure is below 90 %, when a run left no data file, or when a report section cannot be made.

.. contents::
   :local:

What is measured
----------------

``make test`` builds every bench of ``dv/*/tests.list`` with Verilator's ``--coverage-line``
added to the runner's flags (``--coverage-user`` is on there already, so the covergroups and
the SVA cover properties land in the same data files). Each run writes its own coverage data
file.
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

The test run is the coverage run. ``make test`` builds every bench once with
``--coverage-line`` added to the runner's flags (``dv/run_tests.py --coverage``) and runs the
whole suite; each run writes ``build/<config>/coverage/<test>.dat``, and a data file left by an
earlier run is removed before the run that would replace it. ``make coverage`` depends on
``make test`` and then reports from those files (``python3 dv/coverage.py --no-run --build
build``); ``make coverage-report`` reports again without running anything, and ``.ci/run``
calls it as a check of its own after the test run. Instrumentation changes no result: the
runs, seeds, plusargs and pass rules are those of a build without it (:doc:`testplan`, CI
time). ``TEST_COVERAGE=0 make test`` builds without line coverage (the data files then hold
the covergroups and cover properties only, and ``make coverage-report`` fails).

The script merges the data files of the listed runs (a file left by a run that is no longer
listed is not counted) into ``build/coverage_merged.dat`` with ``verilator_coverage --write``
and writes an lcov file, ``build/coverage_merged.info``, for viewers. Its report has these
sections:

* lines and branches per unit and in total;
* lines and branches per file;
* every point not hit, as ``file:line kind``;
* the exclusions and how many points each rule removed;
* the ``rtl/`` files with no point;
* covergroup bins hit and total per covergroup, and the bins not hit;
* the covergroup bin exclusions and how many bins each rule removed;
* the SVA cover properties hit and total per checker;
* the test plan's cover-point items with their covergroups.

The last lines are ``FIGURE coverage_line <pct>`` and ``FIGURE coverage_branch <pct>``, then
``coverage: PASSED`` or ``FAILED``. The report fails in any of these cases:

* the suite failed (a build fails, or a run listed as ``pass`` fails), when the script ran it;
* a run listed as ``pass`` left no data file;
* an ``rtl/`` file with an ``always`` block has no point;
* a data or rule line does not parse;
* the merged data holds no ``rtl/`` point or no covergroup bin;
* an exclusion rule (code or covergroup bin) removes nothing, or removes something that was
  hit;
* a test plan map line matches nothing;
* either total is below 90 %.

Without ``--no-run`` the script runs the suite itself into ``--build`` (default
``build/coverage``); ``--lists``, ``--filter`` and ``--keep-data`` run it in parts into one
folder.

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
   * - ``rtl/ctm/idl_runctl.sv``, ``default: state_d = RC_ST_RUN``
     - 1
     - Unreachable: the run-control state is 2 bits, and all four states are listed arms.

Nothing else is excluded. In particular, the ``default`` arms of the other register decodes
and the saturation arms of the counters stay in the figures, because nobody has shown that
they cannot be reached.

**Covergroup bins.** ``dv/coverage/bin_exclusions.txt`` removes covergroup bins that the
specification makes unreachable, one rule a line: the covergroup (file and name), a regular
expression on the bin's whole name (``coverpoint.bin``, or ``cross.bin1_x_bin2``; array bins
are named by index, so ``bins l[] = {[1:4]}`` gives ``l[0]`` for 1), and the reason. Verilator
ignores ``ignore_bins`` with ``binsof``, so the rule lives here instead of in the covergroup.
As for code points, a rule that removes no bin, or a bin that was hit, fails the report. The
rules (bins removed in the run of `Results`_):

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Removed
     - Reason
   * - ``bte_cov`` ``cg_mode``
     - a mode to itself (``trans``, ``trans_forced``)
     - 6 + 12
     - The bench samples a transition only when the mode changes.
   * - ``bte_cov`` ``cg_mode``
     - forced changes from and to ``BMODE_OFF``
     - 5 + 5
     - A change from ``BMODE_OFF`` waits for D3 and a change to it takes effect in the next
       cycle; only a change between two enabled modes can be forced (:doc:`bte`, Mode
       change).
   * - ``bte_cov`` ``cg_msg``
     - ``SYNC``, ``PKT_MODE`` and ``PKT_OVERFLOW`` with lengths 0 or 9 to 32
     - 8 + 4
     - Their payloads are 1, 1 and 2 bytes (:doc:`stream`, Bus messages).
   * - ``bte_cov`` ``cg_sizeof``
     - ``AWADDR`` and ``ARADDR`` differences of 6 to 8 bytes
     - 6
     - The addresses are 40 bits: at most 5 magnitude bytes (:doc:`stream`, Bus record
       encodings).
   * - ``bus_coverage`` ``cg_trans``
     - a mode to itself
     - 5
     - Sampled at a change of mode only.
   * - ``bus_coverage`` ``cg_rec``
     - record kinds 11 to 15 (and their crosses)
     - 30
     - The decoder's record kinds are 0 to 10 (``TIME`` short and long, ``CYC``, the six
       items, address hit and miss); 11 to 15 name no record.
   * - ``bus_coverage`` ``cg_rec``
     - kind 8 (the RC item) in the F and B modes
     - 4
     - Only ``BMODE_MT`` writes RC items (:doc:`stream`, Master operation items).
   * - ``bus_coverage`` ``cg_switch``
     - a switch from a core to a core
     - 1
     - ``sample_switches`` leaves out switches between two instruction sources, which
       ``dts_coverage`` ``cg_switch`` counts; this group's test plan item is switches between
       bus sources and between bus and instruction sources.
   * - ``trig_coverage`` ``cg_sys_pkt``
     - ``PKT_SYNC``, ``PKT_TRIGGER`` and ``PKT_SEQ`` of 2 to 4 bytes, ``PKT_OVERFLOW`` of 1, 3
       or 4
     - 9 + 3
     - Fixed payloads of 1, 1, 1 and 2 bytes (:doc:`stream`, Packets).
   * - ``trig_coverage`` ``cg_seq``
     - a transition from state 1, 2 or 3 to itself
     - 3
     - A transition to the same state is not reported; only an arm reports an unchanged state,
       and its state is 0 (:doc:`trig`, Sequencer).
   * - ``trig_coverage`` ``cg_cause``
     - a trigger on neither cause
     - 1
     - The trigger fires on entering the final state, on the trigger event, or both
       (:doc:`trig`, Trigger).
   * - ``trig_coverage`` ``cg_cmp``
     - a reserved match mode with a hit
     - 1
     - A comparator in a reserved mode never matches (:doc:`trig`, match mode).
   * - ``test_ctm_cov`` ``cg_round``
     - input class "none" with any output but none, and with a closed gate
     - 5 + 1
     - With no event, software pulse or command no channel fires and no command is queued;
       a closed gate blocks an event or pulse of the stimulus, and there is none
       (:doc:`ctm`, Channels and outputs, Command queue).
   * - ``test_ctm_cov`` ``cg_round``
     - input class "core halts by itself" with the outputs none, resume, trigger unit or
       interrupt alone
     - 4
     - A core halts by itself only while it runs, so the class always halts a core: its
       outcome is a halt, alone or with other outputs (:doc:`ctm`, Event inputs). The class
       is the first kind of the stimulus in the order halt command, resume command, core
       halting by itself, trigger, comparator, monitor, software pulse, none, so a stimulus
       of this class has no command.
   * - ``test_ctm_cov`` ``cg_step``
     - ``STEP_RET`` 3 on a core that stops by itself
     - 1
     - A core that stops by itself retires its step in one cycle, at most two slots
       (``RETIRE_WIDTH``); 3 needs a core that retires during its halt latency (:doc:`ctm`,
       Step counting).

Results
-------

The figures below are from the coverage report of ``.ci/run`` on a clean clone of commit
``5c59ff9`` (the release-2 units, the filters and the replicator's stage included; empty
``HOME``, 8 cores, 2,822 s for the whole of ``.ci/run``): the test run with line coverage,
``python3 dv/run_tests.py --coverage -j 8``, 508 runs in both configurations. Its report
failed its own check, as it must, because 18 runs then listed ``pass`` failed and left no
data file (the filter runs and model self-tests listed in :doc:`known_issues`, now ``xfail``
or fixed); the figures below count the data files of every run that passed, so the code that
only those runs reach is counted as not hit.

.. list-table:: Lines and branches per unit (``rtl/<unit>/``), both configurations merged
   :header-rows: 1

   * - Unit
     - Lines
     - Lines (%)
     - Branches
     - Branches (%)
   * - ``auth``
     - 298 / 300
     - 99.3
     - 160 / 163
     - 98.2
   * - ``bte``
     - 991 / 997
     - 99.4
     - 354 / 372
     - 95.2
   * - ``common``
     - 201 / 201
     - 100.0
     - 82 / 82
     - 100.0
   * - ``ctm``
     - 309 / 311
     - 99.4
     - 105 / 106
     - 99.1
   * - ``funnel``
     - 413 / 413
     - 100.0
     - 170 / 171
     - 99.4
   * - ``ite``
     - 859 / 865
     - 99.3
     - 288 / 297
     - 97.0
   * - ``jtag``
     - 229 / 229
     - 100.0
     - 138 / 138
     - 100.0
   * - ``msink``
     - 590 / 590
     - 100.0
     - 213 / 215
     - 99.1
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
   * - ``pwr``
     - 240 / 241
     - 99.6
     - 85 / 86
     - 98.8
   * - ``reg``
     - 201 / 201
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
     - 492 / 492
     - 100.0
     - 193 / 193
     - 100.0
   * - ``top``
     - 30 / 30
     - 100.0
     - 9 / 9
     - 100.0
   * - ``tport``
     - 329 / 330
     - 99.7
     - 145 / 151
     - 96.0
   * - ``trig``
     - 330 / 332
     - 99.4
     - 122 / 127
     - 96.1
   * - ``ts``
     - 436 / 438
     - 99.5
     - 192 / 199
     - 96.5
   * - **total**
     - **6680 / 6704**
     - **99.6**
     - **2642 / 2704**
     - **97.7**

``FIGURE coverage_line 99.6`` and ``FIGURE coverage_branch 97.7`` (``make coverage-report`` in
that ``.ci/run``): the 90 % target is met for lines and for branches, in total and in every
unit; the lowest unit figure is 93.1 % (``syssrc`` branches). Covergroup bins: 2,096 of 2,133 hit
(98.3 %), 114 excluded.

Points not hit in that run (``file:line kind``, the report's "points not hit" section, 62
points):

.. code-block:: text

   rtl/auth/idl_auth.sv:141 line case
   rtl/auth/idl_auth_regs.sv:111 branch else
   rtl/auth/idl_prohib.sv:72 line case
   rtl/bte/idl_bte_buf.sv:155 branch cond_then
   rtl/bte/idl_bte_front.sv:464 branch cond_then
   rtl/bte/idl_bte_msg.sv:140 branch else
   rtl/bte/idl_bte_regs.sv:307 branch else
   rtl/bte/idl_bte_regs.sv:310 branch else
   rtl/bte/idl_bte_regs.sv:316 branch else
   rtl/bte/idl_bte_regs.sv:321 branch else
   rtl/bte/idl_bte_regs.sv:324 branch else
   rtl/bte/idl_bte_regs.sv:327 branch else
   rtl/bte/idl_bte_regs.sv:331 line case
   rtl/bte/idl_bte_regs.sv:333 branch if
   rtl/bte/idl_bte_regs.sv:333 branch else
   rtl/bte/idl_bte_regs.sv:341 branch else
   rtl/bte/idl_bte_regs.sv:361 branch else
   rtl/bte/idl_bte_regs.sv:368 branch else
   rtl/bte/idl_bte_regs.sv:371 branch else
   rtl/bte/idl_bte_regs.sv:384 branch else
   rtl/bte/idl_bte_regs.sv:446 line if
   rtl/ctm/idl_runctl.sv:197 branch if
   rtl/funnel/idl_funnel_fmt.sv:241 branch cond_then
   rtl/ite/idl_ite_enc.sv:329 line else
   rtl/ite/idl_ite_filter.sv:526 branch cond_then
   rtl/ite/idl_ite_regs.sv:246 branch else
   rtl/ite/idl_ite_regs.sv:278 branch if
   rtl/ite/idl_ite_regs.sv:302 branch else
   rtl/ite/idl_ite_regs.sv:312 branch else
   rtl/ite/idl_ite_regs.sv:334 branch else
   rtl/ite/idl_ite_regs.sv:338 branch else
   rtl/ite/idl_ite_regs.sv:383 branch if
   rtl/msink/idl_repl_parse.sv:109 branch cond_else
   rtl/msink/idl_sink_mem_pack.sv:232 branch cond_then
   rtl/pmu/idl_pmu_regs.sv:216 branch else
   rtl/pmu/idl_pmu_regs.sv:223 branch else
   rtl/pwr/idl_pwr_sys.sv:100 line case
   rtl/reg/idl_id_regs.sv:220 branch cond_then
   rtl/reg/idl_reg_bridge.sv:97 branch cond_then
   rtl/sink/idl_sink_sram_regs.sv:202 branch else
   rtl/syssrc/idl_sys_src.sv:174 branch cond_then
   rtl/syssrc/idl_sys_src.sv:202 branch cond_then
   rtl/syssrc/idl_sys_src_regs.sv:116 branch else
   rtl/syssrc/idl_sys_src_regs.sv:140 branch if
   rtl/tport/idl_tport_pat.sv:97 line case
   rtl/tport/idl_tport_tx.sv:202 branch cond_else
   rtl/tport/idl_tport_tx.sv:202 branch cond_then
   rtl/tport/idl_tport_tx.sv:202 branch cond_else
   rtl/tport/idl_tport_tx.sv:251 branch else
   rtl/tport/idl_tport_tx.sv:343 branch cond_then
   rtl/trig/idl_trig_regs.sv:264 branch else
   rtl/trig/idl_trig_regs.sv:267 branch else
   rtl/trig/idl_trig_regs.sv:273 line case
   rtl/trig/idl_trig_regs.sv:295 line case
   rtl/trig/idl_trig_regs.sv:322 branch cond_then
   rtl/ts/idl_ts_gen.sv:268 branch cond_else
   rtl/ts/idl_ts_gen.sv:270 branch cond_then
   rtl/ts/idl_ts_link.sv:232 branch else
   rtl/ts/idl_ts_link.sv:248 branch else
   rtl/ts/idl_ts_link_ofs.sv:94 branch else
   rtl/ts/idl_ts_link_ofs.sv:97 branch cond_then
   rtl/ts/idl_ts_link_ofs.sv:97 branch cond_else

The groups below were written from an earlier run (before the release-2 units) and are kept
as the list of where tests would go; the list above is the current one.

Cover points
------------

The covergroups are those of the testbenches, sampled with ``--coverage-user``. The report
reads their bins from the merged data file, because ``get_coverage()`` returns 0 in Verilator.
A bin counts as hit when any instance hit it in any run. ``ignore``, ``illegal`` and
``default`` bins are not counted. Every cross is counted as its full product, less the bins
that ``dv/coverage/bin_exclusions.txt`` removes as unreachable by the specification
(`Exclusions`_; Verilator ignores ``binsof``, so no covergroup can say it itself).

The table below is from the earlier run (before the release-2 units and the filters); in the
``.ci/run`` of ``5c59ff9`` above, 2,096 of 2,133 bins are hit (98.3 %), with 114 excluded, and
the report lists the bins not hit by group.

.. list-table:: Covergroup bins hit / total after the bin exclusions, by covergroup file
   :header-rows: 1

   * - File
     - Covergroups
     - Bins hit / total (not full)
   * - ``dv/agents/axi_mem_cov.sv``
     - 3
     - 12 / 12
   * - ``dv/agents/jtag_cov.sv``
     - 4
     - 65 / 65
   * - ``dv/agents/jtag_tap_model.sv``
     - 1
     - 50 / 50
   * - ``dv/bte/bte_cov.sv``
     - 4
     - 162 / 166 (``cg_mode`` 92 / 94, ``cg_msg`` 15 / 17)
   * - ``dv/funnel/funnel_cov.sv``
     - 10
     - 181 / 181
   * - ``dv/ite/ite_cov.sv``
     - 17
     - 218 / 220 (``cg_miss`` 33 / 35)
   * - ``dv/pktz/pktz_cov.svh``
     - 3
     - 52 / 52
   * - ``dv/tb/bus_coverage.sv``
     - 8
     - 273 / 285 (``cg_prog`` 29 / 34, ``cg_switch`` 34 / 35,
       ``cg_trans`` 39 / 42, ``cg_txn`` 38 / 41)
   * - ``dv/tb/dts_coverage.sv``
     - 10
     - 153 / 154 (``cg_slices`` 31 / 32)
   * - ``dv/tb/pmu_coverage.sv``
     - 3
     - 84 / 84
   * - ``dv/tb/trig_coverage.sv``
     - 5
     - 119 / 136 (``cg_cause`` 9 / 11, ``cg_cmp`` 48 / 61, ``cg_seq`` 29 / 31)
   * - ``dv/tests/test_ctm_cov.sv``
     - 2
     - 82 / 112 (``cg_round`` 72 / 98, ``cg_step`` 10 / 14)
   * - ``dv/ts/ts_cov.svh``
     - 2
     - 23 / 23


Over all covergroups 1,474 of 1,540 bins are hit (95.7 %), with 102 excluded, in the run of
`Results`_. The 66 bins not hit there are dealt with below: new stimulus for each group,
measured only on the runs named (``python3 dv/run_tests.py --coverage -j 3 --filter ...``
and the covergroup points of those runs' data files, plus for ``test_ctm_cov`` every
``ctm_*`` run of both configurations); the whole suite and ``make coverage-report`` were not
run again, so the table above still gives the figures of `Results`_.

* ``bus_coverage`` (12): ``cg_prog`` mode ``off`` on each tap (5 bins) is now sampled where
  a test programs it, in ``bus_disable`` (``BTE_CTRL`` written 0); hit by
  ``top_bus_forced_long_m``. ``cg_txn`` long bursts (3): ``+LEN_MAX=63`` on
  ``top_bus_forced_long_m`` gives 23 bursts of 17 beats or more. ``cg_trans``: the forced
  change to ``bt`` in ``top_bus_forced_long_m``, the forced change to ``fc`` in
  ``top_bus_forced_s``, the change ``ft`` to ``bt`` in ``top_bus_mchg_s12_s`` (seed 12; the
  same seed with 80 or 150 transactions wraps the 4 KiB sink of the smallest configuration and
  fails on the lost start, so the run has 50). ``cg_switch`` core to core is excluded
  (`Exclusions`_: the group does not sample it by construction).
* ``trig_coverage`` (17): all hit. ``trig_modes_edges_m`` (``+EDGES``) hits the 13 of
  ``cg_cmp`` (every mode on each lane, reserved sources with every mode, greater than all
  ones and less than 0 without a hit); ``trig_seq_x_m`` (``+SEQX``) the transitions 1 to 3
  and 2 to 1, a trigger on both causes and state 1 after a trigger.
* ``bte_cov`` (4): all hit by ``bte_mtflush_main`` and ``bte_mtflush_smallest``: the
  unforced changes from ``BMODE_MT`` to ``BMODE_FC`` and ``BMODE_BC``, and bus messages of
  length 0 (the length bin and its cross with the bus type; marker-only flush messages, two
  a run).
* ``ite_cov`` (2): MISS with 3 and 4 branch slices and no target slice, hit by
  ``ite_farself_main`` and ``ite_farself_smallest``.
* ``dts_coverage`` (1): TRAP with no handler slice, hit by ``top_slices_selftrap_s``
  (``+SELFTRAP``: an exception at a handler's first instruction whose handler is itself).
* ``test_ctm_cov`` (30): 11 excluded as unreachable (`Exclusions`_: the class "none" with an
  output or a closed gate, the class "core halts by itself" without a halt, ``STEP_RET`` 3
  on a core that stops by itself). Ten are hit by ``ctm_combo_m`` and ``ctm_combo_s``
  (``+COMBO``, two input kinds in one stimulus): the halt-command class with resume,
  trigger-unit or interrupt output alone and with a closed gate, the resume-command class with
  halt, trigger-unit, interrupt and several outputs and with a closed gate, and the
  self-halt class with a closed gate. Six more by ``ctm_xtrig_several_m`` (``+SEVERAL``: the
  trigger-unit output with the interrupt on one channel, then a round with no input): the
  comparator, trigger and monitor classes with several outputs, and the class "none" with
  no output and an open gate (and the class's own bin). Not hit, and reachable:
  ``cg_step`` a hint-only core with ``STEP_RET`` 0 (the step would have to end by a halt from
  elsewhere before anything retires) or 1 (nothing more retired in its halt latency), and a core
  that stops by itself with ``STEP_RET`` 2 (two slots in its one cycle; the core model
  retires exactly one event in a step). No stimulus for these three.


**Test plan items.** The report matches each cover-point item of :doc:`testplan` (the bullets
of its Cover points section, and the "Cover points" paragraphs of the unit sections) to the
covergroups it names; ``dv/coverage/testplan_map.txt`` maps the items that name none. Every
item has a covergroup now (``0 test plan cover-point item(s) with no covergroup``). The five
that had none get one each: the memory sink (``axi_mem_cov``, 12 / 12: short and 16-beat
bursts, last strobes 0xFF and 0x0F, each failing response with later bursts outstanding or
none and as first or later failure, a reset with and without bursts outstanding), and the
debug access's instruction codes (``cg_ir`` of ``jtag_cov``, 34 / 34), DPACC captures
(``cg_dpacc``, 7 / 7), resets (``cg_reset``, 19 / 19) and TCK modes (``cg_tck``, 5 / 5). The
points those items name that neither model sees (the ring, threshold and trigger points of
the memory sink; the causes of BUSY and ERROR and the system resets of the debug access) stay
the tests' own checks, which fail when a point is not reached. The SVA cover properties were
all reached (``idl_m_axi_chk`` 4 / 4, ``idl_repl_chk`` 2 / 2, ``idl_sink_mem_chk`` 4 / 4,
``qch_rules_chk`` 4 / 4).

Below target and largest holes
------------------------------

No unit is below target. Of the 34 branch points and 14 lines still not hit (the report's
"points not hit" section), these are the groups, where new tests would go:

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

The cross-trigger, run-control and power units have no point left unhit. Not counted at all,
so not a hole in these figures: functions in packages (above).

What was run and what was not
-----------------------------

* Run: the whole suite once with line coverage (322 runs, both configurations; `Results`_),
  the changed benches' runs again into the same folder, and ``make coverage-report`` on the
  result: ``coverage: PASSED``.
* Not run: ``.ci/run`` end to end with the report as its check (:doc:`testplan`, CI time);
  toggle, expression and FSM coverage; coverage of the gate-level netlist.
* Run for the covergroup bins not hit (`Cover points`_): the new runs ``trig_modes_edges_m``,
  ``trig_seq_x_m``, ``top_bus_forced_long_m``, ``top_bus_forced_s``, ``top_bus_mchg_s12_s``
  (by hand with the arguments of its list line, from the binary ``run_tests.py`` had just
  built), ``top_slices_selftrap_s``, ``ctm_combo_m``, ``ctm_combo_s``, ``ctm_xtrig_several_m``,
  ``bte_mtflush_main``, ``bte_mtflush_smallest``, ``ite_farself_main`` and
  ``ite_farself_smallest``, with every other ``ctm_*`` run of both configurations, all with
  ``--coverage``; all passed. Their bins were read from those runs' data files; the suite and
  ``make coverage-report`` were not run on them, so the figures of `Results`_ do not include
  them and the new exclusion rules have not yet been through the report's check that each
  removes something and nothing that was hit.
* Not checked: whether the ``default`` arms kept in the figures can be reached (other than
  those excluded above).
