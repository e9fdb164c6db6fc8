Synthesis constraints
=====================

``syn/idl_dts.sdc`` holds the functional-mode timing constraints of ``idl_dts`` for the
OpenROAD flow on ASAP7, and the same file constrains every unit that the flows lay out or
synthesize on its own (``make synth``, ``make synth-unit``, ``make pnr``); there is no
per-unit constraint file. It is written in OpenSTA's SDC dialect, in picoseconds and
femtofarads (the units of the ASAP7 libraries), and constrains what exists in the design being
read: a clock is created only where its port exists, every other port gets the delay of its
domain, found from its name, and the number of cores and retirement slots is read from the
port widths, so one file serves every configuration and every unit. This page says what it
assumes.

Clocks
------

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
     - Setup uncertainty
   * - ``core_clk_<i>`` (one per core; ``core_clk`` where the port is one bit)
     - ``core_clk_i[i]``
     - 2220 ps (450 MHz)
     - 80 ps
   * - ``sys_clk``
     - ``sys_clk_i``
     - 2500 ps (400 MHz)
     - 80 ps
   * - ``trace_clk``
     - ``trace_clk_i``
     - 2500 ps (400 MHz)
     - 80 ps
   * - ``tck``
     - ``jtag_tck_i`` (``tck_i`` of the debug-access unit)
     - 20000 ps (50 MHz)
     - 500 ps
   * - ``tp_clk`` (where the port exists)
     - ``tp_clk_i``
     - 5000 ps (200 MHz)
     - 100 ps

A unit top whose clock port has a generic name (``clk_i``, ``wr_clk_i`` and ``rd_clk_i``,
``src_clk_i`` and ``dst_clk_i``) is listed in the file's unit table with the domain of each such
port; its clock is named after the domain. The clock gates (``idl_clk_gate``) pass their clock
through, so no generated clock is declared; the gating check on their enable is inferred by the
timer. The values and their reasons:

* Setup uncertainty: the period jitter of the clock source plus a margin for on-chip variation,
  which the flow does not model (the ASAP7 platform has no derating file). The core, system and
  trace clocks come from on-chip PLLs, whose period jitter at these frequencies is a few tens
  of ps; 80 ps is 3.6 % of the core period. The trace-port clock is taken as a divided PLL clock
  (100 ps, 2 %). TCK comes from a pin driven by a debug probe over a cable, with pad and board
  jitter of a few hundred ps; 500 ps is 2.5 % of its period. The skew of the clock tree is not
  in these numbers: the same file is read after clock-tree synthesis, where the flow propagates
  the clocks and the tree's own skew is timed.
* Hold uncertainty, 20 ps on every clock: a hold check compares launch and capture at the same
  edge, so jitter cancels; what is left is variation between the two branches of the tree,
  which the timer does not model.
* Clock transition, 50 ps: the slew at the register clock pins before the clock tree exists
  (ideal clocks), about what a leaf buffer of the tree gives its sinks in ASAP7; after
  clock-tree synthesis the propagated slews of the real tree replace it.
* Input drive: every input (clocks excepted) is driven by ``BUFx2_ASAP7_75t_R``, a mid-size
  buffer standing for the SoC's flip-flop or buffer on the far side of the port, the same
  driver the flow gives ABC; the port then has a real slew instead of an ideal edge.
* Output load, 4 fF on every output: the input pins of a few gates of the receiving block
  (``BUFx2_ASAP7_75t_R`` has 0.5 fF) and a short wire to them; the flow's ABC load is 3.9 fF.

Clock-domain crossings
----------------------

All clocks are asynchronous to each other (:doc:`architecture`, clock domains), including the
core clocks among themselves. They are declared as asynchronous clock groups with
``-allow_paths``: OpenSTA then keeps the paths between the groups timed instead of treating
them as false paths, so the max-delay exceptions below take effect. A crossing that has no
exception would be timed as an ordinary single-cycle path between unrelated clocks and show up
as a violation, rather than being silently ignored.

Every crossing in the RTL goes through a common cell (:doc:`architecture`, clock-domain
crossings): a Gray pointer or the Gray timestamp into the first flop of ``idl_sync_2ff``, a
single-bit level or toggle into ``idl_sync_2ff``, or a payload held stable by a handshake (the
request and response registers of ``idl_cdc_req_ack`` inside ``idl_reg_bridge``, and the
``idl_fifo_async`` storage read through ``rd_data_o``). Each pair of clocks that has crossings
gets ``set_max_delay -ignore_clock_latency`` (OpenSTA's form of ``-datapath_only``) of the
shorter of the two periods, which is at most one source period:

* a Gray bus whose bits all arrive within one source period is never sampled with two changes
  mixed; the same bound limits the bit-to-bit skew (OpenSTA has no bus-skew command);
* a handshake payload is stable for at least two cycles of the sampling clock before it is
  sampled, so one period of the faster clock leaves margin;
* a synchronizer input with a bounded path keeps the resolution time of its first flop.

The pairs, by domain, in both directions: core ``i`` and trace (FIFO words and pointers,
timestamp, flush), system and core ``i`` (register bridge), system and trace (register bridge,
sink threshold), system and TCK (the debug-access port), and, where the trace-port clock
exists, trace and trace port and system and trace port (the trace port's FIFO and its
configuration). No pair of two core clocks has an exception.

Hold is waived on every path between two asynchronous groups (``set_false_path -hold`` per
ordered pair of groups). The launch and capture edges of unrelated clocks have no fixed
relation, so a hold check between them, which OpenSTA makes at coincident edges with the whole
insertion delay of each tree once the clocks are propagated, describes no real crossing: the
first flop of the synchronizer samples the changing value and resolves it, whichever edge comes
first. Setup keeps the datapath bound above, which is what limits the skew of a Gray bus and
the arrival of a handshake payload. Hold inside each group is checked as usual.

A unit laid out alone whose port is such a crossing (the timestamp receiver ``idl_ts_sync``:
its Gray bus and jump flag come from the generator's registers in the trace domain) names the
port ``cross:<domain>`` in the SDC's unit rules: a nominal input delay of 0 on the receiving
clock, so that no port is left without one, the one-period datapath bound, and no hold check
(``set_false_path -hold`` from the port), as the bus has no timing relation to that clock.

Resets, asynchronous inputs and test mode
-----------------------------------------

* ``rst_ni`` and ``jtag_trst_ni`` of ``idl_dts`` (and of the units that hold their own reset
  synchronizers, the core-domain, debug-access and system-domain blocks) are false paths: they
  assert asynchronously at the ``idl_rst_sync`` flops and are released through them; recovery
  and removal on those flops come from the library arcs.
* Every other reset input of a unit (``*rst_ni``) is a synchronous reset from a synchronizer
  outside the unit. ``make pnr`` times it as an input of its domain (the flow variable
  ``IDL_TIME_SYNC_RESETS``, set in ``syn/pnr_config.mk``), since placement buffers it. Before
  placement (``make synth-unit``) its net is unbuffered, thousands of loads on one driver, and
  says nothing, so there it is a false path.
* The follower inputs of the cross-die timestamp link (``ts_link_strobe_i``,
  ``ts_link_data_i``) are sampled by their own synchronizer, and the authentication levels and
  device key of the debug unlock (``auth_*``) are static, set by the SoC at reset: false paths.
  The link's leader outputs (``ts_link_*_o``) are trace-domain outputs.
* ``core_qreq_ni`` and ``sys_qreq_ni`` are asynchronous Q-Channel requests into a two-flop
  synchronizer, and the QACTIVE outputs ``core_qactive_o`` and ``sys_qactive_o`` are
  asynchronous by the Q-Channel protocol (the receiving controller synchronizes them): false
  paths. In the power controller's own run its ``jtag_active_i`` (into a synchronizer) is one
  too.
* A gated clock that leaves a unit (``*_gclk_o``, the root gates of the power controller) is a
  clock, not data: its arrival is the insertion delay of the tree, which the integration
  balances with the tree of the unit it feeds. False path.
* The asynchronous inputs still carry a nominal delay of their domain, so that no port is left
  without one.
* ``dft_scan_en_i``, ``dft_test_mode_i`` (and ``scan_en_i`` of the unit tops) are held at 0 by
  ``set_case_analysis``: these are functional-mode constraints only. No scan-mode constraint
  set exists: scan shift, scan capture and the reset-synchronizer bypass of test mode are not
  constrained or timed anywhere.

Port delays
-----------

Every input and output except the clocks has a delay of 30 % of its clock's period
(``io_fraction``): the SoC's logic and wires take at most that share on the far side of the
port, and the block meets the remaining 70 % inside. The clock of a port is its domain,
taken from its name by rules tried in order, the first that matches wins:

#. the rules of the unit top, where its port names do not say their domain (the unit table of
   the file: for example the read side of ``fifo_funnel``, the TAP pins of the debug-access
   unit, the trace-domain ports of the power controller);
#. the rules of every design: a domain's synchronous reset (``core_rst_ni``, ``sys_rst_ni``,
   ``trace_rst_ni``) is on that domain; the Q-Channel handshake outputs (``*_qaccept_no``,
   ``*_qdeny_o``) come from the power controller's channel registers on the trace clock;
   retirement (``rt_*``), run control (``rc_*``) and comparator hits (``cmp_hit_*``) are
   core-domain ports, ``jtag_*`` are TCK ports, ``tp_*`` are trace-port ports; a rule applies
   only where its domain has a clock;
#. a port whose name starts like a prefixed clock port (``wr_*`` with ``wr_clk_i``) is on that
   clock;
#. every other port is on the unit's default domain where the table gives one, else on the
   system clock, or on the only clock of a single-clock unit. A port that no rule places stops
   the SDC with an error.

Every scalar clock port of one domain (a root clock and its gated copies that a unit receives
side by side) is one synchronous clock group; each bit of a clock bus (the core clocks) is a
group of its own. The port delays of a group refer to its canonical clock.

With several core clocks, a core-domain port splits into as many equal slices as there are
cores, slice ``i`` on ``core_clk_<i>`` (the retirement slots of core ``i``, ``rc_halted_i[i]``).
In ``idl_dts`` this gives the domains of :doc:`integration`: core ``i`` for its retirement
slots and run-control pins, TCK for ``jtag_tms_i``, ``jtag_tdi_i``, ``jtag_trst_ni``,
``jtag_tdo_o`` and ``jtag_tdo_oe_o`` (TDO launches on the falling edge, so it has half a TCK
period less inside the block), the trace-port clock for the trace-port pins, the trace clock
for the Q-Channel handshake outputs (the file that this one replaced put them on the system
clock), and the system clock for every other port, the asynchronous ones included. Two kinds of inputs of single units
differ: the quasi-static configuration inputs of ``idl_trig_cmp`` (``sel_i``, ``cfg_i``) have no
input delay and a one-period datapath bound, and the Gray timestamp into ``idl_ts_sync`` has a
one-period datapath bound only (a crossing into its synchronizer).

What was run
------------

