Known issues
============

One line and a reason each. Tests listed here stay in the suite with status ``xfail`` in their
``tests.list``: ``make test`` runs and reports them but does not count them as failures.

Features not yet built
----------------------

* Every unit of the first release is built and wired at the top level. Of the second
  release the authenticated debug unlock (:doc:`auth`), the trace port (:doc:`tport`), the
  cross-die timestamp link (``TS_LINK``, :doc:`ts_link`) and the trace filters of the
  instruction and bus encoders (:doc:`filter`) are built; data-address trace is specified
  (:doc:`dtrace`) and not built: the parameter ``DTRACE`` of ``idl_dts`` is checked at
  elaboration and has no other effect, and its ports are in place (:doc:`integration`,
  Release-2 ports).
* Trace port ``idl_tport`` and the programmable replicator (:doc:`tport`): not tested in
  ``tb_dts``: the idle gate under traffic, a quiesce denied on its time-out with the port
  enabled, ``tp_clk`` stopped while ``EN`` is 1, and the trigger while the port is not started
  or already stopped.
* Data-address trace not built (:doc:`dtrace` is its specification): ``rt_mem_*_i`` are
  ignored (collected in ``idl_core_dom``), offsets 0x080 to 0x0AC of frame 16 + i answer
  ``PSLVERR``, and no model, checker or test of it exists. ``dv/scripts/qemu_daddr.py``, which
  gives the data addresses of the test programs from QEMU's register dump, is not part of
  ``make cases`` (about 100 MB of log and 5 s per program); its files are made by hand.
* Data-address trace, a limit by design of the specification: with data trace on, a loop
  with a traced access no longer folds its ``HIT`` records (a data record empties the repeat
  history like ``PRIV``); its cost was not measured (:doc:`dtrace`).

Trace filtering: limits by design
---------------------------------

* A trap from an untraced slot into a traced handler shows only the ``SYNC_START`` of the
  handler (and ``PRIV``): its epc and cause are discarded, since the epc is an untraced
  address (:doc:`filter`, Cases).
* The sequencer state reaches a core domain through a request/acknowledge crossing: a state
  held for less than about 4 core plus 6 system cycles may be skipped, and an off or on point
  follows a state change by up to about 33 ns (:doc:`filter`, Sequencer state crossing).
* Every record of the instruction encoder is one core cycle later (the compare stage), also
  with the filters at reset: the records and timestamps are those of release 1, but an
  overflow point can move by a cycle against back-pressure from the packetizer and funnel.
* With the bus filter in effect, W beats that arrive before their AW are not traced (the AW
  carries the ``XMARK`` data-ahead field), untracked transactions show their address item
  only, pre-enable responses and orphans are not written, and an overflow restart ends the
  trace of every transaction open at it (:doc:`filter`, Bus encoder: what is removed).
* With the bus filter in effect, more than 256 AWs waiting for their data, or 255 bursts
  ahead of their AWs, lose the write-data order: no W beat is traced until the next enable
  (``BTE_STATUS[5]``).
* The bus filter compares the burst's start address only: a burst that starts inside a range
  and runs past its end is kept whole, one that starts outside and runs into it is removed.

Checks missing
--------------

* Debug authentication (:doc:`auth`, :doc:`testplan`, Debug authentication): the end of a
  lock-out with exponent 15 (33.5 million cycles) is not simulated; its first cycle and its
  first unit boundary are checked to the cycle (``auth_lkend_*``), and so is the end of
  lock-outs of 1 to 8 units. A bus encoder's traced parts around a prohibited interval are
  checked by packet order and timestamps, not transaction by transaction (``auth_nibus_*``:
  the bus scoreboard has no model of a prohibited interval). The enables changing in one
  domain only are not tested. The lock-out end of ``auth_lockout_*`` is still measured by APB
  polls (``FIGURE auth_lockout_max_err_cycles``).
* Debug authentication, proof (:doc:`formal`, idl_auth lock machine): the SipHash datapath is
  abstracted (a free tag per computation) and the lock-out timer and the failure counts are
  not among the proved properties (no accept during a lock-out and the delay formula are
  checked in simulation only, by ``idl_auth_chk`` and ``auth_lockout_*``). The debug-access
  port's use of ``dap_level_o`` (no register access past the lock) is checked in simulation
  only (``idl_dap_lock_chk`` and ``auth_lock_*``), not proved.
* Debug authentication, page and unit disagree or the page is silent: a random value taken
  in the cycle of a ``RELOCK`` is discarded and the unit does not count it as the last value
  taken, so the same value offered again after the next ``CHALLENGE`` becomes the nonce with
  ``RNG_REPEAT`` clear; the page says a value equal to the last value taken since reset is
  discarded (:doc:`auth`, Challenge and response, step 1). Found by the proof; the proof and
  its twin follow the unit's reading until the page says which is meant. ``dap_level_o`` is
  the effective level of the cycle before (locked in the cycle after reset) and a status read
  returns the level of its request cycle: the page says "register" without the cycle; the
  proof states these timings as found. A consequence, by reasoning, not run: a debug-access
  operation registered in the cycle right after a ``RELOCK`` is acknowledged is checked
  against the level before the relock.

* Quiesce-latency test (``test_pwr_latency``): outside ``+BACKLOG`` a core retiring dense
  discontinuities (beyond the compressor's rate) is never the one quiesced, since its figure
  would measure its own backlog (``pwr_latency_bl_*`` quiesce such cores); the open message's
  length is inferred from the message tap; the chain load's stop offset (53 in main, 30 in the
  smallest configuration) was calibrated from a run, so a change of the encoder's timing can
  make the test's long-message coverage check fail; in the smallest configuration the chain's
  messages close at 30 bytes (``pwr_latency_s`` checks for 30), and only the random streams
  close one of 31 or 32 (``pwr_latency_s2`` checks for 32); ``QREQn`` is driven on the pins
  by the test, not by the Q-Channel model's request task.
* ``pwr_tsexit``: the bench samples slots at the falling core edge, so the first slot after an
  exit is taken at the first core edge after ``QACCEPTn`` rises only when the rise comes in
  the clock's high phase, else at the second; the count's offset of 2 cycles comes from
  :doc:`integration` (reset), with one cycle of tolerance each side.
* ``pwr_sysq``: the bus scoreboard places a SYNC or MODE mark that has no recorded cycle (the
  subsystem's flush again on an idle bus, for example) at the latest candidate in its
  timestamp window, up to about 16 cycles late, and the gap before the next mark is not
  checked from it. On the tree before the flush-again mend only the time-out runs got past
  their first round.
* ``make elab``'s crossing rule (every synchronizer's first flop fed through wires only from a
  flop or a pin) allows one cell by name: the AND in ``idl_dap`` by which the synchronized
  ``TRST*`` forces its two TCK levels low while TCK may be stopped (a register with a
  synchronous reset cannot do that without a clock).
* In test mode ``idl_rst_sync`` passes ``rst_ni`` through, so the reset level that crosses in
  ``idl_fifo_async`` and ``idl_tport`` is not a register there (scan only).
* A clock that never runs leaves its domain's registers at power-up values: the dual-clock
  FIFO and the trace port's status take the other side's reset into account, the other
  crossings (``idl_sync_pulse``, ``idl_cdc_req_ack`` and the level synchronizers outside those
  two) do not; for example the trace port's trigger-pulse synchronizer's busy flag may stay
  high with ``tp_clk_i`` tied low. Not tested.
* ``PKT_PROHIBITED`` takes the later of the fall's timestamp and the last message's, decided on
  the sign of the 48-bit difference: after a software load of the time base to a smaller value
  between the last message and the fall, the packet carries the older, larger timestamp.
