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
     - every message against ``ite_model`` (records, REPEAT folding and limits, message rules,
       timestamps, the ``OVERFLOW`` count and restart, flush completion); pc sequence rebuilt by
       ``pc_decoder`` against the driven retirements; register counters and ``ITE_FLUSH``
       busy flag; the encoder's bound checkers and those of the common cells it uses
   * - ``tb_pktz``
     - packetizer
     - every word against ``pktz_model`` and against the bench's own reading of
       :doc:`stream` and :doc:`pktz` (the two compared on every message); bytes past
       ``nbytes`` cleared; a packet started only when ``fifo_free_i`` covers its words and
       marker, then written on consecutive cycles, and offered as soon as the pipeline holds
       it and the FIFO has room; latency of isolated messages; one word per cycle back to back;
       conservative free counts and read rates down to stalled; reset under traffic
   * - ``tb_ts``
     - timestamp generator and six receivers
     - count, load, enable, ``stop_i`` and frame 1 against :doc:`registers`; on every
       destination edge each receiver shows a value the generator held, never decreasing,
       with a lag between 2 Td + Tt and 4 Td + Tt, and two receivers differ by at most
       4 Td + Tt of the slower (:doc:`timestamp`); destination clocks drawn from the seed
       (450 MHz, trace period with phase drift, trace period with a fixed phase, slower,
       faster, exact ratios) with a per-bit delay on the crossing wires; resets of either side
       under running clocks
   * - ``tb_funnel``
     - funnel
     - every output byte decoded (sync frames, ID bytes, padding, whole packets) and each
       source's packets against what it sent; sync-frame placement exact; every grant against
       ``funnel_arb_model`` (credits, refills, kept priority, slot 1, flush priority), so
       chunk continuation and ID bytes follow from the rules; flush priority,
       done only after the words before the marker left; long-run shares against
       ``funnel_wrr_model`` within a bound derived from the credit rules; every wait within
       the starvation bound of ``funnel_starve_chk``; reset under traffic
   * - ``tb_dts``
     - the whole subsystem
     - sink contents read through APB as software reads them (after the stop, or while the
       capture runs for a trace larger than the sink), decoded from the first sync frame and
       split by source ID; pc sequence of each core equal to its commit log, four cores with
       different programs at once; every packet equal to the message the encoder handed over,
       and checked against ``pktz_model`` and ``ite_model``, which takes the timing it cannot
       predict (timestamp at the encoder input, the cycle each message is offered) from the
       unit interfaces, also through the ``OVERFLOW`` recovery (dropped count, restart slot)