Read by OpenSTA 3.1.0 (``sta``) against the synthesized netlist of the whole smallest
configuration (main at commit ``1110ce4fa597c62fe427bb32a2be8c55a30c14ba``): no error, and
``check_setup`` (unclocked registers, unconstrained endpoints, inputs without delay, multiple
clocks, loops) lists nothing. The written-back constraints give a delay and a driving cell or
load on each of its 823 non-clock port bits (551 inputs, 272 outputs), four clocks, the eight
max-delay exceptions of its crossing pairs, and false paths from the asynchronous inputs and to
the QACTIVE outputs. A port-only netlist (every cell removed, written by Yosys) of the main
configuration at that commit gets 2,338 port-bit delays (2,048 inputs, 290 outputs), seven
clocks (four core clocks, each core's retirement slots and run-control pins on its own clock)
and 20 max-delay exceptions. After the top level was split into per-domain blocks and got the
release-2 ports (the trace-port clock and pins, the data-address retirement inputs, the
timestamp link, the debug unlock; merged at commit ``42b5c33``), port-only netlists of
``idl_dts`` get 1,103 port-bit delays in the smallest configuration (817 inputs, 286 outputs;
five clocks with ``tp_clk``, 12 exceptions) and 3,118 in main (2,790 inputs, 328 outputs;
eight clocks, 24 exceptions); each of the seven per-domain blocks (``idl_core_dom``,
``idl_tap_dom``, ``idl_trace_dom``, ``idl_msink_dom``, ``idl_dbg_dom``, ``idl_ctrl_dom``,
``idl_sys_dom``) reads the file without error and gets its clocks and a delay on every port. Read also against port-only netlists of the 18 unit tops of ``make synth-unit`` in the smallest configuration: no error in any; each
gets its clocks (one to three), a delay on every non-clock port (``idl_ts_sync``'s Gray input
has the datapath bound only) and one max-delay per crossing clock pair. The per-unit flow read
it in ``make synth-unit UNIT=pktz CONFIG=smallest``, the layout flow in ``make pnr`` (below).

Per-unit synthesis and timing
-----------------------------

``make synth-unit`` runs the stock OpenROAD flow on ASAP7 on single units, to see whether the
most timing-critical ones meet their clocks before the whole design is laid out. The flow's
SystemVerilog front end (slang) does not take interface ports at the top, so each unit is
synthesized under a flat-port top in ``syn/`` that only wires every interface signal to a port
of its own (``idl_<unit>_flat``).

::

   make synth-unit [UNIT="ite funnel pktz fifo_async sink_sram fifo_funnel"]
                   [CONFIG=main|smallest] [SNAPSHOT=0]
   make -f syn/synth_unit.mk [UNIT=...] [CONFIG=...] SYN_BUILD=build/<folder>

The units:

* ``ite``: the instruction trace encoder ``idl_ite``;
* ``funnel``: ``idl_funnel`` with every input built;
* ``pktz``: the packetizer ``idl_pktz``;
* ``fifo_async``: ``idl_fifo_async`` with the word width (``FUNNEL_W`` plus byte count, ``eop``
  and ``marker``) and depth (16 at ``FUNNEL_W`` 64, 32 at 32) of the packetizer FIFO in
  ``idl_src_link`` (every source's link), write side on the core clock and read side on the
  trace clock;
* ``sink_sram``: the on-chip sink ``idl_sink_sram`` with its SRAM (below);
* ``fifo_funnel``: one such FIFO per funnel input, read by ``idl_funnel``, so that the read-side
  paths through the funnel are timed as they are assembled (every input built, one write clock
  for all FIFOs).

``FLOW_HOME`` must name the flow's ``flow`` folder. ``UNIT`` defaults to all of them and
``CONFIG`` to ``main``; the unit parameters are read from the configuration's file in ``cfg/``.
The top ``Makefile`` passes ``UNIT`` and ``CONFIG`` only; ``syn/synth_unit.mk`` called directly
also takes ``SYN_BUILD``, the build folder (default ``build/syn``). Everything the run writes
stays in that folder, which is the flow's work folder:

#. ``rtl/`` is copied to ``<build folder>/src`` with the commit and ``git status`` of ``rtl/``
   beside it, and the flow reads the copy (``SNAPSHOT=0`` reuses an existing copy).
#. The flow's ``synth`` (Yosys with ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc``;
   ABC maps with the slow-corner libraries and the clock period as its target), ``synth-report``
   (the flow's post-synthesis timing report) and ``floorplan`` (floorplan, tap cells, power
   grid, and the flow's setup repair by removing buffers, sizing and pin swapping, without
   inserting buffers).
#. ``syn/unit_sta.tcl`` on the synthesized and on the floorplan database: per corner the worst
   setup slack, the number of violating endpoints, the worst path of each class (register to
   register, input to register, register to output, input to output, into a clock-gate latch)
   and hold with ideal clocks, written to ``unit_summary_<stage>.txt`` and
   ``unit_sta_<stage>.rpt`` in ``<build folder>/reports/asap7/idl_<unit>/<config>``.

Settings (``syn/orfs_asap7.mk``, ``syn/idl_<unit>.mk`` and ``syn/idl_dts.sdc``; the tables
below were measured with the earlier per-unit constraint files, see the note after this list):

* ASAP7 RVT standard cells, NLDM. WC is the SS library at 0.63 V and 100 C, used for mapping
  and as the figure of record; BC is the FF library at 0.77 V and 25 C.
* ``idl_ite`` and ``idl_pktz`` on the core clock, 2220 ps; ``idl_funnel`` and
  ``idl_sink_sram`` on the trace clock, 2500 ps; ``idl_fifo_async`` and ``fifo_funnel`` on both,
  declared asynchronous with ``-allow_paths`` and a datapath-only max-delay of 2220 ps between
  them in each direction, as in the whole design. Ideal clocks (no clock tree).
* Every non-clock input and output has a delay of 30 % of the period, the ``io_fraction`` of
  ``idl_dts.sdc``: a path from an input of the unit to one of its outputs has 40 % of the
  period inside the unit.
* ``rst_ni`` (both resets in the two-clock units) is a false path: the synchronous reset reaches
  every control register and is buffered only at placement, so its unbuffered net says nothing
  before then. ``scan_en_i`` of ``idl_ite`` is held at 0 (functional mode).
* No wire parasitics (nothing is placed): delays come from the cells, their pin loads and
  the port load.
* Every unit's ``syn/idl_<unit>.mk`` gives ABC the tightest clock of the unit
  (``ABC_CLOCK_PERIOD_IN_PS``): the flow's text pattern cannot read a period from the one SDC.

Until the constraints were merged into ``syn/idl_dts.sdc``, each unit had its own
``syn/idl_<unit>.sdc`` with the same clocks, port budget, crossing bounds and false paths, but
no clock uncertainty, no clock transition, no driving cell and no output load. Every figure in
the tables of this section and of "Whole design" was measured with those files, so it has up
to 80 ps more setup slack on the core, system and trace clocks than the same netlist has now
(the uncertainty), and its port paths lack the input slew and the 4 fF load. Rerun with the
one file: ``make synth-unit UNIT=pktz CONFIG=smallest`` on commit
``6496b2939039f2daa1949927c1c7d44da0e7a007`` (the RTL of main after the per-domain split), 1 min
45 s: 4,968 cells, 678.8 um2, the same as before; WC worst setup slack +480.5 ps
(``fifo_free_i`` to ``msg_ready_o``, port to port; +576.3 ps with the earlier file), register to
register +1596.2 ps (+1683.6 ps), BC +651.3 ps (+738.6 ps), hold with ideal clocks +86.9 ps
(WC) and +30.5 ps (BC); the figures after the floorplan step are the same. The 80 to 96 ps
less is the uncertainty and, on the port paths, the input slew and the load.
* The flow does not map arrays to memory macros by itself (read in its synthesis scripts, not
  tried): its synthesis step stops on an array over ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits), and
  nothing in the scripts maps one to a macro.
  ``sink_sram`` therefore reads ``syn/idl_sram_sp.sv``, a synthesis-only body of the SRAM
  wrapper that instantiates ASAP7 fakeram macros, and lists their LEF and Liberty in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` (``syn/idl_sink_sram.mk``).

Results
^^^^^^^

Measured by ``make synth-unit`` (``UNIT=ite`` and ``UNIT=funnel``, ``CONFIG=main``, then
``UNIT="ite funnel" CONFIG=smallest``) on copies of ``rtl/`` taken at commits
``d5fd1c761d3c8f12c1f22a1cf4708511b7b0da1d``, ``0371669728602a0673f4b0fb2d056b930a2cb1f6`` and
``2c59b6b333d4439f5ee5e9ecc41f4b7739d94fa4``, with no uncommitted change under ``rtl/``;
``rtl/`` is the same at the three commits. Slack is in ps; cells and area are the synthesized
netlist (Yosys statistics). The figures after synthesis and after the floorplan step are the
same.

.. list-table::
   :header-rows: 1

   * - Unit (parameters)
     - Clock
     - Cells (flip-flops)
     - Area
     - WC worst slack
     - WC register to register
     - BC worst slack
   * - ``idl_ite`` (``RETIRE_WIDTH`` 2, ``DICT_ENTRIES`` 16, ``PC_W`` 64)
     - 2220 ps
     - 42,982 (7,128 and one latch)
     - 5,960 um2
     - 0.0 (into the clock-gate latch, with 12 ps borrowed)
     - +398.1
     - +225.0
   * - ``idl_funnel`` (``NUM_CORES`` 4, ``NUM_TAPS`` 4, ``W`` 64, every input built)
     - 2500 ps
     - 12,557 (1,130)
     - 1,508 um2
     - +168.8 (``in_valid_i`` to ``in_ready_o``)
     - +953.3
     - +599.6
   * - ``idl_ite`` (``RETIRE_WIDTH`` 1, ``DICT_ENTRIES`` 4)
     - 2220 ps
     - 22,974 (3,912 and one latch)
     - 3,241 um2
     - +0.7 (into the clock-gate latch)
     - +1185.4
     - not read
   * - ``idl_funnel`` (``NUM_CORES`` 1, ``NUM_TAPS`` 1, ``W`` 32)
     - 2500 ps
     - 5,052 (581)
     - 645 um2
     - +421.4 (``in_valid_i`` to ``in_ready_o``)
     - +1444.6
     - not read

Hold with ideal clocks has no violation (worst +37.1 ps in ``idl_ite``, +95.1 ps in
``idl_funnel``).

``idl_ite`` (figures of the table above; the path described here is gone since the
``ITE_FLUSH`` request is registered, see "Reruns" below): the worst path ran from
``reg_addr_i`` through the register slice's decode of an ``ITE_FLUSH`` write (the request
opened the clock gate in its own cycle) and the gate-enable
logic into the enable latch of ``idl_clk_gate``. It arrives 12 ps after the latch opens (the
falling edge at 1110 ps) and borrows those 12 ps out of the 1088 ps the latch allows; the
clock-gating check behind the latch has +1049.5 ps. So the enable meets, with about 1.07 ns in
hand, but the path starts at a port with 30 % of the period as input delay and passes through
the latch's transparent phase: registering the flush request before the gate logic would
remove it (listed in :doc:`known_issues`). The worst path into flip-flops is stage 1, from the
periodic-SYNC event counter ``evcnt_q`` of ``idl_ite_filter`` into an entry of the record
buffer ``idl_ite_recbuf.mem_q``, +398.1 ps; :doc:`ite` (Timing) estimates this stage at 1.5 to
1.8 ns.

``idl_funnel``: the worst path is the port-to-port ``in_valid_i`` to ``in_ready_o`` through
the arbiter's request, deficit and pick logic (``idl_funnel_arb``, ``idl_funnel_drr``), with
30 % of the period as delay at each end. Inside ``idl_dts`` ``in_valid_i`` comes from a
register of ``idl_fifo_async`` and ``in_ready_o`` drives its read pointer; that assembly is
timed as ``fifo_funnel`` below.

The BC figures are less reliable than the WC ones: at link, OpenSTA reports that the FF
library's timing arcs of the XOR2, XNOR2 and HA cells have no counterpart in the SS library
(warning STA-1111), so paths through those cells may be timed without their BC arcs.

Packetizer, dual-clock FIFO and on-chip sink
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Measured by ``make -f syn/synth_unit.mk UNIT="pktz fifo_async sink_sram fifo_funnel"`` with
``CONFIG=main`` and then ``CONFIG=smallest``, ``SYN_BUILD=build/syn2``, on commit
``2cebd2b8f844bfc5940c0c7d9c10d845b8f15828``; ``git status`` showed no uncommitted change under
``rtl/`` when the copy was taken, and ``rtl/`` is unchanged from that commit to
``d5fd1c761d3c8f12c1f22a1cf4708511b7b0da1d``. No RTL was changed for these figures. Cells are the
flow's logic cells after synthesis (macros and tap cells not counted), area is the Yosys statistic,
slack is in ps; for every unit below the figures after synthesis and after the floorplan step are
identical.

.. list-table::
   :header-rows: 1

   * - Unit (parameters)
     - Clock
     - Cells (flip-flops)
     - Area
     - WC worst slack (path)
     - WC register to register
     - BC worst slack
   * - ``idl_pktz`` (``W`` 64)
     - 2220 ps
     - 5,094 (699)
     - 692 um2 (37 % sequential)
     - +687.0 (``fifo_free_i`` to ``msg_ready_o``)
     - +1666.4
     - +791.6
   * - ``idl_fifo_async`` (``W`` 70, ``DEPTH`` 16)
     - 2220 / 2500 ps
     - 6,491 (1,170)
     - 878 um2 (49 % sequential)
     - +1171.9 (``wr_valid_i`` to ``wr_ready_o``)
     - +1693.8
     - +1354.1
   * - ``idl_sink_sram`` (``W`` 64, ``SINK_BYTES`` 32768)
     - 2500 ps
     - 5,186 (510) and 16 macros
     - 597 um2 logic, 11,604 um2 with the macros
     - +1316.3 (``reg_addr_i`` to the read data register of ``idl_sink_sram_regs``)
     - +1439.5
     - +1545.9

Hold with ideal clocks has no violation in any of them (worst +48.9 ps, at BC).

``idl_pktz``: the worst path is the one the unit page names, from ``fifo_free_i`` through the
stage-2 start compare (``s2_start_ok``) and the advance condition to ``msg_ready_o``: five cells,
201 ps inside the unit against the 888 ps that the 30 % port budgets leave. The register paths
are short: the worst, +1666.4 ps, is from the word counter ``s2_left_q`` through the advance
condition into the enable of the packet buffer ``s2_bytes_q`` (535 ps); the worst
into a register from an input, +1105.3 ps, is ``fifo_free_i`` into the same enable; from a
register to an output, +1182.2 ps, ``s2_left_q`` to ``msg_ready_o``. The two enables
(``msg_fire`` for the stage-1 message register, ``s1_to_s2`` for the packet buffer) load about
320 flip-flops each; before placement their nets have no wire, so the buffer tree that
placement adds (a few stages) is not in these figures and comes out of the margin above.

``idl_fifo_async``: the worst path is the write side's ``wr_valid_i`` through the pointer
increment and the full compare into ``wr_ready_o`` (+1171.9 ps). The read side's word output,
storage ``mem_q`` through the 16-way multiplexer to ``rd_data_o``, takes 530 ps (+1220.3 ps
against the output budget). The Gray pointers into their synchronizers are timed against the
2220 ps crossing bound and have more than 2 ns in hand.

``idl_sink_sram``: no single macro of the platform holds the 4096 x 64 array, so for this run
``syn/idl_sram_sp.sv`` builds ``idl_sram_sp`` from 256-word macros, 16 ``fakeram_256x64`` here
(four ``fakeram7_256x32`` in the smallest configuration), enabled by the high address bits, with
the read data selected by the bank index registered at the read; the flow reads it in
place of the behavioural body in ``rtl/common`` (that body is not used for synthesis of this
unit, and this one is not simulated). The fakeram Liberty has one corner only (the same
timing at WC and BC: 218 ps clock to output, 50 ps setup). The worst register path is the
register read address ``ram_rd_addr_o`` of ``idl_sink_sram_regs`` through the RAM port's
address multiplexer to the address pins of the 16 macros (1010 ps, +1439.5 ps): the address
net drives 16 macro pins unbuffered, which placement will buffer. The floorplan step placed the 16
macros (11,236 um2 in the flow's count) in a floorplan of 29,525 um2.

Smallest configuration (same RTL copy, both corners meet after synthesis and floorplan):

* ``idl_pktz`` (``W`` 32): 4,968 cells (699 flip-flops), 679 um2; WC worst slack +576.3 ps
  (``fifo_free_i`` to ``msg_ready_o``), register to register +1683.6 ps; BC +738.6 ps.
* ``idl_fifo_async`` (``W`` 38, ``DEPTH`` 32): 6,998 cells (1,244 flip-flops), 943 um2; WC
  +1086.5 ps (``wr_valid_i`` to ``wr_ready_o``), register to register +1640.0 ps; BC +1332.5 ps.
* ``idl_sink_sram`` (``W`` 32, ``SINK_BYTES`` 4096, four ``fakeram7_256x32``): 2,369 cells (363
  flip-flops), 317 um2 logic and 1,693 um2 with the macros; WC +1344.4 ps, register to register
  +1846.9 ps (read address to the macros); BC +1557.6 ps.

``fifo_funnel`` (nine FIFOs of 70 bits and 16 words read by ``idl_funnel`` with ``NUM_CORES`` 4,
``NUM_TAPS`` 4, ``W`` 64): 70,161 cells (11,615 flip-flops), 9,328 um2; WC worst slack +866.2 ps, BC
+1315.0 ps, no violating endpoint, the same after synthesis and after the floorplan step. This is
the path the funnel's own run cannot see: there, ``in_valid_i`` and ``in_ready_o`` carry 30 % port
budgets and the path fails by 635.6 ps; assembled, it starts at the FIFO's ``rd_valid_q`` register
and ends at the FIFO's read pointer, Gray copy, count and valid registers, and meets. Every path
launched and captured by the trace clock, the read-pointer updates included, has at least +913.9 ps;
the worst end in the funnel's deficit counters (``idl_funnel_drr`` ``used_q`` and ``debt_q``), 1566
ps after the trace clock edge. The overall worst path is a crossing: from the storage ``mem_q``
(written on the core clock) through the FIFO's read multiplexer and the funnel's arbitration into
``used_q``, 1334 ps against the 2220 ps datapath-only bound that the crossing constraint puts on
every path from the storage (+866.2 ps). So neither the unregistered read multiplexer into the
funnel's input multiplexer nor the funnel's combinational ready into the read pointer fails before
placement; the margin left for wires and the buffer trees of placement is about 0.87 ns on the
crossing and 0.91 ns in the trace domain. In the smallest configuration (three FIFOs of 38 bits and
32 words, ``W`` 32) it has 25,855 cells and 3,448 um2 and meets with +988.0 ps at WC (``wr_valid_i``
into a write count) and +1285.0 ps at BC; its worst register path is +1248.8 ps, again from the FIFO
storage.

The BC figures of these runs carry the same caveat as above (OpenSTA's warning STA-1111 on the
XOR2, XNOR2 and HA arcs appears in every one of them).

Reruns
^^^^^^

After the ``ITE_FLUSH`` request was registered, the clock-gate wrapper got its synthesis body
with the library's integrated clock-gate cell (``syn/idl_clk_gate.sv``), the dual-clock FIFO's
read data was registered and ``idl_sync_gray`` was made a one-stage conversion, these runs were
repeated (``make synth-unit``, ``CONFIG=main``, WC, same settings as above):

* ``UNIT=ite`` on commit ``34d53662c1cd734e59d92d8e0c686e479c5dbf81``: 42,791 cells,
  5,966.1 um2; worst slack +511.7 ps (register to register, the record buffer's count into an
  entry of ``idl_ite_recbuf.mem_q``); input to register +893.9 ps; BC +806.5 ps; hold with
  ideal clocks +97.1 ps (WC), +48.3 ps (BC). The netlist holds one ``ICGx1_ASAP7_75t_R`` and no
  latch cell, so synthesis now sees a real clock gate.
* ``UNIT="fifo_async fifo_funnel"`` on commit ``34d53662c1cd734e59d92d8e0c686e479c5dbf81`` with
  the registered read side of ``rtl/common/idl_fifo_async.sv`` (committed as the next change
  to that file): ``idl_fifo_async`` 8,674 cells, +1129.9 ps (register to register +1645.0);
  ``fifo_funnel`` 90,769 cells, +930.8 ps (input ``reg_addr_i`` into the funnel's flush state),
  register to register +956.3 ps inside the funnel's formatter (``half_q`` to ``bcnt_q``); the
  storage-to-funnel crossing that was the worst path before (+866.2 ps) no longer is: the
  funnel's input multiplexer now starts at the FIFOs' read-data registers.
* ``UNIT=funnel`` and ``UNIT=fifo_funnel`` after the funnel's held grant (the open input that
  wins its own slot-1 pick takes the next grant, :doc:`funnel`), both configurations for the
  funnel: main 12,597 cells, 1,510 um2, worst slack +110.9 ps (``in_valid_i`` to
  ``in_ready_o``, port to port with 30 % of the period at each end), input to register
  +242 ps, register to register +800 ps (the group credit update); smallest 5,184 cells,
  658 um2, +393 ps, register to register +1,342 ps. ``fifo_funnel`` (main, registered FIFO
  read data): 91,172 cells, 11,417.5 um2, +864.5 ps, register to register in the trace domain
  (``cur_q`` into a group debt); BC +1,331.6 ps.
* ``UNIT="ts_sync sync_gray"`` on the same commit: ``idl_ts_sync`` 413 cells, register to
  register +1672.7 ps at 2220 ps; ``idl_sync_gray`` at ``W`` 48 with the conversion in one stage,
  575 cells, +1689.8 ps. A 48-bit Gray-to-binary conversion took about 550 ps at the slow
  corner in these unit runs; in the whole main configuration it missed the core clock (below),
  so ``idl_ts_sync`` now converts in two stages (:doc:`timestamp`).
* ``UNIT=ts_sync`` again with the jump flag and its 16-cycle hold (49-bit synchronizer, hold
  counter, enable on the output register): 541 cells, 97.0 um2, register to register
  +1,623.5 ps at 2220 ps.
* ``UNIT=ts_gen`` (the timestamp generator with the cross-die link, ``TS_LINK`` 1, main, at
  2500 ps): 7,499 cells, 1,043.9 um2, WC setup +1,005.0 ps (``stop_i`` into the counter's
  all-ones flag), register to register +1,535.6 ps (the offset pipeline's magnitude negate),
  hold clean (:doc:`ts_link`, Microarchitecture).

* ``UNIT=tport`` (the replicator with its parser and filters in front of the trace port,
  flat top ``syn/idl_tport_flat.sv``, trace clock 2500 ps, port clock 5000 ps) on commit
  ``6f92bd1809a16808aacd368d897dde0bd000f8bf``, both configurations: main 12,668 cells,
  1,611 um2, worst slack +24.6 ps (port to port, ``fun_data_i`` through the parser to
  ``sram_valid_o``, 30 % of the period at each end), register to register +1,309.1 ps;
  smallest 7,618 cells, 988 um2, +232.6 ps on the same path (:doc:`tport`, Synthesis).

Trigger unit
^^^^^^^^^^^^

``make synth-unit UNIT="trig trig_cmp"`` with ``CONFIG=main`` and ``CONFIG=smallest``, same
settings, before and after the comparator slices' lane values moved into input registers
shared per source (:doc:`trig`, Input registers and What was run, where the full table is):

* before, ``rtl/`` of commit ``e8c9b39``: ``idl_trig`` main 77,475 cells (8,429 flip-flops),
  10,496.9 um2, WC worst slack +899.9 ps (input to register), register to register
  +1,343.4 ps; smallest 26,741 cells (3,201), 3,555.9 um2, +1,016.0 ps;
* after, ``rtl/`` of commit ``a075eb4``: main 65,779 cells (4,845), 8,456.8 um2, +848.9 ps
  (input to register), register to register +1,339.5 ps; smallest 25,897 cells (2,449),
  3,273.0 um2, +895.0 ps, register to register +1,382.5 ps;
* ``idl_trig_cmp`` (2 lanes) 1,631 cells before, 1,132 after (its compare now starts at the
  ``in_value_i`` port, +958.6 ps with 30 % of the period as input delay); 1 lane 823 and 593.

Whole design (make synth)
^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` (``syn/synth_dts.mk``, ``syn/idl_dts.mk``, ``syn/dts_sta.tcl``) synthesizes
``idl_dts`` itself (its ports are flat) in the main configuration with the OpenROAD flow on
ASAP7, with the synthesis bodies of the SRAM wrapper (16 ``fakeram_256x64`` macros for the
32 KiB sink) and of the clock-gate wrapper (``ICGx1_ASAP7_75t_R``), and times the netlist
before placement at the slow corner with ``syn/idl_dts.sdc``: the worst setup path into each
clock group, its violating endpoints, and hold with ideal clocks
(``build/syn_dts/reports/asap7/idl_dts/main/unit_summary_dts.txt``).