* A replicator output whose filter changes from dropping a source to passing it cannot rebuild
  that source's timestamps until its next SYNC (``tsn`` counts bytes against a packet the
  output never got, :doc:`stream`, Packets); :doc:`tport` does not say so, and
  ``tport_refilt`` checks the port's words, not the decoded stream.

Power and clock controller: limits by design
--------------------------------------------

* Quiesce latency: a core quiesce waits for the quiesced core's own encoder. When the core
  retired faster than its encoder drains up to its last slot, the records (and OVERFLOW
  restarts) still in its encoder, packetizer and FIFO leave ahead of the flush's messages, at
  most one message every two core cycles and one word a trace cycle: at most 123 trace cycles
  by the structure, 78 measured with the funnel saturated (``pwr_latency_bl_m1``,
  ``_bl_m2``, ``_bl32_m``; :doc:`pwr`, Targets and measured figures). The flush path itself
  (power controller and funnel) takes 24 to 30 in main. The 123 holds where the flushed
  input's FIFO does not run empty after the intake hold ends (63 trace cycles after the
  pulse); where it does, each packet of another input let in then adds up to 4 trace cycles,
  279 in every case by the same count (not driven by a run).
* A power flush holds the funnel's intake from its pulse until its marker is taken
  (:doc:`funnel`, Flush protocol): the other inputs wait about 20 trace cycles per core
  quiesce, and a source that never returns its marker stalls them for 63 cycles, once.
* The system domain's timestamp receiver (shared by the bus encoders and the system source)
  runs on the root-gated system clock. At a subsystem wake the count resumes at the exit edge
  and the system gate reopens 3 to 4 system edges later, so a record sampled in the first
  four system cycles after the wake can carry a count up to about 8 trace cycles old where
  :doc:`timestamp` (Lag and skew bound) allows 6. Found by reading the RTL, not simulated and
  not mended (holding ``ts_stop_o`` until the exit has seen the system acknowledge low would
  mend it).
* A core quiesce exit takes 20 more core edges (the core's timestamp receiver needs them
  before the core may retire when the jump flag changed while its gate was closed, and the
  core domain waits for them in every exit), and the gate state the core domain returns rises
  one core edge after the gate closes, so a subsystem accept waits one more core cycle.
* A sink stop or ``FUN_FLUSH`` request for a core's input that arrives in the cycle in which
  that core's quiesce flush completes is queued behind it (:doc:`funnel`, Flush protocol) and
  its pulse sent as the core is accepted, before the funnel sees the core quiesced; that flush
  then completes only after the core's exit, and a sink stop waits for it. Found by reading,
  not simulated and not mended.
* A flush of a funnel input that is disabled completes at once in the funnel and reaches no
  source (:doc:`funnel`, Flush protocol), so a core or subsystem quiesce sends no flush to the
  encoder of a core whose input is disabled: slots that core retires while isolated, and
  while its clock is stopped, leave no ``SYNC_END`` and ``SYNC_START`` in its stream, and once
  the input is enabled again a decoder sees no gap there. Found by reading, not simulated
  (the quiesce tests stop retirement before the request).
* A source behind a funnel input that is not usable is not waited for by the subsystem's stop
  decision (:doc:`pwr`, Subsystem quiesce, Usable inputs): a bus transaction in flight on its
  tap when the clocks stop is completed on the bus during the stop and not seen by the tap's
  tracker, as for any transaction during the stop (below).
* The hub's quiesce request for a core stays high until its ``QACCEPTn`` is seen high again
  (:doc:`pwr`, Core quiesce, Exit): a new quiesce that starts within two or three system
  cycles of the exit can run on the previous grant without a new hub decision. Nothing is sent
  to the core meanwhile, so the hub's rules hold; no test makes that case.
* A funnel flush of the same input already in progress with SYNC (a register ``FUN_FLUSH`` or a
  sink stop) absorbs the power controller's request (:doc:`funnel`, Flush protocol). The
  controller detects it (no flush pulse with SYNC to the source after its start) and requests
  again; the accept, and after a deny the end of the isolation and the fall of ``QDENY``, wait
  for that second flush (longer with a stalled sink).
* Slots a core retires after its ``QREQn`` fell (after the isolation point) are not traced,
  up to ``QACCEPTn`` rising again or, after a deny, up to ``QDENY`` falling (marked by
  ``SYNC_END`` and ``SYNC_START``, never a wrong record). After a deny ``QDENY`` stays high
  until the isolation is removed in the core domain, which needs a flush pulse with SYNC sent
  after the start to have crossed into the core domain (about 7 to 9 trace plus 5 to 7 core
  cycles after the start with an idle funnel input, :doc:`pwr`, Core quiesce, Deny), not the
  flush's completion; a core that retires as soon as ``QDENY`` falls loses nothing
  (``pwr_race_*``).
* Subsystem stop: bus traffic and retirements while the block is stopped are not traced; a
  transaction that starts during the stop and ends after it shows as an orphan response. The
  memory sink keeps a partial burst in its buffer across the stop (it is written after the
  wake, or by a sink stop).
* A core quiesce requested while the subsystem is stopped waits (``Q_REQUEST``, held) until the
  subsystem wakes; the core Q-Channel change raises ``sys_qactive_o`` to ask for that wake.

Cross-trigger matrix and run control: limits by design
-------------------------------------------------------

* Hits of one comparator closer together than its hit synchronizer's busy time (about 3
  system plus 3 core cycles) reach the matrix as one event, so channel pulses derived from
  them (``ext_trig``, the interrupt) undercount; the trigger unit's own counts are exact
  (:doc:`ctm`, Event inputs).
* The halt-latency bound (:doc:`ctm`, Halt latency) holds only when the target core's command
  crossing is free: a halt that follows another command to the same core (a resume, for
  example, then a breakpoint hit at once) within about 12 system cycles waits for the
  crossing and can exceed it by that wait.
* The bound is 10 cycles of the slower clock in simulation; on silicon each of the two
  crossings can take one more cycle when its first flop resolves late, so at equal clock
  periods the worst case is exactly the 12-cycle target, with no margin.
* A core that halts and resumes by itself faster than the event crossings (a few cycles) has
  its halted and resumed events merged; with the core protocol of :doc:`integration` (Run
  control) none is lost.

Timestamp link: limits by design
--------------------------------

* A follower ahead of its leader catches up only by pausing, about ``TSL_PERIOD - 575``
  cycles per frame (the pause ends at the next reference edge so that ``F`` is exact): about
  449 cycles per frame at the smallest period, so a large negative offset takes many frames
  to lock.
* The jump lead (4 trace cycles) protects only receivers whose clock period is at most about
  two trace periods (about 210 MHz and faster: the core and system domains); a slower
  ``idl_ts_sync`` could show one mixed value at a step or a load (:doc:`ts_link`).
* A subsystem stop of the leader in the middle of a frame leaves its strobe and data where
  they were until the wake; the follower ends that frame as bad (``TSL_CRC_ERR``) and, while
  the leader stays stopped, counts missing frames and loses the lock with an error: a stopped
  leader is a link failure to its followers.
* The lock-loss toggle crosses into the system domain as a level; a trace-domain reset alone
  (without the system domain's) while the toggle is 1 would set ``ERR_STATUS[5]`` once.
* A load (``TS_CTRL.LOAD``) with ``TS_LINK`` = 1 takes effect 3 cycles after ``ack``, or up to
  64 cycles later when a step was announced just before it.

Trace port and replicator filters: limits by design
----------------------------------------------------

* The replicator registers the parser's result in a two-entry stage before the fork: each
  output sees a funnel word one trace cycle later, and the on-chip sink's flush done comes one
  trace cycle after the funnel's, later while an output back-pressures (:doc:`tport`,
  Replicator).