Features and their tests
------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Test
   * - Branch/target filtering, two discontinuities per cycle, traps, privilege changes
     - ``tb_ite`` directed and random; ``tb_dts`` kernels and trap programs, each on every
       core at once
   * - Dictionary hit/miss, FIFO replacement, forwarding, thrash past ``DICT_ENTRIES``
     - ``tb_ite`` directed (thrash, back-to-back repeats) and random
   * - REPEAT limits: a run reaching 8192 (emitted, then a new HIT), the growth from one to two
       bytes with one payload byte free
     - ``tb_ite`` repeat (runs of 8192 exactly, one past, twice; 400 runs of 33 to 39)
   * - Slicing against the last address
     - ``tb_ite``; decode in every ``tb_dts`` test
   * - Periodic SYNC, SYNC after enable, overflow and resynchronization
     - ``tb_ite`` sync (periods 0, 1, 2 and random), overflow and ovfq under backpressure (the
       dropped count against the events dropped), ovflush (a flush while events are dropped
       ends after the ``OVERFLOW`` without ``SYNC_END``), noend (no ``SYNC_END`` without a
       ``SYNC_START`` since enable, ``OVERFLOW`` or ``SYNC_END``; disable flushes with SYNC);
       ``tb_dts`` dense-discontinuity overflow test
       (``OVERFLOW`` per core, counts against ``ITE_OVF_COUNT`` and ``ITE_DROP_COUNT``, decode
       resynchronized at the next ``SYNC_START``)
   * - Flush at any pipeline state, with and without SYNC
     - ``tb_ite`` flush (random points, interface and ``ITE_FLUSH``), flushpipe (request 0 to 12
       cycles after the last slot, output ready or held), flushtrap (a trap pending at a flush
       with SYNC: ``TRAP`` with ``nh = 7``), flushbusy (``ITE_FLUSH[0]`` while a register
       flush waits, register and interface flushes overlapping); ``tb_dts`` flush tests,
       between retirement pieces and during retirement
   * - Disable: clearing ``ITE_CTRL.EN`` flushes with SYNC
     - ``tb_ite`` noend, disfull (disable with the record buffer at every fill level from room
       to overflow, with and without a pending trap), disreen (re-enable while the disable's
       flush waits), disovf (disable during overflow dropping), dis2slot (the disabling write
       while every slot retires)
   * - Packetizer timestamp compression, word packing, flush marker (after a packet and alone)
     - ``tb_pktz`` random, flush0, tight-FIFO and reset tests in both configurations;
       ``tb_dts`` (packet streams against ``pktz_model``)
   * - Packetizer write rule, backpressure to the encoder, latency, throughput
     - ``tb_pktz`` random and tight (conservative free counts, stalled reads), latency, tput
       and mix, in both configurations
   * - Timestamp generator: count in two halves, load, enable, stop, frame 1
     - ``tb_ts`` regs, stop and reset
   * - Timestamp in every source domain: valid values, monotonic, lag and skew bound
     - ``tb_ts`` cdc on four seeds (other destination clocks each); checked in every ``tb_ts``
       test
   * - Funnel arbitration, ID bytes, sync frames, padding, backpressure
     - ``tb_funnel`` random, sync-strict (64-byte period) and reset tests in both
       configurations; ``tb_dts`` four-core runs; decoder from the first sync frame; chunk
       lengths and source switches covered
   * - Funnel grant order and chunk continuation: priority kept by the last winner, moved on
       behind a partial last word, a lone requester continues its chunk, ID-byte bound for
       40-byte packets
     - ``funnel_arb_model`` in every ``tb_funnel`` test; ``tb_funnel`` chunk, tput and
       tput_w16 in both configurations; slot1_same_strict (xfail: the literal reading of a
       slot-1 pick that names the open input)
   * - Funnel weighted round robin: shares, skipped empty inputs, no starvation
     - ``tb_funnel`` wrr and starve (shares per input and group); the starvation bound is
       checked in every ``tb_funnel`` test
   * - Funnel flush: register, sink and power requests, priority, joined and queued
       requests, flush of a disabled input, acknowledge after the last word
     - ``tb_funnel`` flush, overlap, srcen and random
   * - Funnel throughput at full load
     - ``tb_funnel`` tput, tput_w16, tput_rand, tput_rand_w16 in both configurations
   * - On-chip sink: wrap, trigger position (also on the wrap cycle), stop after count, start
       on trigger, readout during capture
     - ``tb_dts`` sink tests
   * - Register access: discovery, PSLVERR, bridge time-out
     - ``tb_reg``; ``tb_dts`` frame 0 read-back in both configurations
   * - Reset under traffic
     - ``tb_fifo_async``, ``tb_ite``, ``tb_pktz``, ``tb_ts``, ``tb_funnel``, ``tb_dts``

Cover points
------------

* Instruction records: ``HIT``, ``REPEAT`` (one- and two-byte; counts 1, 32 and 8192),
  ``MISS`` with branch and target slice counts 0 to 4 each, ``TRAP`` (exception, interrupt;
  handler slices 0 to 4 and unknown), ``PRIV``; dictionary hit and miss per branch and per
  target slice count 0 to 4 (``tb_ite``, ``ite_cov``).
* Messages: ``PKT_SYNC`` start and end, ``PKT_INST`` with records and marker only,
  ``PKT_OVERFLOW``, each with and without the flush flag; close reasons (full, before SYNC or
  OVERFLOW, idle, flush); a close by the REPEAT growth rule, a HIT after a run of 8192, a
  flush with SYNC that emits no ``SYNC_END``, a flush completed inside an overflow.
* Forwarding: hit on the entry written by the record just ahead, from the same, the next or a
  later cycle; two discontinuities in one cycle (hit or miss each); the pair just inserted
  repeated back to back (first, second, later HIT); a miss on the pair that the miss just
  ahead evicted.
