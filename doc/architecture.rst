Architecture
============

Idyll-DTS is a debug and trace subsystem for SoCs with up to four cores: compressed
instruction trace at up to two retirements per core per cycle, trace and performance
monitoring of up to four AXI4 ports, triggers, cross-triggering and run control, a funnel of
up to nine sources, an on-chip SRAM sink and an AXI4 memory sink, Q-Channel quiesce, and
JTAG and APB access. This page gives the units, the clock domains, every clock-domain
crossing and the shipped configurations. :doc:`stream` defines the trace format,
:doc:`registers` the register space, and one page per unit its microarchitecture.

Block diagram
-------------

::

  core i (x NUM_CORES, core_clk[i])
   retire slots -> idl_ite (4 stages, idl_addr_comp) -> idl_pktz -> idl_fifo_async --+
  system (sys_clk)                                                                    |
   AXI tap j -> idl_axi_tracker -> idl_bte -> idl_pktz --------> idl_fifo_async -----+
   idl_trig / idl_ctm / software -> idl_sys_src -> idl_pktz ---> idl_fifo_async -----+
                                                                                      |
  trace (trace_clk)                                                                   v
   idl_ts_gen --(Gray)--> idl_ts_sync in every source domain        idl_funnel (N inputs)
                                                                          |
                                          +-------------------------------+
                                          v                               v
                                 idl_sink_sram (SRAM)     idl_fifo_async -> idl_sink_mem (sys)
  system: APB4 -> idl_apb_slave -> idl_reg_arb <- idl_dap <- idl_jtag_tap (TCK)
                                     |
                                  idl_reg_fabric -> frames (system) / idl_reg_bridge -> frames
                                                                      (trace, core i)

Units marked in :doc:`known_issues` as not yet built are absent from the RTL; the top level
drives their outputs to the safe values listed there.

Clock and reset domains
-----------------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Units
   * - core i
     - ``core_clk_i[i]``, 450 MHz
     - instruction encoder i with its address compressor and packetizer, timestamp receiver,
       register frame 16 + i
   * - system
     - ``sys_clk_i``, 400 MHz
     - APB4 slave, arbiter, register fabric and bridges, frame 0, bus encoders, monitors,
       trigger unit, cross-trigger hub, power controller, system source, memory sink
   * - trace
     - ``trace_clk_i``, 400 MHz
     - timestamp generator, funnel, on-chip sink with its SRAM
   * - JTAG
     - ``tck_i``, 50 MHz
     - TAP controller and its data registers

Every clock is asynchronous to every other. The one reset input ``rst_ni`` feeds an
``idl_rst_sync`` per domain (asynchronous assertion, synchronous deassertion, bypassed by
``dft_test_mode_i``); every other register uses a synchronous, active-low reset named
``rst_ni`` on its module. ``dft_scan_en_i`` forces every clock gate open. The TAP is reset by
``trst_ni`` and by its Test-Logic-Reset state.

Clock-domain crossings
----------------------