* A filtered output keeps the pads that replace dropped chunks inside words that also hold
  kept bytes; only words of replaced bytes and pads are left out, so a filter saves the
  port's and the sinks' bandwidth at word granularity only.
* The trigger marker shows when the trigger pulse reached the port domain (3 to 4 port
  cycles after the trace-domain pulse, at the next word slot), not the position of the
  ``TRIGGER`` packet in the stream. A second trigger within the pulse synchronizer's busy
  time (about 3 trace plus 3 port cycles) is dropped, which matters only when the first one
  arrived before the port ran.
* Clearing ``TP_CTRL.EN`` cuts the word being sent; ``TP_BYTES`` counts it, also a word taken
  at the last slot with no beat on the pins. A capture device cannot tell trailing all-ones
  data words from a cut pattern; ``TP_BYTES`` gives the count (:doc:`tport`, Disable).
* The trace-port tests measure "the funnel has words for the port" with a bench hook on the
  replicator's port output inside ``idl_dts`` (valid at every trace edge), since the pins
  cannot show it; the figure ``tport_data_beats_pct`` therefore relies on that internal name.
  The random runs accept a trace that ends inside an overflow (narrow widths back-pressure
  the sources up to the stop), so their pc check is the segment check, not the commit-log
  equality that the kernel runs apply.
* Without a running ``tp_clk`` the status snapshot, ``TP_STATUS.TP_ON`` and the port-domain
  crossings are undefined; the trace side ignores them while ``EN`` is 0, and writes of the
  quasi-static fields may then be refused.

Checks not yet run
------------------

* The two-die link bench (``tb_tslink``, :doc:`testplan`, Timestamp link) simulates no
  metastability; the link model's extra follower cycle per wire change (``+META``,
  ``tsl_meta``, ``tsl_meta_ppm``) stands in for late resolution at the pins. It runs 0, +-200
  and +-1,000 ppm, ``TSL_PERIOD`` 1,024 (and 1,023 and 0, which act as it), 3,000, and
  16,777,215 on the follower. A leader frame at 16,777,215 and the follower's missing-frame
  limit at that period (20,971,518 cycles) are not simulated: one frame costs 80 to 110 CPU
  minutes. No counter saturation and no offset clamp are tested. The bench's accuracy limit
  adds the clock drift over one period rounded to whole cycles (2 + skew + round(ppm * P /
  10^6)); the page gives the bound at two points only.
* Timestamp link page, found by running ``tsl_loose`` and by reasoning: with ``TOL`` above 2
  the follower enters ``LOCKED`` with an offset of up to ``TOL`` still to be corrected, so the
  bound "at most 2 + skew once locked" holds from the first locked correction on, not for the
  first locked frame (the bench starts the bound one frame later). The page's "a follower
  within ``PPM_MAX`` locks with its second good frame" needs the drift over one period well
  under ``TOL``: at the reset ``TSL_PERIOD`` 8,192 and 1,000 ppm the drift is 8.2 cycles per
  frame, above ``TOL`` 2 and ``LOSS_TOL`` 8, so such a follower never reaches ``LOCKED``; the
  claim holds up to about ``TSL_PERIOD`` 2,000 at 1,000 ppm or 10,000 at 200 ppm (not run).
* In ``tb_tslink`` the follower's ``TSL_OFFSET`` is compared with the model within one cycle
  (an arrival on a follower edge may be sampled either way); the runs report how many matched
  exactly (all of them so far).
* ``tb_ts`` (the ``ts_*`` tests) runs the generator with ``TS_LINK`` = 0 (its default), the
  release-1 load timing it checks; the receivers' jump hold and the link configuration's
  delayed load are not in those tests.
* ``make formal`` proves eight small control blocks only (:doc:`formal`). The funnel's wait bound is proved only with a constant configuration, no
  flush, weights of 0 or 1 and packets of up to 2 words, at four inputs and ``W`` 32; runs with
  larger weights did not converge and are not in the target (:doc:`formal`, Not proved).
  ``make synth`` of the complete tree met every clock group before placement (:doc:`synthesis`,
  Complete tree); the power controller's second revision (flush crossing, isolation release)
  came after that run and is timed only by ``make synth-unit UNIT=pwr``.
* Coverage (``make coverage``, :doc:`coverage`): 99.7 % of the RTL's lines and 97.8 % of its
  branches over the whole tree (the data files of ``.ci/run`` on commit ``5949c10``, the
  exclusions as fixed after it, without the five trace-port runs that failed in that build);
  every unit at 90 % or more (target met; the lowest, the system source, 93.1 % of
  branches). The per-file figures and the list of points not hit in :doc:`coverage` are those
  of the earlier measurement, before the release-2 units. Not hit: the arms listed in :doc:`coverage`
  (writes with byte lanes off, counters at saturation, the bus encoder's clock-gate
  register). Covergroup bins: 66 of 1,540 were not hit in that run. With new stimulus,
  measured on its own runs only, 51 are hit now (``bus_coverage`` 11 by
  ``top_bus_forced_long_m``, ``top_bus_forced_s`` and ``top_bus_mchg_s12_s``;
  ``trig_coverage`` 17 by ``trig_modes_edges_m`` and ``trig_seq_x_m``; ``bte_cov`` 4 by
  ``bte_mtflush_*``; ``ite_cov`` 2 by ``ite_farself_*``; ``dts_coverage`` 1 by
  ``top_slices_selftrap_s``; ``test_ctm_cov`` 16 by ``ctm_combo_m``, ``ctm_combo_s`` and
  ``ctm_xtrig_several_m``), 12 are excluded as unreachable with their reasons
  (``dv/coverage/bin_exclusions.txt``: 11 of ``test_ctm_cov``, and the core-to-core switch of
  ``bus_coverage``, which that group does not sample), and the 3 reachable ``test_ctm_cov``
  ``cg_step`` bins left then (a hint-only core with ``STEP_RET`` 0 and 1, a core that stops by
  itself with ``STEP_RET`` 2) are hit by ``ctm_stepret_m`` and ``ctm_stepret_s``.
  ``top_bus_mchg`` on seed 12 with 80 or more transactions wraps the 4 KiB sink of the
  smallest configuration and fails on the lost start (a limit of the bench on that sink, not
  of the design), so ``top_bus_mchg_s12_s`` has 50. Package functions are not measured
  (Verilator puts no point in them); toggle, expression and FSM coverage are not measured.
* Mutants (``make mutants``, :doc:`testplan`, Mutants): two of the 30 are waived as
  equivalent by argument, not proved with ``eqy`` or ``mcy`` (mutants 4 and 26 of
  ``dv/mutants/mutants.tsv``).
