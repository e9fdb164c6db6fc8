Power and clock controller
==========================

``idl_pwr`` gates the clocks of the block, detects idle sources, and serves the Q-Channel
quiesce handshakes of every core domain and of the whole subsystem. Its state machines run on
the ungated input clocks (the always-on part); everything else in the block runs on the
clocks that it gates. Registers are frame 7 (this page, Registers).

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/pwr/idl_pwr_pkg.sv``
     - channel states, system stop states, register offsets, fields and reset values
   * - ``rtl/pwr/idl_pwr.sv``
     - unit top, structural: instantiates the parts below and the counters' Gray
       synchronizers, and wires them (no logic of its own)
   * - ``rtl/pwr/idl_pwr_trace.sv``
     - trace always-on part: the Q-Channel machines, the flush bookkeeping, the subsystem
       conditions, the isolation, gate and stop requests, the power-up acknowledge, the busy
       hints and wake references, the event counters, the trace root gate
   * - ``rtl/pwr/idl_pwr_qch.sv``
     - one Q-Channel device-side state machine with its time-out; one per core, one for the
       subsystem (inside ``idl_pwr_trace``)
   * - ``rtl/pwr/idl_pwr_sys.sv``
     - system always-on part: the system stop (exact APB and AXI idle), the outstanding-write
       count, the APB enable filter, the hub interface registers, the system root gate
   * - ``rtl/pwr/idl_pwr_core.sv``
     - core always-on slice, one per core: isolation, the core root gate, the encoder's gate
       policy
   * - ``rtl/pwr/idl_pwr_tp.sv``
     - trace-port slice: the port's root gate
   * - ``rtl/pwr/idl_pwr_rgate.sv``
     - a root gate (``idl_clk_gate``, open in reset, closed on a stop level); the trace, core
       and port root gates
   * - ``rtl/pwr/idl_pwr_cg.sv``
     - one per-source idle clock gate (idle counter and ``idl_clk_gate``)
   * - ``rtl/pwr/idl_pwr_wake.sv``
     - the ``QACTIVE`` outputs (no clock)
   * - ``rtl/pwr/idl_pwr_regs.sv``
     - frame 7 and the assembly of its status registers
   * - ``dv/assert/idl_qch_chk.sv``, ``dv/assert/idl_pwr_chk.sv``,
       ``dv/assert/idl_pwr_core_chk.sv``, ``dv/assert/idl_pwr_sys_chk.sv``,
       ``dv/assert/bind_pwr.sv``
     - bound checkers: the Q-Channel device rules on every channel, the sequencing rules
       (bound to ``idl_pwr``, reading ``u_trace`` and ``u_sys``), the core slice's isolation,
       the system part's gate and APB rules

Where it departs from the architecture
---------------------------------------

The architecture places ``idl_pwr`` in the system domain. Its register frame and its
interface to the cross-trigger hub are there, but the Q-Channel state machines run on the
trace clock ``trace_clk_i``: the funnel's flush interface (``pwr_flush_req_i``,
``pwr_flush_done_o``) is in the trace domain, and so is the quiesce-latency target (32 trace
cycles). A machine in the system domain would add a pulse crossing into the trace domain and
one back (about 7 cycles) to every core quiesce.

Clock domains and the always-on part
------------------------------------

Each part runs on one clock; ``idl_pwr`` itself holds no logic.

.. list-table::
   :header-rows: 1

   * - Part (instance in ``idl_pwr``)
     - Clock
     - Content
   * - ``idl_pwr_trace`` (``u_trace``)
     - ``trace_clk_i``
     - the ``NUM_CORES + 1`` Q-Channel state machines, the request synchronizers, the flush
       bookkeeping, the Q-Channel output registers, the event counters, the wake-source
       reference copies, the debugger's power-up acknowledge (Debug power-up request), the
       trace root gate
   * - ``idl_pwr_sys`` (``u_sys``)
     - ``sys_clk_i``
     - the system-domain stop (exact APB and AXI idle at the closing edge, states
       ``SSTOP_RUN`` and ``SSTOP_ACK``), the outstanding write count of the memory-sink
       master, the hub interface registers, the out-of-reset flag ``sys_up_q`` (1 from the
       first edge after the system reset), the APB enable filter, the system root gate
   * - ``idl_pwr_core`` (``g_core[i].u_core``)
     - ``core_clk_i[i]``
     - the isolation and gate-request synchronizers of core *i*, the isolation, the core root
       gate
   * - ``idl_pwr_tp`` (``u_tp``)
     - ``tp_clk_i``
     - the stop synchronizer and the port's root gate
   * - ``idl_pwr_cg`` (``u_cg_sink``, ``u_cg_msink``, ``u_cg_tport``)
     - ``trace_gclk``, ``sys_gclk``, ``tp_rgclk``
     - the idle gates (Idle gating of sources)
   * - ``idl_pwr_regs`` (``u_regs``)
     - ``sys_gclk``
     - frame 7 (configuration is held while the clock is stopped) and its status receivers
   * - ``idl_pwr_wake`` (``u_wake``)
     - none
     - the ``QACTIVE`` OR (Wake and QACTIVE)

The flip-flop count of the always-on part (trace, system and core parts, frame 7 excluded)
is in What was run. Nothing in it needs a clock for ``QACTIVE``.

Crossings
^^^^^^^^^

Every crossing between the parts enters a common cell at the port of the part that receives
it, and every level that crosses leaves its source domain from a register (one flop), so that
no decode of several signals can glitch into a synchronizer: the requests of the trace part,
the system acknowledge and the status levels; the returned halted level
(``rc_halted_i[i] & ~iso_core``, registered in ``idl_pwr_core``) and the returned gate state
(Core quiesce, Exit); the sink gate's state (registered in ``idl_pwr_cg``, one trace cycle
behind the gate); and the levels of the other units: ``ctm_busy`` (a register of the hub,
:doc:`ctm`, Halt against quiesce), ``tap_idle[j]``, ``sys_src_idle`` and ``core_idle[i]``
(each the AND of its units' idles, registered in ``idl_tap_trace``, ``idl_sys_trace`` and
``idl_core_trace``). The one exception is the pair ``dap_pwrup``, ``jtag_active`` of
``idl_dap``: TCK registers ANDed with the synchronized TRST*, which must force them low while
TCK may be stopped; that reset rises one TCK edge after both registers were cleared and falls
only asynchronously, so the AND's two inputs never change in opposite directions at one edge.
``make elab`` checks the rule on the whole design in both configurations: after flattening,
the input of the first flop of every ``idl_sync_2ff`` (and so of every cell built on it) must
reach back through wires alone to a flop or a pin, with the DFT inputs tied to their
functional values and the AND above allowed (``lint/elab.ys``).

A registered level follows its source one source cycle late, and no decision depends on
seeing a level change in the cycle in which it changes. ``ctm_busy`` is the register of the
hub's busy terms together with that cycle's halt, resume and step events, so it rises at the
same edge as the pending flag or the command crossing's request that takes an event, and it
falls one system cycle after the last term (so the stop waits one cycle more). An idle rises
one cycle late (the stop waits one cycle more) and falls one cycle late: a source that turns
busy is seen idle for one more source cycle, on top of the two or three trace edges of its
synchronizer, in which the stop decision could already be taken on the old value. The order
stays safe for the reason it was safe before: a halt handshake, a bus word or a record that
starts inside that window is held in its crossing, FIFO or pipeline while both sides are
stopped and completes after the exit (Subsystem quiesce, the races during the stop decision);
the hub decides between a halt and a core quiesce in its own domain (:doc:`ctm`, Halt against
quiesce); and a halt taken by the hub reaches the trace side as ``ctm_busy`` 2 to 3 trace
edges after the edge that took it, as it did before the register.

.. list-table::
   :header-rows: 1

   * - Signals
     - From
     - Into (cell)
   * - ``core_qreq_ni``, ``sys_qreq_ni``
     - pins (asynchronous)
     - ``u_trace.u_sync_qreq`` (``idl_sync_2ff``, reset 1)
   * - ``q_grant_i``, ``q_deny_i``, ``ctm_busy_i``
     - hub (system)
     - ``u_trace.u_sync_hub``
   * - ``PWR_CTRL.CORE_Q_EN``, ``PWR_CTRL.SYS_Q_EN``
     - ``u_regs`` (``sys_gclk``)
     - ``u_trace.u_sync_en`` (reset as the register)
   * - the stop acknowledge, ``sys_up_q``; ``tap_idle``, ``sys_src_idle``, ``dap_access``
     - ``u_sys``; system-domain units
     - ``u_trace.u_sync_sys``
   * - ``dap_pwrup``, ``jtag_active``
     - TCK registers
     - ``u_trace.u_sync_jtag``
   * - ``core_idle[i]``; ``iso_core``, ``iso_sys`` and the gate request as applied;
       ``rc_halted_i[i] & ~iso_core``
     - core *i* units; ``g_core[i].u_core``
     - ``u_trace.g_sync_c2t[i].u_sync``
   * - the stop decision, each core's quiesce and ``Q_STOPPED`` flags and ``QACCEPTn``
     - ``u_trace``
     - ``u_sys.u_sync_t2s``
   * - ``iso_core[i]``, ``iso_sys``, the gate request of core *i*; ``PWR_CTRL.SRC_CG_EN``
     - ``u_trace``; ``u_regs``
     - ``g_core[i].u_core.u_sync_t2c``
   * - the stop decision
     - ``u_trace``
     - ``u_tp.u_sync_tp_stop``
   * - ``PWR_CTRL.SRC_CG_EN``
     - ``u_regs``
     - ``u_sync_en`` of each ``idl_pwr_cg``
   * - ``QACCEPTn``, ``QDENY``, the last time-out, the core gate requests, the synchronized
       ``QREQn``; the sink gate's state
     - ``u_trace``; ``u_cg_sink``
     - ``u_regs.u_sync_t2r``
   * - accept and deny counters
     - ``u_trace``
     - ``g_cnt_sync[c].u_sync_acc``, ``u_sync_deny`` (``idl_sync_gray``, in ``idl_pwr``)

Without a synchronizer, as quasi-static values (Registers): ``PWR_TIMEOUT`` into ``u_trace``,
``PWR_SRC_IDLE`` into the three ``idl_pwr_cg``, ``PWR_WAKE_EN`` into ``u_wake``, which has no
clock (its inputs come from every domain and from pins; ``QACTIVE`` is asynchronous by the
protocol).

