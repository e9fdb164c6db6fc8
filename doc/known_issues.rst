Known issues
============

One line and a reason each. Tests listed here stay in the suite with status ``xfail`` in their
``tests.list``: ``make test`` runs and reports them but does not count them as failures.

Features not yet built
----------------------

* Bus trace encoder and outstanding tracker (``idl_bte``, ``idl_axi_tracker``): not built; the
  tap inputs are not observed and the funnel's bus inputs are marked absent.
* Bus performance monitor (``idl_pmu``): not built; frames 24 to 27 answer ``PSLVERR``.
* Cross-trigger matrix and run control (``idl_ctm``, ``idl_runctl``): not built;
  ``rc_halt_req_o``, ``rc_resume_req_o`` and ``rc_step_o`` are 0 and ``rc_halted_i``,
  ``rc_running_i`` are not observed.
* Memory sink (``idl_sink_mem``): not built; the AXI4 master is idle (no valid, ``bready`` and
  ``rready`` high, other outputs 0) and its inputs are not observed.
* Power and clock controller (``idl_pwr``): not built. Q-Channel requests of the cores and the
  subsystem are accepted as soon as they are synchronized, with no flush and no deny, so trace
  in flight at a quiesce can be lost; ``core_qactive_o`` and ``sys_qactive_o`` are 0; the
  timestamp never stops; per-source clock gating is done inside the instruction encoder only.
* Debug access (``idl_jtag_tap``, ``idl_dap``): not built; ``jtag_tdo_o`` and ``jtag_tdo_oe_o``
  are 0 and the JTAG inputs are not observed; the arbiter's debug-access host is tied idle.
* Frame 0 events for memory-sink bus errors and tap protocol errors are tied low.
* Trigger-unit and system-source inputs of units not built are tied low at the top: the
  cross-trigger channels ``ext_trig_i`` (events 12 to 15), the monitor events ``mon_evt_i``
  (events 16 to 31) and the run-control events of the system source (no ``PKT_RUNCTL`` is
  ever written); the comparator hit pulses ``cmp_hit_core_o``, ``cmp_hit_sys_o`` and the
  memory sink's trigger are not consumed.
* The targets that need these units are not measured: memory-sink write-data utilization
  (95 %), halt latency across a halt group (12 cycles), quiesce latency (32 trace cycles), and
  the no-overflow target's two bus encoders in transaction mode (the no-overflow figure below
  has instruction trace only).

Checks not yet run
------------------

* Coverage closure (90 % of lines and branches), formal proofs (SymbiYosys), the mutant
  campaign, ``make synth`` of the whole main configuration and ``make pnr``: no make targets
  yet; none was run. Covergroups are sampled and written to each run's coverage file, but no
  line or branch coverage is collected and no coverage figure is gated.
* Timing: only ``make synth-unit`` was run, on single units before placement
  (:doc:`synthesis`); the whole top level, placement, clock tree, routing and hold after the
  clock tree were not. The other units' timing claims in their pages come from logic depth.
* The clock-gate wrapper synthesizes to a latch and an AND gate: nothing in the flow swaps in
  the library's integrated clock-gate cell.
* Verible's lint (as opposed to its format check) is not run.
* The C driver in ``sw/`` is compiled (``make sw-check``) but has not been run against the RTL.

Targets and measured figures
----------------------------

* The 20,000-instruction loop kernel ``loop20k`` alone costs 2.26 bits per retired instruction
  (``tb_dts``, ``make test``); the kernels' average meets the target. Its inner loop alternates
  between two dictionary hits (a forward branch and the loop branch), and only identical
  ``HIT`` records fold into a ``REPEAT``, so each iteration costs two record bytes.

Design weaknesses
-----------------

* A bridged register write that times out can still take effect when the destination's clock
  returns (:doc:`registers`, Errors); software must read back.
* ``idl_clk_gate``, ``idl_sram_sp`` and ``idl_rf_1r1w`` have no reset input (technology
  wrappers: the latch, the RAM array); their users reset around them.
* ``syn/idl_dts.sdc``: no clock uncertainty, latency or transition is set, and test mode and
  scan are held at 0 by case analysis, so only functional mode is constrained
  (:doc:`synthesis`).
* ``idl_ite``: an ``ITE_FLUSH`` write opens the clock gate in its own cycle, so the register
  address decode reaches the gate's enable latch combinationally; at WC it arrives 12 ps into
  the latch's transparent phase (slack 0.0 ps with borrowing, ``make synth-unit``).
  Registering the request first would cost a cycle of flush latency.
* ``idl_fifo_async`` read side: data leaves a 16- or 32-way flop multiplexer unregistered into
  the funnel's input multiplexer; timed assembled before placement only (``fifo_funnel``,
  +866.2 ps, :doc:`synthesis`).
* ``idl_ts_sync`` converts all 48 Gray bits in one stage at the core clock while
  ``idl_sync_gray`` splits buses over 16 bits for the same clock; one of the two timing
  arguments is pessimistic or wrong, and neither unit was synthesized.
* ``idl_funnel``: ``in.ready`` depends combinationally on ``in.valid`` (+168.8 ps with 30 % of
  the period as delay on each port, ``make synth-unit``); with a single requesting input the
  output runs at that input's rate of one word per cycle, whatever its bytes per word.
* ``idl_trig``: each of the ``NUM_CORES x 8`` core-domain comparator slices registers its own
  copy of the retirement slots (about 4,100 flops in main, 1,597 cells per slice and 77,624
  cells for the whole unit before placement, ``make synth-unit UNIT="trig trig_cmp"``), so
  that a slice that is not selected has a
  stopped clock; one shared input register per core would be smaller but clocked whenever any
  comparator watches that core.