* Timing: ``make synth-unit`` on single units and ``make synth`` on the whole design, before
  placement (:doc:`synthesis`). The other units' timing claims in their pages come from logic
  depth.
  ``make pnr`` of the smallest configuration's per-domain blocks (:doc:`synthesis`, Placed and
  routed units) is not complete. Routed with every check passed: ``idl_dbg_dom`` (its RTL
  unchanged since), ``idl_trace_dom`` and the power controller unit of ``idl_ctrl_dom`` (both
  on ``4c997ee``), the timestamp receiver unit of ``idl_core_dom`` (``6f4b226``), the
  cross-trigger hub (``090ed4e``), the authentication unit, the performance monitor unit of
  ``idl_tap_dom`` and ``idl_msink_dom`` (``eb56f30``), and the packetizer and the dual-clock FIFO units of ``idl_core_dom`` and
  ``idl_tap_dom`` (``090ed4e``), each with its RTL unchanged since but for comments, package
  constants of the same value and one named signal of the funnel with the same logic. Not laid out to the end: ``idl_core_dom`` whole
  (38,905 cells; detailed routing ended by the out-of-memory killer in both attempts, at 10.3
  GB on ``d3b8cff`` and at 14.2 GB on ``eec4629``, each time beside other layouts; of its
  units only the timestamp receiver, whose RTL changed, the packetizer and the FIFO are
  routed, the instruction encoder on ``e8c9b39`` only); the units of ``idl_tap_dom`` (87,793
  cells, past 40,000) other than the packetizer, the FIFO and the monitor: the capture and
  tracker (not run to the end) and the bus encoder (50,306 cells after the flow's synthesis,
  itself past 40,000: its stages have no flat-port tops to lay them out alone); and the
  trigger unit of ``idl_ctrl_dom`` (stopped in detailed routing for memory); the register top
  and the system source have no flat-port top to lay them out as units.
* ``make netlist-sim``: the kernel check runs on a flat netlist that Yosys builds from the
  cells' Liberty functions (the clock-gate cell from ``dv/netlist``), not on the platform's
  cell models; each cell type is compared with its platform model by the ``cells`` check.
  Verilator is two-state: the kernel check runs from one random initial state on one program
  (``crc32``); X is checked only by the Icarus reset check on the platform's cell models. It
  runs without the message tap, so the packet-by-packet comparison with the reference model
  is not made on the netlist, and the gated-clock monitors and the bound RTL checkers are
  absent (:doc:`synthesis`, Netlist simulation). The Icarus reset bench on the flat netlist
  did not finish (stopped after 29 minutes in Icarus's compiler); it is not part of the
  target. There is no formal equivalence check of a netlist against the RTL.
* ``make synth`` of the main configuration (commit ``40fe4b9``, the one SDC) meets every clock
  group before placement, with +76.3 ps at worst on the core clocks (:doc:`synthesis`,
  Complete tree); it predates the filters, the replicator's stage, the power controller's
  split and the repairs of the quiesce paths, the crossings and the dual-clock FIFO, which
  were timed by ``make synth-unit`` only (``ite``, ``bte``, ``tport``, ``pwr``, ``funnel``,
  ``pktz``). ``make synth`` of main on the repaired tree (``38dc64c``): 965,192 cells, every
  clock group met before placement (core +86.8 ps at worst, system +410.6 ps, trace
  +348.7 ps, port +1,061.2 ps, hold +48.7 ps with ideal clocks). The funnel's
  input-valid to input-ready port path has +62.7 ps in main (``make synth-unit UNIT=funnel``),
  the least margin of the units timed on the repaired tree.
* ``make synth`` of main on ``ef56cbf`` (the two-stage timestamp receiver) meets every clock
  group before placement (core +197.3 ps at worst, :doc:`synthesis`, Complete tree); the RTL
  changes after it (the flush of a quiesced core's input, the 20-edge gate return, an
  elaboration check) were not synthesized whole in main; ``make synth CONFIG=smallest`` on
  ``eb56f30`` has them.
* Verible's lint (as opposed to its format check) is not run.
* ``make synth-unit`` of ``jtag``, ``sink_mem`` and ``axi_tracker`` was not run after the
  power-up acknowledge moved to the power controller and the memory sink's and the tracker's
  protocol errors and the pre-enable classification were added; the timing and area figures
  of those pages predate them (``make synth`` of the whole design, above, includes them).
* ``syn/idl_sink_mem_flat.sv`` repeats much of ``idl_msink_dom``.
* ``syn/idl_pwr_flat.sv`` has no trace-port ports (``tp_clk_i``, ``tp_rst_ni``,
  ``tp_rgclk_o``, ``tp_gclk_o``, ``tport_idle_i``, ``tport_wake_i``, ``tport_busy_i``): ``make
  synth-unit UNIT=pwr`` leaves ``tport_busy_i`` undriven and does not time the port's gates
  (they are timed inside ``make synth`` of the whole design).
* CI time: ``.ci/run`` on a clean clone of ``9f67251`` with an empty ``HOME`` on the 8 cores
  while layout runs used part of them took 4,822 s (80 min). Its test run took 15,043 CPU
  seconds (verilate 222, compile 4,165, runs 10,656), about 125 minutes on 2 cores, and its
  mutants 846: on a 2-core machine ``.ci/run`` would take about 135 minutes with lint and
  formal, inside CI's limit of 180 minutes (not run on 2 cores; CPU seconds measured on a
  loaded machine run higher than on an idle one). The half-hour aim is missed.
* The C driver in ``sw/`` is compiled (``make sw-check``) but has not been run against the RTL.
  Its register header gives the offsets and fields of every built frame, typed from the
  register tables of the unit pages; it is not generated from, or checked against, the RTL.

Targets and measured figures
----------------------------

* Repeat folding (:doc:`stream`, Repeat folding) covers loop bodies of at most four
  dictionary hits with no ``MISS``, ``TRAP`` or ``PRIV`` record inside; a longer body, or
  one whose branches miss the dictionary every iteration, still costs about a byte per
  discontinuity, and the history starts afresh in every message. ``loop20k``, whose inner
  loop alternates between two hits, costs 0.202 bits per retired instruction
  (``top_kernels_loop20k_m``; 0.199 in ``top_kernels_s``), the kernels' average 0.307 (the
  mean of the seven ``top_kernels_<kernel>_m`` figures; 0.540 in ``top_kernels_s``).
* No-overflow target with bus trace (``top_noovf_mt_m``: ``loop20k`` on four cores at two
  retirements per cycle, taps 0 and 1 in ``BMODE_MT`` on the dma_half load of :doc:`testplan`,
  R and W data beats in 0.47 and 0.49 of the cycles with traffic): 0 OVERFLOW packets, met
  (2.04 sink bytes per cycle of bus trace). In ``BMODE_BT`` on the same load
  (``top_noovf_bt_m``): 0 OVERFLOW packets, met since the message builder takes one group and
  hands over up to one message per cycle (before: 426, with the builder's own rate behind 98 %
  of the dropped cycles); 5.71 sink bytes per cycle of bus trace; per tap 0.60 and 0.61
  buffer entries per cycle asked and taken, 0.08 messages per cycle, the packetizer never
  holding a message back (``noovf_bt_pktz_stall_tap<j>`` 0.000) and waiting for FIFO room in
  at most 0.1 % of the cycles (``noovf_bt_pktz_fifo_wait_tap<j>``), the funnel taking 0.39 and
  0.40 words per trace cycle from each tap's FIFO and leaving a word waiting in 11 % and 10 % of
  the trace cycles (``noovf_bt_funnel_wait_tap<j>``). Four taps in ``BMODE_MT`` with data capture
  on (``top_noovf_4tap_info_m``, information only, ``make info``): 1,022 OVERFLOW packets
  (832 before the builder change) with the funnel saturated (8.10 sink bytes per cycle of bus trace, each
  tap's packetizer waiting for FIFO room in 70 % of the cycles); of the dropped tap cycles
  70 % fall while the packetizer waits for the funnel, 18 % while a message waits for the
  packetizer and 12 % on the builder itself. More, shorter overflows than before: each
  restart costs a ``PKT_OVERFLOW`` and a ``SYNC``, and the restart is requested as soon as
  three entries are free.
* Halt latency (requirements: a comparator hit on one core asserts the halt request at every
  core of its halt group within 12 cycles of the slower clock): worst 8.92 cycles at 450/400
  MHz (``ctm_latency_450_400_m``), 7.95 with 200 MHz cores (``ctm_latency_200_400_m``), 6.78
  with 800 MHz cores (``ctm_latency_800_400_m``) and 8.89 in the smallest configuration
  (``ctm_latency_450_400_s``): met, each trial within the path's bounds of :doc:`ctm` (Halt
  latency). Simulation has no metastability, so the extra cycle per crossing that the
  specification allows on silicon (up to 12) is not exercised.