Clock-gate map
--------------

Every gate is an ``idl_clk_gate`` (latch and AND; the ICG cell in synthesis), forced open by
``dft_scan_en_i`` and open while its domain's reset is asserted (the gated registers reset
synchronously). Hierarchical names are below ``idl_dts`` (the top-level instance); the gated
clock is the gate's ``clk_o``.

.. list-table::
   :header-rows: 1

   * - Gated clock (``clk_o`` of)
     - Net in ``idl_dts``
     - From
     - Closed while
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.g_core[i].u_core.u_cg_core.u_cg``
     - ``core_gclk[i]``
     - ``core_clk_i[i]``
     - core *i* is quiesced (Core quiesce), or the subsystem is stopped
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_sys.u_cg_sys``
     - ``sys_gclk``
     - ``sys_clk_i``
     - the subsystem is stopped
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_trace.u_cg_trace.u_cg``
     - ``trace_gclk``
     - ``trace_clk_i``
     - the subsystem is stopped
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_cg_sink.u_cg``
     - ``sink_gclk``
     - ``trace_gclk``
     - the on-chip sink is idle for ``PWR_SRC_IDLE`` cycles (Idle gating)
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_cg_msink.u_cg``
     - ``u_sys_dom.msink_gclk``
     - ``sys_gclk``
     - the memory sink is idle for ``PWR_SRC_IDLE`` cycles (Idle gating)
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_tp.u_cg_tp.u_cg``
     - ``tp_rgclk``
     - ``tp_clk_i``
     - the subsystem is stopped (the trace gate request through an ``idl_sync_2ff`` on
       ``tp_clk_i``: two or three ``tp_clk_i`` edges after the trace gate)
   * - ``u_sys_dom.u_ctrl_dom.u_pwr.u_cg_tport.u_cg``
     - ``tp_gclk``
     - ``tp_rgclk``
     - the trace port is disabled and idle for ``PWR_SRC_IDLE`` cycles (:doc:`tport`, Power)
   * - ``g_core[i].u_core_dom.u_core_trace.u_ite.u_clk_gate``
     - (inside)
     - ``core_gclk[i]``
     - the encoder's own gate (:doc:`ite`, Clock gating): buffer and stages 2 to 4
   * - ``u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_clk_gate``
     - (inside)
     - ``sys_gclk``
     - the bus encoder's own gate (:doc:`bte`, Clock gating): pipeline behind the capture
   * - ``u_sys_dom.u_ctrl_dom.u_trig.g_core[i].g_cmp[k].u_cmp.u_clk_gate``,
       ``u_sys_dom.u_ctrl_dom.u_trig.g_sys[k].u_cmp.u_clk_gate``
     - (inside)
     - ``core_gclk[i]``, ``sys_gclk``
     - the comparator slice is not selected (:doc:`trig`)
   * - ``u_sys_dom.u_ctrl_dom.u_trig.g_core[i].u_in_reg.u_clk_gate``;
       ``u_sys_dom.u_ctrl_dom.u_trig.g_sys[k].g_in_own.u_in_reg.u_clk_gate`` (three or four
       taps) or ``u_sys_dom.u_ctrl_dom.u_trig.g_tap_reg.g_tap[j].g_ch[ch].u_in_reg.u_clk_gate``
       (one or two taps)
     - (inside)
     - ``core_gclk[i]``, ``sys_gclk``
     - no comparator slice fed by that input register runs (:doc:`trig`, Input registers);
       the register holds lane values only, so this gate is not opened by reset

What stays on: ``jtag_tck_i`` (the TAP and the TCK side of the debug-access port are never
gated by the block), and the always-on slices above, which run on the input clocks. What the
SoC may stop: any input clock after the channel that covers it has accepted (``core_clk_i[i]``
after core *i* accepted; all of them after the subsystem accepted), as long as it runs again
before it raises ``QREQn`` (Q-Channel timing below).

Idle gating of sources
^^^^^^^^^^^^^^^^^^^^^^

Units that have no gate of their own and hold many flops behind an input that a front end can
present: the on-chip sink (``idl_sink_sram``, behind the replicator's output register) and the
memory sink (``idl_sink_mem``, behind the read side of its dual-clock FIFO). Each has an
``idl_pwr_cg`` on its domain's gated clock:

* ``idle`` is the unit's ``idle_o``; ``wake`` is the OR of what can arrive while it is gated:
  its input word valid (``sram_in.valid`` / ``msink_rx.valid``), its frame's ``req``, and its
  trigger pulse (``sink_trig`` / ``trig``). All are registers of the parent domain.
* A counter (16 bits, saturating, on the parent clock) counts consecutive cycles with
  ``idle && !wake`` and clears otherwise.
* Enable: ``!rst_n || !SRC_CG_EN || wake || !idle || count < PWR_SRC_IDLE[15:0]``. So the
  gate closes after ``PWR_SRC_IDLE`` idle cycles (at once with 0) and opens in the cycle in
  which ``wake`` rises: the unit sees that edge, so the first word, access or trigger is
  taken. ``SRC_CG_EN`` is ``PWR_CTRL[2]`` through ``idl_sync_2ff`` into the parent domain.
* The memory sink's ``idle_o`` is low while it captures, so a capturing memory sink is never
  gated; the on-chip sink is idle between words also while it captures.

The encoders' own gates (instruction encoder, bus encoder) take ``PWR_CTRL[2]`` as a policy
input ``cg_force_i`` (``idl_ite``, ``idl_bte``, through ``idl_core_trace`` and
``idl_tap_trace``): with ``SRC_CG_EN`` clear their enable is forced high, whatever their own
``CLKGATE`` register says. Instruction encoder *i* gets it through ``idl_sync_2ff`` in core
domain *i* (``core_cg_force[i]``, two or three core edges after the write); the bus encoders
are in the system domain and take the register directly (``sys_cg_force``). The trigger's
comparator slices keep their own rule (a slice that is not selected is gated).

Interface
---------

Flat signals at ``idl_dts`` (region "power and clock controller"):

.. list-table::
   :header-rows: 1

   * - Signal
     - Domain
     - Use
   * - ``core_qreq_ni``, ``sys_qreq_ni``
     - async
     - quiesce requests, each through ``idl_sync_2ff`` (reset value 1) on ``trace_clk_i``
   * - ``core_qaccept_no``, ``core_qdeny_o``, ``sys_qaccept_no``, ``sys_qdeny_o``
     - trace (always-on)
     - registers on ``trace_clk_i``; reset: ``QACCEPTn`` 1, ``QDENY`` 0
   * - ``core_qactive_o``, ``sys_qactive_o``
     - none
     - combinational OR of wake sources (Wake) and a registered busy hint
   * - ``pwr_q_req[i]``, ``pwr_q_active[i]``
     - system
     - to the hub: registers of ``sys_clk_i`` (synchronized from the trace machine)
   * - ``ctm_q_grant[i]``, ``ctm_q_deny[i]``, ``ctm_busy``
     - system
     - from the hub, through ``idl_sync_2ff`` into the trace domain
   * - ``ctm_wake[i]``
     - system
     - ORed into ``core_qactive_o[i]`` (no clock needed)
   * - ``pwr_flush_req[k]``, ``pwr_flush_done[k]``
     - trace
     - funnel input *k* (cores, taps, system source): flush with SYNC and its completion
   * - ``src_flush_req[k] & src_flush_sync[k]``, ``src_flush_busy[k]``
     - trace
     - observed (Core quiesce): the funnel's flush pulse with SYNC to source *k*, and the busy
       of the source link's SYNC pulse crossing (``flush_sync_busy_o`` of ``idl_src_link``:
       high from the cycle after the pulse until the source domain's copy came back)
   * - ``ts_stop``
     - trace
     - ``stop_i`` of ``idl_ts_gen``
   * - ``rt_valid_iso[i]``
     - core *i*
     - the core's retirement valid bits after isolation (Isolation)
   * - idle inputs
     - each unit's
     - ``core_idle[i]`` (core), ``tap_idle[j]``, ``sys_src_idle``, ``msink_idle`` (system),
       ``funnel_empty``, ``funnel_tail``, ``funnel_usable``, ``sink_idle``, the memory-sink
       FIFO write count, ``tport_busy`` (trace); each synchronized into the trace domain where
       it is not already there
   * - ``core_q_off[i]``
     - trace
     - to the funnel: core *i*'s ``QACCEPTn`` register low (its channel quiesced), so a
       flush of its input cannot complete (:doc:`funnel`, Power-controller status)
   * - ``tp_clk_i``, ``tp_rst_ni``, ``tp_rgclk``, ``tp_gclk``, ``tport_idle``, ``tport_wake``
     - trace port
     - the port clock, its reset, the root-gated and idle-gated clocks, and the idle-gate
       inputs (registers of ``tp_rgclk``) (:doc:`tport`, Power)
   * - ``jtag_active``, ``dap_access``
     - TCK, system
     - wake and keep-awake sources of the debug-access port (:doc:`jtag`)
   * - ``dap_pwrup``
     - TCK
     - the debugger's power-up request, the TCK register ``DPCSR.PWRUPREQ`` (``pwrup_tck_o``
       of ``idl_dap``), through ``idl_sync_2ff`` on ``trace_clk_i`` (``pwrup_s``); also a
       wake source of its own (Wake and QACTIVE)
   * - ``dap_pwrup_ack``
     - trace (always-on)
     - the power-up acknowledge, a register (Debug power-up request), to ``idl_dap``, which
       synchronizes it into TCK for ``DPCSR.PWRUPACK``
   * - ``m_axi_awvalid/awready/wvalid/bvalid/bready/bid``
     - system
     - observed for the memory sink's outstanding writes (System stop)

Q-Channel state machine (``idl_pwr_qch``)
-----------------------------------------