* Packet timestamp field lengths 0 to 6, with and without a flush marker after the packet
  (``tb_pktz``).
* Packetizer: packet words 1 to ``MAX_PKT_BYTES / (FUNNEL_W/8)`` and last-word byte counts 1
  to ``FUNNEL_W/8``; types ``PKT_SYNC``, ``PKT_INST`` and the others; flush marker after a
  packet and alone; packet waiting for room; packet started with ``fifo_free_i`` exactly its
  words and marker; encoder backpressured; packets back to back with no gap; reset with a
  message held and inside a packet (``tb_pktz``).
* Timestamp: receiver value changes in every destination kind, by one count and by more;
  LOAD while counting and while disabled; carries into bits 24 and 32 and the 48-bit wrap;
  ``TS_CTRL.EN`` cleared; ``stop_i``; ``TS_VALUE`` read across a carry into bit 32;
  ``TS_CTRL`` written without byte 0; writes to read-only registers; unmapped offsets;
  ``req`` held into the cycle after ``ack``; reset of the generator, of one receiver, and of
  both together (``tb_ts``).
* Funnel: grant switches between every pair of active sources (``tb_funnel``: input after
  input, group after group); inputs and groups passed over because they offered nothing;
  grants to an input in flush over a waiting input, per request kind; grant kinds of
  ``funnel_arb_model`` (priority kept, moved on, rounds added, slot 1, flush, the open input
  after its own slot-1 pick); packets per chunk; sync
  frame inserted, by padding before it; padding at flush and before a sync frame, by length;
  output backpressure, by stall length.
* Funnel at the top level: source switches between every pair of cores, chunk lengths in
  packets and bytes.
* Sink: each mode; wrap; trigger before, on and after the wrap cycle; readout during capture.

Measured figures
----------------

Tests print ``FIGURE <name> <value>`` lines, collected by ``make test``:

* packetizer words per cycle back to back, 40-byte ``PKT_SYNC`` packets and random messages
  with lone flush markers (``pktz_words_per_cycle``, ``pktz_mix_words_per_cycle``, from
  ``tb_pktz`` in both configurations; target: one word per cycle, :doc:`pktz`);
* packetizer latency from a message taken to its first word with the pipeline empty
  (``pktz_latency_cycles``, ``tb_pktz``; stated: 2 cycles);
* largest timestamp difference between the 450 MHz and the 400 MHz receiver
  (``ts_skew_max``, ns, ``tb_ts``; bound 4 Td + Tt of the slower, 12.5 ns), and each
  receiver's smallest lag when a value first shows and largest before it is replaced, in
  destination cycles after Tt (``ts_lag_cycles``; bound 2 to 4);
* funnel output words per cycle with every input saturated, 40-byte and random-length
  packets, at the reset weights and with every weight at 16 (``funnel_throughput``,
  ``funnel_throughput_w16``, ``funnel_throughput_random_pkt``,
  ``funnel_throughput_random_pkt_w16``, from ``tb_funnel``; target: at least 0.99, one word
  per trace cycle), and the ID bytes' share of the stream bytes in the same windows
  (``funnel_id_bytes``, ``funnel_id_bytes_w16``, ``funnel_id_bytes_random_pkt``,
  ``funnel_id_bytes_random_pkt_w16``; for 40-byte packets at most the bound of the order
  rule, checked);
* bits per retired instruction on each kernel and their average (target: under 2), measured
  by ``top_kernels_m`` with the kernel on all four cores at two retirements per cycle: every
  byte the sink stored in that capture (chunk ID bytes, packets with the SYNC packets,
  padding, sync frames) over the instructions retired on the four cores;
* OVERFLOW packets with four cores at two retirements per cycle over the 20,000-instruction
  loop kernel (target: none), in the same test.

Debug access
------------

Written from :doc:`jtag`, :doc:`registers` and :doc:`regs_uarch` by someone other than the
designer. The runs are ``tb_dts`` lines of ``dv/jtag/tests.list`` (tests in
``dv/tests/test_jtag_*.sv``), in both configurations, at TCK 50 MHz unless the line gives
``+TCK_PERIOD_PS``.