* Quiesce latency (requirements: a quiesce is accepted within 32 trace-clock cycles of the last
  retirement when the sink is draining): **missed** in main, worst 78 trace cycles
  measured and 123 by the structure (279 in every case, :doc:`pwr`), the quiesced core's encoder in a chain of overflow
  restarts with the funnel saturated by the other cores (``pwr_latency_bl32_m``, xfail;
  ``pwr_latency_bl_m1`` and ``_bl_m2`` check the bound and pass; ``pwr_latency_m4`` 48 and
  ``pwr_latency_m2`` 33, xfail; ``pwr_latency_m1`` 30 and ``_m3`` 29 pass); smallest
  configuration worst 37 (``pwr_latency_s2``, xfail: a flush that closes a 30-byte INST
  message with a funnel sync frame among its words; ``pwr_latency_s`` 35, xfail; the target
  is stated for main only). Counted in trace edges from
  the first edge after the last slot (:doc:`testplan`, ``pwr_latency``; :doc:`pwr`, Targets
  and measured figures).

* Trace port throughput (requirements: at ``TP_MAX_W`` pins at least 99 % of the beats carry
  trace data while the funnel has words for the port), measured by ``tport_tput_m``,
  ``tport_tput_s`` and ``tport_tput_ctl_m`` (``FIGURE tport_data_beats_pct``, :doc:`testplan`,
  Trace port) with dense streams on every core and the reset sync period: main 99.40 % over
  22,563 port cycles, smallest 99.36 % over 44,701, main in control-pin framing 99.93 %;
  met. The sync pattern every ``TP_SYNC_PERIOD`` bytes is the only loss (1,024 data words and
  one 6-word pattern at ``W`` 64), so a shorter period lowers the figure: at 1,024 bytes it
  would be 128 of 134 words, 95.5 % (computed from :doc:`tport`, not run).

Design weaknesses
-----------------

* ``idl_auth``: the failure counts and a running lock-out are registers reset by ``rst_ni``
  (:doc:`auth`, Reset): an attacker who can reset the SoC gets ``AUTH_MAX_FAIL`` further
  attempts per reset. Keeping them needs non-volatile storage, which the block does not have.
* ``idl_auth``: the constant time covers cycles and register writes only; the SipHash state
  registers toggle with the key and the data, so power and electromagnetic side channels are
  not addressed, and scan chains reach the state registers during a computation (the state is
  cleared after each one and at relock).
* ``idl_auth``: the random-number check discards only a value equal to the previous one
  taken; the quality of the SoC's generator (health tests, stuck output with a changing
  pattern) is the SoC's.
* ``idl_auth``: ``auth_key_i`` is read without a synchronizer in the first cycle of a
  computation; a key that changes while ``rst_ni`` is released breaks that computation (the
  page requires a static key).
* ``idl_prohib`` with ``idl_ite``: a write that clears ``ITE_CTRL.EN`` in the same cycle as the
  non-invasive enable falls requests two disable flushes; the second writes a flush marker
  without a packet (no stream change, one extra marker at the funnel).
* Invasive debug disabled: a core halted when ``auth_dbgen_i`` falls stays halted until the
  enable returns (by design, :doc:`auth`); the quiesce of that core is then denied only while
  a handshake is open, as before.

* ``idl_dts`` is 1,054 lines: instantiations and wiring only, with no logic beyond ORs of wake
  and idle terms, but past the coding standard's guide of about 600 lines per module; the
  per-tap and per-core groups could move into per-domain wrappers.
* Memory sink stop: the stored stream may end inside a packet that left the funnel in the few
  cycles between the last flushed word and the funnel's completion pulse (:doc:`sink_mem`,
  Stop and flush); the on-chip sink stores the same way. Ending exactly at the flush point
  would need the funnel to mark the word that closes the last flush.
* Memory sink, mode 2 (stop on full): the space check is two registers behind the issue
  pointer, so bursts go out at most one every three cycles in that mode (no effect at 16 data
  cycles per burst); a stop in a full ring waits for software to move ``MSINK_RPTR``.
* Memory sink: a write response that arrives while the sink's idle clock gate is closed (no
  capture, nothing buffered or outstanding, ``PWR_SRC_IDLE`` cycles after that) is not seen, so
  it is not reported as a protocol error (:doc:`sink_mem`, Errors); the gate's wake inputs are
  registers, and ``BVALID`` is a pin.
* Memory sink: a response with another ``BID`` is a protocol error and retires no burst; if the
  slave meant it for an outstanding burst and never sends that burst's own response, the sink
  stays busy (``MSINK_STATUS[6]``) and the capture never reads as stopped, until reset.
* Memory sink write master: its write-data queue has room at every issue only while the slave
  keeps AXI4's write-response dependency. A slave that answers a burst before its ``WLAST``
  frees a response-queue place early, so a fifth burst can be issued into the full write-data
  queue, which refuses it; the W channel then loses that burst's length. Not a fault with an
  AXI4 slave (found by ``make formal``, task ``sink_mem_axi`` run without that assumption:
  :doc:`formal`).
* ``idl_axi_tracker``, capture enabled while the port carries traffic (:doc:`axi_tracker`,
  Enable during traffic): with ``BTE_SETTLE.PREEN`` clear (its reset value) the responses of
  transactions opened before the enable are orphans, a false tap protocol error in frame 0.
  With it set they are pre-enable responses, except a response of an ID that has had an
  address since the enable: it is taken by the younger transaction of that ID (wrong beats,
  bytes and latency for it), and the younger one's own response is then pre-enable only within
  the settle window, else a false orphan. With ``PREEN`` set, a real orphan of an ID that has
  had no address since the enable is never reported. In either case data bursts owed to
  earlier AWs are given to later ones, shifting write byte counts until the write direction has
  nothing outstanding, and a pre-enable read burst does not hold ``rd_burst_open``, so a mode
  change can take effect inside it.
* ``idl_axi_tracker``: with more IDs carrying untracked transactions at once than the
  untracked-ID table holds (``max(MAX_OUTSTANDING, 4)``), the direction tracks nothing until
  the overflow count drains, and an orphan in that time is taken for an untracked response
  and not flagged; the count then drains one early, so a tracked entry allocated afterwards
  can take the response of an older untracked transaction of its ID, and its own response is
  then reported as an orphan. With 8 IDs and 12 reads outstanding against a table of 4, only
  9 of about 2,100 reads were tracked in one smoke run.
* ``idl_axi_tracker``: write data more than ``W_EARLY`` (4) bursts ahead of its address is
  counted, but those writes report 0 bytes; counts of waiting AWs, early bursts and
  untracked transactions saturate at 255, past which attributions are wrong until the
  direction drains.
* ``idl_axi_tracker``: while the untracked-ID table has overflowed, ``rd_burst_open`` can read
  low during an untracked read burst that interleaves with another one of the overflow, so a
  mode change may take effect inside such a burst.
* ``idl_axi_tracker``: a B response before the last beat of its write data is reported (early
  write response) only for a tracked write: the tracker keeps no data state for untracked
  writes. The early write reports 0 bytes.
