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
     - every message against ``ite_model`` (records; ``REPEAT`` and ``SEQ_REPEAT`` expanded
       against the repeat history and each payload predicted byte for byte by the folding
       rules; count limits; full closes by the room rules; message rules,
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
   * - REPEAT limits: a run reaching 8192 (emitted, the next identical HIT opening a new run),
       the growth from one to two bytes with one payload byte free
     - ``tb_ite`` repeat (runs of 8192 exactly, one past, twice; 400 runs of 33 to 39)
   * - Repeat folding of periods 1 to 4 (``REPEAT``, ``SEQ_REPEAT``): smallest period, a run
       of one written as its ``HIT``, broken sequences, the limit of 1024, closes inside a run
     - ``tb_ite`` seqrep: loops of 1 to 4 blocks alone in a message against records derived
       by hand from :doc:`stream` (short runs, runs of one, 1024 and 8192 splitting a run, a
       period-4 growth close); loops with inner branches, traps and privilege changes; a
       hold, a flush without and with SYNC, periodic SYNC and ``OVERFLOW`` inside a run; 1,600
       short loops of every period behind varied ``MISS`` lengths for full closes by growth
       and by room. The decoders (``pc_decoder``, ``itrace_decoder``) expand both records in
       every ``tb_ite`` and ``tb_dts`` test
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
  ``SEQ_REPEAT`` (periods 2 to 4 against counts 2, 3 to 1023 and 1024), repeat records of
  every period; the period of the run open at each message close (none, 1 to 4) against
  the close reason; growth closes and runs continued past their count limit, by period,
  ``MISS`` with branch and target slice counts 0 to 4 each, ``TRAP`` (exception, interrupt;
  handler slices 0 to 4 and unknown), ``PRIV``; dictionary hit and miss per branch and per
  target slice count 0 to 4 (``tb_ite``, ``ite_cov``).
* Messages: ``PKT_SYNC`` start and end, ``PKT_INST`` with records and marker only,
  ``PKT_OVERFLOW``, each with and without the flush flag; close reasons (full, before SYNC or
  OVERFLOW, idle, flush); a close by the REPEAT growth rule, a HIT continuing a run of 8192, a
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

Memory sink
-----------

Written from :doc:`sink_mem` and :doc:`registers`, not from the RTL. The memory sink's AXI4
master is answered in ``tb_dts`` by ``axi_mem_agent`` (``dv/agents``): a byte-addressed
memory, AWREADY and WREADY stalls (random and fixed windows), write-response latency fixed
(40 cycles after the later of the last beat and the address, by default) or random,
out-of-order responses where IDs allow, SLVERR or DECERR on chosen bursts (by burst number or
address range; failing bursts do not write the memory), and a record of every burst (address,
attributes, each beat's data, strobes and cycle, the response and its cycle) and of every
WVALID and WREADY cycle. ``idl_m_axi_chk`` is bound to ``idl_dts`` on the ``m_axi_*`` ports:
AW, W and B held stable until taken, no read, INCR with 8-byte beats and at most 16, aligned,
never across 4 KiB and, for this master, inside one 128-byte block; WLAST on the last beat
only (data before its address allowed); no WVALID bubble inside a burst; WSTRB 0xFF, or 0x0F
on a last beat with ``FUNNEL_W`` 32; at most four bursts outstanding; no response without an
outstanding burst; AWVALID and WVALID low during a reset under traffic.

``tb_axi_mem`` (``dv/msink``, no design) tests the agent and the checker: a random legal
master (bursts of 1 to 16 beats, data before its address, random BREADY) against the agent's
memory, records, stall windows, exact response cycles, reordering across IDs, errors and reset;
``+FAULT=wlast|strb|out|4k`` makes the master break one rule, to see the checker fire (by hand;
those runs fail and are not listed).

Every ``tb_dts`` memory-sink test (``dv/tests/test_msink_*.sv``, ``dv/msink/tests.list``,
both configurations) checks each capture against the slave's records and the specification
alone: each burst's address is ``MSINK_BASE`` plus its stream offset modulo ``MSINK_SIZE``,
``AWID`` 0, ``AWSIZE`` 3, INCR, attributes from ``MSINK_AXI``, 16 beats except the last of a
capture, strobes full except the 0x0F half beat; every burst answered; ``MSINK_WPTR``,
``MSINK_FILL`` and the wrapped flag against the bytes answered OKAY; every ring byte against
the stream the bursts carried; and the ring, read from memory as software reads it, decoded by
``stream_decoder`` with the full check of the environment (pc sequence of each core against its
commit log, every packet against the model).

.. list-table::
   :header-rows: 1

   * - Test (``top_msink_<name>_m`` / ``_s``)
     - What it checks
   * - ``kernel``
     - commit logs on every core at once, memory sink alone: the ring decodes to each commit
       log exactly, no ``OVERFLOW``; smallest with random response latency and WREADY stalls
   * - ``both``
     - both sinks capture one stream: the on-chip sink (APB readout) and the ring hold the
       same bytes; fixed AW and W stall windows, or random AWREADY
   * - ``wrap``
     - a 4 KiB ring overwritten at least one and a half times: addresses restart at the base,
       every ring byte is the newest stream byte of its offset, ``MSINK_FILL`` is the ring
       size, decode from the oldest data
   * - ``full``
     - mode 2 in a 4 KiB ring under dense streams: the ring fills, no burst is issued into
       it until the test moves ``MSINK_RPTR``, no burst ends more than ``size - 8`` bytes past
       the read pointer written before it, ``MSINK_FILL`` is ``WPTR - RPTR``; a stop in a full
       ring completes as the pointer moves; the bytes software read are the whole stream
   * - ``flush``
     - short captures stopped with ``MSINK_CTRL.STOP``: short final burst with exact
       strobes (0x0F half beat with an odd word count in smallest), ``MSINK_WPTR`` at the
       stream end, nothing written past it
   * - ``thresh``
     - ``MSINK_STATUS[4]`` and ``IRQ_STATUS[1]`` equal ``MSINK_FILL >= MSINK_THRESHOLD``
       from both sides, ``IRQ_STATUS[1]`` sets again while above after a W1C; ``MSINK_AXI``
       rewritten between pieces, carried by every later burst
   * - ``ring``
     - frame 4 reset values, ``PSLVERR`` offsets, ``MSINK_RPTR[2:0]``; start codes 1, 2, 3
       (the first that applies) for misconfigured rings with nothing written while a core
       retires, ring registers unchanged while ``EN`` is 1; code 5 while a stop's marker is
       outstanding; a ring ending exactly at 2^40 works, with non-default ``MSINK_AXI``
   * - ``stop``
     - ``MSINK_CTRL.STOP`` and ``EN`` 0 while the cores retire: stopped and idle, no burst
       after, each core's ``SYNC_END`` of the stop flush in the ring, decode up to a cut end
   * - ``reset``
     - reset with bursts in flight: frame 4 at reset values, no burst after, a new capture
       passes the full check
   * - ``slverr``, ``decerr``
     - the error on burst k with later bursts outstanding (the test fails if none is) and a
       different error on burst k + 2: log (``MSINK_ERR``, ``MSINK_ERR_ADDR``) of burst k
       only, ``ERR_STATUS[1]`` and ``IRQ_STATUS[2]``; no ``AWVALID`` rising later than the
       cycle after the failing response; every issued burst sends its data and is answered;
       ``MSINK_WPTR`` and ``MSINK_FILL`` at burst k, the ring up to it decodes; a start
       refused with code 4 until ``MSINK_ERR`` is cleared, then a full capture passes
   * - ``trig``
     - software trigger during retirement: mode 0 records and goes on, a second trigger is
       ignored; mode 1 stores exactly ``MSINK_POST_COUNT`` words after the trigger position
       (``MSINK_TRIG_PTR`` with its wrapped flag, also after a wrap), then stops by itself
   * - ``util`` (main only)
     - the write-data utilization figure below
   * - ``util_lat200`` (main only)
     - the same load with 200-cycle responses: the four-outstanding limit must be reached
       (``idl_m_axi_chk`` fails a fifth); ``FIGURE msink_wdata_util_lat200``, no target
       (measured 30.40, about 64 beats per 16 + 200 cycle round trip)

**Utilization figure** (``top_msink_util_m``, ``FIGURE msink_wdata_util``, in percent; target
at least 95, the test fails below). Load: every core retires a dense-discontinuity stream (a
jump to a random address in every slot, two slots per cycle), far more trace than the funnel
drains (every encoder must show an ``OVERFLOW``, else the test fails); the on-chip sink
discards; the memory sink captures alone in mode 0 into a 256 KiB ring; AWREADY and WREADY
always high, every response 40 cycles after the burst's last beat; trace and system clocks
of equal period (``+CLK_EQUAL=1``). Window: 8,000 system cycles starting 1,500 cycles after
the first write beat, with every core still retiring at its end. The figure is the share of
window cycles with WVALID and WREADY both high. Measured: 99.91 (7,993 beats in 8,000 cycles,
four bursts outstanding at most).

**Interpretations.** After a failing response taken at edge t, an address whose AWVALID first
rose at edge t + 1 counts as already offered (the master registers the response at t); later
ones fail. A stop under traffic may cut a packet at the end of the ring (:doc:`sink_mem`, Stop
and flush), so those decodes allow a cut end.

**Cover points** (the tests fail when they are not reached): a full ring in mode 2; a short
final burst, and in smallest a 0x0F half beat; bursts outstanding at a reset; later bursts
outstanding at a failing response and a later failing response; both sides of the threshold;
a trigger after a wrap in mode 1. The checker's cover properties count full and short bursts,
four outstanding and partial strobes in each run's coverage file.

**Not run or not covered.** The hardware trigger (tied low at the top) and a trigger on the
ring's wrap cycle; ``MSINK_AXI`` written while a burst is being issued; ``EXOKAY``
responses; reordered
responses from the design's side (one ID); a register write of ``MSINK_RPTR`` racing a
burst's issue to within the space check's two-cycle lag is not aimed at; no coverage closure
of the memory sink's RTL lines.

**What was run.** Every line of ``dv/msink/tests.list`` in both configurations
(``python3 dv/run_tests.py --lists dv/msink/tests.list``): all pass, and the one xfail line
(``top_random_fullrate_m``, :doc:`known_issues`) fails as listed; the lines of
``dv/tb/tests.list`` pass with the agent in place of the former always-ready slave. By hand, on
copies of the RTL with one line changed each, the memory-sink tests were run against five
faults (see below); none of this is part of ``make test``.

Faults tried by hand (one RTL line changed in a copy, main configuration, the tests named):
DECERR taken as OKAY (``top_msink_decerr_m`` fails: an address issued after the error;
``top_msink_slverr_m`` passes, as it should); the mode 2 margin of 8 bytes removed
(``top_msink_full_m`` fails: a full ring reads as empty); ``MSINK_FILL`` not saturated once
wrapped (``top_msink_wrap_m`` fails); a fifth outstanding burst allowed
(``top_msink_util_m`` and ``top_msink_kernel_m`` pass, since their load never needs a fifth;
``top_msink_util_lat200_m`` fails, which is why it is listed); the trigger's wrapped flag
not taken from a trigger on the wrap cycle (``top_msink_trig_m`` passes: that cycle is not
reached, see above).