The debugger ``jtag_bfm`` (``dv/agents``) drives TCK itself, free-running between operations
or stopped (``+TCK_GATED=1``); it changes TMS and TDI while TCK is low and samples TDO at the
rising edge. Every rising edge goes through ``jtag_tap_model``, a pin-level TAP written from
IEEE 1149.1 and :doc:`jtag`: it follows the sixteen states from the driven TMS (TRST* and its
two synchronizing edges, five TMS ones), the instruction register and the IDCODE and BYPASS
shift registers, and checks on every edge that ``jtag_tdo_oe_o`` is high exactly in Shift-DR
and Shift-IR and that ``jtag_tdo_o`` is 0 outside them and the expected bit inside them (not
predicted for DPACC and DPCSR, whose scans the tests check), and 1 ps after the rising edge
that neither has moved (registers on the falling edge). Every DPACC capture is checked: status
one-hot, the address of the last operation issued (0 after Test-Logic-Reset), data 0 unless the
last operation was a READ that completed OK (so 0 in every BUSY capture). Register values are checked against the APB view
of the same register or against the value the specification gives; no expected value comes
from the RTL.

.. list-table::
   :header-rows: 1

   * - Test (runs)
     - Checks
   * - ``jtag_idcode`` (``_m``, ``_s``)
     - IDCODE ``32'h11D7_5001`` selected without an IR scan after the power-up TRST*, after
       TRST* with TCK running and with TCK stopped (``jtag_tdo_oe_o`` low 1 ps after TRST*
       falls in Shift-DR), after five TMS ones from each of the sixteen states, and after
       Test-Logic-Reset held; TMS ignored on the two edges after TRST* rises; IDCODE shifts the
       TDI bits out after its 32 bits; Capture-IR gives ``00001``; a system reset neither
       changes the instruction register nor disturbs an IDCODE scan in progress
   * - ``jtag_bypass`` (``_s``)
     - each of the 29 codes other than IDCODE, DPCSR and DPACC (``EXTEST`` ``00000`` among
       them) selects the one-bit bypass register: captures 0, delays TDI by one cycle, also
       through Pause-DR; a 12-bit IR scan returns ``00001`` and then the bits shifted in
   * - ``jtag_states`` (``_m``; ``_gated_s`` with TCK stopped between operations)
     - random TMS walk of 3,000 edges: all 16 states and all 32 arcs (state, TMS) reached, the
       test fails on one missed; TDO and TDO_OE checked on every edge; IDCODE afterwards
   * - ``jtag_regs`` (``_m``; ``_s`` with TCK stopped between operations;
       ``_tck20010_m`` at 20.01 ns, near the 50 MHz limit with a drifting phase;
       ``_tck1mhz_s`` at 1 MHz with 3 cycles in Run-Test/Idle)
     - JTAG reads equal to APB reads: ``ID`` (``0x49445453``), ``CFG0``, ``VERSION``,
       ``CFG1``, ``BRIDGE_TIMEOUT``; frame 9 reset values, ``DAP_STATUS.ACCESS`` 1 through
       JTAG and 0 through APB, ``PWRUPREQ`` in ``DAP_STATUS`` and ``PWRUPACK`` in ``DPCSR``,
       both ways; ``IRQ_ENABLE``, timestamp, funnel and sink registers, and the encoder
       registers of every core, each written through one host and read through both, then in
       random order; a JTAG write sets all 32 bits. No BUSY capture for frames 0 and 9 with 4
       cycles in Run-Test/Idle up to 50 MHz, none for any frame at 1 MHz with 3 (the claims of
       :doc:`jtag`, Timing)
   * - ``jtag_busy`` (``_m``, ``_s``; ``_tck20010_s`` at 20.01 ns, drifting phase)
     - with no cycle in Run-Test/Idle the scan after an issue captures BUSY and its WRITE is
       discarded (register unchanged); with the system domain held in reset an operation stays
       BUSY with ``DPCSR.BUSY`` set, READ and WRITE scans meanwhile are discarded, and it
       completes after the reset; a DPACC Update-DR with no bit shifted starts nothing; least
       cycles in Run-Test/Idle for an OK capture (at 50 MHz at most 3 for frame 0 and 5 for
       a trace-domain frame); random
       accesses with no idle cycle and retries, each equal to the APB view
   * - ``jtag_error`` (``_m``, ``_s``)
     - PSLVERR of an unmapped frame, of unmapped offsets of frames 0, 2 and 9 and of a reserved
       frame becomes ERROR: ``DPCSR`` STICKYERR with cause 1, ``DAP_ERR.BUSERR``,
       ``DAP_ERR_ADDR`` with the write flag; READ and WRITE scans discarded while the sticky
       error is set; ERRCLR returns OK and keeps the address; ``DAP_ERR`` W1C; ``DAP_CTRL.EN``
       0: operations refused with cause 2 and no access, also a WRITE of ``DAP_CTRL``;
       ``DAP_CTRL.LOCK`` through APB and JTAG, kept by TRST* and Test-Logic-Reset, cleared by
       the system reset; Test-Logic-Reset clears the sticky error
   * - ``jtag_concurrent`` (``_m``, ``_s`` with random NOP fields)
     - APB back to back on its registers (write, read back, ``DAP_STATUS`` with ``ACCESS``
       set only while a debug operation is open, counted as a request waiting behind APB) while
       the debugger runs random READ, WRITE, NOP and undefined-code scans (aimed at mirrored
       registers, so one taken as a write is caught) with 0 to 4 cycles in Run-Test/Idle; every
       value checked on both hosts; each APB access waits at most its solo latency plus the
       debugger's longest solo access plus 4 cycles; no debug operation sees more than 2 BUSY
       captures in a row
   * - ``jtag_reset`` (``_m``; ``_s`` with TCK stopped between operations)
     - system reset 0 to 16 system cycles after the issuing scan: the operation completes OK
       after the reset, a WRITE holds its value, a READ returns the reset value; system reset
       0 to 400 cycles after: status OK, value either written or reset; with nothing pending
       the captured address is kept and ``PWRUPACK`` falls during the reset and rises after
       it; Test-Logic-Reset and TRST* with an operation in flight: status OK, address 0, the
       next operation completes and both hosts read the same value