* ``idl_bte``: the message builder takes one buffer entry (or one control step) per cycle. A
  tap cycle whose records fit 30 bytes is one entry, so up to one such cycle per clock is
  followed; a cycle with more (an AW and an AR miss with data, for instance) is two entries,
  and a control entry takes one cycle per step (close, ``PKT_OVERFLOW``, ``SYNC``, ``PKT_MODE``),
  so a long run of such cycles at full rate fills the buffer, and ``BMODE_FC`` under full load
  overflows by design (:doc:`bte`, Latency and throughput).
* Bus encoder after reset, seen once (``top_bus_orphan_m`` on an earlier build, random
  initial state): tap 0's stream held 8 packets (``PKT_BUS`` records and a ``PKT_OVERFLOW``)
  from right after reset, before the encoder was enabled and before the ``SYNC`` of its
  enable; a disabled encoder emits nothing (:doc:`stream`, When a SYNC is emitted). Not
  reproduced on the current build; every top-level bus run now checks for it.
* Bus stream after an OVERFLOW (:doc:`stream`, Bus messages): the ``SYNC`` that restarts a bus
  source carries only the mode, not what is outstanding on the tap, so a decoder cannot
  attribute a response of an ID that still has a transaction open from before the restart
  (AXI4 orders responses per ID), nor W beats owed to addresses before it (or those of a
  write whose data came before its address, inside the gap), which shifts the write-data
  association of later writes until the write side has drained. The top-level scoreboard
  counts such completions (``after a restart not attributable``) and compares only their ID
  and response; its cycle-level check still compares every item. A B whose ID's oldest open
  write has had some of its data beats but not the last one is an earlier write's
  (:doc:`stream`, Decoding bus records); ``bus_decoder`` keeps it as a partial completion.
  Before that rule it completed the open write and so shifted the data of every later write
  of the segment (the write rebuilt with the wrong beat count in ``top_noovf_bt_m`` and
  ``top_bus_itrace_fsm_m``; the stream was right).
* Bus encoder rate: with the light top-level traffic of ``top_bus_modes_m`` (at most two reads
  and two writes in flight, an idle gap of 20 to 80 cycles after each, four taps and four cores
  tracing at once), without data capture no bus source overflows except tap 1 in ``BMODE_FT``
  in the first round (4 OVERFLOW packets); before the message builder handed over one message
  per cycle it was 17 to 34 per tap in ``BMODE_FC``, 26 in ``BMODE_FT``, 10 to 16 in
  ``BMODE_BC`` and 14 to 16 in ``BMODE_BT``. With data capture (every W and R item carries up to
  8 data bytes) all four taps still overflow: 98 and 95 OVERFLOW packets in ``BMODE_FT``, 102 in
  ``BMODE_FC``, 20 in ``BMODE_BC``, 38 and 33 in ``BMODE_BT``, 14 and 31 in ``BMODE_MT``. The
  rate monitor splits the dropped tap cycles of those rounds by what held the buffer back:
  70 % the funnel share (the packetizer waiting for room in its FIFO, four taps and
  four cores sharing the funnel), 17 % the packetizer (a message waiting while it writes
  the previous packet, one word per cycle) and 13 % the message builder itself (tap
  cycles of two groups or control entries); ``FIGURE modes_r<r>_dropped_cycles_tap<j>``.
* ``idl_bte``: the ``TIME`` count saturates at 2^30 - 1 cycles; a longer idle gap is known only
  to that bound and through the packet timestamps (:doc:`stream`, Record encodings).
* ``idl_bte``: ``BMODE_FT`` records a cycle on a code change or a handshake only, so a payload
  change while a channel waits (an AXI4 protocol error) is seen in ``BMODE_FC`` only.
* ``idl_bte``: the ID filter cannot apply to W beats (AXI4 W has no ID): writes filtered out by
  ID still show their data beats.
* ``idl_bte``: a ``PKT_MODE`` of a cycle dropped in an overflow is lost; the ``SYNC`` that ends
  the overflow carries the mode in effect.
* ``idl_bte``: disabling takes effect at once, so a data burst partly delivered at that moment
  is cut; the ``SYNC`` with mode ``BMODE_OFF`` marks the end of the stream.
* ``idl_bte``: the three delay stages that align the tap with the tracker's events copy the
  whole capture (about 1,000 flip-flops per tap, gated); a tracker with a shorter latency
  would save them.
* ``idl_pmu``: the snapshot copy is in flip-flops (about 1,650 bits in main next to as many
  counter bits); a register file would not give an atomic copy with one write port.

* A bridged register write that times out can still take effect when the destination's clock
  returns (:doc:`registers`, Errors); software must read back.
* ``idl_clk_gate``, ``idl_sram_sp`` and ``idl_rf_1r1w`` have no reset input (technology
  wrappers: the latch, the RAM array); their users reset around them.
* ``syn/idl_dts.sdc``: test mode and scan are held at 0 by case analysis, so only functional
  mode is constrained; no scan-mode constraint set exists (scan shift, capture and the
  reset-synchronizer bypass are not timed). Clock uncertainty, transition, input drive and
  output load are estimates of a typical integration, not an SoC's numbers (:doc:`synthesis`).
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
* ``idl_funnel``: ``in.ready`` depends combinationally on ``in.valid`` (+110.9 ps with 30 % of
  the period as delay on each port, ``make synth-unit``); with a single requesting input the
  output runs at that input's rate of one word per cycle, whatever its bytes per word.
* ``idl_trig``: the retirement slots are registered once per core domain for its eight
  comparator slices, but in main (three or four taps) each of the eight system-domain slices
  still registers the 64-bit field it selects: registering every tap's four fields once would
  take 832 flip-flops against these 512 (:doc:`trig`, Input registers). The unit is 65,779
  cells and 4,845 flip-flops in main before placement (77,475 and 8,429 with a copy per
  slice), ``make synth-unit UNIT="trig trig_cmp"``; most of it is now the slices' compare
  logic (1,132 cells per two-lane slice alone, 16 of them flip-flops).
* ``idl_trig``: a slice's active flag covers the crossing of its last hit count only with the
  core clock at most twice the system clock (:doc:`trig`, Crossings); at a faster core clock a
  late count could be added after ``CMP_STATUS.ACTIVE`` reads 0 (it is still counted).
* ``idl_trig``: a counter signals at most one terminal count per system cycle (:doc:`trig`,
  Counters). A reloading counter whose ``CNT_RELOAD`` is not larger than the events that one
  cycle brings past its terminal count (``CNT_RELOAD`` 0 or 1 with a comparator hitting on both
  slots, for example) loses the further terminal counts of that cycle and the events past
  them; with a larger ``CNT_RELOAD`` the events are carried and the periods are exact.
* ``idl_sys_src``, its packetizer and the trigger unit's system-domain logic (registers,
  counters, sequencer) have no clock gate of their own: only the comparator slices stop
  their clocks when not selected. The power controller gates them only with the whole system
  domain (subsystem stop); its idle gates cover the two sinks (:doc:`pwr`).
* ``idl_sys_src``: a message's timestamp is that of the cycle its event reaches the source
  (the trigger 1 cycle after it fired), not of the observed bus or retirement event.

Test-bench and tool limits
--------------------------

* A drained capture cannot tell that the circular on-chip sink wrapped between two of its
  reads (``SINK_FILL`` saturates at the depth): the filter tests read their captures in
  pieces of at most ``SINK_BYTES`` / 12 events over the cores traced so that it cannot.

* The trigger tests cannot run many more rounds than listed: ``trig_seq`` with
  ``+ROUNDS=40`` (main, seed 11) and ``trig_modes`` with ``+ROUNDS=16`` (both configurations,
  seeds 11 and 12) stop on the tap checker's bound of 256 reads or writes in flight
  (``idl_axi_tap_chk``), because the tests drive address handshakes on the taps that never get
  a response. Tried while looking for stimulus for the ``trig_coverage`` bins not hit; these
  runs are not in the test lists and their data is not counted.
