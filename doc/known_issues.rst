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
* Power and clock controller (``idl_pwr``): not built. Q-Channel requests of the cores and the
  subsystem are accepted as soon as they are synchronized, with no flush and no deny, so trace
  in flight at a quiesce can be lost; ``core_qactive_o`` and ``sys_qactive_o`` are 0; the
  timestamp never stops; per-source clock gating is done inside the instruction encoder only.
* Debug access (``idl_jtag_tap``, ``idl_dap``): not built; ``jtag_tdo_o`` and ``jtag_tdo_oe_o``
  are 0 and the JTAG inputs are not observed; the arbiter's debug-access host is tied idle.
* Frame 0 events for tap protocol errors are tied low (the memory sink's threshold and bus
  error and the trigger are connected).
* Trigger-unit and system-source inputs of units not built are tied low at the top: the
  cross-trigger channels ``ext_trig_i`` (events 12 to 15), the monitor events ``mon_evt_i``
  (events 16 to 31) and the run-control events of the system source (no ``PKT_RUNCTL`` is
  ever written); the comparator hit pulses ``cmp_hit_core_o`` and ``cmp_hit_sys_o`` are not
  consumed.
* The targets that need these units are not measured: halt latency across a halt group (12
  cycles), quiesce latency (32 trace cycles), and the no-overflow target's two bus encoders in
  transaction mode (the no-overflow figure below has instruction trace only).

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

* Memory sink stop: the stored stream may end inside a packet that left the funnel in the few
  cycles between the last flushed word and the funnel's completion pulse (:doc:`sink_mem`,
  Stop and flush); the on-chip sink stores the same way. Ending exactly at the flush point
  would need the funnel to mark the word that closes the last flush.
* Memory sink, mode 2 (stop on full): the space check is two registers behind the issue
  pointer, so bursts go out at most one every three cycles in that mode (no effect at 16 data
  cycles per burst); a stop in a full ring waits for software to move ``MSINK_RPTR``.
* Memory sink: the write-response ID is not compared with ``AWID``; a response with no burst
  outstanding is ignored, not reported.
* ``idl_dts``: the memory sink's ``idle_o`` is not used until the power controller is built.
* A bridged register write that times out can still take effect when the destination's clock
  returns (:doc:`registers`, Errors); software must read back.
* ``idl_clk_gate``, ``idl_sram_sp`` and ``idl_rf_1r1w`` have no reset input (technology
  wrappers: the latch, the RAM array); their users reset around them.
* ``syn/idl_dts.sdc``: no clock uncertainty, latency or transition is set, and test mode and
  scan are held at 0 by case analysis, so only functional mode is constrained
  (:doc:`synthesis`).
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