Cover points of the debug access:

* TAP states and arcs: ``cg_tap`` in ``jtag_tap_model`` (16 states crossed with TMS); the
  test counts the same arcs and fails on one missed (``jtag_states``).
* Instruction codes: all 32 (``jtag_bypass``, ``jtag_idcode``); IR scans of 5 and 12 bits.
* DPACC captures OK, BUSY and ERROR; BUSY from a short idle, from the system domain in reset
  and under APB traffic; ERROR from PSLVERR (unmapped frame, unmapped offset in a system,
  trace-domain and frame-9 register block) and from refusal; undefined operation codes; an
  Update-DR with no bit shifted.
* Resets: TRST* with TCK running and stopped, five TMS ones from every state, system reset
  before and after the response, with nothing pending, during an IDCODE scan.
* TCK at 50 MHz (exact 8:1 ratio), 20.01 ns (drifting phase), 1 MHz; TCK free-running and
  stopped between operations.

Figures (``FIGURE`` lines of the runs above): ``jtag_min_rti_frame0`` and
``jtag_min_rti_trace_frame`` (least cycles in Run-Test/Idle for an OK capture, ``jtag_busy``),
``jtag_busy_per_access_local_<period>ps`` and ``jtag_busy_per_access_bridged_<period>ps``
(``jtag_regs``), ``jtag_concurrent_apb_accesses``, ``jtag_concurrent_jtag_ops``,
``jtag_concurrent_max_busy_run``, ``jtag_concurrent_apb_access_set`` (``jtag_concurrent``), ``jtag_reset_write_kept`` and
``jtag_reset_write_reset_value`` (``jtag_reset``), ``jtag_tap_states_missed``,
``jtag_tap_arcs_missed`` (``jtag_states``).

Not tested here: the bridge time-out as an error cause (the bench's trace and core clocks
never stop), a stopped system clock (the bench's system clock always runs; the system domain
held in reset stands in for it), the ``jtag_active`` level (internal, not consumed), and TCK
faster than 50 MHz.