* Verilator 5.052 gives a coverpoint on an ``enum`` variable automatic bins over the whole
  ``int`` range rather than one bin per enumerator; ``test_ctm_cov`` therefore lists its input
  and output classes as explicit bins.
* The timestamp link's missing-frame limit is the follower's own ``TSL_PERIOD`` plus a quarter
  (:doc:`registers`, frame 1); :doc:`ts_link` (Lock) names ``TSL_PERIOD`` without saying that
  software must write the leader's period into the follower too. A follower left at the
  reset 8,192 with a leader at 1,024 declares a missing frame only after 10,240 cycles (seen
  in ``tsl_lost`` before the bench wrote it). The page should say so.
* ``tb_tslink`` starts its per-frame checks 620 follower cycles after a reference edge
  arrives; the design decides a frame a few cycles after the frame's end (576 cycles after
  the reference edge, then the check and the five offset stages), so a design some tens of
  cycles slower would still pass: the bench checks values, not the decision cycle.

* The Q-Channel rules checker (``qch_rules_chk``) requires every channel to leave reset in
  ``Q_RUN`` or ``Q_STOPPED``, the low-power interface's reset rule, while :doc:`pwr` (Reset)
  serves a ``QREQn`` that is low when reset is released as a request (the block leaves reset in
  ``Q_REQUEST``). The tests reset the SoC's controller model with the block, so that case is
  not run.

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
* The checker of ``idl_rf_1r1w`` is bound in the common-cell smoke test only: the top level
  does not use that cell.
* ``tb_dts`` bus scoreboard: a mark with no recorded cycle after it (the ``SYNC`` of a stop, a
  restart followed only by unrecorded cycles) is placed within its timestamp window only (at
  the latest cycle not after the next mark), and the gap check does not start from it. A
  ``PKT_MODE`` placed that way is matched to its write and mode, but the cycle at which it took
  effect is not checked (``top_bus_mchg_m`` has such marks, placed up to a few cycles off the
  first cycle at which the change may take effect).
* ``tb_dts`` bus scoreboard: ``BMODE_MT`` without data capture records no W or R transfer, so
  the beats of a transaction open across a ``PKT_MODE`` into or out of it are only partly in
  the stream, and after a change out of it the write-data association of every write until
  the next restart cannot be checked; those completions are counted as not attributable
  (``top_bus_forced_m``: forced changes between ``BMODE_MT`` and ``BMODE_BT`` or ``BMODE_BC``
  inside bursts). A decoder has the same limit.
* ``tb_dts`` bus scoreboard: a mark is placed at the earliest candidate of its timestamp window
  where its segment checks; when the next mark then fits nowhere, only the mark just before
  it is placed again (at its later candidates), not marks further back. A short segment after
  an OVERFLOW (a ``SYNC`` with two recorded cycles followed within a few cycles by a
  ``PKT_MODE``) fits at more than one cycle; before this backtracking it was placed too
  early, the cycles between it and the ``PKT_MODE`` looked unrecorded, and
  ``top_bus_mchg_m`` failed (the encoder's output was right).
* The top-level bus tests leave ``BTE_CHAN_EN``, ``BTE_ID_FILTER``, ``BTE_FLUSH``,
  ``BTE_IDLE_CLOSE`` and ``BTE_CLKGATE`` at their reset values (they are exercised by
  ``tb_bte`` only) and change ``BTE_CTRL.DCAP`` only between captures.
* The bus traffic pauses while the sink is read during a capture (``top_bus_itrace_m``,
  ``top_noovf_*``): a word read through APB takes about ten system cycles per 32 bits, slower
  than the bus trace fills the sink; the target load is applied while the cores retire.
* ``PKT_RUNCTL`` check (``runctl_scoreboard``, run-control and power runs): each packet's
  timestamp window is counted from the structure that :doc:`ctm` (Run-control events),
  :doc:`sys_src` (Latency) and :doc:`timestamp` (Lag and skew bound) describe, not from a
  latency figure they state; the wait of an event behind the previous one of its core (the
  synchronizer's busy time) and the delay of an event seen while the subsystem was stopped are
  allowances of the same kind (``sys_model::busy_cycles``, ``stop_cycles``). The reference time
  is a count of the subsystem's gated trace clock (``dut.trace_gclk``, the time base's clock).
  Events of different cores are ordered only where their windows do not overlap. A core that
  halts and resumes faster than the crossings (merged events) is not driven.
* ``tb_dts`` and ``tb_funnel`` reach a few internal nets of the design by hierarchical name
  (the encoder's message link, the funnel's enables and weights, the gated trace clock for the
  run-control packet check, and, for the bus trace rate
  figures, each tap's buffer writer, message link, packetizer stage 2 and FIFO ports through
  ``dv/bus/bus_rate_mon.sv``); a rename stops their build.
* ``tb_bte`` compares a decoded transaction's beats and response with the agent only when no
  older transaction that the decoder lost in an overflow could have taken them (same ID, or
  for write data any older write, open across the gap): after an overflow a software decoder
  cannot attribute them either. With no overflow every transaction driven while tracing must
  decode whole. In ``bte_filter_main`` the transactions open while the channel or ID filters
  differ from their reset values (and the later ones of their ID, or later writes) are
  compared by the model's record check only, not as transactions: a filtered beat or response
  leaves the decoder's transaction open.
* The message builder's hand-over of one message per cycle is not measured over a long
  stretch: ``bte_rate_main`` (message link always ready) averages 0.42 messages and 0.76
  groups per cycle (``FIGURE bte_rate_msgs_per_cycle``, ``bte_rate_groups_per_cycle``) with no
  overflow, where the earlier builder overflowed 179 times; denser traffic with no idle phase
  also brings tap cycles of two groups, which overflow the buffer by design.
* ``tb_bte`` checks a ``PKT_BUS`` message that closes while the next group would fit only
  against an idle gap of ``BTE_IDLE_CLOSE`` minus 12 cycles between the two groups' tap
  cycles (the builder's delay behind the decode stage varies with backpressure).
* ``XMARK`` records (pre-enable and early write responses) are decoded and checked at the top
  level only (``bus_decoder``, ``bus_scoreboard``, runs ``tap_b_early_*`` and ``tap_preen_*``);
  the unit bench's model and decoder (``bte_model``, ``bte_decoder``) do not know ``XMARK``,
  ``BTE_SETTLE`` or the early write response, and ``tb_bte`` drives neither case. The top-level
  scoreboard decides an early write response from the agent's own record of the write (its
  last data beat not in an earlier cycle than the B), which is the tracker's entry as long as
  the write is tracked and no write of the capture was open at its enable; ``tap_preen_*``
  takes the tracker's first cycle in the middle of a stretch with no handshake around the
  enable (its exact cycle follows from the register timing only), so settle-window edges are
  not tested to the cycle, and the limits of :doc:`axi_tracker` (a pre-enable response of an
  ID reused after the enable, write data in progress at the enable) are avoided, not checked.
* The tracker scoreboard does not compare ``rd_burst_open`` while reads counted in the
  untracked overflow count (no ID record) are outstanding, the case :doc:`axi_tracker` (Levels)
  leaves inexact.
* The RC item's response for an untracked read (no tracker entry) is taken by the model as its
  first ``SLVERR`` or ``DECERR`` beat, else the last beat's; :doc:`stream` (Master operation
  items) gives the ``RLAST`` beat's response, so the model differs from the specification when
  an error beat comes before ``RLAST``.