Every crossing goes through one of the common cells below; no other module samples a signal
of another domain.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - What
     - Common cell
   * - trace
     - every source domain
     - timestamp (48-bit Gray code)
     - ``idl_sync_2ff`` on the Gray register of ``idl_ts_gen``, inside ``idl_ts_sync``
   * - source (core i, system)
     - trace
     - packet words
     - ``idl_fifo_async`` (Gray pointers through ``idl_sync_gray``), inside ``idl_src_link``
   * - trace
     - source
     - flush request (pulse) with its SYNC flag, sampled with the pulse
     - two ``idl_sync_pulse`` (flush with SYNC, flush without), inside ``idl_src_link``
   * - system
     - trace, core i
     - register access and its response
     - ``idl_cdc_req_ack`` inside ``idl_reg_bridge``
   * - system
     - trace, core i
     - register-access cancel after a time-out (level)
     - ``idl_sync_2ff`` inside ``idl_reg_bridge``
   * - trace
     - system
     - sink threshold status (level)
     - ``idl_sync_2ff``
   * - system
     - core i
     - trigger comparator slice select (level)
     - ``idl_sync_2ff``
   * - system
     - core i
     - trigger comparator mode and values (quasi-static, locked while the slice runs)
     - none (:doc:`trig`, Configuration crossing)
   * - core i
     - system
     - trigger comparator hit counts (4-bit Gray per slot) and slice active flag (level)
     - ``idl_sync_gray``, ``idl_sync_2ff``
   * - system
     - trace
     - trigger pulse to the on-chip sink
     - ``idl_sync_pulse``
   * - trace
     - system
     - funnel words to the memory sink (:doc:`sink_mem`)
     - ``idl_fifo_async``
   * - system
     - trace
     - memory-sink capture (level) and its stop request (pulse)
     - ``idl_sync_2ff``, ``idl_sync_pulse``
   * - JTAG
     - system
     - debug-access register operation and its response (:doc:`jtag`)
     - ``idl_cdc_req_ack`` inside ``idl_dap``; its TCK side reset by ``rst_ni`` through an
       ``idl_rst_sync`` on TCK
   * - JTAG
     - system
     - power-up request (level, for frame 9); the TCK side of the crossing out of reset
       (level)
     - ``idl_sync_2ff`` inside ``idl_dap``
   * - JTAG
     - trace
     - power-up request (level) into the power controller's trace always-on part and, back to
       TCK, its acknowledge (level, :doc:`jtag`, Power-up handshake)
     - ``idl_sync_2ff`` inside ``idl_pwr`` (request) and inside ``idl_dap`` (acknowledge)
   * - async
     - JTAG
     - TRST* deassertion
     - ``idl_rst_sync`` on TCK

Configuration registers of a unit live in that unit's domain, with one exception: the trigger
comparators' mode and values sit in the system domain and are read by the core-domain slices
as quasi-static configuration, which the trigger unit locks while a slice uses it
(:doc:`trig`).

Every trace source, core, tap and system source alike, reaches the trace domain through one
source link, ``idl_src_link`` (``rtl/top``), instantiated by ``idl_core_trace``,
``idl_tap_trace`` and ``idl_sys_trace``. It holds the source's ``idl_pktz``, its
``idl_fifo_async`` of ``{data, nbytes, eop, marker}`` words (16 deep at ``FUNNEL_W`` 64, 32
at 32, the same for every source), the packetizer's free-word count taken from the FIFO's
registered write-side count, and the two flush crossings from the funnel: the request pulse,
split in the trace domain by its SYNC flag, goes through one of two ``idl_sync_pulse``
(flush with SYNC, flush without); ``flush.req`` is the OR of their outputs and ``flush.sync``
the first, so the SYNC choice arrives with the request and needs no lead or delay line.
The SYNC crossing's busy (``flush_sync_busy_o``, trace domain) tells the power controller
when the request has reached the source domain (:doc:`pwr`, Isolation). The source side is ``idl_msg_if`` and
``idl_flush_if``; the trace side is the FIFO's flat read port to the funnel.

Common cells
------------

All in ``rtl/common``; each has a bound checker module in ``dv/assert``.

.. list-table::
   :header-rows: 1

   * - Cell
     - Function
     - Latency
   * - ``idl_sync_2ff``
     - two-flop level synchronizer, ``W`` bits, each bit independent
     - 2 destination cycles
   * - ``idl_sync_pulse``
     - toggle pulse synchronizer with a busy output that stays high until the toggle has
       come back; a pulse offered while busy is an error (asserted)
     - 3 destination cycles
   * - ``idl_cdc_req_ack``
     - four-phase request/acknowledge with a request payload and a response payload
     - about 3 cycles of each clock per phase
   * - ``idl_sync_gray``
     - binary to Gray, two-flop synchronizer, Gray to binary, for a counter that changes by
       at most one per source cycle
     - 3 destination cycles plus the source register (4 above 16 bits: two conversion
       stages)
   * - ``idl_fifo_async``
     - dual-clock FIFO, power-of-two ``DEPTH``, Gray pointers, first-word-fall-through,
       fill counts on both sides
     - 3 read-side clock edges from the write to ``rd_valid_o`` (3 to 4 cycles)
   * - ``idl_fifo_sync``
     - single-clock FIFO, first-word-fall-through, count output
     - 1 cycle
   * - ``idl_skid``
     - two-entry skid buffer with registered ``ready``
     - 1 cycle
   * - ``idl_rst_sync``
     - reset synchronizer: asynchronous assert, two-flop synchronous deassert, test bypass
     - 2 cycles on deassertion
   * - ``idl_clk_gate``
     - latch-based clock gate (latch transparent while the clock is low), scan-enable
       override; a technology wrapper
     - none
   * - ``idl_sram_sp``
     - single-port synchronous SRAM, no write mask; a technology wrapper
     - read data 1 cycle after the request
   * - ``idl_rf_1r1w``
     - register file, one write port and one read port, each with its own clock; a
       technology wrapper
     - read data 1 cycle after the request