One machine per channel, on ``trace_clk_i``, driven by the synchronized ``QREQn``
(``qreq_s``). States (``pwr_qstate_e`` in ``idl_pwr_pkg``; the names of the low-power
interface specification's device states):

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - ``QACCEPTn``
     - ``QDENY``
     - Leaves
   * - ``Q_RUN``
     - 0
     - 1
     - 0
     - to ``Q_REQUEST`` at the edge at which ``qreq_s`` is 0
   * - ``Q_REQUEST``
     - 1
     - 1
     - 0
     - to ``Q_DENIED`` when not served, on a deny or on the time-out; to ``Q_STOPPED`` when
       the accept condition holds
   * - ``Q_STOPPED``
     - 2
     - 0
     - 0
     - to ``Q_EXIT`` at the edge at which ``qreq_s`` is 1
   * - ``Q_EXIT``
     - 3
     - 0
     - 0
     - to ``Q_RUN`` when the exit condition holds (clocks open, isolation removed)
   * - ``Q_DENIED``
     - 4
     - 1
     - 1
     - to ``Q_RUN`` (with ``QDENY`` 0) at the first edge at which ``qreq_s`` is 1 and the
       isolation of the denied preparation is removed (Core quiesce, Deny)

``Q_CONTINUE`` of the specification (``QREQn`` high, ``QDENY`` still high) is the time between
``QREQn`` rising and the edge that leaves ``Q_DENIED``; it has no state of its own. The device
may hold ``QDENY`` in ``Q_CONTINUE``; this one does until the core domain has removed the
isolation, so that the SoC may let the core retire as soon as ``QDENY`` falls. The output
registers change at the edge of the state change: ``QACCEPTn`` falls at the edge entering
``Q_STOPPED`` and rises at the edge entering ``Q_RUN`` from ``Q_EXIT``; ``QDENY`` rises at the
edge entering ``Q_DENIED`` and falls at the edge leaving it.

Inside ``Q_REQUEST`` the machine has a ``started`` flag:

* **Served.** At the first ``Q_REQUEST`` edge, a channel whose enable is clear
  (``PWR_CTRL.CORE_Q_EN`` for a core, ``PWR_CTRL.SYS_Q_EN`` for the subsystem, each through
  ``idl_sync_2ff``) goes to ``Q_DENIED``.
* **Start.** The machine starts at the edge that enters ``Q_REQUEST`` (or at a later edge in
  ``Q_REQUEST``) when it is served, not held (below) and, for a core, the hub's grant and
  deny (synchronized) are both low, so the hub has finished the previous handshake. Start
  sets ``started`` and sets the time-out count to 1.
* **Hold.** A core machine is held while the subsystem machine is started, in
  ``Q_STOPPED`` or in ``Q_EXIT``. The subsystem machine is held while any core machine is in
  ``Q_REQUEST`` or ``Q_EXIT``, or in ``Q_RUN`` with its synchronized ``QREQn`` low. A core
  request and a subsystem request that arrive together: the core starts first (cores are
  never held by a subsystem machine that has not started); the subsystem starts once no core
  machine is requesting or exiting.
* **Time-out.** The count is 1 after the start edge and counts trace cycles. The channel
  denies at the edge that ends the cycle in which the count equals ``PWR_TIMEOUT[15:0]``
  (not 0) without the accept condition, that is ``PWR_TIMEOUT`` edges after the start edge.
  With ``PWR_TIMEOUT`` 0 there is no time-out. A hold before the start does not count.
* **Priority** at one edge: not served, then deny, then accept, then time-out.

Core quiesce
------------

Sequence for core *i* (all edges are ``trace_clk_i`` edges unless named):

#. ``QREQn`` falls; ``qreq_s`` is 0 two or three edges later.
#. **Start**: in the first cycle in which ``qreq_s`` is 0 (state ``Q_RUN``) or, when the
   machine could not start then, in the first cycle in ``Q_REQUEST`` in which it may start,
   ``pwr_flush_req[i]`` is high for that cycle only (combinational from the machine's
   registers; the funnel takes it at the edge that ends the cycle, edge S). Edge S enters
   ``Q_REQUEST`` with ``started`` set, and the isolation request ``iso_core`` of core *i*
   rises (a register); ``pwr_q_req[i]`` rises in the system domain two or three system edges
   later. If a flush of input *i* that an earlier, denied request started is still pending,
   the new flush request is made in the cycle after that flush's completion instead (the
   machine is started meanwhile).
#. **Isolation** takes effect in the core domain two or three ``core_clk_i`` edges after S
   (``idl_sync_2ff``): from then on the core's retirement valid bits reach neither the
   encoder nor the trigger's comparator slice. The flush pulse cannot overtake it: the
   funnel's pulse register is high after edge S and the crossing's toggle flips at
   S + 1; the toggle's two-flop crossing and the destination register raise ``flush.req`` at
   core edge Ec, the third or fourth core edge after S + 1, so never before the third core
   edge after S, whatever the clock ratio; the encoder writes its flush entry at Ec + 1
   behind the slots it sampled at Ec. The last slot sampled without isolation is sampled at
   the second or third core edge after S, at or before Ec, so every slot the encoder sampled
   before the isolation is ahead of the flush entry, and nothing is sampled after it.
#. The funnel flushes input *i* with SYNC (:doc:`funnel`, Flush protocol): the encoder closes
   its open message and emits ``SYNC_END`` with the last traced pc, the packetizer writes the
   marker, the funnel gives the input priority, holds its intake for the input's words
   (:doc:`funnel`, Arbitration, Flush priority) and pulses ``pwr_flush_done[i]`` in the cycle
   in which the last word leaves the funnel.
#. **Accept** at the first edge at which all of these hold: the flush of input *i* issued at
   this request has completed (its done pulse is taken in the same edge), the hub's grant is
   high (synchronized), and the core domain returns ``iso_core`` (synchronized back).
   A completion counts only if the funnel pulsed the source with SYNC after S, or if it came
   in the cycle after the request (an input the funnel does not read completes at once,
   :doc:`funnel`, Flush protocol; a request in the cycle in which a flush in progress
   completes is queued by the funnel, not joined, so no other completion can come in that
   cycle). Otherwise the request joined a flush with SYNC that was already in progress,
   whose flush entry in the encoder can be older than the isolation: the controller requests
   the flush again in the next cycle. At that
   edge the state becomes ``Q_STOPPED``, ``core_qaccept_no[i]`` falls and the gate request of
   core *i* rises. The core root gate closes two or three ``core_clk_i`` edges later:
   ``core_gclk[i]`` has no rising edge after the third ``core_clk_i`` edge that follows the
   fall of ``core_qaccept_no[i]``. ``pwr_q_active[i]`` rises in the system domain two or three
   system edges after the accept.
#. **Deny**: the hub's deny (synchronized) or the time-out. At that edge the state becomes
   ``Q_DENIED``, ``core_qdeny_o[i]`` rises and ``pwr_q_req[i]`` falls (system domain, two or
   three edges later). ``iso_core`` stays high until a flush with SYNC sent after S has
   reached the core domain, and no longer (it does not wait for that flush to complete in
   the funnel): the funnel pulsed the source with SYNC in a cycle after S (``pulsed``) and
   the busy of the link's SYNC crossing has fallen since, and the core domain has returned
   the isolation (``iso_core_ack``). A request that joined an older flush is made again
   (Accept), also after the deny. Ordering: the source domain's copy of the crossing's
   toggle changes at Ec, the core edge that raises ``flush.req``; the busy falls at a trace
   edge after Ec, ``iso_core`` at the next one, and the core domain drops the isolation at
   the second or third core edge after that, at Ec + 2 or later. The first slot traced again
   is sampled one core edge after that, after the flush entry (Ec + 1). So the encoder never
   sees a slot between the isolation and its flush entry, and the trace after the deny
   restarts with ``SYNC_START`` and never pairs an event across the gap. ``core_qdeny_o[i]``
   falls at the first edge at which ``qreq_s`` is 1, ``iso_core`` is low and the core domain
   returns it low (``iso_core_ack`` 0): every slot retired after ``QDENY`` falls is traced.
   Counted from S with an idle funnel input: pulse 1 t, crossing 3 to 4 c, busy back 2 to 3 t,
   release 1 t, isolation off 2 to 3 c and back 2 to 3 t: ``QDENY`` can fall about 6 to 8 t
   plus 5 to 7 c after S, or when ``qreq_s`` rises if that is later. A flush of input *i*
   already in progress in the funnel (a ``FUN_FLUSH`` or a sink stop) delays this until it
   completes and the next pulse is sent.