* Performance-monitor tests (``dv/pmu/tests.list``): the overflow test sets counters of tap 0
  through a hierarchical force of the design's counter registers (``dv/tb/tb_pmu_hooks.sv``),
  so renaming those registers breaks the build of ``tb_dts``; no other test depends on RTL
  names. Not exercised: overflow of a histogram bin and of ``RD_UNTRK`` / ``WR_UNTRK`` (no
  hook reaches them), configuration written while the monitor runs, enabling the monitor
  during traffic, latency and byte counts at their saturation. The cycle in which the
  monitor accepts a command is taken from the APB timing of :doc:`regs_uarch` (``PREADY``
  cycle minus 2); every monitor access is checked to take the 6 cycles stated there, so a
  change of that path fails the tests rather than shifting their expectations. For an AW and
  the end of a write data burst in one cycle while ``W_EARLY`` early bursts are held,
  :doc:`axi_tracker` does not say whether the AW's take makes room for that burst; the model
  lets the AW take first. The runs never reached that bound (each prints how often it did).
  An error in the model's command cycle was tried on ``pmu_count`` in the smallest
  configuration (a temporary change of the test base, not committed): one cycle late and
  three cycles early fail at the second snapshot; one cycle early passed with 4 snapshots
  over 150 transactions and fails (seventh snapshot) with the 10 snapshots over 900 of the
  listed run.

* Cross-trigger and run-control tests (``dv/ctm/tests.list``): each round is checked after the
  block has settled, so the cycle at which a channel event, a command or a run-control event
  arrives is not checked, except the halt latency from a comparator hit; the merging of
  comparator hits closer together than the hit synchronizer's busy time, and of the events of
  a core that halts and resumes faster than the crossings, is not tested; the trigger as a
  matrix input is fired only by a comparator event. Stimuli whose outcome depends on crossing
  timing (a core both halted and resumed in one round, other than by its own halted event)
  are drawn again, not checked. The pulses into the trigger unit are counted through a
  hierarchical hook on its ``ext_trig_i`` port (``dv/tb/tb_ctm_hooks.sv``). Halt against
  quiesce is tested by the power tests (``dv/pwr/tests.list``), which use the same core model.
* :doc:`ctm` (Reset) says that a core halted when its domain leaves reset gives a *halted*
  event; it does not say whether a running core gives a *resumed* event from the reset value of
  its registered ``rc_running_i``. ``ctm_regs`` accepts ``RC_EVENT.resumed`` either way after
  reset.

Known failing tests
-------------------

* ``auth_niovf_m`` (``tb_dts``, xfail): tap 0 (``BMODE_FC``, funnel weight 1, overflowing)
  shows 3 ``PKT_PROHIBITED`` for the 4 falls of the run; the first is stamped after the enable
  had already returned (its overflow's restart came later), and the fourth interval's packet
  is not in the capture. The test expects one packet per fall; :doc:`auth` (Non-invasive
  debug disabled, Encoders) writes none for an interval that begins before the link passes
  messages again after the one before, which the run's order of events fits, but the run was
  not traced event by event to show that this is its cause. The timestamps of every source
  are in order, and ``auth_niovf_b_m``, ``_s`` and ``_b_s`` pass.
* ``pwr_latency_m2`` (``tb_dts``, xfail): 33 trace cycles against the target's 32 on
  ``eb56f30``, in a quiesce whose flush closes a 29-byte open INST message (no OVERFLOW in
  it); 38 on ``494fb53``, in a flush that carried an OVERFLOW of the quiesced core; every
  capture of the run checks whole.
* ``pwr_latency_m4`` (``tb_dts``, xfail): 48 trace cycles against the target's 32, the
  quiesced core's encoder draining a full record buffer of overflow restarts at its last
  retirement (Power and clock controller above). On commit ``ef56cbf`` the run also fails
  its first capture's check after its 48 quiesces, with the same quiesces before and after
  ``+BACKLOG`` was added: the reference model finds no slot for a ``SYNC_START`` after an
  ``OVERFLOW`` with the dropped count it carries (core 1, ``OVERFLOW{10}``), as in
  ``pwr_latency_cap_m`` below; not diagnosed, and not run on the commits before it here.
* ``pwr_latency_bl32_m`` (``tb_dts``, xfail): 78 trace cycles against the target's 32, the
  quiesced core's encoder in a chain of overflow restarts with the funnel saturated by the
  other cores; within the bound of 123 at every quiesce; every capture checks whole.
* ``pwr_latency_s`` (``tb_dts``, xfail): the smallest configuration measures 35 trace cycles
  against the 32 that the test applies (the requirements state the target for main only); its
  flush has about twice as many words at ``FUNNEL_W`` 32; every capture checks whole.
* ``pwr_latency_s2`` (``tb_dts``, xfail): 37 trace cycles against the same 32, in a flush
  that closes a 30-byte INST message with a funnel sync frame among its words (its flushes
  of a full 32-byte message take 35); every capture checks whole.
* ``pwr_latency_cap_m`` and ``pwr_latency_cap_s`` (``tb_dts``, xfail; not diagnosed): the
  capture check fails, not the latency. Of 90 seeds of ``+ROUNDS=48 +BATCH=48`` in main
  (every core on a random stream at full rate), seeds 17, 28, 31, 64, 68, 73, 86, 87 and 92
  fail in the first capture: a decoded pc or privilege differs from the driven stream, the
  reference model finds no slot for a ``SYNC_START`` after an ``OVERFLOW`` with the dropped
  count written, or a record's timestamp is off by one; of 103 seeds of ``+ROUNDS=96`` in the
  smallest configuration, seeds 24, 33, 40, 53, 94 and 105 decode one trap fewer than were
  driven. The same kind of failure was seen in ``pwr_reflush`` runs in main with every core
  at full rate (a privilege expected 3 and decoded 0; a ``SYNC_START`` after ``OVERFLOW{4}``
  with no candidate dropping 4 events). ``pwr_latency_bl_m2`` (xfail) fails the same way on
  the tree with the 20-edge gate return (one trap decoded where two were driven, in the second
  capture; each of its quiesces within the bound of 123), where it had passed on the tree
  before that return. Every case has an ``OVERFLOW`` of an instruction
  encoder under a full-rate random stream; whether the encoder, the reference model or the
  bench's check is wrong is not known.
* Trace filtering, top level (``dv/filter/tests.list``, ``tb_dts``, xfail; not diagnosed,
  so whether the encoder, the model or the bench is at fault is not known):
  ``top_filter_range_m``, ``top_filter_range_s``, ``top_filter_rand_s``,
  ``top_filter_rand_s1_m``, ``top_filter_rand_s2_m``, ``top_filter_inner_sort_m`` and
  ``top_filter_inner_fsm_m``: a decoded segment starts at another pc than the one the model
  expects (``top_filter_inner_sort_m``'s sink held 31,296 bytes, less than its 32 KiB, so a
  lost readout does not explain it); ``top_filter_ss_s``: the capture with start 8 and stop 12
  reports 21 ``OVERFLOW`` where none may occur; ``top_filter_ss_m``: the trace ends at driven
  pc 60 of 150; ``top_filter_priv_m``: 4 ``OVERFLOW`` in a capture that must have none;
  ``top_filter_bus_m`` and ``top_filter_bus_s7_m``: the mode-change placement check of the
  bus scoreboard. The unit runs of the filters (``tb_ite`` ``ite_filt_*``, ``tb_bte``
  ``bfilt_*``) and ``top_filter_priv_s``, ``top_filter_seq_*``, ``top_filter_bus_s``,
  ``top_filter_inner_s`` and ``top_filter_inner_{crc32,fir,matmul,memcpy}_m`` pass.
