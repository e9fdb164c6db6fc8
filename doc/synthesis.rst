Synthesis constraints
=====================

``syn/idl_dts.sdc`` holds the functional-mode timing constraints of ``idl_dts`` for the
OpenROAD flow on ASAP7. It is written in OpenSTA's SDC dialect, in picoseconds (the time unit
of the ASAP7 libraries), and reads the number of cores and retirement slots from the
netlist's ports, so one file serves every configuration. This page says what it assumes.

Clocks
------

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``core_clk_<i>`` (one per core)
     - ``core_clk_i[i]``
     - 2220 ps (450 MHz)
   * - ``sys_clk``
     - ``sys_clk_i``
     - 2500 ps (400 MHz)
   * - ``trace_clk``
     - ``trace_clk_i``
     - 2500 ps (400 MHz)
   * - ``tck``
     - ``jtag_tck_i``
     - 20000 ps (50 MHz)

No clock uncertainty, latency or transition is set; clock-tree synthesis and the flow's
propagated clocks supply them. The clock gates (``idl_clk_gate``) pass their clock through, so
no generated clock is declared; the gating check on their enable is inferred by the timer.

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

The pairs are core ``i`` to and from trace (FIFO words and pointers, timestamp, flush), system
to and from core ``i`` (register bridge), system to and from trace (register bridge, sink
threshold), and system to and from TCK (the debug-access port).

Resets, asynchronous inputs and DFT
-----------------------------------

* ``rst_ni`` and ``jtag_trst_ni`` are false paths: they assert asynchronously at the reset
  synchronizer flops and are released through them; recovery and removal on those flops come
  from the library arcs.
* ``core_qreq_ni`` and ``sys_qreq_ni`` are asynchronous Q-Channel requests into a two-flop
  synchronizer: false paths.
* ``dft_scan_en_i`` and ``dft_test_mode_i`` are held at 0 by ``set_case_analysis``: these are
  functional-mode constraints. Scan shift and the reset-synchronizer bypass need a separate
  test-mode constraint set, which is not written yet.

Port delays
-----------

Every input and output except the four clocks has a delay of 30 % of its clock's period
(``io_fraction``): the SoC's logic and wires take at most that share on the far side of the
port, and the block meets the remaining 70 % inside. The clock of a port is the domain given in
:doc:`integration`:

* core ``i``: its retirement slots (``rt_*_i`` bits of core ``i``), ``rc_halted_i[i]``,
  ``rc_running_i[i]``, ``rc_halt_req_o[i]``, ``rc_resume_req_o[i]``, ``rc_step_o[i]``;
* TCK: ``jtag_tms_i``, ``jtag_tdi_i``, ``jtag_trst_ni``, ``jtag_tdo_o``, ``jtag_tdo_oe_o``
  (TDO launches on the falling edge, so it has half a TCK period less inside the block);
* system: every other port, including the asynchronous ones above, which carry a nominal delay
  only so that no port is left unconstrained.

What was run
------------

The SDC was read by OpenSTA 3.1.0 against port-only netlists of both shipped configurations
(every cell removed), with no error; the written-back constraints give a delay on every
non-clock port bit (2338 bits in main, 823 in smallest), four or one core clocks, and one
max-delay per crossing clock pair. On a two-flop netlist, the combination of an asynchronous
group with ``-allow_paths`` and a clock-to-clock ``set_max_delay -ignore_clock_latency`` was
checked to time the crossing against the max-delay value. Synthesis, placement and timing of
the whole design with this file were not run; single units were synthesized and timed on
their own (next section).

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

Settings (``syn/orfs_asap7.mk``, ``syn/idl_<unit>.mk`` and ``syn/idl_<unit>.sdc``):

* ASAP7 RVT standard cells, NLDM. WC is the SS library at 0.63 V and 100 C, used for mapping
  and as the figure of record; BC is the FF library at 0.77 V and 25 C.
* ``idl_ite`` and ``idl_pktz`` on the core clock, 2220 ps; ``idl_funnel`` and
  ``idl_sink_sram`` on the trace clock, 2500 ps; ``idl_fifo_async`` and ``fifo_funnel`` on both,
  declared asynchronous with ``-allow_paths`` and a datapath-only max-delay of 2220 ps between
  them in each direction, as in ``idl_dts.sdc``. Ideal clocks (no clock tree), no uncertainty.
* Every non-clock input and output has a delay of 30 % of the period, the ``io_fraction`` of
  ``idl_dts.sdc``: a path from an input of the unit to one of its outputs has 40 % of the
  period inside the unit.
* ``rst_ni`` (both resets in the two-clock units) is a false path: the synchronous reset reaches
  every control register and is buffered only at placement, so its unbuffered net says nothing
  before then. ``scan_en_i`` of ``idl_ite`` is held at 0 (functional mode).
* No driving cell on inputs, no load on outputs and no wire parasitics (nothing is placed):
  delays come from the cells and their pin loads only.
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
  575 cells, +1689.8 ps. A 48-bit Gray-to-binary conversion takes about 550 ps at the slow
  corner, so both cells convert in one stage (:doc:`common_cells`).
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

``make synth`` was run a third time on the complete first release: main at commit
``0fe262d`` (with the encoder change of the next section) merged with the cross-trigger
matrix, run control and power controller as of commit ``2cd7c15``, before the power
controller's second revision (the flush crossing that carries the SYNC choice with the pulse,
the isolation released at the pulse's arrival, and the funnel's queued flush request). Those
later changes are timed only by ``make synth-unit UNIT=pwr`` (:doc:`pwr`). The run took
about 53 minutes on a machine shared with other builds: 864,540 cells (56 integrated clock
gates) and 16 macros, 130,880 um^2; every clock group met.

.. list-table::
   :header-rows: 1

   * - Clock group
     - Worst setup slack
     - Violating endpoints
     - Path
   * - ``core_clk_0`` to ``core_clk_3`` (2220 ps)
     - +155.3 to +239.5 ps
     - 0
     - core 2: the core-domain timestamp receiver ``u_ts_sync``, Gray to binary; core 0: the
       periodic-SYNC count ``u_ite.u_filter.evcnt_q`` into a record-buffer entry
   * - ``sys_clk`` (2500 ps)
     - +495.1 ps
     - 0
     - system-domain timestamp receiver ``u_ts_sync_sys``, Gray to binary
   * - ``trace_clk`` (2500 ps)
     - +481.6 ps
     - 0
     - funnel weight register into a group deficit counter ``u_drr.debt_q``
   * - ``tck`` (20000 ps)
     - +2321.3 ps
     - 0
     - debug-access response data into its TCK register

Hold with ideal clocks: worst +67.2 ps. ABC's period was still taken from the SDC text for
this run; ``syn/idl_dts.mk`` now gives it explicitly (2220 ps), which the next section shows
does not change the mapping with the flow's script.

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

* Placement, clock-tree synthesis, routing and extraction: no wire delay, no clock skew, no
  hold after the clock tree, no routing or DRC figure.
* The whole top level ``idl_dts`` and every other unit (timestamp, register fabric, the
  core-domain assembly ``idl_core_trace``: the encoder's message output into the packetizer's
  ``msg_ready_o``, and the FIFO count into ``fifo_free_i``, were not timed together).
* Timing of the reset (false path here) and of test mode.
* The units whose tables above predate the reruns (``idl_funnel``, ``idl_pktz``,
  ``idl_sink_sram``, the smallest configuration) were not synthesized again with the clock-gate
  cell body; their figures are from the earlier runs.
* Gate-level simulation and equivalence checks of the netlists.
