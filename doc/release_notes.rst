Release notes
=============

Release 1.0
-----------

Release 1.0 is not declared yet: it waits on ``make pnr`` of the smallest configuration's
per-domain blocks (:doc:`synthesis`, Placed and routed units: one block routed and passing
every check, the others not laid out to the end; the two blocks past 40,000 cells are to be
laid out as their units). Until then the tree of the commit that last changed this page is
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

The tree also carries release-2 units that are off at reset, so that a user who leaves their
registers at reset sees release-1 behaviour and stream format (:doc:`auth`, :doc:`tport`,
:doc:`ts_link`); they are not part of the release-1.0 feature list, and :doc:`known_issues`
lists what of them is not yet built or verified.

Checks
^^^^^^

* ``.ci/run`` on ``5949c10`` (24 min 37 s on 8 cores, about 6,500 CPU seconds): lint
  (Verilator ``-Wall`` and slang on both configurations, Verible's format check), elab (both
  configurations), ``make sw-check``, ``make formal`` (eight blocks, every task PASS), the test
  programs, 394 test runs passed and the known failing runs failed as listed, ``make
  mutants`` 30 passed (28 killed, 2 waived as equivalent). It ended "440 passed, 6 failed":
  five trace-port runs failed in the instrumented build only, and the coverage report failed
  with them and on one stale exclusion rule. After it, those five runs are listed as known
  failing and the rule was mended (commit "Coverage: the run-control exclusion ..."); the
  coverage report on the same data files then passed: 99.7 % of lines, 97.8 % of branches,
  every unit at 90 % or more.
* Targets (``make test``): bits per retired instruction 0.307 on average (under 2); no
  OVERFLOW on the loop kernel with two bus encoders in MT and in BT; memory-sink beats busy
  99.91 % (95 %); halt latency 8.92 cycles (12); quiesce latency 31 trace cycles (32).
* ``make synth-unit`` figures of the units changed for 1.0 are in :doc:`synthesis` and the
  unit pages; ``make synth`` of main and ``make pnr`` of the smallest configuration are
  partial (below).

Known issues that remain
^^^^^^^^^^^^^^^^^^^^^^^^

:doc:`known_issues` lists each with its reason. None of them loses or alters a word between
a source's packetizer and the sinks, and none is a hang of the block with a protocol-conforming
SoC. The ones a user of 1.0 should know first:

* ``make pnr`` routed one unit of the smallest configuration (the instruction encoder, every
  check passed); the per-domain blocks were not laid out, and the whole smallest configuration
  synthesizes to about 218,000 cells, so it is laid out unit by unit (:doc:`synthesis`).
* The netlist test with commit-log reconstruction (``make netlist-sim``, part a) did not
  complete; the reset check from X (part b) passes.
* ``make synth`` of the main configuration was last run before the release-1.0 fixes and the
  one SDC (:doc:`synthesis`, Complete tree).
* The quiesce latency of the smallest configuration is 37 trace cycles; the target (32) is
  stated for main, where 31 is measured.
* An instruction source can stamp the SYNC after an OVERFLOW one trace cycle earlier than the
  OVERFLOW (seen in the main configuration in ``tsl_model_crc_m``): the packet order is right,
  the timestamps decrease by one there.
* Attribution limits of the bus trace when capture is enabled during traffic or past the
  tracker's capacity (:doc:`axi_tracker`).