Arrays over 4,096 bits (the on-chip sink's SRAM) map to ASAP7 memory macros in synthesis; the
behavioural models in ``rtl/common`` are for simulation.

Configurations
--------------

One RTL, scaled by the parameters of ``idl_dts``. Each shipped configuration is a parameter
set in ``cfg/``, which every make target selects with ``CONFIG=main`` or ``CONFIG=smallest``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - main (quad-cluster edge)
     - smallest (single-core bring-up)
   * - ``NUM_CORES``
     - 4
     - 1
   * - ``RETIRE_WIDTH``
     - 2
     - 1
   * - ``NUM_TAPS``
     - 4
     - 1
   * - ``MAX_OUTSTANDING``
     - 16
     - 4
   * - ``DICT_ENTRIES``
     - 16
     - 4
   * - ``FUNNEL_W``
     - 64
     - 32
   * - ``SINK_BYTES``
     - 32768 (4096 words of 64 bits)
     - 4096 (1024 words of 32 bits)
   * - ``HIST_BINS``
     - 16
     - 4
   * - ``NUM_SOURCES`` (derived)
     - 9
     - 3

Fixed in every configuration: 64-bit retirement pc, 48-bit timestamp, AXI 64-bit data, 40-bit
address and 8-bit ID, eight comparators, four counters, four sequencer states, four
cross-trigger channels, three address windows per tap. ``idl_dts`` checks its parameters at
elaboration: ``NUM_CORES`` 1 to 4, ``RETIRE_WIDTH`` 1 or 2, ``NUM_TAPS`` 1 to 4,
``DICT_ENTRIES`` a power of two from 2 to 64, ``FUNNEL_W`` 32 or 64, ``SINK_BYTES`` a power of
two of at least 1 KiB, ``MAX_OUTSTANDING`` 1 to 16, ``HIST_BINS`` 2 to 16.

Timestamp
---------

``idl_ts_gen`` counts trace-clock cycles in 48 bits and keeps a registered Gray copy. Each
source domain's ``idl_ts_sync`` samples the Gray copy through two flops and converts it back in
two further registers. Since the Gray copy changes one bit per trace cycle, every sample is a
value the counter held. The value a source domain sees lags the generator by at least 3 and at
most 5 destination cycles plus one trace cycle, so two domains' timestamps of the same instant
differ by at most 5 destination cycles plus one trace cycle (13.6 ns between 450 MHz core
domains, 15.0 ns with the 400 MHz system domain; :doc:`timestamp`). The counter stops while the subsystem is idle.

Flow control
------------

Encoders never stall what they observe: the instruction encoder drops events when its record
buffer is full and then emits ``OVERFLOW`` and a SYNC (:doc:`stream`). Everything downstream
(packetizer, FIFO, funnel, sinks) uses valid/ready backpressure and never drops. A stopped or
disabled sink keeps ``ready`` high and discards.

Flush
-----

A flush of source ``s`` is requested by ``FUN_FLUSH``, by ``SINK_CTRL.STOP`` (every source) or
by the power controller (one core). The funnel sends a pulse into the source's domain with the
SYNC flag; the source closes its open message, emits ``SYNC_END`` if asked, and flags its last
message; the packetizer writes a flush marker after that packet; when the marker reaches the
funnel, the funnel gives that source priority until then, pads and writes its current word, and
reports the flush of ``s`` complete.
