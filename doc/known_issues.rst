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
* Power and clock controller (``idl_pwr``): not built. Q-Channel requests of the cores and the
  subsystem are accepted as soon as they are synchronized, with no flush and no deny, so trace
  in flight at a quiesce can be lost; ``core_qactive_o`` and ``sys_qactive_o`` are 0; the
  timestamp never stops; per-source clock gating is done inside the instruction encoder only.
* Debug access (``idl_jtag_tap``, ``idl_dap``): not built; ``jtag_tdo_o`` and ``jtag_tdo_oe_o``
  are 0 and the JTAG inputs are not observed; the arbiter's debug-access host is tied idle.
* Frame 0 events for the trigger and tap protocol errors are tied low (the memory sink's
  threshold and bus error are connected).
* Memory sink and on-chip sink hardware triggers: ``trig_i`` of ``idl_sink_mem`` is tied low
  at the top until the trigger unit is built; only ``MSINK_TRIGGER`` triggers it.
* The targets that need these units are not measured: halt latency across a halt group (12
  cycles), quiesce latency (32 trace cycles), and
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

* Repeat folding (:doc:`stream`, Repeat folding) covers loop bodies of at most four
  dictionary hits with no ``MISS``, ``TRAP`` or ``PRIV`` record inside; a longer body, or
  one whose branches miss the dictionary every iteration, still costs about a byte per
  discontinuity, and the history starts afresh in every message. ``loop20k``, whose inner
  loop alternates between two hits, costs 0.204 bits per retired instruction
  (``top_kernels_m``; 0.198 in ``top_kernels_s``), the kernels' average 0.308 (0.540 in
  ``top_kernels_s``).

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
* ``SEQ_REPEAT`` is read by ``ite_model``, ``pc_decoder`` and ``itrace_decoder``, but the
  package helpers ``mdl_rec_len`` and ``mdl_rec_kind`` of ``idl_model_pkg`` still treat
  ``1111_xxxx`` as reserved (the classes call ``ite_model::rec_len`` and
  ``ite_model::rep_period`` instead), and the top-level record covergroup (``dts_coverage``,
  ``cg_rec``) has no bin for ``SEQ_REPEAT``; its periods are covered in ``tb_ite`` only.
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
* Memory-sink tests: the ring is read from the slave agent's memory (as software reads system
  memory), not through an AXI read path; the slave answers every burst of a capture in issue
  order with one ID, so reordered responses are exercised only in ``tb_axi_mem``. The
  reference model is used only in captures stopped with the retirement quiet; the stop, trigger,
  error and utilization tests check the decoded pcs against the driven stream only.
* ``idl_m_axi_chk`` checks AWVALID and WVALID low only in resets after the first release (the
  first reset starts from random state); its rules were each seen to fire by hand in
  ``tb_axi_mem`` (``+FAULT=``), which is not part of ``make test``.
* The write-data utilization figure is measured with AWREADY and WREADY always high and a fixed
  40-cycle response latency only (the requirement's condition); with stalls or longer latency
  it is not measured.
* No memory-sink test triggers on the cycle whose store fills the last bytes of the ring
  (``MSINK_STATUS[5]``, ``MSINK_TRIG_PTR`` 0 with [31] set): the only trigger is the software
  register, whose timing the test cannot place on one cycle; a fault in that flag passes every
  test (tried by hand, :doc:`testplan`, Memory sink).

Known failing tests
-------------------

* ``top_wrap_s`` (``tb_dts``, xfail): since ``SEQ_REPEAT`` folds ``loop20k``'s inner loop, the
  program's whole trace in the smallest configuration is 496 bytes and no longer wraps the
  4 KiB sink, so the test stops at its own check that the sink wrapped; the 20,039 pcs
  rebuilt from the sink equal the commit log. Wrapped-buffer decoding in the smallest
  configuration is left to ``top_trig_start_wrap_s`` and ``top_trig_wrap_s`` until the test
  gets a stream that wraps: ``+PROG=fsm`` wraps it but leaves no ``SYNC_START`` in the 4 KiB
  at the default ``ITE_SYNC_PERIOD`` (tried by hand, fails with no decoded segment).
* ``funnel_slot1_same_strict``, ``funnel_small_slot1_same_strict`` (``tb_funnel``, xfail):
  when the input that holds the grant wins its own second-word (slot 1) pick behind a partial
  last word, :doc:`funnel` (Intake) says its next packet starts in slot 0 of the next cycle;
  the RTL instead arbitrates again with that last word already charged, so another input
  wins about 29 % of those picks (75,017 of 256,242 in a seed sweep). Shares, throughput and
  the starvation bound are met either way; the other funnel runs accept both orders and count
  them.
* ``top_random_fullrate_m`` (``tb_dts``, xfail): ``test_kernel`` with a random stream of 2,400
  events per core at full rate (every slot filled, no bubbles) on four cores, seed 1: core 1's
  first rebuilt segment (27 pcs from its first ``SYNC_START``) matches the driven stream only
  from its fifth pc, with no ``OVERFLOW`` before it, so the first four retirements are missing
  or misplaced in the trace. Seen with the on-chip sink alone, also on the tree before the
  memory sink was added, so it lies in the instruction path or its testbench decoder, not in
  the sinks; not analysed further. The memory-sink tests drive random streams with bubbles,
  as ``top_random_*`` do.