#. **Exit**: ``QREQn`` rises; at the edge at which ``qreq_s`` is 1 the state becomes
   ``Q_EXIT``; ``iso_core`` and the gate request fall together. ``core_qaccept_no[i]`` rises
   at the first edge at which the core domain returns ``iso_core`` low and (unless the
   subsystem is stopped) its gate request low. The core domain returns the gate request
   (a register of ``idl_pwr_core``: high from the first core edge the closed gate holds back) low
   only at the 20th ``core_clk_i`` edge that the reopened root gate has passed, counted on
   the ungated clock: the core's timestamp receiver (``idl_ts_sync``, on ``core_gclk[i]``)
   holds the count of the moment the gate closed until its two synchronizer flops and its two
   conversion registers have been clocked again (``TS_SYNC_EDGES`` = 4 of ``idl_pkg``), and
   when the generator's jump flag changed while the gate was closed (a load or a forward step
   of the cross-die link) it sees that change only then and holds its output for
   ``TS_JUMP_HOLD`` = 16 more of its cycles (:doc:`ts_link`, Forward steps and the receivers):
   4 + 16 = 20 edges. The core retires nothing before the first core edge after ``QACCEPTn``
   rises (integration rule below), which is after those edges, so its first retirement is
   stamped within the lag bound (:doc:`timestamp`, Lag and skew bound), whatever the ratio of
   the core and trace clocks. Counted: two or three core edges for the request, 20 open edges,
   two or three trace edges back.
   ``pwr_q_active[i]`` falls two or three system edges after the exit starts, and
   ``pwr_q_req[i]`` two or three system edges after ``QACCEPTn`` rose (``u_sys`` synchronizes
   the core's ``QACCEPTn`` too): a command that the hub held during the quiesce
   (:doc:`ctm`, Halt against quiesce) is sent only then, so it reaches the core after
   ``QACCEPTn`` rose whatever the clocks; ``pwr_q_active[i]`` never stays high after
   ``pwr_q_req[i]`` fell.
#. **Restart**: the flush's ``SYNC_END`` set the encoder's restart flag, so the first
   retirement traced after the exit carries a ``SYNC_START`` with its pc (:doc:`ite`,
   Flush).

What the core may do (integration rule): retire nothing after it lowers ``QREQn`` and nothing
before ``QACCEPTn`` rises again. Slots retired after the isolation point (two or three core
edges after S) until the isolation is removed at the exit are not traced; the stream shows
the ``SYNC_END`` of the flush and the ``SYNC_START`` of the first slot traced after the
exit, and no record is ever wrong. After a deny the core may retire again as soon as
``QDENY`` falls: the isolation is then removed in the core domain (Deny), and the first slot
retired is traced with a ``SYNC_START`` behind the flush's ``SYNC_END``.

Timing, core channel (edges of ``trace_clk_i``; C = ``core_clk_i`` edges)::

   QREQn            ~~~~\_______________________________________________/~~~~~~~~~~~~~~~~~
   qreq_s           ~~~~~~~~~\_______________________________________________/~~~~~~~~~~~~
   state            RUN     |REQ|started ..................|STOPPED ........|EXIT ..|RUN
                            R   S
   pwr_flush_req    ____________/~\____________________________________________________
   iso_core (trace) ____________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\__________
   iso in core dom. ______________________/~~~~(S + 2..3 C)~~~~~~~~~~~~~~~~~~~~~~~~\____
   pwr_q_req (sys)  ____________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\___
   grant (synced)   __________________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_
   pwr_flush_done   ___________________________________________/~\______________________
   QACCEPTn         ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\______________________/~
   core_gclk[i]     runs .......................................... stops (+2..3 C) ... runs

Latency counted for the target (main configuration, ``FUNNEL_W`` 64, 450 MHz cores and
400 MHz trace clock; ``t`` trace cycles, ``c`` core cycles; counted from the RTL structure).
Edge 1 is the first trace edge after the core edge that took the last slot, and ``QREQn``
falls right after it; the count ends with the edge at which ``QACCEPTn`` falls:

* edges 2 and 3: the two-flop synchronizer of ``QREQn``; the flush request leaves in the
  cycle in which ``qreq_s`` is low (in parallel with the hub's grant, which arrives long
  before the flush completes) and the funnel takes it at edge 4;
* 1 t: the funnel's flush pulse, with its SYNC flag valid (:doc:`funnel`, Flush protocol);
  the source link's toggle flips at edge 5. From edge 4 the power flush holds the funnel's
  intake, so no packet of another input starts until the flushed core's marker is taken and
  no flushed word waits behind one (:doc:`funnel`, Arbitration, Flush priority);
* 3 to 4 c: the pulse crossing (two flops, destination register) to ``flush.req``;
* 5 to 6 c: the encoder, from ``flush.req`` to the message that closes its open one (the
  flush entry behind the slots, the record buffer, stages 2 to 4, the message register),
  the ``SYNC_END`` message 2 c later; records still queued in the encoder at the last
  retirement come first, each adding up to 3 t (Targets and measured figures, Worst core
  quiesce latency in main);
* 1 c: the packetizer to the first word (a message that finds both stages free is
  assembled straight into stage 2), then one word a core cycle, packets back to back;
* 3 to 4 t: the dual-clock FIFO to the funnel's intake;
* ``N`` - 1 t: the flushed core's other words, one a trace cycle: the closed instruction
  message's packet 1 to 5 words, the ``SYNC_END`` packet 3, the marker 1 (``N`` 5 to 9; 4
  when no message was open);
* 3 t: skid buffer, pack stage (the pad) and accumulator; the padded last word leaves in the
  third cycle after the marker was taken, the funnel's done pulses in that cycle and the
  controller accepts at the edge that ends it (accept 0 t).

Total: 4 + 1 t, 9 to 11 c (8 to 10 t), 3 to 4 t, ``N`` - 1 t and 3 t: 22 to 30 trace cycles
for ``N`` of 4 to 9, whatever the other inputs send. The power controller's own share is the
synchronizer; the rest is the flush path of the funnel, crossing, encoder, packetizer and
FIFO. The measured figures are in Targets and measured figures.

Subsystem quiesce
-----------------

Sequence (``sys_qreq_ni``, machine ``sys``):

#. ``Q_REQUEST`` as for a core. Not served, or the debugger's power-up request
   (``pwrup_s``) set at an edge in ``Q_REQUEST``, before or after the stop decision: deny at
   that edge (``DPCSR.PWRUPREQ`` is a keep-awake request, Debug power-up request).
#. **Start** once no core machine is in ``Q_REQUEST`` or ``Q_EXIT``: every core that is not
   quiesced is isolated (``iso_sys``, as ``iso_core`` above), and every funnel input whose
   source can run is flushed with SYNC (``pwr_flush_req[k]`` pulses in the cycle after the
   start, as for a core): the taps, the system source and every core not in ``Q_STOPPED`` or
   ``Q_EXIT`` of its own channel (a quiesced core was flushed by its own quiesce and its clock
   is gated). Inputs whose source is disabled complete at once in the funnel.

   **Usable inputs.** The funnel and the controller agree on which inputs a flush can reach:
   ``funnel_usable[k]`` (:doc:`funnel`, Power-controller status) is high when the funnel
   enables input *k* (``FUN_CTRL.EN`` and ``FUN_SRC_EN[k]``), its source is present and, for a
   core, the core's channel is not quiesced (the controller's ``QACCEPTn`` register, sent to
   the funnel as ``core_q_off``). Nothing behind an input that is not usable can drain until
   it is usable again, so the stop decision does not wait for that input's source: what its
   encoder and packetizer hold stays over the stop, as the words in its FIFO do, and goes out
   once the input is enabled again. Its bus or core is not observed while the clocks are
   stopped, as for every source.

   **Flush again.** The taps and the system source are not isolated, so what they write behind
   their marker can leave a partial funnel word, and ``funnel_empty`` stays low until a marker
   pads it (:doc:`funnel`, Formatter). The funnel reports ``funnel_tail[k]`` per input
   (:doc:`funnel`, Power-controller status): bytes of usable input *k* were taken after its
   last flush marker, or the last bytes taken belong to an input that is not usable now (then
   every usable input). When every flush issued at this request has completed and none is
   pending, every core, tap and system-source condition of the stop decision holds,
   ``funnel_empty`` is low and ``funnel_tail`` is set for some input, those inputs are flushed
   again with SYNC in the next cycle (completions count as at the start), as often as that
   holds. ``funnel_tail`` is 0 for a quiesced core's input, so such a core is never flushed
   again; with no usable input left, a partial word stays in the accumulator over the stop and
   ``funnel_empty`` does not count it. A flush's own SYNC packet is taken before its
   marker, so it leaves no tail; a source that writes while its flush is pending, behind the
   marker, sets its tail when those bytes are taken, and the input is flushed again after the
   completion. So a further flush follows only bytes written after a marker, and the controller
   needs no view of the source's activity for it.
#. **Stop decision** at the first edge at which all of these hold, each synchronized into the
   trace domain where it is not already there: every flush issued at this request has
   completed; ``core_idle[i]`` of every core not quiesced whose input is usable;
   ``tap_idle[j]`` of every tap whose input is usable (``tap_idle[j]``: the tap's bus encoder, ``PKT_PROHIBITED`` gate, packetizer and monitor
   idle; for the encoder the quiet of :doc:`bte`, Clock gating: no ``VALID``, no ``READY``
   change and nothing held, so a ``READY`` that changes on an idle bus delays the stop while
   the encoder is on);
   ``sys_src_idle`` if the system source's input is usable; ``funnel_empty`` (the funnel holds no word that a grant will take, no
   byte in its pipeline or accumulator, and the replicator's stage is empty: the words in the
   FIFO of an input disabled in ``FUN_SRC_EN`` stay there over the stop, as the FIFO holds them
   while its clocks are stopped); ``sink_idle``; the memory-sink FIFO write count 0;
   ``tport_busy`` low (the trace port disabled, or its FIFO write count 0 and the port
   drained, :doc:`tport`, Power);
   ``ctm_busy`` low (no halt, resume or step handshake open); ``dap_access`` and
   ``jtag_active`` low (no debug-access operation pending); ``pwrup_s`` low (no power-up
   request: the same synchronized copy that the deny and the acknowledge use); every
   isolation returned. At that
   edge ``ts_stop`` and the trace gate request rise (``trace_gclk`` has no rising edge after
   it), the gate request of every core rises, and the system stop request rises.
