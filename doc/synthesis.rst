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
threshold), and system to and from TCK (reserved for the debug-access port, not yet built).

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
the design were not run.
