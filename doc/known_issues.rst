Known issues
============

One line and a reason each. Tests listed here stay in the suite with status ``xfail`` in their
``tests.list``: ``make test`` runs and reports them but does not count them as failures.

Features not yet built
----------------------

* Bus trace encoder and outstanding tracker (``idl_bte``, ``idl_axi_tracker``): not built; the
  tap inputs are not observed and the funnel's bus inputs are marked absent.
* Bus performance monitor (``idl_pmu``): not built; frames 24 to 27 answer ``PSLVERR``.
* Trigger unit (``idl_trig``, comparator slices): not built; the sink's hardware trigger input
  is tied low, only ``SINK_TRIGGER`` triggers, ``irq_trigger_o`` never rises.
* Cross-trigger matrix and run control (``idl_ctm``, ``idl_runctl``): not built;
  ``rc_halt_req_o``, ``rc_resume_req_o`` and ``rc_step_o`` are 0 and ``rc_halted_i``,
  ``rc_running_i`` are not observed.
* System message source (``idl_sys_src``): not built; the funnel's system input is marked
  absent.
* Memory sink (``idl_sink_mem``): not built; the AXI4 master is idle (no valid, ``bready`` and
  ``rready`` high, other outputs 0) and its inputs are not observed.
* Power and clock controller (``idl_pwr``): not built. Q-Channel requests of the cores and the
  subsystem are accepted as soon as they are synchronized, with no flush and no deny, so trace
  in flight at a quiesce can be lost; ``core_qactive_o`` and ``sys_qactive_o`` are 0; the
  timestamp never stops; per-source clock gating is done inside the instruction encoder only.
  The debug-access port's wake source ``jtag_active`` and its power-up request are not
  consumed: a debugger's power-up request keeps nothing awake yet (:doc:`jtag`).
* Frame 0 events for the trigger, memory-sink bus errors and tap protocol errors are tied low.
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
* The TAP has no boundary-scan register: ``EXTEST`` and ``SAMPLE/PRELOAD``, mandatory in
  IEEE 1149.1, select BYPASS, so the TAP is a debug-access TAP for use behind a chip-level TAP
  or JTAG router, not a chip's compliant boundary-scan TAP (:doc:`jtag`).
* TRST* deassertion is synchronized to TCK: the TAP stays in Test-Logic-Reset for the first two
  TCK rising edges after TRST* rises, whatever TMS is (the standard would follow TMS).
* A debug-access operation that the system domain had already performed when ``rst_ni``
  asserted is performed again after the reset (the reset cleared its first effect); an
  operation handed to the crossing before TRST* or Test-Logic-Reset is still performed, but its
  result is discarded (:doc:`jtag`, Reset behaviour).
* Test-Logic-Reset clears the debugger's power-up request as well as the pending operation.
* Frame 9's ``DAP_ERR`` is not collected into frame 0's ``ERR_STATUS`` or the error interrupt.
* ``idl_funnel``: ``in.ready`` depends combinationally on ``in.valid`` (+168.8 ps with 30 % of
  the period as delay on each port, ``make synth-unit``); with a single requesting input the
  output runs at that input's rate of one word per cycle, whatever its bytes per word.

Test-bench and tool limits
--------------------------

* Commit logs come from QEMU 10 (one instruction per translation block), because Spike is not
  packaged here; ``dv/scripts/qemu2commit.py`` depends on QEMU 10's exec and interrupt log
  format and fails, rather than guesses, on lines it cannot parse.
* Metastability is not modelled in the crossings: the timestamp bench's wire delays stand in for
  late resolution, so the top of its lag bound is never reached.
* ``tb_reg`` exercises the register bridge with dummy frame devices, not the real units.
* Idle close is checked against its earliest allowed cycle only (``tb_ite``, ``tb_dts``); no
  test bounds how late an idle message may close.
* Debug access (``dv/jtag/tests.list``): the bridge time-out as an error cause and a stopped
  system clock are not tested (the bench's clocks never stop; the system domain held in reset
  stands in for a stopped clock), nor ``jtag_active``; TDO is checked at the debugger's
  sampling point and 1 ps after each rising edge, not against pad delays. The DPACC and DPCSR
  contents are checked through what their scans return, not bit by bit on TDO. The early
  system-reset window of ``jtag_reset`` (0 to 16 system cycles after the issuing scan) relies
  on the latency stated in :doc:`jtag` (Timing) at 50 MHz TCK.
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
* The checkers of ``idl_fifo_sync``, ``idl_rf_1r1w`` and ``idl_sync_gray`` are bound in the
  common-cell smoke test only: the top level does not use those cells.
* ``tb_dts`` and ``tb_funnel`` reach a few internal nets of the design by hierarchical name
  (the encoder's message link, the funnel's enables and weights); a rename stops their build.

Known failing tests
-------------------

* ``funnel_slot1_same_strict``, ``funnel_small_slot1_same_strict`` (``tb_funnel``, xfail):
  when the input that holds the grant wins its own second-word (slot 1) pick behind a partial
  last word, :doc:`funnel` (Intake) says its next packet starts in slot 0 of the next cycle;
  the RTL instead arbitrates again with that last word already charged, so another input
  wins about 29 % of those picks (75,017 of 256,242 in a seed sweep). Shares, throughput and
  the starvation bound are met either way; the other funnel runs accept both orders and count
  them.