#. **System stop** (system always-on, ``sys_clk_i``): with the request synchronized
   (``stop_s``), the system root gate's enable is
   ``!rst_n || !stop_s || axi_busy || (apb_psel_i && !ack)`` and
   ``ack`` (a register) sets at the first edge at which ``stop_s`` is high and
   ``axi_busy || apb_psel_i`` is low, and stays set while ``stop_s`` is high.
   ``axi_busy`` is ``m_axi_awvalid_o || m_axi_wvalid_o || outstanding != 0``, where
   ``outstanding`` counts write-address handshakes minus the write-response handshakes that
   the memory sink takes as its own: ``BID`` equal to its ``AWID`` (``MSINK_AXI_ID``) with
   ``outstanding`` nonzero. A response with nothing outstanding or another ``BID`` (a protocol
   error of the slave, which the sink reports: :doc:`sink_mem`, Errors) leaves it unchanged,
   so it never falls below the bursts still owed a response. So the
   system clock stops only at an edge where no APB access is open and no AXI write is issued
   or outstanding, an access or burst that the memory sink starts at the last edge keeps the
   gate open until it ends, and a select that rises after the ack waits with ``PREADY`` low
   (the APB slave's state is frozen with no access open). Nothing else in the system domain
   talks to the SoC by handshake.

   Such a select reaches its access phase (``PENABLE`` high) while the slave is stopped, so
   the slave would never see its setup phase. The APB slave therefore takes ``PENABLE`` through
   ``idl_pwr``: ``apb_penable_pwr = apb_penable_i && seen``, where ``seen`` (a register of
   ``sys_clk_i``) is ``apb_psel_i && (seen || system gate enabled)``: high once the current
   select has been sampled at an edge that reached ``sys_gclk``. The first ``sys_gclk`` edge
   after the wake thus presents a setup phase, the next one the access phase; in run the
   select is always a cycle ahead of ``PENABLE`` (APB4), so nothing changes.
#. **Accept** at the first trace edge at which the system ``ack`` (synchronized) is high and
   every core that is not quiesced returns its gate request: ``sys_qaccept_no`` falls. At
   that point no clock inside the block toggles except TCK and the always-on slices.
#. **Deny** on the time-out, which counts from the start through the stop decision to the
   accept: all requests fall (the gates reopen: trace at once, system and cores two or three
   edges of their clocks later), ``sys_qdeny_o`` rises; ``iso_sys`` falls once the flush with
   SYNC of every running core has reached its core domain and every running core returns
   ``iso_sys`` (as for a core, Core quiesce, Deny); ``sys_qdeny_o`` falls once ``qreq_s`` is 1,
   ``iso_sys`` is low and every running core returns it low.
#. **Exit**: ``qreq_s`` 1 enters ``Q_EXIT``: ``ts_stop``, the trace gate request, the system
   stop request, the subsystem's core gate requests and ``iso_sys`` fall at that edge.
   ``sys_qaccept_no`` rises at the first edge at which the system ``ack`` is low and every
   core not quiesced returns its gate request and ``iso_sys`` low.

Races during the stop decision are safe by construction: the state of every crossing is held
while both sides are stopped (levels, toggles, Gray pointers), so a register access, halt or
bus word that starts while the conditions cross is delayed, not lost; the only handshakes
with the SoC that a stopped clock could break (APB, the AXI master) are decided exactly in
their own domain (System stop). A condition that turns busy after the stop decision shows as
a wake source (``QACTIVE``) if it is one.

What stops: every clock inside the block except TCK: ``trace_gclk`` (funnel, sinks,
replicator, timestamp generator), ``sys_gclk`` (registers, bus trace, monitors, trigger,
hub, memory sink, system source), ``core_gclk[i]`` (encoders, run control). Retirement slots
and tap traffic during the stop are not traced. The bus trackers keep their state: a
transaction that starts during the stop and ends after it is seen as an orphan response and
marked (:doc:`axi_tracker`); one that starts and ends during the stop is not traced at all.
After the exit every instruction source restarts with ``SYNC_START`` (restart flag of the
flush's ``SYNC_END``); the bus encoders and the system source restart as after any flush
with SYNC (:doc:`bte`, :doc:`sys_src`).

Timestamp: ``ts_stop`` (``stop_i`` of ``idl_ts_gen``) is high from the stop decision edge to
the exit edge, and the trace gate is closed over the same span, so the count holds at the
value it had at the stop decision and continues from it (plus one per trace cycle) after the
exit; the time base does not count stopped time. Every packet's timestamp stays exact; the
first ``SYNC`` of a source after the wake carries the full value (:doc:`timestamp`, Stop and
load).

Timing, subsystem channel::

   sys_qreq_ni      ~~~\____________________________________________________/~~~~~~~~~~~~~
   state            RUN |REQ|started (flush all) ..|decision .......|STOPPED |EXIT ..|RUN
   pwr_flush_req[*] _________/~\___________________________________________________________
   flushes done     ____________________________/~~ (all)
   ts_stop, trace gate req _____________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~\____________
   trace_gclk       runs ......................| stopped ...................| runs
   sys stop ack (synced) _____________________________/~~~~~~~~~~~~~~~~~~~~~~~~~~\_______
   sys_gclk         runs ...........................| stopped ..............| runs
   sys_qaccept_no   ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_______________________________/~
   sys_qactive_o    (busy hint) ....\______________________/~~ wake source ~~~~~~~~~~~~~~

Wake and QACTIVE
----------------

``QACTIVE`` needs no clock. ``sys_qactive_o`` is the OR of:

* the busy hint, a trace always-on register: high while the machine is not in ``Q_STOPPED``
  or ``Q_EXIT`` and one of the subsystem's idle conditions (Subsystem quiesce, step 3, without
  the flush terms) is false;
* the debugger's power-up request ``dap_pwrup`` (a TCK register), whatever ``PWR_WAKE_EN``:
  the request must wake the subsystem for its acknowledge (Debug power-up request);
* each wake source enabled in ``PWR_WAKE_EN`` (held while the block is stopped):

  * [0] TAP activity: ``jtag_active`` (a TCK register: a debug-access operation pending or the
    power-up request set);
  * [1] a core's halted input changed: ``(rc_halted_i[i] & ~iso_core) ^ halted_ref[i]`` for
    any core;
  * [2] a core Q-Channel request changed: ``core_qreq_ni[i] ^ qreq_ref[i]`` for any core;
  * [3] APB select: ``apb_psel_i``.

  ``halted_ref`` and ``qreq_ref`` are trace always-on registers that follow the synchronized
  input while the subsystem machine is not in ``Q_STOPPED``, and hold in ``Q_STOPPED``. So a
  change during the stop keeps ``QACTIVE`` high until the exit, also while every clock is
  stopped; in run the XOR is a pulse of two to four trace cycles after a change, which has no
  effect.

``core_qactive_o[i]`` is the OR of ``ctm_wake[i]`` (the hub's halt request for quiesced core
*i*) and the core's busy hint (a trace register: ``core_idle[i]``, synchronized, low and the
channel not in ``Q_STOPPED`` or ``Q_EXIT``).

Why a combinational ``QACTIVE`` is safe: it has no role in the handshake; the SoC's controller
synchronizes it and uses it only to decide when to raise ``QREQn``. A glitch can at most cause
a spurious wake (the block exits and can be quiesced again). Every term that matters while
stopped is a level that holds until the exit: ``jtag_active`` holds while the operation waits
for the system clock; ``dap_pwrup`` holds until the debugger clears it; the XOR terms hold by
their frozen references; ``apb_psel_i`` holds while ``PREADY`` is low (APB4); ``ctm_wake``
holds while the hub waits for the core.

Debug power-up request
----------------------

The debugger's ``DPCSR.PWRUPREQ`` (:doc:`jtag`, Power-up handshake) is a TCK register; the
controller synchronizes it into the trace always-on part (``pwrup_s``, ``idl_sync_2ff``, reset
value 0) and answers with the acknowledge register ``pwrup_ack_q`` (trace always-on, reset 0):

``pwrup_ack_q <= pwrup_s && sys_qaccept_no && !sys_stop_q && !sys_ack_s && sys_up_s``

where ``sys_qaccept_no`` is the subsystem channel's ``QACCEPTn`` register (high outside
``Q_STOPPED`` and ``Q_EXIT``), ``sys_stop_q`` the stop decision (trace root gate closed, system
stop requested), ``sys_ack_s`` the system stop acknowledge synchronized into the trace domain
(high while the system root gate may be closed), and ``sys_up_s`` the system always-on
``sys_up_q`` synchronized into the trace domain (reset value 0), so the acknowledge is 0 while
the system domain is in reset. The acknowledge therefore means: the subsystem is out of stop,
the trace and system clocks run and both domains are out of reset.

Effects of ``pwrup_s``, all on ``trace_clk_i``:

* **Wake:** ``dap_pwrup`` is ORed into ``sys_qactive_o`` unmasked (Wake and QACTIVE); a request
  set while the subsystem is stopped thus asks the SoC's controller to raise ``sys_qreq_ni``,
  and the acknowledge rises one edge after ``sys_qaccept_no`` rises at the end of the exit.
* **Deny:** at every edge at which the subsystem channel is in ``Q_REQUEST`` and ``pwrup_s``
  is 1, the request is denied (Subsystem quiesce, step 1; a deny has priority over an accept at
  the same edge). A request that arrives after the stop decision and before the accept reopens
  the gates as every deny does; the acknowledge rises once ``sys_stop_q`` and ``sys_ack_s`` are
  low again.
* **No stop:** the stop decision needs ``pwrup_s`` low (Subsystem quiesce, step 3). Since the
  acknowledge needs ``pwrup_s`` high and ``sys_stop_q`` low, no stop can be decided from the
  edge the acknowledge rises until ``pwrup_s`` falls: the acknowledge never rises while the
  subsystem is about to stop, and it stays valid while the request is held.
* **Release:** once ``pwrup_s`` falls the acknowledge falls at the next edge and the subsystem
  may be quiesced again (a quiesce request is served from its next ``Q_REQUEST`` edge with
  ``pwrup_s`` low; the stop decision still waits for ``jtag_active`` low).

Core channels do not look at the request: a core may still be quiesced while it is held.
Latencies (trace cycles ``t``): request to ``pwrup_s`` 2 to 3 t; ``pwrup_s`` to the acknowledge 1
t when awake; the crossing back into TCK is in :doc:`jtag` (Power-up handshake).

APB access while stopped: the select raises ``QACTIVE``; ``PREADY`` stays low (the slave's
state is frozen with no access open, System stop) until the controller raises
``sys_qreq_ni``, the exit reopens ``sys_gclk`` and the access completes as in run, with its
setup phase at the first ``sys_gclk`` edge after the exit (System stop).

Isolation
---------

In core domain *i* (always-on slice), ``rt_valid_iso[i] = rt_valid_i[i] & ~(iso_core | iso_sys)``
feeds the encoder and the trigger comparator slices of the core. ``iso_core`` and ``iso_sys``
are the synchronized requests (``idl_sync_2ff`` on ``core_clk_i[i]``). The trace-domain
requests rise at the start of a preparation and fall at its exit, or, after a deny, once a
flush with SYNC sent after the start has reached the core domain (Core quiesce, Deny): a
request is never removed before the core domain has returned it, so every fall of the
returned copy follows a removal in the core domain. The other retirement
fields (pc, type, privilege, cause) pass unchanged: the encoder and the comparators use them
only with a valid bit. The wake source sees ``rc_halted_i[i] & ~iso_core``. The run control
of the core (``idl_runctl``) takes ``rc_halted_i`` and ``rc_running_i`` as they are: it runs
on ``core_gclk[i]``, which is closed from two or three core edges after the accept until the
exit, so it samples nothing from a core that may be off; forcing those inputs low instead
would show it a false resume while its clock still runs.

Registers (frame 7)
-------------------