It was run once on commit ``4c4b5f250cfa0b40b843ca24fda947172d6909b1``, which holds the
instruction trace path, the funnel, the on-chip sink and the register path only (the bus
trace, monitors, trigger unit, system source, memory sink and debug access were merged
after it): 249,912 cells (4 integrated clock gates) and 16 macros; no violating endpoint in
any clock group.

.. list-table::
   :header-rows: 1

   * - Clock group
     - Worst setup slack
     - Path
   * - ``core_clk_0`` to ``core_clk_3`` (2220 ps)
     - +406.2 to +419.4 ps
     - record buffer count into an entry of ``idl_ite_recbuf.mem_q`` (or the drop counter)
   * - ``sys_clk`` (2500 ps)
     - +1426.9 ps
     - register arbiter's owner into ``apb_prdata_o`` (port with 30 % output delay)
   * - ``trace_clk`` (2500 ps)
     - +878.1 ps
     - funnel formatter ``half_q`` into ``bcnt_q``
   * - ``tck`` (20000 ps)
     - no constrained path
     - (no TAP in that commit)

Hold with ideal clocks: worst +67.2 ps.

It was run again on commit ``60c594f4af9072bb6af662bf8c1377ee9620edfc``, which holds every
unit of the first release except the cross-trigger matrix, the run control and the power
controller (the bus trace with trackers and monitors on four taps, the trigger unit, the
system source, the memory sink and the debug access are in): 852,154 cells (48 integrated
clock gates) and 16 macros, 128,597 um^2 of cells and macros; about 45 minutes on a machine
shared with other builds. The core clock is missed on all four cores:

