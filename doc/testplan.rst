Test plan
=========

The testbench is module-based SystemVerilog run in Verilator, with assertions on, from random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) and fixed seeds. The
reference model (``dv/model``) and the tests are written from :doc:`stream` and
:doc:`registers`, not from the RTL. ``make test`` builds and runs every line of the
``dv/*/tests.list`` files; each line names the test, its testbench, its configuration, whether
it is expected to pass, and its plusargs.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Scope
     - Checking
   * - ``tb_common_smoke``
     - every common cell
     - self-checking directed traffic; bound checkers
   * - ``tb_fifo_async``
     - dual-clock FIFO
     - queue scoreboard on every word; fill-count bounds; random clock ratios (write faster,
       read faster, equal periods with phase drift); reset under traffic
   * - ``tb_reg``
     - APB slave, arbiter, fabric, register bridge, frame 0
     - discovery values from the testbench's own parameters; W1C and enables; PSTRB; PSLVERR on
       unmapped frames and offsets; bridge time-out with a stopped clock and recovery
   * - ``tb_ite``
     - instruction trace encoder
     - every message against ``ite_model``; pc sequence rebuilt by ``pc_decoder`` against the
       driven retirements
   * - ``tb_dts``
     - the whole subsystem
     - sink contents read through APB, decoded from the first sync frame, pc sequence of each
       core against its commit log; packet streams against ``ite_model`` and ``pktz_model``

Features and their tests
------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test
   * - Branch/target filtering, two discontinuities per cycle, traps, privilege changes
     - ``tb_ite`` directed and random; ``tb_dts`` kernels and trap programs
   * - Dictionary hit/miss, FIFO replacement, forwarding, thrash past ``DICT_ENTRIES``
     - ``tb_ite`` directed (thrash, back-to-back repeats) and random
   * - Slicing against the last address
     - ``tb_ite``; decode in every ``tb_dts`` test
   * - Periodic SYNC, SYNC after enable, overflow and resynchronization
     - ``tb_ite`` overflow under backpressure; ``tb_dts`` dense-discontinuity overflow test
   * - Flush at any pipeline state, with and without SYNC
     - ``tb_ite`` random-point flush; ``tb_dts`` flush test
   * - Packetizer timestamp compression, word packing, flush marker
     - ``tb_dts`` (packet streams against ``pktz_model``)
   * - Funnel arbitration, ID bytes, sync frames, padding, backpressure
     - ``tb_dts`` four-core runs; decoder from the first sync frame
   * - On-chip sink: wrap, trigger position (also on the wrap cycle), stop after count, start
       on trigger, readout during capture
     - ``tb_dts`` sink tests
   * - Register access: discovery, PSLVERR, bridge time-out
     - ``tb_reg``; ``tb_dts`` frame 0 read-back in both configurations
   * - Reset under traffic
     - ``tb_fifo_async``, ``tb_ite``, ``tb_dts``

Cover points
------------

* Instruction records: ``HIT``, ``REPEAT`` (one- and two-byte), ``MISS`` with branch and target
  slice counts 0 to 4 each, ``TRAP`` (exception, interrupt), ``PRIV``.
* Messages: ``PKT_SYNC`` start and end, ``PKT_INST``, ``PKT_OVERFLOW``; close reasons (full,
  before SYNC or OVERFLOW, idle, flush).
* Forwarding: hit on the entry written by the record just ahead; two discontinuities in one
  cycle; the pair just inserted repeated back to back.
* Packet timestamp field lengths 0 to 6.
* Funnel: grant switches between every pair of active sources; sync frame inserted; padding at
  flush; output backpressure.
* Sink: each mode; wrap; trigger before, on and after the wrap cycle; readout during capture.

Measured figures
----------------

Tests print ``FIGURE <name> <value>`` lines, collected by ``make test``:

* bits per retired instruction on each kernel and their average (target: under 2, counting all
  sink bytes of the instruction source, its share of ID bytes, sync frames and padding, and its
  SYNC packets);
* OVERFLOW packets with four cores at two retirements per cycle over the 20,000-instruction
  loop kernel (target: none).