* ``idl_trig``: a slice's active flag covers the crossing of its last hit count only with the
  core clock at most twice the system clock (:doc:`trig`, Crossings); at a faster core clock a
  late count could be added after ``CMP_STATUS.ACTIVE`` reads 0 (it is still counted).
* ``idl_trig``: a counter that reaches its terminal count does not carry over further hits of
  the same cycle (:doc:`trig`, Counters), so a reloading counter fed by a comparator that hits
  on both slots of a cycle can count fewer periods than hits divided by the period.
* ``idl_sys_src``, its packetizer and the trigger unit's system-domain logic (registers,
  counters, sequencer) have no clock gate of their own: only the comparator slices stop
  their clocks when not selected. Gating a disabled system source is left to the power
  controller, which is not built.
* ``idl_sys_src``: a message's timestamp is that of the cycle its event reaches the source
  (the trigger 1 cycle after it fired), not of the observed bus or retirement event.
* Constants defined in more than one module: the register-bridge time-out width, the FIFO
  free-count width and the AXI field widths are local parameters rather than package names.

Test-bench and tool limits
--------------------------

* Commit logs come from QEMU 10 (one instruction per translation block), because Spike is not
  packaged here; ``dv/scripts/qemu2commit.py`` depends on QEMU 10's exec and interrupt log
  format and fails, rather than guesses, on lines it cannot parse.
* The top-level retirement model fills the slots of a cycle from slot 0; a valid slot behind an
  invalid one is driven only by the encoder's unit bench (``tb_ite``).
* Metastability is not modelled in the crossings: the timestamp bench's wire delays stand in for
  late resolution, so the top of its lag bound is never reached.
* ``tb_reg`` exercises the register bridge with dummy frame devices, not the real units.
* Idle close is checked against its earliest allowed cycle only (``tb_ite``, ``tb_dts``); no
  test bounds how late an idle message may close.
* ``TRAP`` with the handler unknown (``nh = 7``) is produced only by the directed
  ``ite_flushtrap`` runs; random streams never flush right after a trap slot.
* What ``ITE_FLUSH`` [0] and ``FUN_FLUSH`` read during a flush requested only through the flush
  interface, or queued behind another, is not specified, so it is not checked.
* In ``tb_dts`` the model is not used for flushes issued while the cores retire (the pc
  sequence is still checked against the commit log), and ``top_trig_wrap_*`` checks trigger
  positions only.
* The packetizer's hold path for a FIFO that stops taking words inside a packet is not
  reachable in ``tb_pktz``: the packetizer starts a packet only when all its words fit, and the
  bound checker asserts that the FIFO then takes every word.
* Funnel weight 0 is exercised only by the ``funnel_chunk`` runs.
* ``ite_model`` does not model a disable that joins a flush already waiting (it expects two
  flush messages where the encoder writes one entry), and it orders instructions retired while
  an ordinary flush waits after that flush; the tests avoid both cases.
* The checker of ``idl_rf_1r1w`` is bound in the common-cell smoke test only: the top level
  does not use that cell.
* ``tb_dts`` and ``tb_funnel`` reach a few internal nets of the design by hierarchical name
  (the encoder's message link, the funnel's enables and weights); a rename stops their build.
* ``sys_model`` takes one comparator group (a core cycle or a tap handshake) per event-stage
  cycle, so the ``trig_*`` tests that need an order space their events at least four system
  cycles apart; hits of different core cycles merged into one system cycle (possible at
  450 MHz against 400 MHz) are predicted only where order does not matter (``CMP_HITS``), and
  a counter's terminal count inside such a merged cycle is not tested.
* Not exercised by the ``trig_*`` tests: ``PKT_RUNCTL`` and events 12 to 31 (inputs tied low),
  an overflow entry whose own cycle has events, periodic
  SYNC periods below the packet rate (1 to a few cycles), the hit-count crossing at a core
  clock above twice the system clock, and the saturation of ``CMP_HITS``, ``TRIG_COUNT`` and
  ``SYS_DROP_COUNT``. The taps carry only the directed handshakes of ``trig_tap_drv`` (no AXI
  ordering between channels), as the bus trace is not built in this branch.
* The timestamp windows of the ``trig_*`` tests (a ``TRIGGER`` or ``SEQ`` packet -2 to 7 trace
  cycles after its core slot, -6 to 4 after its tap handshake, counted by the testbench) are
  derived from the latencies of :doc:`trig` and the receiver lag of :doc:`timestamp`; they
  identify the group that fired (groups are at least 20 cycles apart), not the exact cycle.

Known failing tests
-------------------

* ``top_discovery_m``, ``top_discovery_s`` (``tb_dts``, listed pass): the test expects
  ``PSLVERR`` from frames 5 and 8, which are now built (:doc:`registers`); its loop over the
  frames not yet built must leave out 5 and 8. The test file is outside the trigger unit's
  change, so it is not edited there.

* ``funnel_slot1_same_strict``, ``funnel_small_slot1_same_strict`` (``tb_funnel``, xfail):
  when the input that holds the grant wins its own second-word (slot 1) pick behind a partial
  last word, :doc:`funnel` (Intake) says its next packet starts in slot 0 of the next cycle;
  the RTL instead arbitrates again with that last word already charged, so another input
  wins about 29 % of those picks (75,017 of 256,242 in a seed sweep). Shares, throughput and
  the starvation bound are met either way; the other funnel runs accept both orders and count
  them.