.. list-table::
   :header-rows: 1

   * - Clock group
     - Worst setup slack
     - Violating endpoints
     - Path
   * - ``core_clk_0`` (2220 ps)
     - -57.4 ps
     - 31
     - ``u_ite.u_recbuf.count_o`` into ``u_ite.u_regs.drop_cnt_q``
   * - ``core_clk_1``
     - -73.5 ps
     - 2,900
     - ``u_ite.u_recbuf.count_o`` into an entry of ``u_ite.u_recbuf.mem_q``
   * - ``core_clk_2``
     - -18.2 ps
     - 31
     - ``u_ite.u_recbuf.count_o`` into ``u_ite.u_regs.drop_cnt_q``
   * - ``core_clk_3``
     - -23.9 ps
     - 560
     - ``u_ite.u_recbuf.count_o`` into an entry of ``u_ite.u_recbuf.mem_q``
   * - ``sys_clk`` (2500 ps)
     - +244.3 ps
     - 0
     - system-domain timestamp receiver ``u_ts_sync_sys``, Gray to binary
   * - ``trace_clk`` (2500 ps)
     - +331.5 ps
     - 0
     - funnel weight register into a group deficit counter ``u_drr.debt_q``
   * - ``tck`` (20000 ps)
     - +2321.3 ps
     - 0
     - debug-access response data into its TCK register

Hold with ideal clocks: worst +67.2 ps. The same record-buffer path had +406 ps in the first
run and +612.2 ps in ``make synth-unit UNIT=ite``; the next section
explains the difference.

Complete tree
^^^^^^^^^^^^^

``make synth`` (``CONFIG=main``) on commit ``40fe4b9ac4d4e4b5d2727399d80917516a607a6c``
(main, no uncommitted change under ``rtl/``: the per-domain top level, the release-1.0 fixes
and every unit of the first release and of the release-2 additions built in the main
configuration) with the one SDC of this page: 895,864 cells (144,133 flip-flops, of them 18
with an asynchronous reset, the reset synchronizers; 70 integrated clock gates) and 16
``fakeram_256x64`` macros, 134,715 um2 with the macros (Yosys); 1 h 4 min 35 s of ``make
synth`` on the shared machine (loaded about 28 deep by other builds; ABC's mapping alone took
about 40 minutes), 4.3 GB at most for one process. Every clock group meets before placement,
hold with ideal clocks included:

.. list-table::
   :header-rows: 1

   * - Clock group
     - Worst setup slack
     - Violating endpoints
     - Path
   * - ``core_clk_0`` to ``core_clk_3`` (2220 ps)
     - +76.3 (core 3), +85.1 (core 2), +88.8 (core 1), +148.3 ps (core 0)
     - 0
     - cores 1 and 3: the periodic-SYNC count ``u_ite.u_filter.evcnt_q`` into a record-buffer
       entry ``u_ite.u_recbuf.mem_q``; cores 0 and 2: the core-domain timestamp receiver
       ``u_ts_sync``, Gray to binary
   * - ``sys_clk`` (2500 ps)
     - +425.3 ps
     - 0
     - the debug authentication's SipHash round, ``u_auth.u_sip.v0_q`` into ``v3_q``
   * - ``trace_clk`` (2500 ps)
     - +402.8 ps
     - 0
     - funnel weight register into a group deficit counter ``u_arb.u_drr_grp.debt_q``
   * - ``tp_clk`` (5000 ps)
     - +1017.5 ps
     - 0
     - trace-port period register into the transmitter's byte count ``u_tx.st_bytes_o``
   * - ``tck`` (20000 ps)
     - +2314.0 ps
     - 0
     - debug-access response data into its TCK register

Hold with ideal clocks: worst +48.7 ps. The core clocks have the least margin, 76.3 ps on
core 3, and these figures are before placement: the wires and buffer trees that placement
adds are still to come, and the core-domain block has not been laid out, so 450 MHz after
layout is not shown by this run. The four cores have the same RTL; their figures differ by
how ABC mapped each copy (see the next section).

Earlier run, before the one SDC: ``make synth`` on the complete first release, main at commit
``0fe262d`` merged with the cross-trigger matrix, run control and power controller as of
commit ``2cd7c15`` (before the power controller's second revision), with the constraint file
that the one SDC replaced (no clock uncertainty, no input drive or output load): about 53
minutes, 864,540 cells (56 integrated clock gates) and 16 macros, 130,880 um^2; every clock
group met (core +155.3 to +239.5 ps, system +495.1 ps, trace +481.6 ps, TCK +2321.3 ps; hold
with ideal clocks +67.2 ps). ABC's period was still taken from the SDC text for that run;
``syn/idl_dts.mk`` now gives it explicitly (2220 ps), which the next section shows does not
change the mapping with the flow's script.

Instruction encoder in the whole design
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The per-unit run of ``idl_ite`` (main, same RTL) had put the same path, the record buffer's
count into a buffer entry, at +612.2 ps. What was compared between the two runs:

* Constraints: none of them enters these paths. Both SDC files time them as core-clock
  register-to-register paths at 2220 ps with ideal clocks and no uncertainty; port delays
  and the crossing exceptions do not apply to them.
* Parameters: the same. ``idl_core_trace`` passes ``RETIRE_WIDTH`` 2 and ``DICT_ENTRIES`` 16
  as the unit run does, so both record buffers have ``8 * RETIRE_WIDTH`` = 16 entries of 196
  bits and three writes a cycle.
* Flow settings: the same ``syn/orfs_asap7.mk`` (flattened synthesis, the flow's ABC speed
  script, the slow-corner libraries, driving cell and load).
* ABC's clock period: the flow takes it from the SDC file with a text pattern (the value of a
  ``set clk_period`` line, else the first ``-period`` argument). ``idl_ite.sdc`` gives
  2220.0; ``idl_dts.sdc`` gives the text ``$core_period``, which the shell expands to nothing,
  so the whole-design run calls ABC without ``-D`` (read from the flow's make variables and
  the generated ``clock_period.txt``). With the flow's speed script this changes nothing:
  Yosys hands ``-D`` to ABC only through the ``{D}`` placeholder of its built-in scripts, and
  the flow's script file has none; a registered 32-bit adder mapped with that script with
  and without ``-D 2220`` gave the same netlist. It is not the cause, but the setting is
  wrong for the whole design.
* The cause: ABC maps the whole flattened netlist in one call and knows no clocks. Every flop
  and port is a path end with the same required time, and the delay-driven mapping and the
  buffering, upsizing and downsizing steps of its script serve the longest paths of the
  netlist; a path that is not among them is mapped and sized for area. The same RTL path
  therefore comes out slower in a larger netlist whose other clock domains (2500 ps, and
  20000 ps for TCK) hold longer logic. Measured with the flow and settings of
  ``make synth-unit`` on ``idl_ite_flat`` beside an unrelated register-to-register multiplier
  on a 2500 ps clock of its own (a wrapper outside the repository), with nothing in the
  encoder changed: with a 32 x 32 multiply (1662 ps) the encoder's worst path grew from
  1588.8 ps to 1825.1 ps (+612.2 ps to +375.9 ps); with a chained multiply of about 2.7 ns
  the same path, record buffer count into a buffer entry, failed by 335.8 ps with 3217
  violating endpoints, the failure of the whole-design run.