System domain, on ``sys_gclk``; ``ack`` one cycle after ``req``, with ``err`` for offsets not
listed; byte strobes honoured; writes to read-only registers ignored without error. Fields of
cores at or above ``NUM_CORES`` read 0. Status registers are synchronized copies of trace
always-on registers (two or three system cycles behind).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``PWR_CTRL``
     - RW
     - 0x00000007
     - [0] ``CORE_Q_EN``: core channels served (0: every core request is denied); [1]
       ``SYS_Q_EN``: subsystem channel served; [2] ``SRC_CG_EN``: per-source idle gating
       allowed (0: the sink gates and the encoders' gates stay open)
   * - 0x004
     - ``PWR_WAKE_EN``
     - RW
     - 0x0000000F
     - [0] TAP activity, [1] core halted change, [2] core Q-Channel change, [3] APB select
       (the debugger's power-up request is a wake source whatever this register holds)
   * - 0x008
     - ``PWR_TIMEOUT``
     - RW
     - 0x00000400
     - [15:0] quiesce time-out in trace cycles from the start of a channel's preparation; 0:
       none
   * - 0x00C
     - ``PWR_SRC_IDLE``
     - RW
     - 0x00000010
     - [15:0] idle cycles before a per-source gate closes
   * - 0x010
     - ``PWR_STATUS``
     - RO
     - 0x00000000
     - [3:0] core *i* ``QACCEPTn`` low (``Q_STOPPED`` or ``Q_EXIT``); [7:4] core *i*
       ``QDENY``; [8] subsystem ``QACCEPTn`` low; [9] subsystem ``QDENY``; [11:10] 0; [15:12]
       core *i* last deny was a time-out; [16] subsystem last deny was a time-out; [17]
       on-chip sink gate closed; [18] memory sink gate closed; [23:20] core *i* root gate
       request; [31:24] 0
   * - 0x014
     - ``PWR_QREQ``
     - RO
     - 0x0000010F (all requests high)
     - [3:0] core *i* ``QREQn`` as synchronized; [8] subsystem ``QREQn`` as synchronized
       (cores at or above ``NUM_CORES`` read 1)
   * - 0x020 + 4 *i*
     - ``PWR_CORE_CNT[i]``
     - RO
     - 0
     - [7:0] accepts of core *i*, [15:8] denies of core *i*, both counting modulo 256
   * - 0x030
     - ``PWR_SYS_CNT``
     - RO
     - 0
     - [7:0] accepts of the subsystem, [15:8] denies of the subsystem, modulo 256

The counters count in the trace always-on part (so the subsystem's own accept is counted) and
cross into the system domain through ``idl_sync_gray``; a read returns a value the counter held
at most four system cycles earlier. ``PWR_TIMEOUT``, ``PWR_SRC_IDLE`` and ``PWR_WAKE_EN`` are
read by the always-on parts as quasi-static values: write them only while every channel is in
``Q_RUN`` (``PWR_STATUS`` [9:0] 0) and no channel is being requested; the single-bit enables of
``PWR_CTRL`` cross through ``idl_sync_2ff`` and may be written at any time (a channel samples
its enable at its first ``Q_REQUEST`` edge).

Q-Channel timing for the SoC
----------------------------

* Requests are asynchronous; hold ``QREQn`` low until ``QACCEPTn`` falls or ``QDENY`` rises,
  and high until ``QACCEPTn`` rises or ``QDENY`` falls (the standard's rules).
* During a handshake (from ``QREQn`` changing until the block answers), ``trace_clk_i``,
  ``sys_clk_i`` and the clock of every core domain that is not quiesced must run; the core
  channel also needs its own core clock. After an accept the SoC may stop the clocks that
  the channel covers, and must restart them before raising ``QREQn``.
* Response times: deny by the hub or time-out, accept and exit as counted above (a few tens of
  trace cycles); the time-out bounds a request's wait (``PWR_TIMEOUT``, reset 1024 trace
  cycles).
* A core whose channel is quiesced may be powered off: its retirement outputs are isolated
  inside the block and the logic that samples its run-control outputs is clock-gated
  (Isolation).

Reset
-----

All always-on registers reset with their domain's synchronized reset (``sys_rst_n``,
``trace_rst_n``, ``core_rst_n[i]``): every machine in ``Q_RUN``, ``QACCEPTn`` 1, ``QDENY`` 0, no
isolation, no gate request, counters 0. Every gate is open while its domain's reset is
asserted. A ``QREQn`` that is low when reset is released is served as a request after reset.

Assertions
----------

``dv/assert/idl_qch_chk.sv``, bound to every ``idl_pwr_qch``, checks the device rules on its
channel: ``QACCEPTn`` low and ``QDENY`` high never together; ``QACCEPTn`` falls only while the
synchronized ``QREQn`` is low and rises only while it is high; ``QDENY`` rises only in response
to a request (synchronized ``QREQn`` low) and falls only after it rose; accept only with the
accept condition (for a core: its flush completed and the grant high); no return to ``Q_RUN``
from ``Q_STOPPED`` except through ``Q_EXIT`` after ``QREQn`` rose. ``dv/assert/idl_pwr_chk.sv``
checks the sequencing, with a core quiesced while its ``QACCEPTn`` register is low: a flush
request only for an input with no flush pending and for one cycle; ``core_q_off`` the inverse
of the core ``QACCEPTn`` registers in every cycle (high exactly in ``Q_STOPPED`` and
``Q_EXIT``), and ``funnel_usable`` low for the input of every quiesced core; a flush made
again (Subsystem quiesce, Start) only in the cycle after its conditions held (the subsystem
request started, in ``Q_REQUEST`` and no stop decided; every flush of it completed and none
pending or requested; the idle of every source whose input is usable (``funnel_usable``) and
is not a quiesced core's; ``funnel_empty`` low), only for an input whose ``funnel_tail`` was
set in that cycle (so no loop: the funnel's tail rules are checked by
``idl_funnel_pwr_chk``, :doc:`funnel`, Assertions) and never for a quiesced core, and
requested from the funnel in its cycle; under those conditions, with the request still open
at that edge, exactly the inputs whose ``funnel_tail`` is set are flushed again; the stop
decision only with ``funnel_empty`` and the idle of every source whose input is usable and is
not a quiesced core's; isolation in place before every core accept; no core started while the
subsystem is started and the reverse; the system stop ``ack`` only with no AXI write
outstanding and no APB select; the outstanding count within 0 to 4 and unchanged by a
response with nothing outstanding; the power-up acknowledge only with the request seen in the
previous cycle, no stop decided and the system acknowledge low outside ``Q_STOPPED``; and no
stop decision with the power-up request held. ``dv/assert/idl_pwr_core_chk.sv``, bound to
every ``idl_pwr_core``, checks the core domain: no retirement valid bit past either
isolation, every bit unchanged without it; the halted wake source low under the core's own
isolation and its registered copy one cycle behind it; the root gate closed only on an
isolated core; the returned gate level high in every cycle after one in which the gate was
asked closed; and, with the open edges counted in the checker on the ungated clock (an edge
the gate passes is one whose synchronized gate request was low before it), the returned level
falls only at an edge that is at least the ``TS_OPEN_EDGES``-th (``idl_pkg``, 20:
``TS_SYNC_EDGES`` 4 and ``TS_JUMP_HOLD`` 16) open edge in a row (``a_gate_ret_open``) and is
low once the gate has passed that many (``a_gate_ret_low``): so it falls exactly at the 20th
open edge (Core quiesce, Exit).

Targets and measured figures
----------------------------

Quiesce latency (requirements: a core quiesce accepted within 32 trace cycles of the last
retirement while the sink drains; the target is stated for main). Main's worst is bounded by
**123** trace cycles from the structure where the flushed input's FIFO does not run empty after
the funnel's flush hold, and by 279 in every case (Worst core quiesce latency in main, below); the
worst measured is **78** (``pwr_latency_bl_m1``, ``_bl_m2`` and ``_bl32_m``, each quiesce
checked against the bound: a core's encoder in a chain of overflow restarts at its last
retirement, with the funnel saturated by the other cores); **missed** (``pwr_latency_bl32_m``,
xfail). The runs of ``dv/pwr/tests.list`` (``tb_dts``: both sinks capturing, the memory
sink's slave always ready; the counting rule of :doc:`testplan`, ``pwr_latency``):

.. list-table::
   :header-rows: 1

   * - Runs
     - Load
     - Figure (trace cycles)
   * - ``pwr_latency_bl_m1``, ``_bl_m2``, ``_bl32_m`` (12 quiesces each)
     - every core on dense discontinuities, or half of them on random streams in every other
       capture, all at full rate; any core quiesced
     - on ``eb56f30``: 70 and 71 (``_bl_m1``, ``_bl32_m``; mean 58.2, 58.4), ``_bl_m2``
       fails its capture check (:doc:`known_issues`); on ``ef56cbf``: 67, 74, 78, 7 restarts
       after edge 1 in each worst, up to 45 packet words; best 26 to 27 (no restart after
       edge 1), mean 55.1 to 60.2
   * - ``pwr_latency_m1`` to ``_m3`` (48 quiesces each), ``_m4`` (60)
     - every other core at full rate on a mix of loads (``_m4``: 48 quiesces with every core
       on a random stream); the quiesced core never on dense discontinuities
     - on ``eb56f30``: 30, 33 (a flush that closes a 29-byte INST message, no OVERFLOW in
       it), 29; ``_m4`` fails its capture check before its figure; best 23 to 24, mean 26.6
       to 26.9. Before (``494fb53``): 30, 38 (a flush that carries an OVERFLOW), 29, 48 (the
       record buffer full of overflow restarts)
   * - ``pwr_latency_s2`` (96), ``pwr_latency_s`` (48); smallest, one core
     - as ``_m1``
     - 37 (a flush that closes a 30-byte INST message with a funnel sync frame,
       :doc:`funnel`, Sync frames, among its words; a full 32-byte message took 35), 35;
       best 25 to 26, mean 29.9 to 30.0 (the same on ``eb56f30``)

The figures of ``pwr_latency_m1`` to ``_m4`` and ``pwr_latency_s``, ``_s2`` are those of the
runs listed in :doc:`testplan`; on the tree with ``pwr_latency_bl_*`` (What was run)
``pwr_latency_m4`` reached its 48 and then failed its capture check (:doc:`known_issues`).

Worst core quiesce latency in main
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The count of Core quiesce (22 to 30) holds when the quiesced core's encoder holds nothing but
the flush's own messages at its last retirement. When the core retired faster than its
encoder drains (more than one record a core cycle, or more words than the core's funnel share
while every other input is at full load), the encoder, its packetizer and its FIFO still hold
its trace, and all of it leaves the funnel ahead of the flush's marker. The structure bounds
that backlog, so the latency has a finite bound: after the last retirement no slot enters the
encoder, so nothing new is added except the OVERFLOW marker of an open overflow (no restart
follows it, as no instruction retires) and the flush entry.

How the drain runs. From its pulse the power flush holds the funnel's intake for the flushed
input (:doc:`funnel`, Arbitration, Flush priority): the intake takes one of its words a trace
cycle while its FIFO shows one. Ahead of the intake the encoder hands over at most one
message every 2 core cycles (1.78 t: the message register is loaded only when empty), each
packet at least one word, and the packetizer writes a word a core cycle. So each message
costs the longer of 2 c and its words at one a trace cycle, the two sides working in
parallel with the FIFO between them; words already in the FIFO and the packetizer cost one
trace cycle each. In the worst backlogs below the encoder adds words faster than the funnel
takes them, so the intake never waits for the flushed input and the sum of the words is the
bound.

Terms (main: ``FUNNEL_W`` 64, ``P`` = 5 words for the 40-byte packet, FIFO 16 words, record
buffer 16 entries, ``NW`` = 3; ``t`` trace cycles, ``c`` = 0.889 t; registers at reset, in
particular ``ITE_SYNC_PERIOD`` 1024 and ``FUN_SYNC_PERIOD`` 1024):

.. list-table::
   :header-rows: 1

   * - Term
     - Count
     - t
   * - the request: edge 1, the ``QREQn`` synchronizer (edges 2 and 3), the funnel takes it at
       edge 4 and holds the intake from its pulse
     - 4
     - 4
   * - a packet of another input open when the hold starts runs to its end
     - ``P`` - 1 words
     - 4
   * - the flushed input's link at edge 1: the FIFO (a packet starts only with room for its
       words and a marker, so at most 15 words without a marker), the packetizer's two
       stages (a packet each)
     - 15 + 5 + 5 words
     - 25
   * - the message in the encoder's message register; the open INST message (32 bytes)
     - 5 + 5 words
     - 10
   * - the records in stages 2 to 4 (3), the record buffer (16), the entries of the last
       slots written after edge 1 into positions that pops freed meanwhile (at most 2: one
       pop a core cycle before they are written) and the OVERFLOW marker written after the
       last retirement (1): 22 entries, each at most 3 words (a record of
       up to 20 bytes, a ``TRAP`` of 19 with its ``PRIV``, alone in its message: 2 + 2 + 20
       bytes), a marker 1 word (its ``OVERFLOW``), the ``SYNC_START`` entry of a restart 3
       (its ``SYNC``); at most one periodic ``SYNC_START`` among them, 3 words more
     - 22 x 3 + 3 words
     - 69
   * - the flush's own messages: a pending trap with unknown handler (11 bytes more in the
       closed message), the ``SYNC_END`` packet, the marker
     - 2 + 3 + 1 words
     - 6
   * - one packet with more than two timestamp bytes (the drain's packets span less than
       65,536 trace cycles, so only one can carry a change above byte 1)
     - 1 word
     - 1
   * - a funnel sync frame (one per 1024 bytes at most)
     - 1 cycle
     - 1
   * - skid buffer, pack stage, accumulator; the accept at the edge that ends the last word's
       cycle
     - 3 cycles
     - 3

Total: **123** trace cycles. The encoder's side of that backlog is at most 27 messages (the
two above, 22 entries, a periodic ``SYNC``, the flush's two): 54 c, 48.0 t, below the 86
words it hands over, so the funnel sets the time. Growth: every record-buffer entry adds at
most 3 trace cycles (2 c for its message, or its words), every entry of a restart at most 2.

Overflow restarts. In a chain of overflow restarts (the core retiring above its encoder's
rate up to its last slot) the entries come as restarts: the OVERFLOW marker, written once
``NW`` = 3 entries are free; the ``SYNC_START`` entry of the first retired instruction (the
restart discards the event pending at the marker); and the entry of the discontinuity that
the next slot completes, a ``MISS`` sliced against the ``SYNC_START``'s pc (its branch), at
most 9 bytes, with a ``PRIV``; the next marker closes that INST message. A restart is three
messages, INST, ``OVERFLOW`` and ``SYNC`` (6 c, 5.33 t), and 2 + 1 + 3 words (6 t; 5 when the
``MISS`` has one target slice), 2 t per entry; a restart of a marker and a ``SYNC_START`` alone
is two messages and 4 words, also 2 t per entry. The FIFO and packetizer then hold words of
such messages (15 + 3 + 3), the message register one of them (3), the open INST message 2
and 22 entries 44 words: 4 + 4 + 21 + 3 + 2 + 44 + 6 (the flush's own) + 1 + 1 + 3 = **89**
trace cycles.
The encoder adds 6 words per 5.33 t with dense discontinuities, so the FIFO that is full at
edge 1 never runs empty; with random programs (5 words per restart) it loses a third of a
word per restart, 2.4 words over the 7.3 restarts that 22 entries hold, less than a full
FIFO holds.

Past the hold. The intake hold ends 63 trace cycles after the pulse (edge 68). After it, a
packet of another input can start in a cycle in which the flushed input's FIFO shows no word
(flush priority still wins every grant the flushed input requests), and delays the flushed
input by up to ``P`` - 1 trace cycles, once per such packet. Neither worst case above lets
the FIFO run empty. A backlog whose messages are mostly one word (the encoder slower than the
funnel) drains at the encoder's 2 c a message, at most 27 messages or 48.0 t, so it ends
before edge 68 unless a full FIFO held the encoder back first. For a stream that does both,
the sum of every resource bounds it: the 123 above, plus the encoder's own time while the
FIFO waits for it (at most its 27 messages, 48.0 t), plus one packet of another input let in
before each of those messages after edge 68 (at most 27 x 4 t): **279** trace cycles in every
case. That figure is counted from the structure, not driven by a run, and it is loose; 123
holds where the flushed input's FIFO does not run empty after edge 68, as in both worst
cases above.

With every other core retiring random streams at full rate, both sinks capturing and the
memory sink's slave always ready (a copy of the latency test with those cores driven, and a
monitor bound into a separate build of the bench that printed the flush path's handshakes;
neither is part of the project; main, 4 seeds of 60 quiesces of a random core after it
retired a random stream at two slots a cycle): the 231 quiesces whose flush was the closing
message and ``SYNC_END`` were accepted 25 to 30 trace cycles after edge 1 (mean 26.9),
within the structure's count above. Where the cycles of a typical quiesce go (core 1, a
3-word instruction packet; edges as above):

.. list-table::
   :header-rows: 1

   * - Edges
     - What
   * - 1 to 4
     - ``QREQn`` falls after edge 1; its synchronizer; the funnel takes the flush request at
       edge 4 and sets the SYNC flag, the pulse and the intake hold
   * - 5
     - the pulse crossing's toggle flips; ``flush.req`` in the core domain 3 core edges
       later (7.7)
   * - 6 to 16
     - the encoder to the closing message (6 core cycles, 13.0), the packetizer's first word
       1 core cycle later (13.9), the ``SYNC_END`` message 2 core cycles after the first;
       the dual-clock FIFO to the funnel (3.1 trace cycles)
   * - 17 to 23
     - the 7 words, one a trace cycle: the instruction packet 3, the ``SYNC_END`` packet 3,
       the marker (edge 23); no other input starts a packet meanwhile
   * - 24 to 26
     - skid buffer, pack stage (the pad), accumulator: the padded word leaves in the cycle
       ending at edge 26, the funnel's done pulses in it and ``QACCEPTn`` falls at edge 26

In the other 9 of the 240 quiesces the quiesced core retired two slots a cycle with dense
discontinuities up to its last slot, beyond the compressor's one record per core cycle
(:doc:`ite`), so its encoder still held records when the flush request came; they are its own
trace and leave ahead of the flush's messages, one message about every two core cycles (at
most a full record buffer: ``pwr_latency_m4`` above). This drain is the encoder's throughput;
its bound is Worst core quiesce latency in main above.

