Release notes
=============

Release 1.0
-----------

Release 1.0 is not declared yet: it waits on ``make pnr`` of the smallest configuration's
per-domain blocks (:doc:`synthesis`, Placed and routed units: the debug-access block, the
trace-domain block and the power controller, cross-trigger hub and authentication units routed
and passing every check, the others not laid out to the end on the repaired tree; the two
blocks past 40,000 cells are to be laid out as their units), and its
quiesce-latency target is missed in main (:doc:`known_issues`). Until then the tree of the commit that last changed this page is
the release candidate; frame 0's ``VERSION`` register reads 0x0001_0000 (1.0) on it. The
checks below were run by ``.ci/run`` on a clean clone of the commit named under Checks.

Features
^^^^^^^^

Every unit of the first release (:doc:`architecture`), in both shipped configurations
(``cfg/main.mk``, ``cfg/smallest.mk``):

* instruction trace encoder per core with the dictionary and slicing address compressor,
  repeat folding, trap, privilege-change, periodic SYNC and OVERFLOW messages (:doc:`ite`);
* bus trace per AXI4 tap: capture, outstanding tracker, bus trace encoder with the five
  resolution modes, differential and dictionary coders, mode change at a burst boundary
  (:doc:`axi_tracker`, :doc:`bte`), performance monitor (:doc:`pmu`);
* trigger unit with eight comparators, four counters and the sequencer (:doc:`trig`), system
  message source (:doc:`sys_src`);
* packetizer and the shared 48-bit timestamp (:doc:`pktz`, :doc:`timestamp`);
* nine-source funnel (:doc:`funnel`), on-chip SRAM sink (:doc:`sink_sram`), memory sink
  (:doc:`sink_mem`);
* cross-trigger matrix and per-core run control (:doc:`ctm`), power and clock controller with
  the Q-Channel quiesce handshakes (:doc:`pwr`);
* APB4 and JTAG register access with the debug power-up handshake (:doc:`registers`,
  :doc:`jtag`); the C register header and driver (:doc:`software`).

Fixed in 1.0 (against the tree before it): the debug power-up acknowledge comes from the
power controller and denies a subsystem quiesce while requested; ``DAP_ERR``, memory-sink
responses with a wrong or no outstanding ``BID`` and write responses before the last write
beat are reported as errors; enabling a tap's capture during traffic no longer reports false
protocol errors when the settle window is enabled; the trigger counters carry hits past a
terminal count; the trigger unit registers each source's compared values once per domain
(about 11,700 cells fewer in main, :doc:`trig`); the reference model follows the tracker's
rule for a full table; the run-control packets are checked; ``top_wrap_s`` wraps the sink
again; the top level is split into per-domain wrappers (:doc:`integration`); one SDC for every
flow (:doc:`synthesis`).

Fixed for 1.0 after that (each with a run that failed on the tree before it): an instruction
encoder stamped the ``OVERFLOW`` message one cycle after the ``SYNC_START`` of the restart
behind it, so the source's timestamps decreased (``tsl_model_crc_m``, ``top_overflow_m``);
the ``OVERFLOW`` message now takes the retirement cycle of the slots it is written ahead of
(:doc:`stream`, Timestamps), and the packetizer's bound checker and the top-level stream
decoder check that no source's timestamps decrease, in every bench. The replicator's parser
read a packet's length byte before it had assigned it in the same evaluation, so a simulator
that ran the block in statement order (the line-coverage build) took a stale byte and the
trace port's filter kept or dropped the wrong chunks; the byte vector is now a continuous
assignment, and the parser's result is registered in a stage of its own before the outputs,
so no path runs from the funnel through the parser into a sink (:doc:`tport`, Replicator).
The top-level bus decoder gave a response to a transaction whose address was in the same
cycle (the bench, not the design). The trace port's disable count was right and the capture
agent missed one all-ones word at the end of a capture (the bench). The power controller is
split into one module per clock, and the halted level now reaches the trace domain's
synchronizer from a register (:doc:`pwr`).