So the unit figure was no margin the whole design could rely on: the path had about 1.6 ns
of logic (32 cells from the count through the free count, the overflow exit and restart, the
slot chain, the space check, the packing and the write select) and no longer met 2220 ps
once mapped as one non-critical path among many. The remedy is in the RTL (:doc:`ite`,
Timing), with the stream unchanged: the record buffer registers free-space flags selected
from compares of its count, stage 1 compares the periodic-SYNC count and the OVERFLOW count
against every sum a cycle can reach beside the slot chain and places its entries from the
slots' needs alone, and the register slice registers the drop number before the 32-bit
saturating add of ``ITE_DROP_COUNT``.

Measured by ``make synth-unit UNIT=ite`` (``CONFIG=main``, WC; floorplan figures equal to
the synthesis ones) on commit ``99e6850d7ceed61cb00783b89e15430e193ad6aa`` (before) and on
commit ``c6cb356c6b8f7235a6f500bc0bfadaaa88417285`` (after), with no uncommitted change under
``rtl/``; the paths into given registers were read with OpenSTA on the same netlists:

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells, area
     - 43,323, 6,014.2 um2
     - 43,822, 6,044.6 um2
   * - Worst setup slack
     - +612.2 (count into ``mem_q``)
     - +699.4 (``flush_req_i`` to ``idle_o``, port to port)
   * - Register to register
     - +612.2 (count into ``mem_q``)
     - +983.8 (``evcnt_q`` into ``mem_q``)
   * - From the buffer count or flags
     - +612.2
     - +1096.5 (flags into ``mem_q``), +1285.5 (count)
   * - Into ``drop_cnt_q``
     - +644.1
     - +1437.3
   * - Into the OVERFLOW count ``ovf_cnt_q``
     - +732.5
     - +1013.1
   * - Input to register
     - +993.6
     - +936.7
   * - Hold (ideal clocks), BC setup
     - +97.1, +821.7
     - +97.1, +800.6

The worst path into stage 2 to 4 registers (stage 4's take decision into the compressor) has
+1045.1 ps after the change. In the smallest configuration (``RETIRE_WIDTH`` 1,
``DICT_ENTRIES`` 4), after the change only: 23,811 cells, 3,329.8 um2, worst setup slack
+763.2 ps (``flush_req_i`` to ``idle_o``), register to register +1182.6 ps (``evcnt_q`` into
a buffer entry), input to register +1096.1 ps.

The unit figures do not show how the paths fare inside the whole design, so the wrapper with
the multiplier was run again on the changed RTL (same flow, outside the repository, WC after
synthesis):

.. list-table::
   :header-rows: 1

   * - Beside the encoder
     - Before
     - After
   * - nothing (``make synth-unit``)
     - +612.2 ps
     - +983.8 ps (register to register)
   * - 32 x 32 multiply, 1662 ps
     - +375.9 ps (count into ``mem_q``)
     - +733.0 ps (``evcnt_q`` into ``mem_q``)
   * - chained multiply, about 2.7 ns
     - -335.8 ps, 3217 endpoints (count into ``mem_q``)
     - -85.6 ps, 2823 endpoints (``evcnt_q`` into ``mem_q``)

With the longer neighbour the changed encoder still fails: the path from the periodic-SYNC
count through the slot chain into a buffer entry comes out at 2297 ps in 55 cells, since,
mapped for area, the precomputed sums and compares of the count are built as ripple logic in
series with the chain. That neighbour is harsher than the whole design (the path before the
change reached 2536 ps there against about 2290 ps in the whole design), so whether the
whole design now meets 2220 ps on the core clocks is open until ``make synth`` runs again on
this RTL. If it does not, the next steps are a registered compare of the periodic-SYNC count
(it has to follow a write of ``ITE_SYNC_PERIOD`` in the same cycle as now, so the register
slice would hand over the next period), and, in the flow, timing the whole design after a
setup repair by sizing against the SDC's clocks, as the floorplan step of ``make
synth-unit`` does, rather than straight after ABC's clock-blind mapping.

The whole-design run was not repeated for this change.

Not run
^^^^^^^

* The whole top level ``idl_dts`` and every other unit (timestamp, register fabric, the
  core-domain assembly ``idl_core_trace``: the encoder's message output into the packetizer's
  ``msg_ready_o``, and the FIFO count into ``fifo_free_i``, were not timed together) before
  placement; placement and routing are in the next section.
* Timing of test mode (no scan-mode constraint set exists).
* The units whose tables above predate the reruns (``idl_funnel``, ``idl_pktz``,
  ``idl_sink_sram``, the smallest configuration) were not synthesized again with the clock-gate
  cell body; their figures are from the earlier runs.
* Equivalence checks of the netlists.

Placed and routed units (make pnr)
----------------------------------

``make pnr`` runs the stock OpenROAD flow on ASAP7 from RTL to a routed, extracted layout on
units of a shipped configuration, one after the other, and checks each one's reports:

::

   make pnr [PNR_UNIT="<unit> ..."] [CONFIG=smallest] [PNR_BUILD=build/pnr]
   make -f syn/pnr.mk [PNR_UNIT=...] [NUM_CORES=4] [SNAPSHOT=0]

* ``syn/pnr.mk`` copies ``rtl/`` to ``<build folder>/src`` with the commit and the ``git
  status`` of ``rtl/`` and ``syn/``, then per unit runs the flow's ``finish`` target (synthesis,
  floorplan, placement, clock-tree synthesis, global and detailed routing, fill, extraction
  with OpenRCX and the final report) with ``NUM_CORES`` threads, then ``syn/pnr_sta.tcl`` and
  ``syn/pnr_check.py``. The start and end time of each unit are written beside its reports.