What was run
------------

On the tree with the funnel's usable-input status (commit ``ef56cbf``) and the ``+BACKLOG``
mode of ``test_pwr_latency``: ``python3 dv/run_tests.py --filter
'^pwr_latency_(bl_m1|bl_m2|bl32_m)$' -j 3``: ``pwr_latency_bl_m1`` and ``_bl_m2`` pass (worst 67
and 74 trace cycles, each of their 12 quiesces within the bound of 123), ``pwr_latency_bl32_m``
fails as listed (xfail: 78 against the target of 32, within 123); 53 to 67 CPU seconds a
run over three sets of these runs, the last recorded in ``dv/run_cost.txt`` (``--record``). Runs of 24 quiesces at seeds 101 and 102 with no bound checked, not in the list, gave 79
and 77. Not run for the bound: tap or system-source traffic and a backlog of 20-byte records
(Worst core quiesce latency in main). ``pwr_latency_m4`` on the same tree and on ``ef56cbf`` without ``+BACKLOG``:
the same 48 quiesces (the same latencies at the same times), then the same capture-check
failure (:doc:`known_issues`). Not run here: the runs with commit-log loads
(``pwr_latency_m1`` to ``_m3``, ``_s``, ``_s2``), as this machine has no RISC-V compiler or
QEMU to build the commit logs.

With the checkers of the usable inputs (``idl_pwr_chk`` reading ``funnel_usable`` and
``core_q_off``, ``idl_pwr_core_chk`` counting ``TS_SYNC_EDGES`` open edges) bound, on the RTL
of commit ``ef56cbf``: ``python3 dv/run_tests.py --filter
'^pwr_(reflush|srcoff|sysq|core|idle|halt|race)'``, 21 runs in both configurations
(``pwr_reflush_*``, ``pwr_srcoff_*``, ``pwr_sysq_*``, ``pwr_core_*``, ``pwr_idle_*``,
``pwr_halt_*``, ``pwr_race_*``): all passed. Three faults planted on copies of the tree
(smallest configuration, not ``dv/mutants``): the gate returned open after three open edges
fails ``a_gate_ret_open`` in ``pwr_core_s``; ``core_q_off`` held at 0 fails ``a_qoff_state``
in ``pwr_core_s``; the stop decision not waiting for a usable tap fails ``a_stop_idle`` in
``pwr_sysq_s``. Whether any of these runs reaches a stop decision while the source of an
input that is not usable is still busy (the case in which the decision must not wait for it)
was not measured.

Before it:

On the tree with the funnel's power-controller status (``pwr_empty_o``, ``pwr_tail_o``) and the
flush again from it (commit ``b684215``): ``pwr_reflush`` at seeds 83, 85 and 86 (main) and
83, 85 (smallest) and ``pwr_srcoff`` at seeds 71 and 72 (both configurations) all pass, with
``idl_pwr_chk`` and ``idl_funnel_pwr_chk`` bound; the same test files on the tree before it
(``eec4629``): every run failed as a hang except ``pwr_reflush`` seed 85 in the smallest
configuration. With the new checkers on ``78a5147`` (before ``pwr_tail_o`` took the enables
of its own cycle): ``pwr_sysq_*``, ``pwr_timeout_*``, ``pwr_pwrup_*``, ``pwr_idle_*``,
``pwr_reset_*``, ``top_flush*``, ``top_stop_flush_*`` and ``top_random_s1_*`` (21 runs)
passed; on ``494fb53`` every ``funnel_*`` run of ``dv/funnel/tests.list`` passed (37). ``make
lint``: clean. The CI run on the final tree is under Checks in :doc:`release_notes`.

Before it:
On the tree with the funnel's flush pulse at the request edge, the power done in the cycle of
the last word, the power flush's intake hold and the packetizer's stage-1 bypass:
``python3 dv/run_tests.py --filter '^(pwr_|funnel|flush|top_overflow)' -j 3``: 60 passed and
``pwr_latency_s`` failed as listed (xfail, 34); ``dv/pktz/tests.list``: 18 passed; ``make
formal-funnel_arb``: every task PASS; ``top_flush``, ``top_flush_live``, ``top_stop_flush``,
``top_msink_stop`` (``_m`` and ``_s``), ``top_flush_s3_m``, ``top_multi_a_m``,
``top_random_s1_m``, ``top_kernels_loop20k_m``: pass; ``make lint-verilator``, ``lint-slang``
and ``elab`` in both configurations: clean.

After the split by clock domain (``idl_pwr_trace``, ``idl_pwr_sys``, ``idl_pwr_core``,
``idl_pwr_tp``, ``idl_pwr_rgate``, ``idl_pwr_wake``; ``idl_pwr`` structural; checkers
``idl_pwr_core_chk`` and ``idl_pwr_sys_chk`` added, ``idl_pwr_chk`` bound to ``idl_pwr`` and
reading ``u_trace`` and ``u_sys``):

* ``make lint`` and ``make elab`` in both configurations: clean.
* With ``--coverage``, on the tree before the split and on the split tree, the same 35 runs:
  every run of ``dv/pwr/tests.list``, ``ctm_groups_m``, ``ctm_combo_m``, ``ctm_combo_s``,
  ``tport_pattern_m``, ``tport_pattern_s``, ``tport_pattern_nocg_m``,
  ``tport_pattern_nocg_s``, ``top_reset_m``, ``top_reset_s``: 34 pass and ``pwr_latency_s``
  fails as listed (xfail) on both, with the same ``FIGURE quiesce_latency`` lines (main 31,
  best 26, mean 28.5; smallest 37, best 29, mean 32.1). On the split tree only, also with
  ``--coverage``: ``jtag_reset``, ``top_msink_stop``, ``top_discovery`` and ``top_stop_flush``
  (``_m`` and ``_s``): pass.
* Two faults planted on a copy of the tree (smallest configuration, not ``dv/mutants``): the
  halted wake source without the isolation mask fails ``a_halted_iso`` of
  ``idl_pwr_core_chk`` in ``pwr_race_s`` (``pwr_halt_s`` and ``pwr_core_s`` still pass with
  it); ``PENABLE`` passed to the slave unfiltered fails ``a_penable`` of ``idl_pwr_sys_chk``
  in ``pwr_idle_s``.
* Event traces of ``pwr_latency_s`` and ``pwr_latency_m`` (Targets and measured figures).
* ``make synth-unit UNIT=pwr CONFIG=main`` with the registered crossing levels and the exit's
  open-edge count (before placement, ``syn/idl_dts.sdc``): 3,781 cells, 623.3 um^2; slow
  corner worst setup slack +767.0 ps (the isolation, input to output), register to register
  +1,849.1 ps, input to register +1,211.6 ps, register to output +1,181.7 ps, hold with ideal
  clocks +77.2 ps; fast corner setup +788.2 ps, hold +26.0 ps; no violation. ``make pnr
  PNR_UNIT=pwr`` (smallest) on commit ``38dc64c``: routed, every check passed
  (:doc:`synthesis`, Placed and routed units).
* ``make synth-unit UNIT=pwr CONFIG=main`` on the split RTL (commit ``c4251fc``; ASAP7, before
  placement, ``syn/idl_dts.sdc``): 3,682 cells, 603.2 um^2, 899 flip-flops, 8 clock-gate
  cells; slow corner worst setup slack +767.0 ps (``rt_valid_i`` to ``rt_valid_o``, the
  isolation, input to output), register to register +1,796.7 ps, input to register
  +1,177.8 ps, register to output +1,173.1 ps; fast corner setup +788.2 ps; hold with ideal
  clocks +77.2 ps (slow) and +26.0 ps (fast); every clock met, the floorplan figures the same.
  The earlier run below (3,763 cells, +864.6 ps on the same isolation path) was made on an
  earlier revision with the per-unit constraint file, which had no clock uncertainty, input
  slew or output load (:doc:`synthesis`): the 97.6 ps less on the port path is about the 80 ps
  uncertainty plus the slew and load. The register bits of the unit top are the same before
  and after the split (909 after Yosys ``proc`` and ``flatten`` of ``idl_pwr_flat`` in main,
  for both trees). Not run: the smallest configuration.

Earlier:

On the RTL with the SYNC flag carried with the flush pulse and the isolation released at the
flush pulse's arrival (checkers bound in every ``tb_dts`` run):

* ``make lint`` (Verilator ``-Wall`` and slang in both configurations, Verible format) and the
  Yosys elaboration of ``make elab`` in both configurations: clean.
* With the debugger's power-up acknowledge in this unit (Debug power-up request) and the
  memory-sink count that ignores stray responses: every run of ``dv/pwr/tests.list`` passed in
  both configurations as listed (``pwr_latency_s`` xfail with the same 36-cycle figure;
  ``pwr_regs_pwrup_s`` passes since the JTAG agent's fix); after the request's TRST* gating,
  ``pwr_(regs|idle|cg|timeout|reset)_*`` and ``pwr_regs_pwrup_s`` again. No test yet sets the
  power-up request while the subsystem is stopped (the wake) or during a stop decision.
* After the top level was split into per-domain wrappers (the wiring of this change redone in
  ``idl_dbg_dom``, ``idl_ctrl_dom``, ``idl_msink_dom``, ``idl_sys_dom`` and ``idl_tap_dom``):
  ``make lint`` and ``make elab`` clean in both configurations, and 52 runs pass:
  ``jtag_(regs|reset|busy|error)``, ``pwr_(regs|core|idle|halt|race)`` (``_m`` and ``_s``),
  ``pwr_regs_pwrup_s``, ``top_msink_(kernel|flush|stop|slverr)``, ``top_bus_(modes|full|ovf)``
  (``_m`` and ``_s``), ``top_bus_orphan_m``, ``top_noovf_mt_m``, ``top_(discovery|reset|
  random_s1)``, the ``tb_reg`` runs and seven ``tb_bte`` runs.
* The power tests of ``dv/pwr/tests.list`` in both configurations: ``pwr_regs``,
  ``pwr_core``, ``pwr_idle``, ``pwr_cg``, ``pwr_timeout``, ``pwr_reset``, ``pwr_bp``,
  ``pwr_halt``, ``pwr_race_late`` pass; ``pwr_race_m``, ``pwr_race_s`` and ``pwr_latency_m``,
  still marked xfail in the list, pass (XPASS); ``pwr_latency_s`` fails its 32-cycle check
  (xfail; the target is stated for main only; :doc:`known_issues`); ``pwr_regs_pwrup_s``
  passes. ``FIGURE quiesce_latency``: main 31 trace cycles worst of 40
  quiesces (best 27, mean 28.5) against the 32-cycle target; smallest 36 worst of 24 (best 29,
  mean 32.2). ``FIGURE race_window`` in main: deny at offsets -10 to 0 (core 0) and -9 to 0
  (core 3), halt held by the quiesce at 1 to 8, with the capture checked whole.
* A directed run of the same test (``+TEST=pwr_race +RCORES=2 +D_NEG=0 +D_HI=6 +VERBOSE``,
  seed 5) for a software halt written to frame 6 while the quiesce is granted: at offsets 2
  to 6 the hub held the halt, ``QACTIVE`` rose once the core was quiesced, and the halt
  reached the core after ``QACCEPTn`` rose (:doc:`ctm`, Halt against quiesce).
* The top-level runs ``top_discovery``, ``top_reset``, ``top_random_s1`` (``_m``, ``_s``),
  ``top_flush``, ``top_flush_live``, ``top_flush_s3``, ``top_stop_flush``,
  ``top_msink_flush`` (``_m``, ``_s``), every ``funnel_*`` run of the funnel bench and every
  ``ctm_*`` run: pass.

* ``make synth-unit UNIT=pwr`` with ``CONFIG=main`` and ``CONFIG=smallest`` on this RTL (ASAP7,
  before placement, slow corner; ``syn/idl_pwr.sdc``): main 3,763 cells, 615.7 um^2, 916
  flip-flops, 8 clock-gate cells, worst setup slack +864.6 ps (input to output, the
  retirement isolation), register to register +1,576.0 ps, hold +93.7 ps (ideal clocks;
  fast corner +46.3 ps); smallest 1,777 cells, 285.5 um^2, 415 flip-flops, 5 clock-gate
  cells, worst setup slack +860.9 ps, register to register +1,611.8 ps, hold +93.7 ps (fast
  corner +46.3 ps). Every clock (core 450 MHz, system and trace 400 MHz) is met; the figures
  after floorplan are the same.
* Always-on flip-flops (counted from the RTL, frame 7, its status receivers and the two sink
  gates excluded): main 507 (trace 452: 125 in the five state machines with their 16-bit
  time-out counters, 160 in the accept and deny counters with their Gray registers, 90 in
  synchronizers, 77 in the flush bookkeeping, requests, hints and references; system 23; 8 per
  core), smallest 195.