Fixed for 1.0 after that (each with a run that failed on the tree before it and passes
after): a subsystem quiesce never completed when a bus encoder wrote after the start's
flushes, since the partial funnel word its records left kept the funnel non-empty
(``pwr_sysq_*``); a tap or system-source input written behind its marker is now flushed again
once every source is idle (:doc:`pwr`, Subsystem quiesce). The first retirement after a core
quiesce carried the count the core domain held when its root gate closed (``pwr_tsexit_*``,
also at 450 MHz); the core domain now returns its gate open only after the open edges its
timestamp receiver needs, and the hub holds a command for the core until ``QACCEPTn``
has risen. ``PKT_PROHIBITED`` could be stamped below the ``OVERFLOW`` and mode-off ``SYNC``
before it (``auth_niovf_*``); it now takes the later of the fall's timestamp and the last
message's (:doc:`stream`, Prohibited intervals). A plain resume cleared ``RC_STATUS.STEP_RET``
(``ctm_stepkeep_*``). The replicator's checker contradicted the per-chunk filter rule
(``tport_refilt_*``). With ``tp_clk_i`` tied low the trace port's FIFO took a power-up read
pointer (``tport_noclk_*``); each side of the dual-clock FIFO now takes the other's pointer as
0 until it has seen the other out of reset, and the port's status likewise. Every level that
enters a synchronizer now leaves its domain from a register, which ``make elab`` checks. Hold
is waived between asynchronous clock groups, the trace-domain block declares its port clocks
and ``make pnr`` builds the clock tree behind a root gate whose output leaves the unit
(:doc:`synthesis`). The funnel's power flush is faster (flag and pulse at the request edge,
done in the cycle of the last word, the intake held for the flushing input) and the
packetizer skips its first stage when both are free; the quiesce-latency test now measures
the requirement's condition (every other core retiring at full rate, both sinks capturing),
under which the target is met except when the quiesced core's encoder still drains a backlog
(``pwr_latency_m4``; main's worst is below).

Fixed for 1.0 after that (each with runs that failed on the tree before it and pass after): a
subsystem quiesce hung when a tap wrote while its input's further flush was pending, since
what it wrote behind that marker left a partial funnel word that no flush padded
(``pwr_reflush_*``), and when a funnel input was disabled in ``FUN_SRC_EN`` with words in its
FIFO, since the stop decision waited for words that no grant takes (``pwr_srcoff_*``). The
funnel now reports which inputs were written behind their last marker and whether it holds
anything a grant will take (:doc:`funnel`, Power-controller status); the power controller
flushes those inputs again as often as that holds, and the words of a disabled input stay in
its FIFO over the stop (:doc:`pwr`, Subsystem quiesce).

Fixed for 1.0 after that: a subsystem quiesce hung when a tap's or a core's source behind a
disabled funnel input had filled its FIFO (its encoder and packetizer never idle), and when
the only usable inputs left were those of quiesced cores with a partial funnel word held
(``pwr_srcfull_*`` and ``pwr_coreonly_*`` hung on the tree before and pass after). The funnel
and the power controller now agree on which inputs a flush can reach (usable: enabled,
present, and not a quiesced core's, :doc:`funnel`, Power-controller status); the stop
decision waits only for the sources of usable inputs, and what the others hold stays over the
stop (:doc:`pwr`, Subsystem quiesce, Usable inputs). A flush of a quiesced core's input
completes at once, so a sink stop or ``FUN_FLUSH`` no longer waits for that core
(``funnel_flushoff``). The timestamp receiver converts Gray to binary in two register stages,
whose 48-bit conversion in one stage missed the core clocks in ``make synth`` of main; its lag
bound is now 3 to 5 destination cycles plus one trace cycle (:doc:`timestamp`; the benches
that check the new bound, ``ts_*``, fail on the one-stage receiver). A core domain returns its
gate open only at the 20th open edge, so that a jump-flag change while its gate was closed
no longer leaves the first retirements after the exit with a stale count (found by reading
and a probe outside the suite; no run of the suite drives that case).

The tree also carries release-2 units that are off at reset, so that a user who leaves their
registers at reset sees release-1 behaviour and stream format (:doc:`auth`, :doc:`tport`,
:doc:`ts_link`); they are not part of the release-1.0 feature list, and :doc:`known_issues`
lists what of them is not yet built or verified.

Checks
^^^^^^

* ``.ci/run`` on ``9f67251`` (the tree with the usable funnel inputs and the two-stage
  timestamp receiver; 80 min on 8 cores beside layout runs): "591 passed, 2 failed": lint and
  elab in both configurations, ``make sw-check``, the eight formal blocks, 546 test runs (21
  listed ``xfail`` failing as expected, none passing unexpectedly) of which
  ``tport_refilt_ctl_m`` failed, the coverage report failed on that run's missing data file
  (99.6 % of lines, 97.7 % of branches), and the 30 mutants passed. The run failed in the
  test's word matching (a greedy choice of the filter change), not in the design; the test
  was mended after it and its four runs pass (``python3 dv/run_tests.py --filter
  '^tport_refilt' --coverage``); the whole ``.ci/run`` was not repeated on the final tree.
* ``.ci/run`` on ``b684215`` (the tree with the funnel's power-controller status; 83 min on 6
  of 8 cores beside layout runs): "576 passed, 0 failed": lint and elab in both
  configurations, ``make sw-check``, the eight formal blocks, 529 test runs (19 listed
  ``xfail`` failing as expected, none passing unexpectedly), the coverage report (99.6 % of
  lines, 97.7 % of branches) and the 30 mutants. The commits after it change documents only.
* ``.ci/run`` on ``5c59ff9`` (47 min on 8 cores partly loaded by other builds): lint,
  elab, ``make sw-check`` and ``make formal`` (eight blocks) passed except the format check;
  490 checks passed and 21 failed: the format check (files since formatted), 18 runs of the
  trace filters and the model self-test (fixed or listed as known failing after it), the
  coverage report (which fails on their missing data files; 99.6 % of lines, 97.7 % of
  branches, every unit at 93.1 % or more) and the mutants (four table lines had moved;
  fixed after it). The earlier run on ``5949c10`` ended "441 passed, 0 failed" after its
  mending. ``make netlist-sim`` passed all three checks on the netlist of ``40fe4b9``.
* Targets (``make test``): bits per retired instruction 0.307 on average (under 2); no
  OVERFLOW on the loop kernel with two bus encoders in MT and in BT; memory-sink beats busy
  99.91 % (95 %); halt latency 8.92 cycles (12); quiesce latency 33 trace cycles worst in
  ``pwr_latency_m1`` to ``_m3`` (32, missed).
* ``make synth-unit`` figures of the units changed for 1.0 are in :doc:`synthesis` and the
  unit pages; ``make synth`` of main and of the smallest configuration and ``make
  netlist-sim`` were run on the repaired tree (:doc:`synthesis`); ``make pnr`` of the smallest
  configuration is partial (below).

Known issues that remain
^^^^^^^^^^^^^^^^^^^^^^^^

:doc:`known_issues` lists each with its reason. None of them loses or alters a word between
a source's packetizer and the sinks, and none is a hang of the block with a protocol-conforming
SoC found in simulation (those found by reading are listed: :doc:`known_issues`, Power and
clock controller: limits by design). The ones a user of 1.0 should know first:

* ``make pnr`` routed the debug-access block (``0ae58c9``), the trace-domain block and the
  power controller unit (``4c997ee``), the timestamp receiver unit (``6f4b226``), the
  cross-trigger hub, the packetizer and dual-clock FIFO units (``090ed4e``), the
  authentication unit, the performance monitor unit and the memory-sink block (``eb56f30``)
  of the smallest configuration,
  every check passed, each block's RTL unchanged after its commit but for comments, package
  constants of the same value and one named signal with the same logic; the core-domain block whole (out of memory in detailed
  routing, twice), the trigger unit, and the tap block's capture and tracker and its bus
  encoder (alone past 40,000 cells) were not laid out to the end (:doc:`synthesis`, Placed and
  routed units), so the release waits.
* ``make synth`` of the main configuration on commit ``ef56cbf`` meets every clock group
  before placement (core +197.3 ps at worst); the smallest configuration on ``eb56f30`` too.
* The quiesce latency (target 32 trace cycles in main) is at most 123 in main by the
  structure (279 in every case, :doc:`pwr`) when the quiesced core's encoder still drains records or overflow restarts at its
  last retirement, 78 measured with the funnel saturated by the other cores
  (``pwr_latency_bl_m1``, ``_bl_m2``, ``_bl32_m``; :doc:`pwr`, Targets and measured figures),
  33 otherwise (``pwr_latency_m1`` to ``_m3``); 37 in the smallest configuration
  (``pwr_latency_s2``).
* Twelve top-level runs of the trace filters fail, not diagnosed (:doc:`known_issues`, Known
  failing tests); the filters are off at reset.
* Attribution limits of the bus trace when capture is enabled during traffic or past the
  tracker's capacity (:doc:`axi_tracker`).