* ``syn/pnr_config.mk`` is the one flow configuration of every unit: ``PNR_UNIT`` selects the
  unit's top, sources, parameters and ABC period from its synthesis configuration
  ``syn/idl_<unit>.mk`` (the same files that ``make synth-unit`` and ``make synth`` read, with
  ``syn/orfs_asap7.mk``: ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, ``CORNERS = WC
  BC`` with ``WC_LIB_FILES`` and ``BC_LIB_FILES`` that add ``ADDITIONAL_LIBS``,
  ``MACRO_PLACE_HALO = 2 2``, an empty ``ADDER_MAP_FILE``, the synthesis bodies of the
  clock-gate wrapper, ``ICGx1_ASAP7_75t_R``, and of the SRAM wrapper, fakeram macros listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``) and the one SDC ``syn/idl_dts.sdc``. On top of
  those it sets what is the same for every unit: timing repair on every violating endpoint
  (``TNS_END_PERCENT = 100``), hold repaired to a 10 ps margin (``HOLD_SLACK_MARGIN``) so that
  the extracted parasitics after routing do not turn a just-met hold path into a violation,
  no metal fill, ``IDL_TIME_SYNC_RESETS = 1`` (the units' synchronous resets are timed,
  see Resets), and ``PRE_CTS_TCL = syn/pnr_clock_ports.tcl``: a gated clock that leaves the
  unit through an output port (the power controller's root gates, ``*_gclk_o``) gets a port
  buffer at placement, and clock-tree synthesis skips a clock net that a buffer already drives,
  which left the flops behind the gate without a tree (1,747 ps slew against the library's
  320 ps in the first routed ``PNR_UNIT=pwr``); the hook removes those port buffers, so the tree
  is built from the gate's output. Core utilization 40 % and the platform's placement density.
* ``syn/pnr_sta.tcl`` reads the final layout ``6_final.odb`` with its extracted parasitics
  ``6_final.spef`` and propagated clocks and writes ``pnr_summary.txt``: the logic cells (tap,
  filler and other physical-only cells apart), macros, cell area, core area and utilization,
  the signal nets with more than one pin and the number of them without a routed wire, the
  number of lines ``check_setup`` lists (unclocked registers, unconstrained endpoints, inputs
  without delay, multiple clocks, combinational loops), and for each corner (WC and BC) and
  each clock the worst setup and hold slack of the paths the clock captures (outputs included)
  with their violating endpoints, and the slew and capacitance violations. ``pnr_sta.rpt``
  holds the worst path of each.
* ``syn/pnr_check.py`` reads ``pnr_summary.txt``, the flow's detailed-route DRC report
  ``5_route_drc.rpt`` and its route log (the two counts must agree), the final report log and
  the elapsed time of every step's log, prints the figures, and fails on a missing report or
  line, a line it cannot parse, a summary of another stage than the final layout, an unrouted
  net, a router DRC violation, a ``check_setup`` finding, a slew or capacitance violation, a
  clock without a setup or hold path, or a negative setup or hold slack at WC or BC.


Results
^^^^^^^

The smallest configuration was synthesized whole by ``make synth CONFIG=smallest`` on main at
commit ``1110ce4fa597c62fe427bb32a2be8c55a30c14ba`` (before the per-domain split; with the
constraint file that this one replaced): 218,823 cells (35,498 flip-flops, 23 integrated clock
gates) and four ``fakeram7_256x32`` macros, 31,385 um2 with the macros (Yosys), 6 min 41 s of
synthesis; every clock group met before placement (worst setup slack core +694.4 ps, system
+643.1 ps, trace +1020.3 ps, TCK +2321.3 ps; hold with ideal clocks +67.2 ps). That is more than
five times the 40,000 cells one layout run takes here in about an hour, so the configuration is
laid out unit by unit. After the per-domain split, ``make synth CONFIG=smallest`` on commit
``a28474b2af57a300f66fe7793a5ecc84ac9ea748`` (the RTL of main with the split and the release-2
ports tied off, and the one SDC of this page): 217,995 cells (23 integrated clock gates) and the
four macros, 31,337 um2, 7 min 4 s of synthesis; every clock group meets before placement,
worst setup slack core +609.1 ps (the core-domain timestamp receiver, Gray to binary), system
+871.8 ps, trace +968.2 ps (the funnel's formatter), TCK +2313.3 ps; ``tp_clk`` has no
constrained path (the trace port is not built, its pins are tied off); hold with ideal clocks
+48.7 ps. The units: the per-domain blocks of ``rtl/top`` (``PNR_UNIT`` default, the
estimated largest first: ``tap_dom``, ``ctrl_dom``, ``core_dom``, ``msink_dom``, ``trace_dom``,
``dbg_dom``; ``core_dom`` and ``tap_dom`` once for all cores and taps).

The per-domain blocks landed while this was being set up; none of them was laid out (see
below). The flow was developed and run on ``idl_ite_flat`` in the smallest configuration
(``RETIRE_WIDTH`` 1, ``DICT_ENTRIES`` 4), the instruction encoder that is the bulk of
``idl_core_dom``: ``make pnr PNR_UNIT=ite PNR_BUILD=<folder>`` with the RTL of commit
``e8c9b3938512fe362fb95d6873b3ecd7b99664d7`` (no change under ``rtl/``) and the flow files and
SDC as committed next in ``11b77af`` (uncommitted when the copy was taken, so the summary says
``clean no``; the later changes to ``syn/idl_dts.sdc`` write the same constraints for this
unit, compared with ``write_sdc``). ``syn/pnr_check.py``: PASS.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``idl_ite_flat`` (smallest)
   * - Cells (logic; tap and fill cells apart), macros
     - 22,941 (3,929 flip-flops, 1 clock gate, 466 clock buffers and inverters, 1,007 timing
       repair buffers), none
   * - Cell area, core area, utilization
     - 3,394.1 um2, 8,343.2 um2, 40.7 %
   * - Signal nets, unrouted
     - 22,638, 0
   * - Router DRC violations (final)
     - 0 (6,793, 980, 679, 21, 0 after the detailed router's iterations)
   * - ``check_setup`` findings, slew and capacitance violations
     - 0, 0, 0
   * - WC setup / hold, ``core_clk`` 2220 ps
     - +420.4 ps / +72.1 ps, no violating endpoint
   * - BC setup / hold
     - +691.2 ps / +21.4 ps, no violating endpoint
   * - Wall time
     - 2 h 12 min (make pnr step; detailed routing 1 h 28 min, global routing 13 min, global
       placement 10 min) on the 8 shared cores with ``NUM_CORES=4``, the machine loaded
       about 20 deep by other builds

The worst setup path after routing runs inside the encoder's compressor, from the run counter
``u_enc.run_cnt_q`` into the message buffer ``u_enc.buf_q``; the worst hold path (BC) from the
address compressor's output register into the encoder's payload register. The clock tree has
466 buffers and inverters. After clock-tree synthesis the largest setup skew the timer reports
is 330 ps (with the 80 ps uncertainty), between a flip-flop at 332 ps of clock latency and the
clock pin of the encoder's clock gate at 78 ps: the gate sits near the root of the tree that it
feeds. The static IR drop of the final report is 0.22 % of the supply (WC).

Per-domain blocks
^^^^^^^^^^^^^^^^^

``make pnr`` on the per-domain blocks of the smallest configuration, each run as ``make -f
syn/pnr.mk PNR_UNIT=<block> SNAPSHOT=0 NUM_CORES=<n>`` on a copy of ``rtl/`` taken at commit
``d3b8cffc475c3e470864574f771a7a3dc0dab216`` (clean, ``src.status`` empty), several blocks at
once on the 8 shared cores (load average 15 to 29 from the other builds). Cells after the
flow's synthesis (``synth_stat.txt``, logic cells):

.. list-table::
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Layout
   * - ``idl_dbg_dom``
     - 1,741
     - routed, ``syn/pnr_check.py``: PASS (below)
   * - ``idl_core_dom`` (``RETIRE_WIDTH`` 1)
     - 38,905
     - placed, clock tree and global route done; detailed routing was stopped by the
       machine's out-of-memory killer after 58 min (10.3 GB, at 60 % of the first
       iteration) while other builds ran: not routed
   * - ``idl_msink_dom``
     - 34,037
     - placed, clock tree and global route done; stopped in the second iteration of
       detailed routing (3,800 violations left at 60 % of it) for lack of time: not routed
   * - ``idl_trace_dom``
     - 26,811
     - placed and globally routed; stopped in detailed routing to leave memory to the test
       run: not routed
   * - ``idl_tap_dom``
     - 87,793
     - past 40,000 cells: to be laid out as its units (capture and tracker, bus encoder,
       monitor, packetizer, FIFO); not run
   * - ``idl_ctrl_dom``
     - 54,901
     - past 40,000 cells: to be laid out as its units (trigger unit, cross-trigger hub, power
       controller, authentication, register top and system source); see below

``idl_dbg_dom`` (TAP, debug-access port and its frame), ``NUM_CORES=1``, 38 min: 1,812 logic cells, 289.6 um2 of cells in 677.4 um2 of core (42.7 %), 1,814
signal nets, none unrouted, no router DRC violation, no ``check_setup`` finding, no slew or
capacitance violation. Worst slack (setup / hold): WC ``tck`` (20,000 ps) +1,683.2 / +47.0
ps, WC ``sys_clk`` (2,500 ps) +566.2 / +65.3 ps, BC ``tck`` +1,718.3 / +10.6 ps, BC
``sys_clk`` +763.0 / +25.3 ps; no violating endpoint.

Units of ``idl_ctrl_dom``, on a copy of ``rtl/`` at commit
``ea2e8cb9855d824f1ef2325a8a8764aae0925796`` (after the power controller's split), with the
constraints of that time: ``make pnr PNR_UNIT=pwr`` stopped in clock-tree synthesis (hold
repair at the resizer's buffer limit, ``RSZ-0060``, -757 ps at the first flop of a
synchronizer of the power controller's event counters, a crossing whose hold the constraints
then checked); ``PNR_UNIT=pktz`` and ``PNR_UNIT=auth`` reached detailed routing and were
stopped to leave memory to the test run. The register top and the system source have no
flat-port top of their own, so they cannot be laid out as units.

With hold waived between the asynchronous groups (Clock-domain crossings) and the trace-domain
block's port clocks declared, on a copy of ``rtl/`` at commit
``0ae58c96f60a84bd1cdb22f0eb554156ab4521fa`` (clean), several runs at once on the 8 shared
cores:

* ``idl_dbg_dom`` (``NUM_CORES=1``, 57 min): ``syn/pnr_check.py`` PASS with the figures above
  (1,812 cells; WC ``tck`` +1,683.2 / +47.0 ps, WC ``sys_clk`` +566.2 / +65.3 ps, BC ``tck``
  +1,718.3 / +10.6 ps, BC ``sys_clk`` +763.0 / +25.3 ps). None of its RTL (``idl_dap``,
  ``idl_jtag_tap``, ``idl_dap_regs``, ``idl_cdc_req_ack``, ``idl_sync_2ff``, ``idl_rst_sync``)
  changed after that commit.
* ``PNR_UNIT=pwr`` (``NUM_CORES=1``, 1 h 25 min): clock-tree synthesis passed (the hold on
  the crossings is waived), every net routed, no router DRC violation, setup and hold met at
  both corners, but ``syn/pnr_check.py`` FAIL on 198 slew violations and 1 capacitance
  violation: the flops behind the system root gate had no clock tree (1,747 ps slew, the
  gate's output net 116 fF against 46 fF), since the gate's output port had a port buffer and
  clock-tree synthesis skipped that net. With ``syn/pnr_clock_ports.tcl`` run from the same
  placement (clock-tree synthesis onwards): PASS, 1,819 logic cells, worst setup +739.0 ps
  (WC ``core_clk``), worst hold +24.5 ps (BC ``sys_clk``).
* ``idl_trace_dom`` (``NUM_CORES=2``): placed; the clock tree now has the port domain's
  clocks (``tp_rgclk_i`` 50 sinks, ``tp_gclk_i`` 242 sinks); globally routed; detailed
  routing was stopped in its second iteration (6,591 violations at 10 % of it) after 2 h 20
  min, to leave memory to a test run. Not routed; its RTL changed after the commit (the
  funnel's flush, the dual-clock FIFO, the trace port's status).

On a copy of ``rtl/`` at commit ``38dc64cc8c104f14baed73275a1ec45ebdd559d3`` (clean; the power
controller as repaired, with the port-buffer hook): ``PNR_UNIT=pwr`` (``NUM_CORES=2``, 28
min): PASS: 1,857 logic cells, 314.7 um2 in a core of 723.2 um2 (43.5 %), 1,830 signal nets,
none unrouted, no router DRC violation, no ``check_setup`` finding, slew or capacitance
violation; worst slack (setup / hold) WC ``trace_clk`` +1,017.1 / +72.1 ps, ``sys_clk`` +875.2
/ +65.5 ps, ``core_clk`` +743.8 / +73.8 ps; BC ``trace_clk`` +1,363.7 / +28.7 ps, ``sys_clk``
+898.7 / +23.8 ps, ``core_clk`` +778.3 / +26.9 ps. The power controller's RTL did not change
after that commit.

With the funnel's power-controller status and the power controller's flush again from it, on
a copy of ``rtl/`` at commit ``494fb53d2b42fe4dffafc36d73046d72161aa4e5`` (clean; the RTL of
every block below is unchanged after it), several runs at once on the 8 shared cores:

* ``idl_trace_dom`` (``NUM_CORES=2``, 2 h 46 min, detailed routing 1 h 50 min): PASS: 26,106
  logic cells and the four macros, 5,047.4 um2 in a core of 12,458.6 um2 (40.5 %), 26,097
  signal nets, none unrouted, no router DRC violation, no ``check_setup`` finding, slew or
  capacitance violation. Worst slack (setup / hold), WC: ``trace_clk`` +122.7 / +50.0 ps,
  ``trace_gclk`` +544.5 / +66.7 ps, ``sink_gclk`` +1,049.7 / +80.3 ps, ``sys_clk`` +908.0 /
  +75.6 ps, ``tp_clk`` +2,991.1 / +51.9 ps, ``tp_rgclk`` +2,218.5 / +81.8 ps, ``tp_gclk``
  +1,359.2 / +65.3 ps; BC: ``trace_clk`` +557.2 / +11.3 ps, ``trace_gclk`` +1,197.8 / +21.3
  ps, ``sink_gclk`` +1,421.2 / +13.8 ps, ``sys_clk`` +1,325.5 / +29.7 ps, ``tp_clk`` +3,195.7 /
  +11.9 ps, ``tp_rgclk`` +2,371.0 / +27.9 ps, ``tp_gclk`` +1,947.8 / +17.6 ps.
* ``PNR_UNIT=pwr`` (``NUM_CORES=1``, 31 min): PASS: 1,890 logic cells, 314.3 um2 in a core
  of 731.9 um2 (42.9 %), 1,865 signal nets, none unrouted, no router DRC violation, no
  ``check_setup`` finding, slew or capacitance violation; worst slack (setup / hold) WC
  ``trace_clk`` +976.4 / +72.9 ps, ``sys_clk`` +875.5 / +65.3 ps, ``core_clk`` +740.9 / +74.8
  ps; BC ``trace_clk`` +1,347.0 / +26.9 ps, ``sys_clk`` +898.9 / +23.0 ps, ``core_clk`` +777.1
  / +26.8 ps.

On copies of ``rtl/`` at commits whose RTL of the unit is that of ``494fb53`` (the changes
after them are outside these units):

* ``PNR_UNIT=ctm`` on ``090ed4e`` (``NUM_CORES=1``, 29 min; its flow configuration now reads
  the common cells, without which slang could not elaborate it): PASS: 1,123 logic cells,
  153.8 um2 in a core of 371.6 um2 (41.4 %), 1,158 signal nets, none unrouted, no router DRC
  violation, no ``check_setup`` finding, slew or capacitance violation; worst slack WC
  ``sys_clk`` +455.1 / +71.1 ps, BC +711.6 / +25.6 ps.
* ``PNR_UNIT=pktz`` on ``090ed4e`` (``NUM_CORES=1``, 1 h 36 min; the packetizer, a unit of
  ``idl_core_dom`` and of ``idl_tap_dom``): PASS: 5,552 logic cells, 750.5 um2 in a core of
  1,810.6 um2 (41.4 %), 5,799 signal nets, none unrouted, no router DRC violation, no
  ``check_setup`` finding, slew or capacitance violation; worst slack WC ``core_clk`` +401.6 /
  +83.9 ps, BC +622.5 / +31.4 ps.
* ``PNR_UNIT=fifo_async`` on ``090ed4e`` (``NUM_CORES=1``, 1 h 28 min; the dual-clock FIFO
  of a source link, in ``idl_core_dom`` and ``idl_tap_dom``): PASS: 8,943 logic cells,
  1,177.9 um2 in a core of 2,904.3 um2 (40.6 %), 8,835 signal nets, none unrouted, no router
  DRC violation, no ``check_setup`` finding, slew or capacitance violation; worst slack WC
  ``core_clk`` +921.7 / +76.0 ps, ``trace_clk`` +881.0 / +74.4 ps; BC ``core_clk`` +1,221.9 /
  +29.4 ps, ``trace_clk`` +1,314.7 / +26.4 ps. The performance monitor ``pmu`` and the
  tracker ``axi_tracker`` queued behind it had not finished at the stop.
* ``PNR_UNIT=auth`` on ``eec4629`` (``NUM_CORES=2``): ``syn/pnr_check.py`` printed PASS; its
  build folder was removed afterwards by mistake, before its figures were written down, so
  none are given here.
* ``idl_core_dom`` on ``eec4629`` (``NUM_CORES=3``): placed, clock tree and global route
  made; detailed routing was ended by the out-of-memory killer in its first optimization
  iteration (14.2 GB peak, 1 h 22 min) while the other layouts ran. This is its second
  attempt (the first, on ``d3b8cff``, ended the same way at 10.3 GB): not routed.
* ``PNR_UNIT=trig`` on ``090ed4e``: stopped in detailed routing (5.2 GB) to leave memory to
  the trace-domain block; the bus encoder ``bte`` queued behind it did not run.
* Not run in this round: ``idl_msink_dom`` (34,037 cells, memory and time).

With the usable funnel inputs (the power controller waits only for the sources of inputs a
flush can reach; a quiesced core's input is not usable for any flush), the two-stage timestamp
receiver and the 20-edge gate return, several runs at once on the 8 shared cores (copies of
``rtl/`` clean, ``src.status`` empty):

* ``idl_trace_dom`` on ``4c997ee`` (``NUM_CORES=4``, 1 h 11 min, detailed routing 33 min and
  9.6 GB): PASS: 26,449 logic cells and the four macros, 5,075.7 um2 in a core of 12,512.9
  um2 (40.6 %), 26,435 signal nets, none unrouted, no router DRC violation, no ``check_setup``
  finding, slew or capacitance violation. Worst slack (setup / hold), WC: ``trace_clk``
  +124.1 / +49.4 ps, ``trace_gclk`` +673.4 / +71.4 ps, ``sink_gclk`` +1,039.4 / +81.3 ps,
  ``sys_clk`` +1,083.9 / +77.0 ps, ``tp_clk`` +2,959.3 / +49.7 ps, ``tp_rgclk`` +2,223.3 /
  +81.3 ps, ``tp_gclk`` +1,316.2 / +66.2 ps; BC: ``trace_clk`` +551.1 / +11.2 ps,
  ``trace_gclk`` +1,251.3 / +24.0 ps, ``sink_gclk`` +1,409.8 / +11.2 ps, ``sys_clk``
  +1,413.8 / +27.5 ps, ``tp_clk`` +3,176.7 / +11.1 ps, ``tp_rgclk`` +2,369.6 / +28.3 ps,
  ``tp_gclk`` +1,963.3 / +17.8 ps. The block's RTL changed after that commit in comments and in one named signal of the funnel
  (``core_off``, the per-input copy of ``pwr_core_off_i`` that two expressions had each
  written out), with the same logic.
* ``PNR_UNIT=pwr`` on ``4c997ee`` (``NUM_CORES=1``, 37 min): PASS: 1,893 logic cells, 317.5
  um2 in a core of 734.8 um2 (43.2 %), 1,871 signal nets, none unrouted, no router DRC
  violation, no ``check_setup`` finding, slew or capacitance violation; worst slack (setup /
  hold) WC ``trace_clk`` +941.1 / +69.7 ps, ``sys_clk`` +874.6 / +70.9 ps, ``core_clk`` +743.5
  / +74.7 ps; BC ``trace_clk`` +1,330.7 / +24.7 ps, ``sys_clk`` +898.5 / +25.0 ps,
  ``core_clk`` +778.2 / +27.1 ps. Its RTL is unchanged after that commit.
* ``PNR_UNIT=ts_sync`` on ``6f4b226`` (``NUM_CORES=1``, 17 min; the core domain's unit whose
  RTL changed): PASS: 786 logic cells, 134.4 um2 in a core of 304.2 um2 (44.2 %), 804 signal
  nets, none unrouted, no router DRC violation, no ``check_setup`` finding, slew or
  capacitance violation; worst slack WC ``core_clk`` +1,195.0 / +72.6 ps, BC +1,347.5 / +26.4
  ps. After that commit the receiver gained an elaboration check and its package constants
  moved to ``idl_pkg``, with the same values. The first run of it, on ``2de7245``, failed
  ``syn/pnr_check.py`` on 48 ``check_setup`` lines: the SDC gave the Gray bus of a ``cross:``
  rule no input delay; the SDC now gives it a nominal one with no hold check (Clock-domain
  crossings).
* ``PNR_UNIT=auth`` on ``eb56f30`` (``NUM_CORES=2``, 34 min; its RTL unchanged since
  ``eec4629``, whose run's figures were lost): PASS: 8,048 logic cells, 1,086.1 um2 in a core
  of 2,695.8 um2 (40.3 %), 8,200 signal nets, none unrouted, no router DRC violation, no
  ``check_setup`` finding, slew or capacitance violation; worst slack WC ``sys_clk`` +842.6 /
  +76.1 ps, BC +884.6 / +27.6 ps.
* ``idl_msink_dom`` on ``eb56f30`` (``NUM_CORES=2``): placed, clock tree and global route
  made; detailed routing was ended by the out-of-memory killer in its first optimization
  iteration (10.0 GB, 5,735 violations after the initial pass) while the trace-domain block
  routed beside it: not routed. Run again on the same commit once that block had finished
  (``NUM_CORES=4``, 1 h 17 min): PASS: 32,278 logic cells, 4,648.9 um2 in a core of 11,455.0
  um2 (40.6 %), 31,718 signal nets, none unrouted, no router DRC violation, no
  ``check_setup`` finding, slew or capacitance violation; worst slack WC ``sys_clk`` +541.1 /
  +66.6 ps, BC +861.1 / +20.0 ps.
* ``PNR_UNIT=pmu`` (``NUM_CORES=2``): stopped in detailed routing (5.5 GB, 3,491 violations at
  50 % of the first pass) to leave memory to the trace-domain block; run again on ``eb56f30``
  (``NUM_CORES=2``, 1 h 10 min): PASS: 15,326 logic cells, 2,190.5 um2 in a core of 5,521.1
  um2 (39.7 %), 15,358 signal nets, none unrouted, no router DRC violation, no
  ``check_setup`` finding, slew or capacitance violation; worst slack WC ``sys_clk`` +851.0 /
  +81.0 ps, BC +1,281.5 / +28.7 ps. ``PNR_UNIT=bte``: the
  flow's synthesis gives 50,306 cells, past the 40,000 that one layout run here takes, so it
  is to be laid out as its stages, which have no flat-port tops yet: not laid out.


Netlist simulation (make netlist-sim)
-------------------------------------

``make netlist-sim`` (``syn/netlist_sim.mk``) simulates the synthesized netlist of the whole
design in the smallest configuration, by default the result of ``make synth CONFIG=smallest``
(``build/syn_dts/results/asap7/idl_dts/smallest/1_2_yosys.v``; ``NETLIST=`` names another).
The fakeram macros are simulated by the project's own models (``dv/netlist``:
``idl_fakeram_sp_model`` behind ``fakeram7_256x32`` and ``fakeram_256x64``). The platform's
fakeram models are not used: their write ORs the data into the stored word, and their output
is X in every cycle the macro is not enabled. The project's model writes the word, reads the
addressed word one cycle after a read, holds its output while not enabled, has an X output
after a write (what a single-port macro drives then is not specified, so nothing may rely on
it), and turns the whole array to X on an X address, write enable or chip enable. A missing
netlist, Liberty file, cell model or tool fails the target. Three checks, in this order:

* ``reset`` (Icarus 13), on the platform's cell models
  (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v`` files and ``empty.v``:
  UDPs and specify blocks, flip-flops and latches start at X). ``syn/netlist_reset_tb.py``
  writes a bench from the netlist's port list. The bench runs every clock at its period from
  time 0, holds ``rst_ni`` and ``jtag_trst_ni`` low for 16 system cycles and then releases
  them, and holds every other input at an idle value from time 0 (0, or 1 for the active-low
  inputs and for ``jtag_tms_i``). From 64 system cycles after the release it checks every
  output bit at each falling edge of the system clock for 64 cycles; an X or Z fails the run.
  A payload output is checked only while it is qualified: the AXI address and write-data
  fields of the memory sink's master while their valid is high, the APB read data and error
  during an access (neither happens in the idle bench); the payload bits that are X while not
  qualified are listed.
* ``cells`` (``dv/netlist/cell_check.py``, Yosys and Icarus): for every cell type that the
  netlist instantiates, the model that the kernel check simulates (below) beside the
  platform's model of the cell, on the same inputs. A cell without state gets every input
  combination, and the two outputs must be equal and known for each. A flip-flop, latch or
  clock gate gets 4000 clock edges of random inputs, changed away from the clock edges (the
  asynchronous reset and set asserted in one change of eight), and its outputs are compared
  four times a cycle wherever the platform model's output is known; a difference, or an X in
  the compared model where the platform model is known, fails, and so does a cell with state
  with fewer than 1000 known comparisons. Three planted faults, each in a copy, failed the
  check: in the clock-gate model the latch open while the clock is high, or the scan enable
  dropped; in the Liberty file of the simple cells the function of ``AND2x2`` made an OR.
* ``kernel`` (Verilator 5.052). Verilator elaborates the platform's cell models very slowly at
  this size (it had not finished a 218,823-cell netlist in 2 h 10 min), so the netlist is
  first made into one flat module of generic gates, flip-flops and latches: Yosys reads the
  clock-gate model ``dv/netlist/ICGx1_ASAP7_75t_R.sv``, then the five Liberty files of the
  cells that the flow maps to (``asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS``) with
  ``read_liberty`` without ``-lib``, which builds each cell from its ``function``, ``ff`` and
  ``latch`` groups and keeps the clock-gate model already read (``-nooverwrite``), the two
  fakeram Liberty files with ``-lib`` (black boxes, so the macros stay instances of the
  project's models), then the netlist, ``hierarchy -check -top idl_dts``, ``flatten``,
  ``opt_clean -purge`` (the unused inverted state copies that ``read_liberty`` makes of every
  flip-flop and latch, and unused wires), a check that no library cell is left, and
  ``write_verilog -noattr`` (``<build folder>/idl_dts_flat.v``). ``tb_dts`` is built with that
  module in place of the RTL of ``idl_dts`` (``IDL_NETLIST``: the bench's hierarchical taps
  into the RTL, the checkers bound to RTL units, the gated-clock monitors, the funnel
  recorder, the trace-port gap count and the hooks of the monitor and cross-trigger tests are
  left out, and the time base's count runs on the ungated trace clock; the netlist has no RTL
  hierarchy), and runs the kernel test of ``top_kernels_s`` on the programs of ``NL_PROGS``
  (default ``crc32``) with ``+NO_TAP``: the sink's stream is decoded and each core's pc
  sequence rebuilt from it must equal the program's commit log, with no OVERFLOW. Without the
  message tap the packet-by-packet comparison with the encoder's messages and the reference
  model (``check_models``) and the first-timestamp check are not made. Random initial state
  (``+verilator+rand+reset+2``, seed 1).

What the models do:

* The clock gate ``ICGx1_ASAP7_75t_R`` (the body of ``idl_clk_gate`` in synthesis, 30 in the
  smallest netlist) has its state in a Liberty ``statetable``, which ``read_liberty`` does not
  read: it skips every ICG cell, so the flat step would fail on any but the one modelled.
  ``dv/netlist/ICGx1_ASAP7_75t_R.sv`` is the statetable and the platform model: a latch
  transparent while the clock is low holds ``ENA | SE``, ``GCLK`` is the clock and the latch.
* Flip-flops with an asynchronous reset: the 12 ``DFFASRHQNx1_ASAP7_75t_R`` of the netlist,
  the two flops of each of the six reset synchronizers (``idl_rst_sync``: core, system, TCK,
  TCK into system, trace, trace port), with the set input tied inactive. Their Liberty model
  is a flip-flop with asynchronous set and reset (``$_DFFSR_``). The 2
  ``DFFLQx4_ASAP7_75t_R`` are the TAP's ``TDO`` and output-enable registers on the falling
  edge of TCK. Every other flip-flop is a ``DFFHQx4_ASAP7_75t_R`` (38,620); no latch cell.
* X: the platform's models start at X and keep X where their UDPs cannot decide, which the
  reset check uses. The flat module has no X in Verilator (two-state): every flip-flop and
  latch starts at a random value (``+verilator+rand+reset+2``), so the kernel check runs from
  one random state, not from all of them, and an output that only X-propagation would show
  as unknown is not found by it. The cell check compares the two models only where the
  platform model is known.

Results
^^^^^^^

With the two-stage timestamp receiver and the usable funnel inputs: ``make synth``
(``CONFIG=main``) on commit ``ef56cbf364915052d36c692cb61b1871a0e1a0da`` (clean; 1 h 58 min of
synthesis at low priority beside the layouts, 4.2 GB peak): 968,122 cells (70 integrated
clock gates) and 16 macros, every clock group met before placement: worst setup slack core
+274.1, +210.6, +202.4 and +197.3 ps (cores 0 to 3), each from the instruction encoder's
filter event counter into its record buffer (``u_ite.u_filter.evcnt_q`` to
``u_ite.u_recbuf.mem_q``), no longer in the receiver; system +486.8 ps, trace +481.1 ps (the
funnel's flush hold into a group debt of its arbiter), ``tp_clk`` +1,053.3 ps, TCK +2,314.0
ps; hold with ideal clocks +48.7 ps. The RTL changes after that commit (a quiesced core's
input not usable for any flush in ``idl_funnel_flush``, the 20-edge gate return in
``idl_pwr_core``, an elaboration check in ``idl_ts_sync``) were not synthesized whole in main.
``make synth CONFIG=smallest`` on commit ``eb56f30829906e1f847e3b97f96846fec19b0181`` (clean,
the final RTL): 262,425 cells (30 integrated clock gates) and the four macros, every clock
group met (core +793.1 ps, from the encoder's filter into its record buffer; system +1,041.2
ps, trace +1,092.8 ps, ``tp_clk`` +1,388.2 ps, TCK +2,314.0 ps; hold with ideal clocks +48.7
ps); ``make netlist-sim`` on that netlist passed all three checks: ``reset``, ``cells`` (53 cell
types, 4 with state, no difference) and ``kernel`` (``crc32``: 64,691 pcs driven and 64,691
rebuilt in one segment, 68 packets, 1,604 records, 0 OVERFLOW).

With the funnel's power-controller status (commit
``494fb53d2b42fe4dffafc36d73046d72161aa4e5``, clean): ``make synth CONFIG=smallest``: 257,865
cells (30 integrated clock gates) and the four macros, every clock group met before placement
(worst setup slack core +507.2 ps, system +749.8 ps, trace +948.6 ps, ``tp_clk`` +1,287.9 ps,
TCK +2,314.0 ps; hold with ideal clocks +48.7 ps); ``make netlist-sim`` on that netlist passed
all three checks: ``reset``, ``cells`` (56 cell types, 4 with state, no difference) and
``kernel`` (``crc32``: 64,691 pcs driven and 64,691 rebuilt in one segment, 68 packets, 1,604
records, 0 OVERFLOW). ``make synth`` (``CONFIG=main``) on the same commit (1 h 9 min of synthesis beside the
layouts): 967,759 cells (70 integrated clock gates) and 16 macros; the core clocks are missed
before placement: worst setup slack core -51.7, -54.5, -66.7 and -47.7 ps (cores 0 to 3; 2,
852, 2,132 and 1,142 violating endpoints), each worst path the Gray-to-binary conversion of
the core's timestamp receiver (``u_ts_sync``, from the synchronized Gray bit 47 to binary bit
0); system +237.6 ps, trace +181.7 ps, ``tp_clk`` +1,027.6 ps, TCK +2,314.0 ps; hold with
ideal clocks +48.7 ps. The receiver's RTL is the same as on ``38dc64c`` below, where the same
target met the core clocks at +86.8 ps; against that run the core, system and trace clocks lost
150 to 175 ps each (``tp_clk`` 34 ps), those whose logic did not change too, so the loss is in
the mapping of the whole flat design, not in a changed path. Listed as missed (:doc:`known_issues`).

Before it, on the repaired tree: ``make synth`` (``CONFIG=main``) on commit
``38dc64cc8c104f14baed73275a1ec45ebdd559d3`` (clean), beside other runs at low priority (about
1 h 52 min, 1 h 25 min of it in ABC): 965,192 cells (70 integrated clock gates) and 16 macros,
every clock group met before placement: worst setup slack core +99.8, +86.8, +122.7 and
+124.4 ps (cores 0 to 3), system +410.6 ps, trace +348.7 ps, ``tp_clk`` +1,061.2 ps, TCK
+2,314.0 ps; hold with ideal clocks +48.7 ps. ``make synth CONFIG=smallest`` on commit
``38dc64cc8c104f14baed73275a1ec45ebdd559d3`` (clean): 260,033 cells (30 integrated clock
gates) and four ``fakeram7_256x32`` macros, every clock group met before placement (worst
setup slack core +548.3 ps, system +810.3 ps, trace +929.2 ps, ``tp_clk`` +1,074.9 ps, TCK
+2,314.0 ps; hold with ideal clocks +48.7 ps), about 26 min on the shared machine; then ``make
netlist-sim`` on that netlist passed all three checks in about 22 min: ``reset``, ``cells``
(53 cell types, 4 with state, no difference) and ``kernel`` (``crc32``: 64,691 pcs driven and
64,691 rebuilt in one segment, 68 packets, 1,604 records, 0 OVERFLOW). The paragraphs below
are the record of the first run of the target.

``make netlist-sim`` on the netlist of ``make synth CONFIG=smallest`` on commit
``40fe4b9ac4d4e4b5d2727399d80917516a607a6c`` (main, no uncommitted change under ``rtl/``),
with the flow on the shared machine: 243,559 cells (30 integrated clock gates), four
``fakeram7_256x32`` macros, 45 MB of Verilog; 13 min 26 s of ``make synth`` (1.4 GB peak for
one process). Each check was run as its own step of ``syn/netlist_sim.mk``, timed with
``/usr/bin/time`` (peak memory of the step's largest process, or of the whole step where
given):

.. list-table::
   :header-rows: 1

   * - Check or step
     - Result
     - Wall time, memory
   * - ``reset`` (platform cell models)
     - passed: 51 output ports, 3,264 output checks over 64 cycles, none X or Z; the eight
       payload outputs of the memory sink's AXI master (``m_axi_awaddr_o``, four of the
       eight bits of ``m_axi_awlen_o``, ``m_axi_awcache_o``, ``m_axi_awprot_o``,
       ``m_axi_awqos_o``, ``m_axi_wdata_o``, four of the eight bits of ``m_axi_wstrb_o``,
       ``m_axi_wlast_o``) are X while their valid is low (datapath registers with enables and
       no reset, loaded when a burst is issued)
     - 1 min 50 s, 2.5 GB
   * - ``cells``
     - passed: 54 cell types; 50 without state, every input combination equal and known; 4
       with state (``DFFHQx4``, ``DFFASRHQNx1``, ``DFFLQx4``, ``ICGx1``), about 8,000 known
       comparisons each, no difference
     - 6 s, 0.1 GB
   * - flat step (Yosys)
     - 524,352 generic cells: 250,987 AND, 139,227 OR, 95,398 NOT, 12 AND-NOT, 38,622
       flip-flops, 12 flip-flops with asynchronous set and reset, 30 latches with their AND
       and OR (the clock gates), 4 macro instances; 43 MB of Verilog
     - 2 min 34 s, 2.7 GB
   * - ``kernel``: Verilator
     - 1 module built like RTL
     - 4 min 19 s, 2.8 GB
   * - ``kernel``: C++ compile (``NL_JOBS=2``, ``-O1``)
     - 8 output groups
     - about 14 min 50 s, 1.5 GB for the two compilers
   * - ``kernel``: run
     - passed: ``crc32``, 64,691 pcs driven and 64,691 rebuilt from the sink's stream in one
       segment, 68 packets, 1,604 records, 0 OVERFLOW, 2,144 sink bytes, 0.264 bits per
       retired instruction
     - 14.2 s (168 us simulated), 34 MB

The whole ``kernel`` target (flat step already made) took 19 min 51 s. Then ``make
netlist-sim NL_BUILD=<a new folder>`` ran the three checks end to end on the same netlist and
passed, with the same results, in 25 min 30 s (reset 1 min 6 s, cells 3 s, flat step 1 min
41 s, Verilator 4 min 41 s, C++ 17 min 25 s, run 23 s), 2.9 GB at most for one process, on
the machine loaded about 28 deep by other builds.

Besides the target, the flat module was run through the ``reset`` check too (Icarus,
``NETLIST=<build folder>/idl_dts_flat.v``): not completed: Icarus's compiler was
still elaborating the 524,352-cell module after 29 minutes (1.5 GB, no output) and was
stopped; that comparison was not made.

The RTL of the same commit, in the bench of ``top_kernels_s`` (the build of
``python3 dv/run_tests.py --lists dv/tb/tests.list --filter '^top_kernels_s$' --coverage``,
which passed on all seven programs) run with the plusargs of the kernel check (``+PROGS=crc32
+NO_TAP``, seed 1), printed the same summary as the netlist: the same counts of pcs, packets
and records (1,052 hits, 29 misses, 523 repeats), 2,144 sink bytes in 3 sync frames and 5
chunks, 14 APB writes and 576 reads with 8,167 wait cycles, and the end of the run at
168 us. The sink's bytes themselves were not compared (the bench prints them only on a
failure).

Earlier runs: on the netlist of commit ``1110ce4fa597c62fe427bb32a2be8c55a30c14ba`` (before
the per-domain split) ``reset`` passed with 43 output ports, and the same bench with
``rst_ni`` never driven low (a copy, not a switch in the product) failed with 15 control
outputs X (``apb_pready_o``, the Q-Channel outputs, the three interrupts, the AXI valids,
the run-control requests), so the check does see an output left at X; on commit
``a28474b2af57a300f66fe7793a5ecc84ac9ea748`` it passed with 51 output ports. The kernel check
on the platform's cell models (Verilator) was stopped there after 2 h 10 min of elaboration.
Icarus cannot build ``tb_dts`` (classes, virtual interfaces, concurrent assertions).
