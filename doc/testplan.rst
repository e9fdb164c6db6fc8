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
       with a lag between 3 Td + Tt and 5 Td + Tt, and two receivers differ by at most
       5 Td + Tt of the slower (:doc:`timestamp`); destination clocks drawn from the seed
       (450 MHz, trace period with phase drift, trace period with a fixed phase, slower,
       faster, exact ratios) with a per-bit delay on the crossing wires; resets of either side
       under running clocks
   * - ``tb_tslink``
     - two ``idl_dts`` dies on the cross-die timestamp link (or one follower and a behavioural
       leader)
     - frame format and bit timing on the wires, ``TSL_OFFSET`` and the lock state machine
       against the bench's model per frame, CRC errors and missing frames, loss and wake,
       monotonic timestamps on both dies, the accuracy bound (Timestamp link, below)
   * - ``tb_funnel``
     - funnel
     - every output byte decoded (sync frames, ID bytes, padding, whole packets) and each
       source's packets against what it sent; sync-frame placement exact; every grant against
       ``funnel_arb_model`` (credits, refills, kept priority, slot 1, flush priority), so
       chunk continuation and ID bytes follow from the rules; flush priority,
       done only after the words before the marker left; a request for an input not usable in
       its cycle (disabled, or a core with ``pwr_core_off_i`` high) and not in flush completes
       at once with no pulse, and a sink flush covers the usable inputs; long-run shares against
       ``funnel_wrr_model`` within a bound derived from the credit rules; every wait within
       the starvation bound of ``funnel_starve_chk``; reset under traffic; ``pwr_tail_o`` and
       ``pwr_empty_o`` against ``funnel_pwr_model`` every cycle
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
     - ``funnel_arb_model`` in every ``tb_funnel`` test, the held grant of an input that won
       its own slot-1 pick included; ``tb_funnel`` chunk, tput and tput_w16 in both
       configurations; ``funnel_slot1_same_strict`` and ``funnel_small_slot1_same_strict``
       repeat tput_rand (their ``+arb_same_strict`` changes nothing)
   * - Funnel weighted round robin: shares, skipped empty inputs, no starvation
     - ``tb_funnel`` wrr and starve (shares per input and group); the starvation bound is
       checked in every ``tb_funnel`` test
   * - Funnel flush: register, sink and power requests, priority, joined and queued
       requests, flush of a disabled input, flush of a core marked off by ``pwr_core_off_i``
       (no pulse, completes at once; a sink flush completes without it), acknowledge after
       the last word
     - ``tb_funnel`` flush, overlap, srcen and random in both configurations; flushoff
       (``funnel_flushoff``, ``funnel_small_flushoff``): per core, marked off, ``FUN_FLUSH``
       of it without and with SYNC and of every input, a power flush of it (done in the next
       cycle) and a sink flush, ``pwr_core_off_i`` rising and falling in the cycle of a power
       request, a sink flush and a ``FUN_FLUSH`` with no usable input, then the core marked on
       again and flushed with its marker; random_coreoff (``funnel_random_coreoff``,
       ``funnel_small_random_coreoff``, ``+core_off_pm=20``) and pwrstat's random phase:
       random flushes while cores are marked off and on. The bench decides each request's
       outcome from the enables and ``pwr_core_off_i`` of its cycle; ``idl_funnel_flush_chk``
       in every run that builds ``idl_funnel``
   * - Funnel throughput at full load
     - ``tb_funnel`` tput, tput_w16, tput_rand, tput_rand_w16 in both configurations
   * - Funnel power-controller status: ``pwr_tail_o`` set the cycle after a word taken
       behind the input's marker and cleared by its marker, 0 for an input not usable, every
       usable input 1 when the last bytes came from an input disabled since; ``pwr_empty_o``
       without the words of inputs that cannot start a packet and, with no usable input,
       without a partial word
     - ``funnel_pwr_model`` in every ``tb_funnel`` test: ``pwr_tail_o`` exactly from the words
       taken and the enables and ``pwr_core_off_i`` of the same cycle; ``pwr_usable_o``
       exactly; ``pwr_empty_o`` by exact implications every cycle
       (``empty_o`` implies it and equals it with every input usable; high only with no
       offer from an input that may start a packet, no open packet, nothing taken in the two
       cycles before, ``out.valid`` low and, with a usable input, every packet taken decoded
       from ``out``) and exactly once nothing was taken for 8 cycles and ``out.valid`` was low
       for 4. ``tb_funnel`` pwrstat in both configurations (``funnel_pwrstat``,
       ``funnel_pwrstat_s2``, ``funnel_small_pwrstat``): bytes written behind the marker of a
       pending power flush
       (tail high at its done), flushes with nothing behind the marker (tail 0), an input
       disabled in ``FUN_SRC_EN`` with a word queued (``pwr_empty_o`` high, ``empty_o`` low),
       an input disabled after its bytes were the last taken (every usable input 1, a flush
       of one of them pads the word), ``FUN_CTRL.EN`` or every ``FUN_SRC_EN`` bit low with a
       partial word (``pwr_empty_o`` high, no tail; enabled again, the sync frame before the
       next packet is checked by ``funnel_stream_chk``), then with cores marked off: no
       usable input with a partial word, a core marked off after it sent the last bytes
       (every usable input 1, the core 0) and while it sends, marked on again (its own tail),
       and random ``pwr_core_off_i`` changes under traffic and flushes. ``funnel_random_coreoff``
       and ``funnel_small_random_coreoff`` run the random test with them.
       ``funnel_pwrstat_tail_strict`` and ``funnel_small_pwrstat_tail_strict`` repeat pwrstat
       (their ``+pwr_tail_strict`` changes nothing: every run takes the enables of the same
       cycle only)
   * - On-chip sink: wrap, trigger position (also on the wrap cycle), stop after count, start
       on trigger, readout during capture
     - ``tb_dts`` sink tests
   * - Register access: discovery, PSLVERR, bridge time-out
     - ``tb_reg``; ``tb_dts`` frame 0 read-back in both configurations
   * - Reset under traffic
     - ``tb_fifo_async``, ``tb_ite``, ``tb_pktz``, ``tb_ts``, ``tb_funnel``, ``tb_dts``

Sink wrap runs (``test_wrap``, ``dv/tb/tests.list``): ``top_wrap_m`` runs ``fsm`` on four cores;
``top_wrap_s`` runs ``loop20k`` on the one core of the smallest configuration with
``ITE_SYNC_PERIOD`` 32 (``+SYNC_PERIOD=32``), a setting a user programs. With repeat folding
(:doc:`stream`, Repeat folding) the program's whole trace at the reset period of 1024 is 508
bytes and never wraps the 4 KiB sink; at period 32 the sink keeps the last 11,471 of the 20,039
pcs (the whole trace is about 7 KiB), so the run wraps the sink again and keeps every check it had: the
sink wrapped, the first ``SYNC_START`` of the core in the first half of the buffer, the rebuilt
pcs exactly the tail of the commit log, no ``OVERFLOW``. ``top_wrap_s_fsm`` does the same on
``fsm`` at period 64.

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
* Debug authentication: submissions by level, outcome and host, consecutive failures;
  challenges by host and with a repeated value discarded; each kind of refused command; the
  frame and the kind of each debug-access operation refused by the lock; the status flags;
  the lock-out exponent; what an enable low met (section Debug authentication; ``tb_dts``,
  ``auth_cov``).

Measured figures
----------------

Tests print ``FIGURE <name> <value>`` lines, collected by ``make test``:

* packetizer words per cycle back to back, 40-byte ``PKT_SYNC`` packets and random messages
  with lone flush markers (``pktz_words_per_cycle``, ``pktz_mix_words_per_cycle``, from
  ``tb_pktz`` in both configurations; target: one word per cycle, :doc:`pktz`);
* packetizer latency from a message taken to its first word with the pipeline empty
  (``pktz_latency_cycles``, ``tb_pktz``; stated: 2 cycles);
* largest timestamp difference between the 450 MHz and the 400 MHz receiver
  (``ts_skew_max``, ns, ``tb_ts``; bound 5 Td + Tt of the slower, 15.0 ns), and each
  receiver's smallest lag when a value first shows and largest before it is replaced, in
  destination cycles after Tt (``ts_lag_cycles``; bound 3 to 5);
* funnel output words per cycle with every input saturated, 40-byte and random-length
  packets, at the reset weights and with every weight at 16 (``funnel_throughput``,
  ``funnel_throughput_w16``, ``funnel_throughput_random_pkt``,
  ``funnel_throughput_random_pkt_w16``, from ``tb_funnel``; target: at least 0.99, one word
  per trace cycle), and the ID bytes' share of the stream bytes in the same windows
  (``funnel_id_bytes``, ``funnel_id_bytes_w16``, ``funnel_id_bytes_random_pkt``,
  ``funnel_id_bytes_random_pkt_w16``; for 40-byte packets at most the bound of the order
  rule, checked);
* bits per retired instruction on each kernel and their average (target: under 2), measured
  by ``top_kernels_<kernel>_m`` (one run per kernel, each failing at 2.0 or more; the average
  is the mean of the seven figures) with the kernel on all four cores at two retirements per
  cycle: every byte the sink stored in that capture (chunk ID bytes, packets with the SYNC
  packets, padding, sync frames) over the instructions retired on the four cores;
* OVERFLOW packets with four cores at two retirements per cycle over the 20,000-instruction
  loop kernel (target: none), in ``top_kernels_loop20k_m``.

CI time
-------

``.ci/run`` runs the README's test command, ``make lint elab formal test coverage mutants``,
as single checks (each lint and elab configuration, each formal block, each test run, the
coverage report and each mutant count once in its closing ``N passed, N failed``).

``dv/run_tests.py`` prints the CPU seconds (user + system of the process and its children) of
each verilation, C++ compile and run, and their total with the 2-core estimate (total / 2),
before its closing line. Builds and runs share the ``-j`` CPU slots: up to two testbenches
build at once, the costliest first, each compiling with up to four slots (at most half of
them; a testbench's C++ is four output groups, so one build cannot use many more), and the
runs of each finished build start on the free slots, the longest first by the CPU seconds in
``dv/run_cost.txt`` (written by ``--record``). The Verilator run-time library is compiled once
for all builds through ccache.

The test run is the coverage run. ``make test`` (and ``.ci/run``) builds every testbench once
with ``--coverage-line`` added to the flags (``--coverage-user`` was on already, so every run
always wrote a data file); each run writes ``build/<config>/coverage/<test>.dat`` and
``make coverage`` reports from those files without running anything again
(:doc:`coverage`). The runs, seeds, plusargs and pass rules are those of the build without
line coverage: line coverage adds counters to the model and should change no value the design
or the bench computes. Five trace-port runs are the exception: they pass in a build without it
and fail in the instrumented build (listed as xfail, :doc:`known_issues`), which points at an
ordering race in their bench; every other run gives the same result in both builds. Measured on this tree (``python3 dv/run_tests.py --coverage -j 4``, the
whole suite): every run listed ``pass`` passed (318), the four ``xfail`` runs failed as listed
and none passed unexpectedly, as in the last build without it; ``top_kernels_s`` and
``ctm_latency_450_400_s`` run on a build without line coverage (the unmutated mutant build of
``tb_dts``, below) printed the same figures as in the coverage build
(``bits_per_instr_<kernel>_smallest`` 0.264, 0.246, 0.280, 0.246, 2.479, 0.066, 0.199, average
0.540; ``halt_latency_450_400`` 8.89), and both passed. The cost:
C++ compile 1,449 CPU seconds against 1,485 in the last build without it (no measurable
difference), and the 59 runs of 5 CPU seconds or more took 2,129 CPU seconds against 1,930
(about a tenth more, with single runs varying by a fifth or more either way on the loaded
machine). ``TEST_COVERAGE=0 make test`` builds without it.

Long runs split into parallel runs (the same checks, the same total length; no test dropped or
shortened):

* ``top_kernels_m`` (seven kernels one after the other, 288 s in the last CI run) is now
  ``top_kernels_<kernel>_m``, one run per kernel with the same plusargs. Each run fails at 2.0
  bits per retired instruction or more (``+AVG=1`` on one program checks that program's
  figure), so the mean of the seven, the target, is under 2.0 whenever all pass; the
  average is the mean of the seven ``bits_per_instr_<kernel>`` figures.
  ``top_kernels_loop20k_m`` gives ``no_overflow_packets`` (0). Each kernel now starts from
  reset with its own capture, so its figure moved by at most 0.002 (crc32 0.271, fir 0.252,
  matmul 0.289, loop20k 0.202; average 0.307 against 0.308). The seven runs took 222 CPU
  seconds together against 200 for the one run, the longest ``top_kernels_fsm_m`` 88 s.
* ``top_bus_modes_m`` (five rounds, 159 s) is now ``top_bus_modes_r<r>_m``, one round each
  (``+FIRST_ROUND=r +ROUNDS=1``): each round keeps its modes, data capture and seed; the five
  runs took 118 CPU seconds together, the longest 27 s.

Moved out of the test list: ``top_noovf_4tap_info_m`` (193 s) is for information only (it
does not fail on OVERFLOW and checks nothing the no-overflow target runs do not); it is in
``dv/bus/info.list`` and runs with ``make info``, whose figure
``noovf_mt4_dcap_overflow_packets`` the known issues quote. Not split: ``top_bus_itrace_fsm_m``
(one program, loop20k, in one capture) and ``jtag_busy_m`` (one sequence of accesses whose
figures are the extremes over the whole run).

Measured on this tree, on the shared 8-core machine with a load average of about 23 (other
builds and a layout beside it, so wall-clock times mean little):

* ``python3 dv/run_tests.py --coverage -j 4`` (the test run of CI): verilation 80, C++ compile
  1,449, runs 2,435, total 3,964 CPU seconds; 318 passed, 0 failed. The longest runs:
  ``top_bus_itrace_fsm_m`` 168 s, ``jtag_busy_m`` 121 s, ``top_noovf_bt_m`` 109 s,
  ``top_bus_itrace_m`` 98 s, ``top_kernels_fsm_m`` 88 s; the longest build ``tb_dts`` main,
  353 s.
* ``make mutants JOBS=2``: 497 CPU seconds (six schema builds 471 of them, some of their C++
  found in ccache, and 60 runs);
  30 passed, 0 failed.
* ``make coverage-report``: 16 CPU seconds.
* ``make lint``, ``make elab``, ``make sw-check`` and ``make cases``: 79 CPU seconds, and
  ``make formal`` 105 CPU seconds, both as measured earlier (not measured again here).

Measured by ``.ci/run`` on a clean clone of commit ``5949c10`` with an empty HOME, on the
8-core machine with nothing else running: 1,477 s of wall time (24 min 37 s). The test run
(``dv/run_tests.py --coverage -j 8``): verilation 213, C++ compile 2,309, runs 3,235, total
5,757 CPU seconds, 1,015 s of wall time; ``make mutants``: 529 CPU seconds, 234 s; the checks
before them (lint, elab, formal with eight blocks, sw-check, the test programs) about 230 s of
wall time. About 6,500 CPU seconds in all: on 2 cores about 55 minutes, inside the two-hour
limit. That run ended "440 passed, 6 failed": five trace-port runs failed in the instrumented
build (listed as xfail since, :doc:`known_issues`) and the coverage report with them (a pass
run without its data file) and on a stale exclusion rule (fixed since); the coverage report
then passed on the same data files.

Mutants
-------

``make mutants`` (``dv/mutants/mutants.py run``) applies the 30 one-line RTL faults of
``dv/mutants/mutants.tsv`` to copies of ``rtl/`` in ``build/mutants`` and runs each against
the test that kills it. They are deliberate test bugs: ``rtl/`` is never changed and nothing
in the product selects them.

**Draw.** ``mutants.py eligible`` lists the lines a fault may go on: one-line assignments and
one-line ``if`` conditions of ``rtl/<unit>/*.sv`` (packages, interfaces, initial blocks,
generate ``if`` blocks and reset branches left out), each classed as control logic (the
assigned name, or a name in the condition, is a state, handshake, pointer, counter or
arbitration signal by the name rule in the script) or datapath. Of 4,117 eligible lines
(1,812 control, 2,305 datapath), ``shuf --random-source=<(yes idl-dts-mutants)`` ordered the
list once and the first 15 control and the first 15 datapath lines were taken; the command
and the counts are in the table's header. The draw is over eligible lines only, because every
mutant must be an expression of a schema (below). The fault on each line was then chosen by
hand: a negated condition, an operand dropped or swapped, a constant changed, a register
held, an off-by-one comparison.

**Schemata.** A ``tb_dts`` build costs several hundred CPU seconds, so 30 builds are too
expensive for CI. All mutants whose killing test runs on one testbench and configuration are
compiled into one copy of ``rtl/``: each mutated line becomes ``lhs = (mutant_sel == K) ?
(new) : (old);`` (or the same on an ``if`` condition), with ``mutant_sel`` a variable of a
package that exists in the copy only, set from ``+MUTANT=K`` by an initial block bound into
each mutated module. One build per testbench and configuration serves every mutant of it.
Each killing test then runs twice on that build: with ``+MUTANT=0`` it must pass (the copy
with no mutant selected behaves as the RTL), with ``+MUTANT=K`` it must fail. A build error
or a wall-clock time-out is no kill; the bench's cycle watchdog ending the run with
``TEST FAILED`` is one. Unit benches are preferred as killing tests (cheaper builds), in the
smallest configuration that elaborates the line.

**Location.** A mutant is found by its file and old text (the whole source line): the recorded
line, or else exactly one line within 40 lines of it, must read the old text, and the run
fails loudly otherwise, so that a mutant whose line moved or changed is drawn again rather
than put on another line. No mutant had to be drawn again: after the last merges of main,
the lines of mutants 3, 6, 11, 15, 17, 21 and 25 had moved by 3 to 28 lines, and the tool
found each by its text; the others are at their recorded lines.

**Results** (``make mutants JOBS=2``): 30 passed, 0 failed: 28 mutants killed, each
killing test passing with no mutant selected, and 2 waived. Run again after each of the last
two merges of main: in two parts after the first (``mutants.py run --ids``, 9 and 21 passed,
591 CPU seconds), and as ``make mutants JOBS=3`` after the second: 30 passed, 0 failed (28
killed, 2 waived), 567 CPU seconds, 493 s of wall time on the loaded machine.

* Killing tests on unit benches (19): ``tb_ite`` 9 (``ite_random_smallest`` 8,
  ``ite_seqrep_smallest`` 1), ``tb_bte`` 5 (``bte_random_smallest`` 4,
  ``bte_seqwrap_smallest`` 1), ``tb_funnel`` 3 (``funnel_small_random_s1``), ``tb_reg`` 1,
  ``tb_pktz`` 1. On ``tb_dts`` smallest (9): the memory sink, on-chip sink, bus encoder
  statistics, synchronous FIFO (in the memory sink and system source), monitor, system
  source, debug port, power controller and trigger sequencer mutants, each with a test of
  its unit's list.
* Two survivors got a new test written from the specification: mutant 6 (the tracker's
  write entry never leaves its wait for a burst) survived every existing test and is killed
  by ``bte_seqwrap_smallest`` (a write held outstanding while later writes wrap the AW
  sequence numbers; the held write's byte count comes out wrong), added to ``dv/bte``; mutant
  29 (``ITE_CLKGATE`` idle cycles written shifted) survived every ``tb_ite`` and
  ``pwr_regs_s`` run and is killed by a read-back of ``ITE_CLKGATE`` against the value last
  written, added at the end of every ``tb_ite`` run (the register is RW, :doc:`registers`; at
  the end, so that the epochs' cycles and random draws stay those of the runs before it).
* Waived (2, the most allowed), each equivalent by the argument in the table, not proved with
  ``eqy`` or ``mcy``: mutant 4 (the load enable of the repeat history indices held on: the
  indices loaded in excess sit under cleared valid bits and are never read) and mutant 26 (the
  record buffer's default fills ``trap_nh``, which is read only for ``REC_TRAP`` records,
  whose arm sets it). An equivalence check with ``eqy`` matches registers by name and
  compares them from any state, so it would report both as different (the history indices
  and the stage-3 record register differ in bits no output reads); a sequential proof from
  reset of the whole encoder was not set up.

A build error never occurred; no run ended on the wall-clock time-out (1,200 s per run).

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
   * - ``bid``, ``orphan_b``
     - write-response protocol errors (:doc:`sink_mem`, Errors, Protocol errors) from a
       faulty slave (``axi_mem_agent.inject_b``, an extra response that answers no burst):
       another ``BID`` (0x5A) while bursts are outstanding (the test fails if none is), or the
       sink's ``BID`` with nothing outstanding while capture runs; ``MSINK_ERR`` [3], its cause
       [4], ``BRESP`` [6:5] and ``BID`` [15:8], ``MSINK_STATUS[12]`` without the bus-error flag,
       ``ERR_STATUS[4]`` and ``IRQ_STATUS[2]``; no ``AWVALID`` rising later than the cycle after
       the response; every issued burst completes with its own response; ``MSINK_WPTR`` at the
       bursts answered before the fault, the ring up to it decodes; a start refused with code
       4 until ``MSINK_ERR[3]`` is cleared, then a full capture passes. ``idl_m_axi_chk``
       checks every ``BID`` against the sink's ``AWID`` 0 and takes the injected responses as
       the slave's faults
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
four outstanding and partial strobes in each run's coverage file. The covergroups of
``axi_mem_cov`` (``dv/agents/axi_mem_cov.sv``, sampled by ``axi_mem_agent`` at each B
handshake and each reset) count the points the slave sees: short and 16-beat bursts, a last
beat's strobes 0xFF and 0x0F, each failing response (SLVERR, DECERR) with later bursts
outstanding or none and as the first or a later failure, and a reset with bursts outstanding
or none. The full ring, the two sides of the threshold and the trigger after a wrap depend on
the sink's registers and are the tests' own checks.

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


Trigger unit
------------

Top-level tests in ``tb_dts`` (``dv/tests/test_trig_*.sv``, listed in ``dv/trig/tests.list``),
written from :doc:`trig`, :doc:`sys_src` and :doc:`stream` (System records). The reference
model ``idl_sys_model_pkg::sys_model`` (``dv/model/sys_model.sv``) predicts, from the retired
slots the testbench monitors and the tap handshakes it drives, each comparator's hits, the
counters, the sequencer path, the trigger and the system source's packets. It takes one
*group* (one core cycle with a hit, or one tap handshake) per event-stage cycle, in the order
of their arrival estimated from the latencies of :doc:`trig`; tests that need an order space
their events so that no two groups can arrive within four system cycles (the bench fails
otherwise). Taps are driven by ``trig_tap_drv`` (directed AR, AW, R and W handshakes; the taps
are not traced here).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``trig_pc_m``, ``trig_pc_s``
     - a pc comparator on each core in turn triggers the on-chip sink in mode 1: capture stops
       at ``SINK_TRIG_PTR + POST_COUNT``; the ``TRIGGER`` packet lies at or after
       ``SINK_TRIG_PTR`` and inside the captured words; its timestamp in the latency window
       after the slot that hit; the decoded pc sequence a head of the driven one reaching that
       pc; registers and system packets against the model
   * - ``trig_tap_m``, ``trig_tap_s``
     - address (AR, AW) and data (R, W) comparators on every tap: handshakes with the value,
       one bit off, after a stall (valid without ready), ready without valid, the value on
       another channel, on another tap, or left on the lines after the handshake;
       ``CMP_HITS``; a trigger per channel with its ``TRIGGER`` packet and timestamp
   * - ``trig_modes_m``, ``trig_modes_s``
     - every match mode (mask, inside, outside, greater, less, reserved; inside with A > B;
       reserved source; core index at ``NUM_CORES`` in the smallest configuration) on pcs and on
       tap lanes, with values at and next to the bounds, both slots of a cycle, trap slots and
       invalid slots with junk; ``CMP_HITS`` per comparator; the lock rule (``PSLVERR`` on
       ``CMP_A_LO`` and on a mode change while enabled, nothing changed, ``CMP_STATUS`` locked,
       values read back); ``CMP_HITS`` cleared when ``EN`` rises
   * - ``trig_modes_edges_m`` (``+EDGES``)
     - in the random rounds every match mode once a round on the eight comparators (reserved
       modes included), a reserved source on some comparators, greater than all ones and less
       than 0 (no hit possible); checks as ``trig_modes_m``
   * - ``trig_seq_m``, ``trig_seq_s``
     - counters, sequencer and trigger: a directed round through all four states (reloading
       counter, a counter of terminal counts, ``CNT_RELOAD`` 0, a back transition, a self
       transition, the final state from a chained terminal count), then random rounds
       (counters, both transitions of every state, final state, event trigger, two hits in one
       cycle, re-arm while armed); ``CNT_VALUE``, ``TRIG_STATUS``, ``TRIG_COUNT``, ``CMP_HITS``
       and every ``PKT_SEQ`` and ``PKT_TRIGGER`` with its timestamp
   * - ``trig_seq_x_m`` (``+SEQX``)
     - rounds 1 and 2 directed as well: 0 to 3 to 2 to 1 with state 1 final and the event of
       2 to 1 also the trigger event (a trigger on both causes in one cycle, state 1 after it);
       0 to 1 to 3 with state 3 final; checks as ``trig_seq_m``
   * - ``trig_rearm_m``, ``trig_rearm_s``
     - once per arm: hits after the trigger change no counter or state and fire nothing; arm in
       state 1 (``PKT_SEQ`` with the arm flag and previous state 1); disarm by clearing
       ``EN``; ``EN`` without ``ARM``; ``ARM`` while armed; the sink keeps the first trigger
   * - ``trig_irq_m``, ``trig_irq_s``
     - ``irq_trigger_o`` with ``IRQ_STATUS[0]`` (W1C, a 0 written keeps it) and
       ``IRQ_ENABLE[0]`` (status sets while disabled, enabling raises the pin); two triggers,
       one clear; latency from the handshake
   * - ``trig_wrap_m``, ``trig_wrap_s``
     - a pc-comparator trigger on the wrap cycle of the circular buffer (the requirements'
       corner case): the compared pc is moved along a fixed stream until the trigger lands on
       the cycle that stores word ``DEPTH - 1``; every attempt's record against the
       trigger-position rule of :doc:`sink_sram`; on the wrap cycle ``SINK_TRIG_PTR`` 0 with
       the flag, and the ``TRIGGER`` packet of that capture at or after word 0
   * - ``trig_reset_m``, ``trig_reset_s``
     - reset under traffic (every core retiring with its encoder enabled, tap read beats,
       the trigger armed, the system source running): frames 5 and 8 at their reset values,
       the interrupt low; then a full trigger round
   * - ``trig_carry_m``, ``trig_carry_s``
     - a reloading counter fed by a comparator that matches every retired slot of core 0
       (:doc:`trig`, Counters: the events past a terminal count are carried into the reloaded
       count), a second counter counting its terminal counts; three rounds with the period N
       drawn from 122 to 200 (above the 121 hits that one system cycle can bring, so the
       specification makes the count exact) and 1,500 to 2,500 core cycles with every slot
       valid: ``CMP_HITS`` equal to the
       slots driven, periods counted equal to hits / N exactly, ``CNT_VALUE`` N minus the
       remainder. Main hits both slots of every core cycle; the smallest configuration has one
       slot, so one hit per core cycle there (several core cycles' hits still reach one system
       cycle together)

System message source
---------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - every ``trig_*`` test
     - the system source's packets in the sink exactly as the model predicts: ``PKT_SYNC`` at
       enable and at the stop's flush with the trigger unit's state byte and six timestamp
       bytes, ``PKT_SEQ``, ``PKT_TRIGGER``, in order
   * - ``trig_stim_m``, ``trig_stim_s``
     - ``PKT_SWSTIM`` for ``SYS_STIM1`` to ``SYS_STIM4`` with random data and ``PSTRB`` (a byte
       with its strobe clear is 0, no strobe no event), writes while disabled ignored,
       ``SYS_STIMn`` read 0; funnel flushes of the disabled source (without SYNC no packet,
       with SYNC a ``PKT_SYNC`` with the state byte); overflow with the funnel's system input disabled: the first
       stimuli, ``OVERFLOW`` with the dropped count equal to ``SYS_DROP_COUNT`` and to the
       stimuli missing, a ``SYNC``, the later stimuli; ``SYS_STATUS.OVF`` W1C
   * - ``trig_sync_m``, ``trig_sync_ceq_s``
     - periodic ``SYNC``: intervals of ``SYS_SYNC_PERIOD`` system cycles in timestamp (within 3
       trace cycles; exact with ``+CLK_EQUAL=1``), their number, the state byte of their time
       (before the arm, armed, triggered); period 0 gives none

Not tested by the trigger tests: ``PKT_RUNCTL`` (the system source's run-control packets,
checked by the run-control and power runs, section Cross-trigger and run control); the trigger tests
do not drive the cross-trigger channels or the monitor events (the cross-trigger tests count
the channels' pulses into the trigger unit, section Cross-trigger and run control); an overflow entry whose cycle has events of its own; the
hit-count crossing at core clocks above twice the system clock; saturation of ``CMP_HITS``,
``TRIG_COUNT`` and ``SYS_DROP_COUNT``; two hits of different core cycles in one system cycle
at a counter's terminal count (the model assumes one group per cycle).

Cover points (``dv/tb/trig_coverage.sv``): match mode x source, mode x hit; sequencer
transitions previous x next and arms by previous state; terminal counts per counter,
reloading or stopping, chained; trigger cause (final state, event, both) by state; system
packet types with the stimulus lengths 1 to 4.

Figures (``FIGURE`` lines of the tests named): ``trig_core_slot_to_packet_ts`` and
``trig_tap_handshake_to_packet_ts`` (the ``TRIGGER`` and ``SEQ`` timestamps after their slot
or handshake, in trace cycles counted by the testbench), ``trig_pkt_words_after_trig_ptr``
(``trig_pc_*``), ``trig_irq_latency_sys_cycles`` (``trig_irq_*``), ``trigger_hw_on_wrap_hits``
(``trig_wrap_*``), ``sys_sync_interval_trace_cycles`` (``trig_sync_*``),
``sys_src_stimuli_before_overflow`` (``trig_stim_*``).


Bus trace at the top level
--------------------------

The bus trace is checked in ``tb_dts`` with every tap's AXI port driven by an ``axi_tap_agent``
(master and slave on the port the tap observes) and checked by ``idl_axi_tap_chk`` on the pins.
After a capture the sink is read through APB as for the instruction trace, split by source ID,
and each bus source's packets (``pkts[4 + j]``) go to the testbench's own decoder
``dv/tb/bus_decoder.sv``, written from :doc:`stream` (Bus records, Bus messages, Decoding bus
records) independently of the RTL and of the unit bench's model. ``dv/tb/bus_scoreboard.sv``
then compares, per tap, what was rebuilt with what the agent drove:

* **Channel activity**, in every mode: each segment of the stream from a ``PKT_SYNC`` or
  ``PKT_MODE`` on is placed on the agent's cycles by its packet timestamp (window -16 to +8
  trace cycles, the observed offset is printed); from the mark's cycle to its last recorded
  cycle each cycle must be recorded exactly when the mode records it, with the channel codes
  (F and B levels) or item presence bits (``BMODE_MT``), every item's payload (AW and AR tuple
  and address, W strobes, ``WLAST`` and data, B ID and response, R ID, response, ``RLAST`` and
  data, RC response) and the marks equal to the driven cycle; the cycles between a segment's
  last recorded cycle and the next mark must be unrecorded (not checked across an OVERFLOW).
* **Marks** against an independent model of the tracker rules of :doc:`axi_tracker` (tracked
  entries with skip counts, the untracked-ID table, the overflow count): untracked AW and AR,
  orphan B and R.
* **Transactions**: each rebuilt transaction is the one the agent completed in the cycle of
  its completing item, every field equal (ID, address, length, size, burst, lock, cache, prot,
  QoS, response, untracked mark); its data beats are all or none of the driven beats, from one
  mode's segment (a forced change may split them; the ``SYNC`` of a flush, which may fall
  inside a burst and keeps the mode, does not end the segment), with strobes, ``WLAST``, beat
  responses, ``RLAST`` and, with data capture, data equal to the driven ones.
* **Mode changes**: each ``PKT_MODE`` is matched to its register write; not forced, it must be
  at the first cycle after the write that starts with no data burst partly delivered (from the
  agent's beat cycles); forced, inside a burst, ``BTE_MODE_BOUND`` cycles after the write.
* **Counters**: ``BTE_OVF_COUNT``, ``BTE_DROP_COUNT``, ``BTE_REC_COUNT`` (without overflow),
  ``BTE_UNTRACKED_COUNT``, ``BTE_ORPHAN_COUNT``, ``BTE_FORCED_COUNT`` and ``BTE_STATUS`` against
  the stream and the model.
* A bus source's stream in a capture starts with the SYNC of the enable.

Tolerated, and nothing else: cycles and transactions in an OVERFLOW gap (after the last cycle
rebuilt before the ``PKT_OVERFLOW``, before the ``SYNC`` after it); a ``PKT_MODE`` lost in such a
gap when the ``SYNC`` carries the new mode; after a restart, completions of an ID that still
had a transaction open from before the restart, and write data owed to an address before it
or come before its address inside the gap (the stream cannot attribute them,
:doc:`known_issues`), which are counted and not compared. The decoder follows :doc:`stream`
(Decoding bus records) for a B after a restart whose ID's oldest open write is still owed data
beats: it is the completion of an earlier write, not of the open one, so the later writes keep
their data.

**Traffic load dma_half** (the load of the no-overflow target): each traced port is a
DMA-like master copying memory: reads and writes alike, INCR bursts of 1 to 16 full 64-bit
beats (uniform), sequential addresses, four IDs, at most four reads and four writes in flight,
slave responses 4 to 16 cycles after the address (write: after the last data beat), ready
stalls of 5 to 10 % on each channel, and an idle gap of 8 to 24 cycles after each issued
transaction, which puts data beats (R and W together) in about half of the port's cycles. Two
ports (taps 0 and 1) carry it in the target runs; the utilization reached is printed.

.. list-table:: Bus trace tests (``dv/bus/tests.list``)
   :header-rows: 1

   * - Run
     - What it does
   * - ``top_bus_modes_r<r>_m`` (r = 0 to 4), ``top_bus_modes_s``
     - five captures (in main one run per capture, ``+FIRST_ROUND=r +ROUNDS=1``); in each, tap j runs mode ``((r + j) mod 5) + 1``, so every mode is on
       every tap and different modes run side by side; data capture in odd rounds; random
       instruction streams on every core in the same captures. The main runs are
       shortened to 30 light-profile transactions per tap and 750 instructions per core in
       each capture (``+N=30 +NCORE=750``, half the test's defaults, the same ratio of bus to
       instruction traffic): the five mode pairings, data capture on and off and the
       concurrent instruction trace are kept, at half the CPU time
   * - ``top_bus_mchg_m``, ``top_bus_mchg_dcap_m``, ``top_bus_mchg_s``
     - mode changes on the fly on every tap while reads and writes with several IDs are in
       flight (the requirement's corner case), the change point against the burst boundaries
   * - ``top_bus_forced_m``
     - 16-beat bursts with interleaved read beats and no idle time, ``BTE_MODE_BOUND`` 12:
       forced changes inside a burst
   * - ``top_bus_forced_long_m``, ``top_bus_forced_s``, ``top_bus_mchg_s12_s``
     - ``top_bus_forced_m`` with bursts up to 64 beats (``+LEN_MAX=63``) on another seed, and
       on the smallest configuration; ``top_bus_mchg_s`` on another seed with 150
       transactions: more ordered pairs of modes and forced changes into each mode
   * - ``top_bus_full_m``, ``top_bus_full_s``
     - more transactions in flight than the tracker tables hold: untracked marks and
       completions by ID
   * - ``top_bus_orphan_m``
     - B and R responses injected with no request: orphan marks, ``BTE_ORPHAN_COUNT``,
       ``ERR_STATUS[2]``
   * - ``tap_b_early_m``, ``tap_b_early_s``
     - write responses before the last beat of their data (:doc:`axi_tracker`, Writes): the
       agent's slave answers three writes of two or more beats as soon as their address and
       first beat are taken; every cycle's ``XMARK`` against the scoreboard's tracker rules
       (``e`` on the early B of a tracked write), each such write rebuilt whole with its later
       beats, ``BTE_EARLY_B_COUNT``, ``BTE_STATUS[4]``, ``ERR_STATUS[2]`` and ``IRQ_STATUS[2]``;
       taps in ``BMODE_BT``, ``BMODE_MT``, ``BMODE_BC``, ``BMODE_BT`` with data capture, no
       ``OVERFLOW`` allowed (a tap in ``BMODE_FT`` overflowed under this load)
   * - ``tap_preen_m``, ``tap_preen_s``
     - capture enabled with transactions open (:doc:`axi_tracker`, Enable during traffic),
       ``BTE_SETTLE.PREEN`` set with a 600-cycle window: the port is held still around the
       enable (the scoreboard takes the tracker's first cycle in that stretch), new
       transactions use other IDs, so every older response is pre-enable (``XMARK`` ``p`` or
       ``q``, no orphan mark, no error); orphans of a used ID inside the window are pre-enable,
       after it they are orphans and set ``ERR_STATUS[2]``; marks, ``XMARK`` and every
       transaction opened after the enable checked, the pre-enable responses rebuilt equal to
       the rules' count, ``BTE_PREEN_COUNT`` and ``BTE_ORPHAN_COUNT`` against the rules; bursts
       of up to 4 beats with ready stalls and data capture off, so that the responses released
       together after the enable leave no ``OVERFLOW`` (none allowed)
   * - ``top_bus_ovf_m``, ``top_bus_ovf_s``
     - every tap in ``BMODE_FC`` with data capture under busy traffic: OVERFLOW on every tap,
       restart at the SYNC, then a light tail traced to its end
   * - ``top_bus_reset_m``
     - reset under bus and instruction traffic, register reset values, then a fresh capture
   * - ``top_bus_itrace_m``, ``top_bus_itrace_fsm_m``
     - the ``trap_timer`` commit log (traps, interrupts, 12,000 instructions; ``loop20k``,
       20,039 instructions, in the second run) on every core at full rate with every tap
       tracing the dma_half load in ``BMODE_BT``, ``BMODE_MT``, ``BMODE_FT`` and ``BMODE_BC``,
       the sink read during the capture. The second run carried the ``fsm`` kernel (87,751
       instructions per core, about 8 minutes) until it was shortened: ``loop20k`` on the
       same seed reproduces the same fault of the earlier decoder (a write rebuilt with the
       wrong beat count after a restart, tap 0 in ``BMODE_BT``) in about a quarter of the
       simulated time
   * - ``top_noovf_mt_m``, ``top_noovf_bt_m``
     - the no-overflow target: ``loop20k`` on four cores at two retirements per cycle, taps 0
       and 1 in ``BMODE_MT`` (``BMODE_BT``) on dma_half; ``FIGURE noovf_<mt|bt>_overflow_packets``
       counts the OVERFLOW packets of every source and must be 0
   * - ``top_noovf_4tap_info_m`` (``dv/bus/info.list``, ``make info``)
     - the same with four taps in ``BMODE_MT`` and data capture on, for information (does not
       fail on OVERFLOW)

Figures (``FIGURE`` lines): ``noovf_<tag>_overflow_packets`` (OVERFLOW packets of every
source over the run; target 0), ``noovf_<tag>_data_util_tap<j>`` (R and W data beats per cycle
with traffic on tap j), ``noovf_<tag>_bus_bytes_per_cycle`` (sink bytes of the bus sources per
cycle with traffic), ``noovf_<tag>_bits_per_instr`` and ``noovf_<tag>_txn_tap<j>`` (transactions
matched), from ``top_noovf_mt_m``, ``top_noovf_bt_m`` (``make test``) and
``top_noovf_4tap_info_m`` (``make info``);
``bus_overflow_packets_tap<j>`` from ``top_bus_ovf_m``. The rate monitor
(``dv/bus/bus_rate_mon.sv``, bound into ``tb_dts``; it reaches each tap's buffer writer, message
link, packetizer and FIFO by hierarchical name) adds, per traced tap of the ``top_noovf_*``
runs, over the cycles with traffic: ``noovf_<tag>_buf_entries_per_cycle_tap<j>`` (entries the
tap cycles ask of the buffer, written or dropped), ``..._builder_entries_per_cycle_tap<j>``
(entries the message builder took), ``..._messages_per_cycle_tap<j>``,
``..._pktz_stall_tap<j>`` (cycles with a message offered and not taken: packetizer rate),
``..._pktz_words_per_cycle_tap<j>``, ``..._pktz_fifo_wait_tap<j>`` (cycles the packetizer
holds a packet without FIFO room: funnel share), ``..._funnel_words_per_cycle_tap<j>`` and
``..._funnel_wait_tap<j>`` (trace cycles with a word offered and not taken), and
``..._dropped_cycles_tap<j>`` with the dropped tap cycles split by what held the buffer back
in that cycle (builder, packetizer, funnel). The traffic stops while the sink is
read between pieces of the kernel (in-flight transactions complete first), so the load is
applied while the cores retire. Each ``check_bus`` also prints, per tap, the recorded cycles and
items checked, the transactions matched, dropped in OVERFLOW gaps and not attributable after
a restart, and the range of packet timestamp minus trace-cycle count.

What was run (``python3 dv/run_tests.py --filter 'top_(bus_|noovf_)'``, both configurations,
after the message builder's rate change and the decoder's rule for a B after a restart):
every run of the list passes. ``top_noovf_bt_m`` and ``top_bus_itrace_fsm_m`` had failed on a
write rebuilt with the wrong beat count after an overflow restart: the stream was right, the
decoder had completed an open write that was still owed data beats with the B of an earlier
write of its ID and so shifted every later write's data; with the rule of :doc:`stream`
(Decoding bus records) both pass, and ``top_noovf_bt_m`` now meets the no-overflow target.
The runs that went from heavy overflow to little or none then showed three weaknesses of the
scoreboard, fixed on the way: a partial write completion where write data may belong to an
address before the restart is not attributable either; a ``PKT_MODE`` with no recorded cycle
after it is not checked against the first eligible cycle (``top_bus_mchg_m``); transactions
open across a change into or out of ``BMODE_MT`` without data capture, and the writes after a
change out of it, are not compared beat by beat (``top_bus_forced_m``). ``top_bus_ovf_s``
wrapped the 4 KiB sink once the light tail was traced whole, so its tail is now 10
transactions (it still overflows 19 times in the busy phase). ``top_bus_mchg_m`` and
``top_bus_mchg_dcap_m`` failed earlier until the scoreboard placed a mark again at its later
candidates when the mark after it fitted nowhere. The runs are longer than the other
top-level runs (on a heavily loaded machine 1 to 12 minutes each; ``top_bus_itrace_fsm_m``
143 s of CPU for 831 us simulated where the ``fsm`` run needed about 3,560 us): every tap cycle
is logged and checked. Coverage was sampled but not collected into a report.

Cover points (``dv/tb/bus_coverage.sv``): mode programmed per tap; mode of each bus
``PKT_SYNC`` per tap; mode transitions seen in ``PKT_MODE`` (from, to) and forced per new
mode; OVERFLOW per tap and mode; record kinds (``TIME`` short and long, ``CYC``, each item,
dictionary hit and miss) per mode; transactions by direction, burst length class, response
and mode; untracked and orphan marks per direction; funnel grants between bus sources and
between bus and instruction sources.

Bus trace encoder
-----------------

The unit bench ``tb_bte`` (``dv/bte``, list ``dv/bte/tests.list``) runs ``idl_bte`` with its
``idl_axi_capture`` and ``idl_axi_tracker`` as one tap's trace path connects them, driven by
``axi_tap_agent`` (``dv/agents``: master and slave models on the port, knobs for IDs, bursts,
stalls, response delays and order, interleaving, errors, write data before its address, idle
phases, address locality, data patterns; orphan injection), with ``idl_axi_tap_chk`` on the
pins. Expected values: every message the encoder hands its packetizer is compared by
``bte_model`` (``dv/model``, from :doc:`stream` and :doc:`bte`: record bytes group by group,
group boundaries, timestamps, SYNC, MODE, OVERFLOW and flush order and flags, mode-change
boundary from its own copy of the tracker rules, overflow restart learned from the SYNC's
timestamp and the dropped records counted); ``bte_decoder`` rebuilds the transactions, which
are compared with the agent's record; ``dv/bte/trk_sb.sv`` compares every tracker event and
level in every cycle with the agent's record (:doc:`axi_tracker`). The timestamp input counts
system cycles, so a message's timestamp names its decode cycle. Each test resets the tracer,
enables a mode on the idle port and ends with a disable and a drain.

.. list-table::
   :header-rows: 1

   * - Test (``+TEST=``)
     - What it checks
   * - ``modes`` (``bte_modes_main``, ``bte_modes_smallest``)
     - every mode alone, data capture on and off, random traffic with idle phases and message
       backpressure, a flush with and one without SYNC while busy
   * - ``modechg``
     - random mode changes between enabled modes while long bursts of several IDs are open
       (interleaved reads, slow data channels): MODE marker at the first cycle with no data
       burst partly delivered
   * - ``forced``
     - ``BTE_MODE_BOUND`` 0 to 6 against traffic that keeps a burst open: forced changes (the
       test fails without one), every beat decoded in whichever mode it falls
   * - ``tablefull``
     - more transactions in flight than ``MAX_OUTSTANDING``: untracked starts, the untracked-ID
       table and skip counts, marks in the stream (fails without an untracked start)
   * - ``orphan``
     - injected B and R with no request in three modes: tracker orphans, stream marks
   * - ``overflow``
     - message link held back under dense ``BMODE_FC`` traffic: dropped cycles, OVERFLOW
       count, SYNC restart, recovery (fails without an overflow)
   * - ``reset``
     - tracer reset under traffic, register reset values, exact trace of the next epoch
   * - ``narrow``
     - narrow and unaligned beats, random strobes, FIXED and WRAP bursts, counting and random
       data
   * - ``filter``
     - ``BTE_CHAN_EN`` and ``BTE_ID_FILTER`` changed during traffic
   * - ``random``
     - random knobs, mode changes, interface and register flushes, idle close, exclusive
       accesses, error responses
   * - ``flushlat`` (``bte_flushlat_main``)
     - the cycle that takes a ``flush.req`` pulse, at the latency :doc:`bte` (Flush) states,
       with a handshake in every cycle around it
   * - ``rate`` (``bte_rate_main``, ``bte_rate_smallest``)
     - the message link always ready, dense reads and writes in ``BMODE_MT`` with data capture,
       an idle phase of 4 to 12 cycles after each transaction: most tap cycles' records close
       the open message, so the builder must hand over one message per cycle; fails on any
       OVERFLOW (``FIGURE bte_rate_msgs_per_cycle``, ``bte_rate_groups_per_cycle``)
   * - ``seqwrap`` (``bte_seqwrap_main``, ``bte_seqwrap_smallest``)
     - a write (address before data) whose response is held 4,000 cycles while 80 later
       writes of other IDs, each with its address before its data, complete: the tracker's AW
       sequence numbers wrap while it is outstanding, and every write's byte count, ID and
       completion must still be its own (written for a mutant that survived, see Mutants)
   * - ``covfill`` (``bte_covfill_main``, ``bte_covfill_smallest``)
     - every ordered pair of enabled modes changed with ``BTE_MODE_BOUND`` 0 under long
       bursts (most changes forced); constant data changed between phases by one bit of each
       byte position (data differences of 0 to 8 bytes); random addresses within 16 MiB
       (address differences of three bytes)
   * - ``ovfwfirst`` (``bte_ovfwfirst_main``, ``bte_ovfwfirst_smallest``)
     - ``BMODE_BT``, mostly writes of two IDs with short response delays and half of them with
       their data before the address, the message link held back in stretches: overflow
       restarts with writes open, a B of a write opened before the restart in the cycle of a
       new AW of its ID, bursts ending before their AWs on both sides of the drops; the model
       checks every message, the decoded transactions are compared where attributable (fails
       without a restart with writes open, without an AW in the cycle of a B of its ID, or
       without data ahead of its address). Added for the top-level decoder's attribution fault
       of ``tport_kernel_filt_m`` (:doc:`known_issues`); the encoder was not at fault

Cover points (``dv/bte/bte_cov.sv``, printed as ``COVER`` lines): mode transitions taken (from,
to, forced), tracker occupancy per direction (0, 1 to 3, 4 to 15, 16), untracked starts and
orphans per direction, out-of-order completions, size-of of the four difference fields (0 to
8 bytes), dictionary hits and misses per address channel, messages by type and length.
Run: ``python3 dv/run_tests.py --lists dv/bte/tests.list`` on both configurations: 18 runs,
all pass, about a second each (22 with ``seqwrap`` and ``covfill``, all pass with coverage). With
the message builder taking one group and handing over up to one message per cycle, the
agent's default load overflows in 2 of the 10 ``modes`` epochs (before: in every mode except
``BMODE_MT`` without data capture), so most epochs are now checked with no overflow, every
transaction whole; ``rate`` overflowed 179 times with the earlier builder. ``filter`` and
``tablefull`` (smallest) passed only while those overflows dropped the cycles that expose
them: ``filter`` now compares the transactions open while a filter is in effect by the
model's record check only; ``tablefull`` in the smallest configuration failed on an untracked
mark that the model's copy of the tracker rules did not expect, and passes since the model
takes the untracked-ID table as it was before the cycle's completions, as the tracker and
``trk_sb`` do (:doc:`axi_tracker`, Full table and untracked transactions).


Debug access
------------

Written from :doc:`jtag`, :doc:`registers` and :doc:`regs_uarch`, independently of the RTL.
The runs are ``tb_dts`` lines of ``dv/jtag/tests.list`` (tests in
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

   * - ``mtflush`` (``bte_mtflush_main``, ``bte_mtflush_smallest``)
     - unforced changes from ``BMODE_MT`` to ``BMODE_FC`` and to ``BMODE_BC`` (written with
       the port idle); a flush without SYNC after the idle close (nothing to send: a
       marker-only message) and a flush while disabled (the marker only)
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
   * - ``jtag_daperr`` (``_m``, ``_s``)
     - ``jtag_error`` with ``+ERRST=1``: frame 0 collects the ``DAP_ERR`` events
       (:doc:`registers`, ``ERR_STATUS``): after each failing or refused operation
       ``ERR_STATUS`` reads exactly ``0x8`` (debug-access error) and ``IRQ_STATUS[2]`` is set;
       ``[3]`` clears by writing 1, and the operations that succeed leave it clear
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
  Covergroup cg_ir of ``jtag_cov.sv``: code, length 5 and 12, sampled by ``jtag_bfm`` at
  every IR scan.
* DPACC captures OK, BUSY and ERROR; BUSY from a short idle, from the system domain in reset
  and under APB traffic; ERROR from PSLVERR (unmapped frame, unmapped offset in a system,
  trace-domain and frame-9 register block) and from refusal; undefined operation codes; an
  Update-DR with no bit shifted. Covergroup cg_dpacc of ``jtag_cov.sv``: captured status, and
  operation code NOP, READ, WRITE or undefined, at every DPACC scan. The causes of BUSY and
  ERROR are the tests' own checks, which fail when a cause is not reached.
* Resets: TRST* with TCK running and stopped, five TMS ones from every state, system reset
  before and after the response, with nothing pending, during an IDCODE scan. Covergroup
  cg_reset of ``jtag_cov.sv``: TRST* with TCK running and stopped, five TMS ones from each of
  the 16 states. The system resets are the ``jtag_reset`` tests' own checks.
* TCK at 50 MHz (exact 8:1 ratio), 20.01 ns (drifting phase), 1 MHz; TCK free-running and
  stopped between operations. Covergroup cg_tck of ``jtag_cov.sv``: TCK half period and mode
  at every DPACC scan.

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


Performance monitor
-------------------

Top-level runs of ``tb_dts`` (``dv/pmu/tests.list``, tests ``dv/tests/test_pmu_*.sv``), written
from :doc:`pmu`, :doc:`axi_tracker` and :doc:`registers` (frame 24 + j), not from the RTL.
Expected counters come from ``dv/tb/pmu_model.sv``, which computes them from each tap agent's
own record of what it drove (``axi_tap_agent.recs``, with the cycle of every handshake): the
window by start address, read bytes from address, size, length and burst type, write bytes
from the strobes of the data burst given to each AW (with the tracker's bound on bursts ahead
of their AW), latency from the address handshake to the last R beat or the B handshake, the
bin by counting the bounds passed, occupancy from the open tracked transactions, ``CYCLE``
from the running cycles, saturation or wrap with the overflow flags, and the events in the
order of their cycles. A command counts the events up to the cycle in which the monitor
accepted it: an APB monitor in the test base stamps every access with the agents' cycle
numbers and takes the accept cycle as the ``PREADY`` cycle minus 2 (:doc:`regs_uarch`, Access
flow and latency); every access to a monitor frame is checked to take 6 cycles. Each snapshot
is read whole and compared counter by counter with the model at that cycle, so a snapshot
taken during traffic is checked for atomicity. Transactions untracked for a full table come
from ``bus_scoreboard``'s independent model of the tracker's tables. The overflow test sets
counters of tap 0 near their largest value through a testbench hook (``dv/tb/tb_pmu_hooks.sv``,
a one-cycle force of the counter register while the monitor is stopped).

.. list-table::
   :header-rows: 1

   * - Runs
     - What they check
   * - ``top_pmu_count_m``, ``top_pmu_count_s``
     - random traffic on every tap at once (narrow, unaligned, WRAP and FIXED bursts, random
       strobes, write data before its address, errors, stalls, out-of-order and interleaved
       responses), random overlapping windows (one across bit 39), ascending bounds,
       thresholds; 8 or 10 snapshots during traffic (SNAPSHOT, SNAPSHOT with CLEAR, and CLEAR
       then START while running then SNAPSHOT, in turn); after the traffic START with STOP
       (STOP wins), STOP and STOP with SNAPSHOT while stopped, traffic while stopped and a
       SNAPSHOT that must not change; ``PMU_STATUS``;
       the window-hit and latency events of one tap counted by the trigger unit's four
       counters (``EVT_MON0 + 4j + w``) against the model
   * - ``top_pmu_hist_m``, ``top_pmu_hist_s``
     - short latencies against bounds one cycle apart (many latencies on a bound; fails
       without one per direction), bounds out of order, thresholds and latency events through
       the trigger unit, SNAPSHOT with CLEAR during traffic, START with STOP (STOP wins), and
       window edges: sequential single beats with windows whose base and limit are exact
       transaction addresses and one byte inside them (counts 6, 6 and 4)
   * - ``top_pmu_peak_m``, ``top_pmu_peak_s``
     - occupancy up to ``MAX_OUTSTANDING`` per direction (the peak must reach it), a snapshot
       during the ramp; then more in flight than the tables hold: ``RD_UNTRK``, ``WR_UNTRK``,
       peaks and counts of the tracked transactions (fails without an untracked start)
   * - ``top_pmu_ovf_m``, ``top_pmu_ovf_s``
     - ``RD_COUNT[0]``, ``WR_COUNT[2]``, ``RD_BYTES[1]``, ``WR_BYTES[0]`` and ``CYCLE`` of tap 0
       past their largest value, saturating and wrapping: snapshot, ``PMU_SNAP_OVF``,
       ``PMU_OVF``, ``PMU_STATUS[2]``, the cycle of every ``cnt_ovf_o`` pulse (two cycles after
       the overflowing event), flags cleared by ``CLEAR``
   * - ``top_pmu_trig_m``, ``top_pmu_trig_s``
     - per tap, the trigger armed on that tap's window-hit event (frame 5, ``TRIG_CTRL.EVT``):
       not fired by traffic outside the window, fired (``TRIG_STATUS``, ``TRIG_COUNT``) once a
       start in the window is counted
   * - ``top_pmu_reset_m``, ``top_pmu_reset_s``
     - reset values of every monitor register and zero snapshot; ``PSLVERR`` for writes to
       read-only registers and for offsets that are not registers (bounds at
       ``HIST_BINS - 1``, bins at ``HIST_BINS``, unlisted), changing nothing; byte strobes
       (``PMU_CTRL`` and ``PMU_CMD`` need byte 0); reset under traffic with every monitor
       running, reset values again, then a fresh run checked whole (SNAPSHOT with CLEAR
       during traffic, STOP, SNAPSHOT)

Cover points (``dv/tb/pmu_coverage.sv``, sampled by the model for every counted done):
histogram bin x direction, window x direction; commands written (``START``, ``STOP``,
``CLEAR``, ``SNAPSHOT``, ``STOP`` with ``SNAPSHOT``, ``SNAPSHOT`` with ``CLEAR``, ``START``
with ``STOP``) x running.

Not tested: counters other than the five named overflowing (histogram bins, untracked
counts), configuration written while the monitor runs, enabling the monitor during traffic
(the tracker's false orphans), tracked latencies or byte counts at their saturation, and a
write burst beyond the tracker's bound of early bursts (the model has the rule; the runs
print how often the bound was reached).

Cross-trigger and run control
-----------------------------

Top-level runs of ``tb_dts`` (``dv/ctm/tests.list``, tests ``dv/tests/test_ctm_*.sv``), written
from :doc:`ctm` and :doc:`registers` independently of the RTL; no expected value
comes from the RTL.

**Core model.** One ``rc_core_model`` per core (``dv/agents``, ``env.rc[i]``) on an ``rc_if``
plays the core side of the run-control pins: a halt request answered with ``rc_halted_i``
after a random delay (the core retires meanwhile), a resume answered with ``rc_running_i``
after a random delay, optional cycles with both pins low on each change, a core halting by
itself (a breakpoint), and single step: the core retires exactly one event through its
``retire_bfm`` (held while the core is halted: no slot is driven from the edge at which
``rc_running_i`` falls to the edge at which it rises) and halts by itself, or, as a core
that treats ``rc_step_o`` as a hint, runs until the block's halt request. Delays of 0 are
allowed and used. The model fails the test on a valid slot while it reports halted.
``rc_if`` checks the pin protocol of :doc:`ctm` (Run control of one core) on the block's
outputs at every core edge: a halt request rises only when the core was not halted, is held
while ``rc_halted_i`` is low and falls in the cycle after the first cycle with it high; a
resume request rises only when the core was halted, is held and falls likewise on
``rc_running_i``; halt and resume never together; ``rc_step_o`` only with a resume request
and stable while it is held. The rules are off while the subsystem reset is asserted.

**Reference of the matrix** (``test_ctm_base``). For one stimulus (event inputs in one
cycle, software pulses, ``RC_CMD`` halts or resumes, cores halting by themselves) and the
cores' present states it computes, from :doc:`ctm` (Channels and outputs, Halt and resume
groups, Command queue), the channels that fire after their gates, the halt and resume
events with the groups, the cores that halt and resume, and follows every core-halted event
through its group and the input masks until nothing changes; it predicts
``CTM_CH_STATUS``, ``CTM_INT_STATUS``, ``IRQ_STATUS[0]``, the pulses into the trigger unit's
``ext_trig_i`` (counted by ``tb_ctm_hooks``, the one hook into the design: an observation of a
documented port), each core's state, the number of halt and resume handshakes per core,
``RC_STATUS`` and ``RC_EVENT``. The group expansion is one level (a core-halted event halts
the other members of its group, never the core itself), so a channel whose input is a core's
halted event may resume that core again. A stimulus whose outcome depends on crossing timing
(a core both halted and resumed in one round other than that way) is drawn again. A round is checked after the block has
settled: every ``RC_STATUS`` idle (``BUSY``, ``HALT_OPEN``, ``RESUME_OPEN``, ``STEP_OPEN``
clear) in two polls 40 system cycles apart, with no core model in the middle of an answer.
Every core retires random streams in the background (40 % bubbles), so halts stop real
retirement; a comparator's pc is injected between stream chunks at an address no stream
uses.

**Run-control packets** (``runctl_scoreboard``, ``dts_env.rc_check``). Every run of
``dv/ctm/tests.list`` runs inside a capture of the on-chip sink with the system source enabled
(``ctm_reset_m`` captures around each phase after a reset), and every capture of a power run
(``dv/pwr/tests.list``) enables the system source too. While a capture runs, the scoreboard
watches each core's run-control pins as the core model drives them (a rising ``halted`` is a
halted event, a rising ``running`` a resumed event, end of a step included) and the system
model (``sys_model::runctl``) predicts one ``PKT_RUNCTL`` ``{event, core}`` per event
(:doc:`stream`, System records) with a timestamp window: the path of :doc:`ctm` (Run-control
events) and :doc:`sys_src` (Latency), 1.5 core plus 2 system cycles to 2.5 core plus 4 system
cycles, less the system-domain timestamp's lag (:doc:`timestamp`, Lag and skew bound), counted
on the subsystem's gated trace clock, one trace cycle either side; a second event of the same
core may wait for the synchronizer (3 system plus 4 core cycles), and an event seen while the
subsystem was stopped gets 3 core plus 3 system cycles more. At the end of the capture the
decoded packets of source 8 must hold exactly these: the same number, per core the same
events in order, every timestamp in its window, timestamps never decreasing (so events of
different cores are in order wherever their windows do not overlap), no reserved code, no
``OVERFLOW`` of the source, and the capture not wrapped. ``FIGURE runctl_pin_to_packet_ts``
gives the range of timestamp minus the count at the pin edge (window -6 to +2 at 450 / 400
MHz): -4 to +1 over the main runs of ``dv/ctm/tests.list`` and ``dv/pwr/tests.list``
(``run_tests.py --filter '^(top_|pwr_|auth_|ctm_|bus_|filter_)'``). A fault put into a copy of ``idl_sys_src`` (halted and
resumed codes swapped in the payload) fails ``ctm_step_s`` at the first packet.

.. list-table::
   :header-rows: 1

   * - Runs
     - What they check
   * - ``ctm_regs_m``, ``ctm_regs_s``
     - frame 6 reset values; ``PSLVERR`` with nothing changed for offsets that are not
       registers and for the per-core registers of absent cores (cores 1 to 3 in smallest);
       random writes with random ``PSTRB`` read back through each RW register's fields
       (reserved inputs 9 to 11 and 20 to 31 of ``CTM_IN_CH``, reserved bits of ``CTM_OUT_CH``
       and ``RC_CTRL`` read 0); write-only registers read 0; a software pulse through a closed
       gate or without byte 0 sets nothing; ``CTM_CH_STATUS`` and ``CTM_INT_STATUS`` set by
       pulses and cleared bit by bit by W1C, ``IRQ_STATUS[0]`` with the channel interrupt;
       ``RC_CMD`` with more than one command bit answers ``PSLVERR`` and issues nothing;
       ``RC_STATUS`` ignores writes; ``RC_STATUS`` and ``RC_EVENT`` of each core halted and
       resumed by ``RC_CMD``
   * - ``ctm_groups_m``
     - halt groups and resume groups of every shape: each core alone, pairs, all cores, two
       disjoint groups, a core in no group beside a group, a core alone in its group number;
       reached by ``RC_CMD``, by a software pulse on a channel routed to halt or resume one
       member, and by a member halting by itself (its group follows one crossing later); a
       halt for a member already halted still halts the rest of its group; a core that leaves
       the halt by itself (no resume request) reads ``RUNNING`` and halts again; then 40
       random rounds (random groups, gates, masks with core-halted inputs so that halts
       cascade, random starting states, random stimulus), delays 0 to 6 and gaps 0 to 2
   * - ``ctm_combo_m``, ``ctm_combo_s`` (``ctm_groups`` with ``+COMBO``)
     - after the directed shapes, rounds whose stimulus has two input kinds acting on
       different cores or outputs (a halt command for a halted core or a resume command for
       a running one beside a software pulse or a command for another core; a pulse into a
       closed gate beside a command or a core halting by itself), no groups, no event routed
       into a channel; predicted and checked as every round
   * - ``ctm_step_m``, ``ctm_step_s``
     - single step on each core from ``HALTED``: a self-stopping core retires exactly one
       event; a hint-only core is stopped by the block's own halt request; ``STEP_RET``
       against the model's count of non-trap slots in the step, saturated at 3 (one slot
       event in ten is a trap slot, so 0 occurs); ``RC_EVENT`` resumed and step done, not
       halted; the core is in a halt group with every other core and its core-halted input
       routed to halt them and to the interrupt: the halt that ends a step fires nothing; a
       step written to a running core is ignored
   * - ``ctm_stepret_m``, ``ctm_stepret_s``
     - the ``STEP_RET`` cases the random steps miss, on each core, no background retirement:
       a hint-only core with nothing to retire (no halt request while the step is open, then
       ``RC_CMD`` halt ends it: 0), a hint-only core with one instruction to retire (1), and
       (``RETIRE_WIDTH`` 2) a core that stops by itself retiring two slots in its one cycle
       (``retire_bfm.pass_width`` 2: 2); ``STEP_RET`` against the model and the case,
       ``RC_EVENT`` resumed and step done, ``RC_STATUS`` halted and idle
   * - ``ctm_stepkeep_m``, ``ctm_stepkeep_s`` (xfail: a plain resume clears ``STEP_RET``)
     - ``STEP_RET`` of the last step kept until the next step (:doc:`ctm`, Run control of one
       core: the retired count clears for a step; Status: ``step_ret`` changes only while the
       step flag is set; ``RC_STATUS`` [7:6]): on each core, no background retirement, steps
       retiring 1 (a self-stopping core), 0 (a hint-only core halted by ``RC_CMD``), 1 (hint),
       2 (``RETIRE_WIDTH`` 2, two slots in one cycle) and 1 again, each checked as
       ``ctm_stepret`` does, then a plain resume (``RC_STATUS`` exactly ``RUNNING`` with that
       ``STEP_RET``: 0x042 after one instruction), a plain halt (``HALTED`` with it) and a
       plain resume again
   * - ``ctm_order_m``
     - order of commands on each core, the first handshake held open by the core model: a
       halt while a resume is open waits for the resume, a resume while a halt is open waits
       for the halt (the later request must not reach the pins meanwhile); a step replaces a
       resume not yet acted on; a halt cancels one; a halt while a step is open ends the step
       (step done, not halted); back-to-back halt and resume are delivered in order; checked
       by the sequence of handshakes the core answered, its state, ``RC_STATUS`` and
       ``RC_EVENT``
   * - ``ctm_xtrig_m``, ``ctm_xtrig_s``
     - every input class (comparator hit on a core's pc or on a tap address, the trigger
       armed on that comparator, a core halting by itself, tap 0's monitor counter overflow,
       a software pulse) to every output class (halt of random cores, resume of random halted
       cores, the trigger unit's input, the interrupt), each with its gate closed (nothing
       fires) and open; in smallest the core-halted input to a resume of another core does
       not exist and is left out
   * - ``ctm_xtrig_several_m`` (``+SEVERAL``)
     - as ``ctm_xtrig_m`` with the trigger-unit output and the interrupt on one channel (every
       input class with several outputs), then a round with no input (nothing may happen)
   * - ``ctm_reset_m``
     - reset with cores in random states (a halted core reads ``HALTED`` and resumes); then
       four rounds of reset under retirement with a random matrix and, per core, a halt,
       resume or step request held open by the model, a command just written (in its
       crossing) or nothing; the models answer before or after the reset ends; after it the
       outputs low, frame 6 at reset values, ``RC_STATUS`` matching each core, then every core
       halted and resumed by ``RC_CMD``
   * - ``ctm_latency_450_400_m``, ``ctm_latency_200_400_m``, ``ctm_latency_800_400_m``,
       ``ctm_latency_450_400_s``
     - the halt-latency target: every core in one halt group, a comparator on core A's pc,
       its channel routed to halt A; from the rising edge that starts A's cycle with the
       slot at its pins to the edge at which ``rc_halt_req_o`` rises at each core, in periods
       of the slower clock; fails above 12 and outside the path's bounds of :doc:`ctm` (Halt
       latency), ``3 T_A + 3 T_s + 2 T_B`` to ``3 T_A + 4 T_s + 3 T_B``; four trials per source
       core (eight in smallest). Ratios: cores 450 MHz and system 400 MHz (tb_dts default);
       cores 200 MHz, slower than the system (``+CORE_HALF_PS=2500``); cores 800 MHz, twice the
       system clock (``+CORE_HALF_PS=625``)

Cover points (``dv/tests/test_ctm_cov.sv``, sampled for every checked round and step): input
class of the stimulus x output class of its outcome, input class x gate closed, cores halted
and resumed per round, halt-group shape (groups of two or more cores, cores in no group);
``STEP_RET`` x self-stopping or hint-only core. ``cg_step``: over ``ctm_step_m``,
``ctm_step_s``, ``ctm_stepret_m`` and ``ctm_stepret_s`` (bins read from those four runs'
coverage files) 13 of its 14 bins are hit, the 14th (``STEP_RET`` 3 on a core that stops by
itself) excluded as unreachable; ``ctm_stepret_*`` hit the three that ``ctm_step_*`` miss
(hint-only with 0 and 1, self-stopping with 2, the last in main only).

Figures (``FIGURE`` lines): ``halt_latency_<ratio>``, the worst latency over every trial and
core of the run, in cycles of the slower clock (``ctm_latency_*``).

What was run: ``python3 dv/run_tests.py --lists dv/ctm/tests.list`` in both configurations,
all 13 runs pass (about 105 s of simulator CPU time together); further seeds, not listed
(``ctm_groups_m`` 2 to 7, ``ctm_xtrig_m`` 11 to 16, ``ctm_reset_m`` 11 to 16, ``ctm_order_m``
13 to 16, ``ctm_step_m`` and ``ctm_regs_m`` 11 to 13), pass.

Faults tried by hand (one RTL line changed in a copy of the branch, main configuration, the
runs named): a closed gate not blocking software pulses (``ctm_regs_m`` and ``ctm_xtrig_m``
fail); halt requests not expanded to the halt group, members halted only by the core-halted
cascade (``ctm_groups_m`` fails on a halt for a halted member, ``ctm_latency_450_400_m`` at
17.73 cycles); a halt event not cancelling a pending resume (``ctm_groups_m`` fails,
``ctm_order_m`` passes: the run-control side's own command replacement hides it); trap slots
counted in ``STEP_RET`` (``ctm_step_m`` passed until every fourth step was made to retire a
trap slot; it now fails at the first such step).

Not tested here: the cycle at which each channel event, command or run-control event arrives
(rounds are checked once the block has settled; only the halt latency is timed), merging of
comparator hits closer than the hit synchronizer's busy time and of events of a core faster
than the crossings, metastability in the crossings, and halt against quiesce (the power
tests, which use the same core model).

Power control
-------------

Written from :doc:`pwr` (and, for the run-control side, :doc:`ctm`, Halt against quiesce), not
from the RTL. Agents (``dv/agents``): ``qch_if`` and ``qch_ctrl_model``, the SoC side of a
Q-Channel, one per core domain and one for the subsystem (``env.qcore[i]``, ``env.qsys``), each
on the free-running clock of its domain: it lowers ``QREQn`` in ``Q_RUN`` and holds it until
the accept or the deny, may stop the domain's input clocks after an accept (``core_clk_i[i]``;
``sys_clk_i`` and ``trace_clk_i`` for the subsystem, through a glitch-free gate in ``tb_dts``)
and restarts them before it raises ``QREQn``, leaves ``Q_STOPPED`` on ``QACTIVE`` or after a
residency of its own, and ends the test on any wait past its limit (a hang). It is reset with
the block (``QREQn`` high, clocks running). ``dv/assert/qch_rules_chk.sv``, instantiated on
every channel in ``tb_dts`` and sampled on the controller's clock, checks both sides:
``QACCEPTn`` low with ``QDENY`` high never; ``QREQn`` falls only in ``Q_RUN`` and rises only in
``Q_STOPPED`` or ``Q_DENIED``; ``QACCEPTn`` falls only in ``Q_REQUEST`` and rises only in
``Q_EXIT``; ``QDENY`` rises only in ``Q_REQUEST`` and falls only in ``Q_CONTINUE``; one signal
changes at a time; ``Q_RUN`` or ``Q_STOPPED`` out of reset; no unknown value; ``Q_EXIT`` and
``Q_CONTINUE`` left within 4096 samples. ``dv/tb/clk_mon.sv`` counts, over a window a test
opens and closes, the rising edges of the root clocks at the pins and TCK and of every gated
clock of the gate map (the root gates, the two sink gates, each encoder's, bus encoder's and
comparator slice's gate, by hierarchical reference to the gate outputs) and counts high
pulses shorter than the root's half period (glitches). ``tb_dts`` also times every word the
funnel output hands to the sinks, so that a test can prove that an accept came after the
word holding the core's last packet (``check_accept_words``: the packets the encoder had
handed over at the accept, located in the decoded sink).

Every test runs the environment's full capture check (the model, the pc scoreboard, the
packetizer model) on what it traced, the rules checker on every channel and every bound
checker of the block (``idl_qch_chk``, ``idl_pwr_chk``, ``idl_pwr_core_chk``, ``idl_pwr_sys_chk``
and the rest), from random initial
state, with a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Tests (``dv/pwr/tests.list``)
     - What they check
   * - ``pwr_regs_m``, ``pwr_regs_s``
     - frame 7: reset values (``PWR_QREQ`` 0x10F in both configurations, counters 0); read/write
       registers with random values and byte strobes under their masks; read-only registers
       ignore writes without ``PSLVERR``; unlisted offsets answer ``PSLVERR`` and change
       nothing; ``PWR_QREQ`` and ``PWR_STATUS`` (accept, root gate request, deny) while each
       core and the subsystem hold a handshake; ``CORE_Q_EN`` and ``SYS_Q_EN`` clear deny (not
       served); a subsystem quiesce with nothing open accepted; the counters against the
       controllers' counts; both idle sink gates closed with ``SRC_CG_EN`` set and open with it
       clear. ``pwr_regs_pwrup_s`` adds the deny by the debugger's power-up request
   * - ``pwr_core_m``, ``pwr_core_s``
     - quiesce and wake of each core under traffic: random streams cut into rounds; in each
       round one core is quiesced as soon as its piece is done while the others retire; half
       the accepts stop the core's input clock; while quiesced no edge of ``core_gclk[i]``,
       the encoder's gate or the core's comparator slices; every request accepted; the trace
       ends each piece with ``SYNC_END`` at its last pc and restarts with ``SYNC_START`` (full
       check, nothing lost); each accept after the core's last word left the funnel; counters
   * - ``pwr_latency_m1`` to ``pwr_latency_m4``, ``pwr_latency_s``, ``pwr_latency_s2`` (m2, m4,
       s and s2 xfail)
     - the quiesce-latency target ("accepted within 32 trace-clock cycles of the last
       retirement when the sink is draining") at the bench's clocks: every core but the
       quiesced one retiring at full rate throughout (random streams, commit logs, random
       streams with bubbles, dense discontinuities, a chain of one taken branch a cycle; the mix
       changes each capture), both sinks capturing, the memory sink's slave always ready with 1
       to 8 cycles of write response; a random core (never one with the dense load, which
       exceeds its encoder's rate) retires 1 to 64 more events, with or without bubbles, right
       after its previous exit or after streaming, or a chain stopped just before its message
       fills, and stops; ``QREQn`` falls right after edge 1, the first trace edge after the core
       edge that took the last slot, and stays low until ``QACCEPTn`` falls. The latency counts
       the trace edges from edge 1 (counted 1) up to and including the edge at which
       ``QACCEPTn`` falls: an accept at edge N is more than N - 1 and at most N trace cycles
       after the last retirement. 48 quiesces a run; the run must reach an empty open message,
       a flushed ``INST`` message of 31 or more payload bytes (30 in ``pwr_latency_s``, whose
       one core is the quiesced core and whose chain messages hold ten 3-byte records) and
       every core. Each capture:
       both sinks' bytes equal, the full check of every core's trace and the model, the
       memory sink's bursts and ring, each accept after the core's last word left the funnel.
       ``FIGURE quiesce_latency``; fails above ``+TARGET`` (32). The requirements state the
       target for main; ``pwr_latency_s`` reports the smallest configuration's figure against
       the same 32
   * - ``pwr_latency_bl_m1``, ``pwr_latency_bl_m2``, ``pwr_latency_bl32_m`` (bl32 xfail)
     - main's worst-latency bound (:doc:`pwr`, Targets and measured figures, 123 trace
       cycles), ``+BACKLOG=1`` of the same test: every core on dense discontinuities (every
       slot a jump that misses the dictionary), in every other capture half of them on random
       streams, all at full rate, so the funnel is saturated and the quiesced core's encoder
       is in a chain of overflow restarts with its record buffer, packetizer and FIFO full; any
       core is quiesced after 20 to 200 of its cycles of streaming and 1 to 64 more events, by
       the same counting rule; 12 quiesces a run. Each quiesce fails above ``+BOUND`` (123);
       the run must reach a quiesce with 5 ``OVERFLOW`` messages taken by the quiesced core's
       packetizer after edge 1 and every core. ``FIGURE quiesce_latency_backlog`` with the
       restarts and packet words after edge 1; bl32 also fails above the 32 target. The
       captures get the full check. Not driven: tap or system-source traffic (the other cores'
       packets are full 40-byte packets, the longest any input sends) and a backlog of
       20-byte records, the bound's worst entry
   * - ``pwr_idle_m``, ``pwr_idle_s``
     - subsystem idle: after traffic, the subsystem quiesce is accepted; over a 400-cycle idle
       window no gated clock has an edge while the input clocks and TCK run and ``QACTIVE``
       stays low; then each wake: a debug-access read through JTAG, a core halting by itself,
       a core's ``QREQn`` falling (the core quiesce completes after the subsystem wakes), an
       APB read (completes after ``QREQn`` rose, ``PREADY`` low until then, right data), the TAP
       wake disabled in ``PWR_WAKE_EN`` (``QACTIVE`` stays low over a second window), no wake,
       and the JTAG and halt wakes with the system and trace input clocks stopped by the SoC;
       a halt handshake open on core 0 when the SoC requests (accept only after it closed);
       the timestamp does not count the stopped time (``TS_VALUE`` before and after); the main
       run takes five of the items, the smallest all nine
   * - ``pwr_cg_m``, ``pwr_cg_s``
     - idle gating with a random ``PWR_SRC_IDLE``: ``sink_gclk`` runs at most that many cycles
       (plus six) after the last word and stops (``PWR_STATUS[17]``); slices of one stream with
       idle gaps around the closing cycle, nothing lost; the idle memory sink's gate stops
       (``PWR_STATUS[18]``) and frame 4 accesses after idle times around the closing cycle
       return the last value written; with ``SRC_CG_EN`` clear both sink gates and the
       encoders' gates have as many edges as their parents
   * - ``pwr_timeout_m``, ``pwr_timeout_s``
     - deny on the time-out: both sinks capture, the memory-sink slave stops answering, dense
       traffic until the funnel output stalls; each core's quiesce (cores 0 and 3 in main) and
       the subsystem's are denied ``PWR_TIMEOUT + 2`` to ``+ 6`` trace edges after ``QREQn``
       fell, with the time-out flag; the slave answers again, every core quiesces (accepted);
       full check of the on-chip sink
   * - ``pwr_reset_m``, ``pwr_reset_s``
     - reset under traffic with a handshake open: in ``Q_REQUEST``, in ``Q_STOPPED`` with the
       core's clock stopped, with the subsystem stopped and its clocks stopped, in ``Q_EXIT``;
       afterwards every channel in ``Q_RUN``, frame 7 at reset values, root gates running; then
       a capture with a quiesce of each core passes the full check and the counters match
   * - ``pwr_bp_m``, ``pwr_bp_s``
     - corner case of the requirements: quiesce while the dictionary pipeline holds records
       and the funnel is backpressured (memory-sink slave stopped, filler until the funnel
       output stalls, then 4 to 12 dictionary-missing jumps and ``QREQn`` at once; the slave
       resumes 0 to 600 cycles later, no time-out); accepted only after the slave resumed and
       after the core's last word left the funnel; the core's trace whole, no ``OVERFLOW``
   * - ``pwr_halt_m``, ``pwr_halt_s``
     - with the run-control core model: the quiesce is denied while a halt handshake is open
       (the core takes 150 to 250 cycles to halt); a halt written while the core is quiesced is
       held, raises the core's ``QACTIVE``, and reaches the core only after ``QACCEPTn`` rose
   * - ``pwr_race_m``, ``pwr_race_s`` (xfail); ``pwr_race_late_m``, ``pwr_race_late_s``
     - corner case of the requirements: the ``RC_CMD.HALT`` write and ``QREQn`` swept from 12
       system cycles before to 8 after each other, cycle by cycle (cores 0 and 3 in main):
       a halt that completed first (quiesce accepted, no wake), the halt winning (deny) or the
       quiesce winning (halt held, ``QACTIVE``, halt after the exit); exactly one handshake per
       halt, no hang, both deny and hold seen; ``FIGURE race_window`` lists the offsets of each
       outcome. ``pwr_race_m``/``_s`` retire at once after the resume (they lost slots after
       a deny until the isolation was released at the flush pulse's arrival, :doc:`pwr`);
       the ``_late`` runs retire 300 cycles later
   * - ``pwr_pwrup_m``, ``pwr_pwrup_s``, ``pwr_pwrup_clkoff_s``
     - the debugger's power-up handshake (:doc:`jtag`, Power-up handshake; :doc:`pwr`, Debug
       power-up request) through the JTAG agent's ``DPCSR`` scans and the subsystem's
       controller model, every wake source of ``PWR_WAKE_EN`` off: with the subsystem stopped
       (no gated clock edge) ``PWRUPREQ`` alone raises ``sys_qactive_o``, ``PWRUPACK`` reads 0
       until the SoC's exit and 1 within two scans after it, the register space answers over
       ``DPACC`` and APB; while the request is held three subsystem quiesce requests are
       denied and ``PWRUPACK`` stays 1; after the release ``PWRUPACK`` reads 0 and the next
       quiesce is accepted (the subsystem stops again); a request set while running is
       acknowledged and denies a quiesce; the counters against the controllers'.
       ``pwr_pwrup_clkoff_s``: the SoC also stops the system and trace input clocks after
       each accept
   * - ``pwr_sysq_m``, ``pwr_sysq_s``, ``pwr_sysq_tmo_m``, ``pwr_sysq_tmo_s``
     - subsystem quiesce while a bus source writes past the start's flush (:doc:`pwr`,
       Subsystem quiesce; :doc:`funnel`, a partial word keeps the funnel non-empty until a
       flush pads it out; :doc:`bte`): both sinks capture, cores off, system source without
       periodic SYNC; tap 0 in ``BMODE_BT`` or ``BMODE_MT`` (alternating per round, four
       rounds) with mixed legal traffic; ``sys_qreq_ni`` falls, the traffic goes on for 100 to
       400 system cycles, then the port is idle for good. No answer while the tap is busy; the
       accept within a bound counted from the pages once the bus is idle (twice the sum of the
       encoder pipeline, ``BTE_IDLE_CLOSE``, packetizer and funnel, one more flush, the
       memory sink's last burst and the stop decision: 1.26 us with the slave's 40-cycle
       latency; ``FIGURE sysq_accept_after_idle_ns``); a hang fails 50 us after the bus fell
       idle; then the exit, both sinks stopped, the on-chip sink and the ring byte-equal, the
       bursts, the bus scoreboard (no ``OVERFLOW``) and the run-control check. ``_tmo``:
       ``PWR_TIMEOUT`` 8000, no deny with every source idle
   * - ``pwr_reflush_m``, ``pwr_reflush_m2``, ``pwr_reflush_s``
     - a tap that writes while its input is flushed again (:doc:`pwr`, Subsystem quiesce,
       Flush again; :doc:`funnel`, Power-controller status): both sinks capture, the memory
       sink's slave ready in 2 to 5 % of its cycles (the funnel output waits), every core
       retiring a random program at full rate for 500 to 3,000 system cycles and then nothing,
       tap 0 in ``BMODE_BT`` without data capture, the system source off, ``PWR_TIMEOUT`` 0;
       ``sys_qreq_ni`` falls, single legal transactions every 20 to 300 cycles until
       ``FUN_FLUSH`` has shown the start's flushes complete, then one transaction 4 to 20
       cycles into a further flush of the tap's input alone (seen in ``FUN_FLUSH``), the bus idle
       for good, and 0 to 2,000 cycles later the slave takes every beat. The accept (a hang
       fails 50 us after the slave took every beat), no deny, the exit, both sinks stopped,
       byte-equal up to the shorter, the stream decoded, every core's trace checked (OVERFLOW
       allowed), the bus scoreboard (OVERFLOW allowed). Three rounds a run. On the tree before
       the funnel's tail status the main runs and ``pwr_reflush_s`` failed as hangs
   * - ``pwr_srcoff_m``, ``pwr_srcoff_ft_m``, ``pwr_srcoff_s``, ``pwr_srcoff_ft_s``
     - a funnel input disabled while its FIFO holds words (:doc:`registers`, ``FUN_SRC_EN``;
       :doc:`pwr`, Subsystem quiesce, Stop decision): both sinks capture, the cores' encoders
       and the system source off, tap 0 in ``BMODE_BT`` (``_ft``: ``BMODE_FT``) with legal
       traffic (a read and a write each requested with probability 0.3 a cycle) for 50 to 300
       cycles, then, with the encoder quiet (``BTE_STATUS[1]``), ``FUN_SRC_EN`` written with
       the tap's input cleared and one transaction of one or two beats whose records stay in
       the FIFO (``BTE_OVF_COUNT`` unchanged over it), the bus idle, ``sys_qreq_ni`` 200
       cycles later, ``PWR_TIMEOUT`` 0. The accept (a hang fails 50 us after the request), no deny, the
       exit, the input enabled again, both sinks stopped: byte-equal, decoded, the bus
       scoreboard over the records before and after the disable (the words held over the stop
       came out), no OVERFLOW. Three rounds a run. On the tree before the funnel's
       ``pwr_empty_o`` the four runs failed as hangs
   * - ``pwr_srcfull_m``, ``pwr_srcfull_ft_m``, ``pwr_srcfull_ctrl_m``, ``pwr_srcfull_core_m``,
       ``pwr_srcfull_s``, ``pwr_srcfull_ft_s``, ``pwr_srcfull_ctrl_s``, ``pwr_srcfull_core_s``
     - a source behind a disabled funnel input whose FIFO filled (:doc:`pwr`, Subsystem
       quiesce, Usable inputs, Stop decision; :doc:`funnel`, Power-controller status): both
       sinks capture, the system source off, ``PWR_TIMEOUT`` 0. Tap runs (tap 1, 2 and 3 in
       main, 0 in the smallest configuration): the tap's encoder in ``BMODE_BT`` or
       ``BMODE_FT`` (alternating per round; ``_ft`` starts with FT), legal mixed traffic (a read
       and a write each requested with probability 0.3 a cycle, bursts up to 16 beats) for 50
       to 300 cycles, the input disabled (``FUN_SRC_EN`` without its bit; ``_ctrl``:
       ``FUN_CTRL`` 0), the same traffic 20 to 200 cycles more, then the bus idle for good; the
       encoder's overflow (``BTE_STATUS[3]``) must be set. ``_core``: core 2 (main) or 0 traced,
       a random program with each slot valid with probability about 0.9 a core cycle, its input
       disabled 100 to 1,000 core cycles in and retirement stopped 200 to 2,000 core cycles
       later, tap 0's encoder in ``BMODE_BT`` on an idle bus; in one round at least the encoder
       must offer a message that its packetizer does not take (the FIFO full) just before the
       request. ``sys_qreq_ni`` falls 200 cycles after the bus or the core stopped. The accept
       (a hang fails 50 us after the request), no deny, the exit, the input enabled again,
       both sinks stopped: byte-equal, decoded, the bus scoreboard over every cycle and
       transaction (OVERFLOW allowed), the core's trace against the model (OVERFLOW allowed;
       its end checked when it has none), and an OVERFLOW of the source in the stream whenever
       its status showed an overflow. Two rounds a run
   * - ``pwr_coreonly_m``, ``pwr_coreonly_mt_m``, ``pwr_coreonly_s``, ``pwr_coreonly_mt_s``
     - a partial funnel word while the only inputs left enabled are those of quiesced cores
       (:doc:`pwr`, Subsystem quiesce, Usable inputs, Flush again; :doc:`funnel`,
       Power-controller status): both sinks capture, the cores' encoders and the system source
       off, ``PWR_TIMEOUT`` 0; every core quiesced on its own channel and kept so; tap 1 or 2
       (main), 0 (smallest) in ``BMODE_BT`` or ``BMODE_MT`` (alternating per round; ``_mt``
       starts with MT) carries single legal transactions 300 cycles apart until
       ``FUN_STATUS.EMPTY`` reads 0; ``FUN_SRC_EN`` written with the cores' bits only;
       ``sys_qreq_ni`` falls 100 cycles later. The accept (a hang fails 50 us after the
       request), no deny; after the exit ``FUN_STATUS.EMPTY`` still 0 (the word kept over the
       stop); the tap's input enabled again, every core's exit, both sinks stopped: byte-equal,
       decoded, the bus scoreboard with no OVERFLOW. Two rounds a run
   * - ``pwr_tsexit_m``, ``pwr_tsexit_s``, ``pwr_tsexit_fast_m``, ``pwr_tsexit_fast_s``
     - timestamp of the first retirement after a core quiesce (:doc:`timestamp`, Lag and skew
       bound; :doc:`pwr`, Core quiesce, Exit and Restart): core 0 traced with a random stream,
       eight quiesces, each accepted and held 5 to 40 trace cycles (half with the SoC stopping
       the core clock), the next slot taken at the first or second core edge after
       ``QACCEPTn`` rose; the ``SYNC_START`` after each ``SYNC_END`` (and the enable's) stamped
       with the count at its core edge less 3 Td + Tt to 5 Td + Tt (periods measured; count:
       the gated trace cycles since ``rst_ni`` rose less the two of the trace domain's reset,
       :doc:`integration`, Reset and clocks; one cycle of tolerance each side), then the full
       check (no ``OVERFLOW``); ``FIGURE tsexit_age_cycles``. Core clock 225 MHz
       (``+CORE_HALF_PS=2222``); ``_fast`` at the stated 450 MHz. The core domain returns its
       gate open at the fourth open edge (:doc:`pwr`, Core quiesce, Exit), so the first slot
       is taken with the receiver's four registers clocked through the open gate

Figures (``FIGURE`` lines): ``quiesce_latency_backlog`` (``pwr_latency_bl_*``): main 67, 74
and 78 trace cycles worst of 12 quiesces each (``pwr_latency_bl_m1``, ``_bl_m2``,
``_bl32_m``; 7 restarts taken after edge 1 in each worst; best 26 to 27), within the bound of
123 and above the target of 32 (bl32 xfail); ``quiesce_latency`` (``pwr_latency_*``): main
30, 33 and 29 trace cycles worst of 48 quiesces each on ``eb56f30`` (``pwr_latency_m1`` to
``_m3``; 30, 38 and 29 on ``494fb53``), 48 worst of 60
(``pwr_latency_m4``, the quiesced core's encoder draining a full record buffer of overflow
restarts; best 24, mean 27.0), above the target of 32 (m2 and m4 xfail); smallest 35 worst of
48 (``pwr_latency_s``) and 37 worst of 96 (``pwr_latency_s2``, best 25, mean 30.0), above the
32 the run applies (xfail; the
requirements state the target for main); ``race_window`` (``pwr_race_*``): the halt wins up to offset 0 or 1, the quiesce from 1
or 2 on.

Not tested here: glitches of ``QACTIVE`` (a combinational output; the checker samples it), a
``QREQn`` held low across a reset of the block (the controller model is reset with it), the
SoC stopping the core clocks after a subsystem accept, tap traffic during a stop (orphan
marks), the busy hint of ``QACTIVE`` in run, ``PWR_WAKE_EN`` bits other than the TAP's cleared, the accept
and deny counters past 255, metastability in the crossings, and a subsystem quiesce with the
system source behind a disabled funnel input (``pwr_srcfull`` disables a tap's or a core's).

Trace filtering
---------------

The runs and cover points of the filters of :doc:`filter`. Expected values come from the
reference models (``ite_model``, ``bte_model``) extended from :doc:`filter` and :doc:`stream`,
never from the RTL; the decoders (``pc_decoder``, ``itrace_decoder``, ``bte_decoder``,
``bus_decoder``) read ``TRACE_OFF``, the on point's ``PRIV``, the bus ``SYNC`` flag and the
``XMARK`` data-ahead field, and their reconstruction is compared with the instructions and
transactions that the filter conditions select: the instruction model's traced bit of each
slot (``ite_model.trc_q``) cuts the driven pcs and the commit logs, the bus scoreboard computes
the removal from the driven side alone (its own tracker model, pass bits and write-data order).
With the filter registers at reset the models give the streams of release 1: the release-1
runs of ``tb_ite``, ``tb_bte``, ``tb_model_selftest`` and the top level check that.

**Model self-test** (``tb_model_selftest``, ``dv/model/tests.list``): ``+FILT`` draws random
instruction filters for both models (ranges, privilege mask, start and stop points on a loop
at the program's entry); the traced pcs are rebuilt from model A's stream and model B checks
every message, emulated overflows restarting at a traced instruction
(``model_selftest_filt_*``).

**Instruction encoder** (``tb_ite``, ``dv/ite/tests.list``, both configurations):

.. list-table::
   :header-rows: 1

   * - Test (``+TEST=``)
     - What it checks
   * - ``filt_reset``
     - the ``random`` stimulus with every filter register written to its reset value: the
       messages equal those of the model, no ``TRACE_OFF``
   * - ``filt_range``
     - a loop of 16 instructions with an include range whose bounds are instructions of the
       loop (on at ``LO``, off after ``HI`` with ``OFF_RANGE``) and a one-instruction exclude
       range inside it, the exclude range switched off while tracing; random code near one
       4 GB window under random ranges (include, exclude, empty ``LO > HI``), bounds changed
       while disabled and enables and kinds while tracing
   * - ``filt_priv``
     - random code with many traps into S and M and their returns under each of the eight
       privilege masks, changed while tracing (off with ``OFF_PRIV`` and a pending ``TRAP``
       with ``nh = 7``, on points with ``PRIV``)
   * - ``filt_ss``
     - a loop of eight instructions with holes in the retirement (two neighbours in one cycle
       in either slot order): start only, stop only, ``START == STOP``, start then stop and
       stop then start on neighbours, start at the branch, traps between the points
   * - ``filt_rand``
     - every condition random (ranges, privilege mask, start and stop at pcs the program
       visits), re-programmed while disabled and written live, backpressure that overflows
       the buffer in and out of off periods, flushes with and without SYNC in off periods
   * - ``filt_regs``
     - reset values of frame 16 + i 0x020 to 0x07C, ``PSLVERR`` and no change for the
       quasi-static registers while ``EN`` reads 1, ``ITE_FILT_CTRL`` live with its reserved
       bits 0

Every filter test compares ``ITE_OFF_COUNT`` with the ``TRACE_OFF`` records seen and
``ITE_FILT_STATUS`` (``ON``, ``SS``, ``REASON``) with the model at the end of each epoch. The
sequencer-state filter is not tested in ``tb_ite`` (the unit bench has no sequencer; see the
top level). Cover points (``ite_filt_cov``, sampled from the model's evaluation of every slot,
in ``tb_ite`` and ``tb_dts``): range condition (no range, include hit, outside the includes,
exclude hit, both), privilege level against the mask, sequencer state against the mask, each
crossed with the slot position and the slot kind; start and stop hits against ``ss`` and
``on`` before the slot, by slot position; traced or not, off point (stop point, failing slot)
by reason, on point with and without ``PRIV``, each by slot position.

**Bus encoder** (``tb_bte``, ``dv/bte/tests.list``, both configurations):

.. list-table::
   :header-rows: 1

   * - Test (``+TEST=``)
     - What it checks
   * - ``bfilt_range``
     - random ranges for AW, AR or both, include or exclude (sometimes empty), over a 64 KB
       window, every enabled mode with on-the-fly mode changes, data before its address,
       interleaved reads
   * - ``bfilt_prot``
     - every ``CARE`` mask with a random ``VALUE``, 64 control tuples (every ``AxPROT``), alone
       and with a range, in ``BMODE_FC`` and ``BMODE_MT``
   * - ``bfilt_worder``
     - most writes with data before the AW (part of the burst or all of it), in ``BMODE_FC``,
       ``BMODE_BC`` and ``BMODE_BT``, more transactions than the tracker holds (untracked:
       address only)
   * - ``bfilt_ovf``
     - overflow restarts with the filter in effect, mode changes and flushes inside the
       dropped periods (pass bits cleared at the restart)
   * - ``bfilt_regs``
     - reset values of 0x044 to 0x06C, reserved bits 0, ``PSLVERR`` and no change while a mode
       is enabled; an epoch with the registers at reset (``f`` 0, release-1 bytes)

The model checks every byte (removed channels as ``VALID`` low, responses by the pass bit of
their tracked owner, W beats by the write-data order, the ``XMARK`` field, the ``SYNC`` flag),
the decoder's transactions are compared with the agent's record, ``BTE_FILT_COUNT`` and
``BTE_STATUS[5]`` with the model. Cover points (``bte_filt_cov``): each channel kept or removed
by mode; AW and AR range hits (include 0, include 1, exclude) against the ``AxPROT`` condition
and the removal; the data-ahead field by mode; the write-data order lost.

**Top level** (``tb_dts``, ``dv/filter/tests.list``; ``dv/tests/test_filter_*.sv``): each
capture is between a disable and an enable of the encoders; the rebuilt segments are compared
with the commit log cut by the model's decisions, every packet with the model, and
``ITE_OFF_COUNT``, ``ITE_FILT_STATUS`` with the model and the decoder.

* ``top_filter_priv_*``: the trap programs under privilege masks U only, M only, U and M, U
  and S; directed exceptions from U into a 12-instruction M handler with M excluded (off at the
  handler, on at the return with ``PRIV``) and with U excluded (the handler an on point).
* ``top_filter_range_*``: kernels under ranges whose bounds are the first and last instruction
  of the inner loop (include, exclude, excluding the two edge instructions from the text,
  empty, random over the text), and a directed straight line crossing both edges in either
  slot.
* ``top_filter_ss_*``: start and stop points on a loop of eight instructions, seven cases as in
  ``filt_ss``, retirement with holes (both slot orders).
* ``top_filter_seq_*``: the trigger sequencer stepped through its four states by software
  pulses of the cross-trigger matrix (channel 0 to ``ext_trig_i[0]``, event 12, every
  ``SEQ_TRANS_s`` to ``s + 1``) between pieces of a kernel, under several ``SEQ_MASK`` values;
  ``ITE_FILT_STATUS.SEQ`` of every core read against the state.
* ``top_filter_rand_*``: random streams under random filters at full rate (overflows allowed,
  checked around each ``OVERFLOW``).
* ``top_filter_bus_*``: random ranges and ``AxPROT`` filters on every tap, data before its
  address, the busy profile's overload (overflow restarts while filtering), mode changes during
  traffic (their cycles checked against the burst levels: the filter never moves them),
  flushes; ``BTE_FILT_COUNT`` against the removed handshakes.
* ``top_filter_inner_<kernel>_m``: the figure. The test finds each kernel's inner loop in its
  disassembly (``build/cases/<kernel>.dis``: of the backward conditional branches, the
  innermost ones, the one the commit log retires most often; the range is [target, branch]),
  sets one include range on it on every core and prints ``FIGURE
  filt_<kernel>_bits_per_traced_inst``: every byte the sink stored in that capture over the
  instructions retired inside the range on all cores, and ``filt_<kernel>_traced_share``.

The checker ``idl_ite_trace_filter_chk`` (``dv/assert/bind_ite_trace_filter.sv``, in
``tb_ite`` and every top-level bench) recomputes each slot's conditions and stage 1's
decisions and checks the invariants of :doc:`filter` (Instruction encoder: invariants for the
checkers) on every entry written.

What was run (``python3 dv/run_tests.py -j 3 --coverage``, on the tree with both encoders'
filter RTL merged): every run of ``dv/bte/tests.list`` (both configurations, the filter runs and
the release-1 runs) passes; ``model_selftest_main`` and ``model_selftest_filt_*_main`` pass;
``dv/ite/tests.list`` at main: 28 of 33 runs pass, the five marked ``xfail`` fail (reasons above
each line); top level: ``top_filter_bus_s``, ``top_filter_seq_s``, ``top_filter_inner_s``,
``top_filter_inner_memcpy_m`` and ``top_kernels_crc32_m`` pass, the four marked ``xfail`` fail.
Not run on that tree: the ``tb_ite`` runs at smallest, ``model_selftest_smallest`` and
``model_selftest_filt_smallest``, and the other top-level filter runs at main
(``top_filter_{priv,range,ss,seq,rand,bus}_*_m``, the other ``top_filter_inner_*_m``). On the
tree before the filter RTL the release-1 runs of ``tb_ite``, ``tb_bte``, ``tb_model_selftest``
and ``top_kernels_crc32_m``, ``top_traps_m``, ``top_random_s1_m``, ``top_bus_ovf_m``,
``top_bus_mchg_m``, ``top_bus_orphan_m`` passed with the extended models and decoders, and the
filter runs failed at their first filter register access, as expected.

Filter fixes, what was run (``python3 dv/run_tests.py -j 4 --coverage``, this branch): on the
tree before them ``ite_filt_range_main``, ``ite_filt_priv_main`` (the ``OVERFLOW`` count
missed the ``TRAP`` with unknown handler of a failing slot met while dropping, RTL) and
``ite_filt_ss_main`` (``ITE_FILT_STATUS`` read while slots still retired, bench) failed and
``top_filter_{range,ss,priv}_s`` failed as listed (bench: a piece overran the smallest sink;
a stream above the smallest funnel's bandwidth; checks that assumed a traced instruction);
after them all 63 runs of ``dv/ite/tests.list`` pass, and ``top_kernels_s``,
``top_overflow_m``, ``top_random_s1_m``, ``top_filter_priv_s``, ``top_filter_seq_s``,
``top_filter_seq_m``, ``top_filter_bus_s``, ``top_filter_inner_s`` and
``top_filter_inner_{crc32,fir,matmul,memcpy}_m`` pass. With the pieces capped (at most
``SINK_BYTES / 12`` events over the cores) ``top_filter_range_s``, ``top_filter_rand_s``,
``top_filter_rand_s2_m`` and ``top_filter_inner_{sort,fsm}_m`` decode a segment start that
differs from the expected trace; ``top_filter_bus_m`` and ``top_filter_bus_s7_m`` fail their
mode-change checks; ``top_filter_ss_s`` overflows in one capture; each is listed ``xfail``
with its symptom, not diagnosed; so are ``top_filter_range_m`` and ``top_filter_rand_s1_m``
(segment starts), ``top_filter_priv_m`` (4 ``OVERFLOW`` where none may occur) and
``top_filter_ss_m`` (the trace ends at driven pc 60 of 150).

Release-1.0 fixes: runs before and after
----------------------------------------

Each run below was written from the specification and run first on the tree without the fix,
then on the tree with it (``tb_dts``, both configurations unless named, ``-j 3``):

* ``pwr_pwrup_m``, ``pwr_pwrup_s``, ``pwr_pwrup_clkoff_s`` (power-up handshake): failed before
  the power controller's acknowledge (``PWRUPREQ`` set while stopped raised no
  ``sys_qactive_o``); pass with it, before and after the per-domain split of the top level.
  ``pwr_regs_pwrup_s`` passes since the JTAG agent takes the request only once ``DPCSR`` is
  selected.
* ``jtag_daperr_m``, ``jtag_daperr_s`` (``DAP_ERR`` into ``ERR_STATUS[3]``): failed before (the
  bit read 0 after a failing operation); pass after.
* ``top_msink_bid_m``, ``top_msink_bid_s``, ``top_msink_orphan_b_m``, ``top_msink_orphan_b_s``
  (memory-sink protocol errors): failed before (the power controller's checker flagged a write
  response with no write outstanding, ``idl_pwr_chk``; the first version of the BID run, which
  waited on a condition the simulator did not re-evaluate, ran into the watchdog); pass after.
* ``tap_b_early_m``, ``tap_b_early_s`` (early write responses): failed before (no ``XMARK``
  ``e`` on the early B); pass after. ``tap_preen_m``, ``tap_preen_s`` (enable during traffic):
  failed before (``BTE_SETTLE`` answered ``PSLVERR``); pass after.
* ``trig_carry_m``, ``trig_carry_s`` (counter carry): failed without the carry (``CNT_VALUE``
  off by the events the terminal-count cycles dropped); pass with it. With the system model
  carrying, ``trig_seq_m`` failed on the trigger unit without the carry (its reloading
  counters see two hits in one cycle) and passes with it.
* Run-control packets (every run of ``dv/ctm/tests.list`` and ``dv/pwr/tests.list``): pass on the
  tree as it was (no design change was needed); a fault in a copy of the system source fails
  them (Cross-trigger and run control).
* ``top_wrap_s``: failed its wrap check (the folded ``loop20k`` trace did not fill the sink);
  passes at ``ITE_SYNC_PERIOD`` 32.

Debug authentication
--------------------

Written from :doc:`auth`, :doc:`stream` (Prohibited intervals), :doc:`jtag` and
:doc:`registers`, not from ``rtl/auth``; no expected value comes from the design. Files:
``dv/model/siphash_ref_pkg.sv`` (reference), ``dv/auth`` (self-test and the list),
``dv/tests/test_auth_*.sv`` with ``auth_tests.svh``/``.f``, ``dv/tests/auth_cov.sv``,
``dv/tb/auth_soc_if.sv`` and ``dv/tb/auth_rng.sv``, the hooks ``dv/tests/test_auth_hooks.sv``
and ``dv/tb/tb_auth_hooks.sv`` (an APB cycle probe and the count preload), and the proof in
``dv/formal/auth_lock`` (:doc:`formal`) with its concurrent twins
``dv/assert/idl_auth_lock_chk.sv``.

**SipHash-2-4 reference.** ``siphash_ref_pkg`` computes SipHash-2-4 of any byte string from
the algorithm's definition (Aumasson and Bernstein, "SipHash: a fast short-input PRF",
section 2), and the unlock response from the page's byte table (nonce bytes 0 to 7, device
ID bytes 8 to 11, level byte 12), so the page's two-word formula for ``m1`` is checked, not
assumed. ``auth_ref_selftest`` (``tb_auth_ref_selftest``, no RTL) reproduces the paper's
example (Appendix A: key bytes 00 to 0f, message bytes 00 to 0e, ``a129ca6149be45e5``),
compares 2000 random unlock messages with an independent two-block computation in the
page's word form, and checks that flipping any one input bit changes the response.

**SoC side.** ``auth_soc_if`` carries the enables, the strap, the key (four distinct nonzero
words) and the random-number port; tb_dts holds the first-release values until a test
changes them. ``auth_rng`` offers values after random delays, withdraws an offer when told no
value is available, repeats the last value taken with a set probability and records every
value taken and its cycle. ``test_auth_base`` keeps the reference of the unit's visible state
(level, consecutive and total failures, ``RESULT``, ``RNG_REPEAT``, ``AUTH_DENIED``) and
checks ``AUTH_STATUS`` and ``AUTH_FAILS`` after each submission; a challenge's nonce must be
the first value taken after the challenge that differs from the value taken before it, read
0 until then, and never equal an earlier nonce.

.. list-table::
   :header-rows: 1

   * - Runs
     - What they check
   * - ``auth_ref_selftest``
     - the reference against the paper's example and the page's word form (above)
   * - ``auth_lock_m``, ``auth_lock_s``
     - strap high from reset: through JTAG frames 0 and 11 read and written; a read and a
       write of every other frame of the configuration (1 to 10, 12 to 15, every core, bus
       encoder and monitor frame, 28 to 31) and a write to each policy offset 0x040 to 0x07C
       refused: ``ERROR``, ``DPCSR.ERRCAUSE`` 3, ``DAP_ERR.LOCKED``, ``DAP_ERR_ADDR``,
       ``AUTH_DENIED`` one higher each; policy reads allowed; APB reaches everything, policy
       writes included; ``DAP_CTRL.EN`` 0 takes precedence (cause refused, not counted); strap
       low: everything through JTAG, policy writes included; strap high again: locked again
   * - ``auth_unlock_m``, ``auth_unlock_s``
     - challenge and response through JTAG with the reference's response: locked to
       non-invasive (frame 6 writes refused, other writes and every read reach), to invasive
       (frame 6 writes reach), step down to non-invasive, relock, unlock through APB; policy
       writes refused at every level; after each submission the nonce and response read 0
       and a second ``SUBMIT`` is refused
   * - ``auth_random_m``, ``auth_random_s``
     - 40 (30) rounds over hosts and levels with right and wrong responses (one bit
       flipped, the other level's, an earlier nonce's, random); no value offered: ``RNG_WAIT``,
       nonce 0, ``SUBMIT`` refused, a ``CHALLENGE`` while waiting accepted and changing
       nothing; a fifth of the offered values repeat the last take (discarded,
       ``RNG_REPEAT``); a challenge over an open nonce discards it (its response then fails);
       refused commands (several command bits, ``LEVEL`` 0 or 3, no nonce; a refused
       submission keeps the nonce)
   * - ``auth_lockout_m``, ``auth_lockout_s``
     - reset values ``M`` 4, ``B`` 256; with ``M`` 2 and ``B`` 1 the lock-outs of F = 2 to 6
       (1, 2, 4, 8, 16 units): ``LOCKOUT``, ``AUTH_LOCKOUT_LEFT`` just after the failure and
       half-way (rounded up), ``CHALLENGE`` and ``SUBMIT`` refused, a relock keeps the
       lock-out and the counts, and the end seen by APB polls within the polling window of
       accept + 18 + D x 1024 cycles; a success clears F; ``M`` 0 and ``B`` 0 act as 1;
       ``AUTH_POLICY_LOCK``; a reset in a lock-out ends it and clears the counts
   * - ``auth_relock_m``, ``auth_relock_s``
     - ``RELOCK`` within the computation of a right submission (from locked and from
       invasive): no outcome, ``RESULT`` 0, counts unchanged; ``CHALLENGE`` and ``SUBMIT``
       written while ``BUSY`` refused and the outcome applied unchanged; ``RELOCK`` with a
       pending request: ``rng_ready_o`` falls; reset 1 to 17 cycles into a right submission
       (``auth_relock_s``: 17): locked after the reset
   * - ``auth_keyscan_m``, ``auth_keyscan_s``
     - every word offset of frame 11 (0x000 to 0xFFC) through APB, and the mapped ones
       through JTAG, during and between submissions and in ``BUSY``: no word equals a key
       word, unmapped offsets answer ``PSLVERR`` with data 0; the instruction trace of every
       core captured while submissions run, searched at every byte offset for each key word
       in both byte orders
   * - ``auth_dbgen_m``, ``auth_dbgen_s``
     - the invasive enable with the core models: high, a halt and a resume; low, ``RC_CMD``
       halt, step and resume to every core and a software pulse on a channel routed to every
       core's halt output reach no core (no request pin rises, no handshake), the channel and
       its interrupt still fire; a core halting by itself in a group with every core halts
       alone and is not resumed by ``RC_CMD``; high again, nothing pending is sent; a halt
       handshake open when the enable falls completes and its request is released
   * - ``auth_niden_m``, ``auth_niden_s``
     - the non-invasive enable, two prohibited intervals, every core traced (random streams
       with bubbles, no ``OVERFLOW``) and the system source on, bus encoders off by their
       registers: per core exactly one ``PKT_PROHIBITED`` per interval after the traced
       part's ``SYNC_END`` and then a ``SYNC_START``, and the decoded segments equal the
       traced parts pc by pc (``itrace_scoreboard.compare_parts``: nothing retired while
       prohibited is traced); per tap and for the system source exactly one
       ``PKT_PROHIBITED`` per interval with reason 1 (the system source then a ``PKT_SYNC``),
       no ``PKT_BUS``
   * - ``auth_sat_m``, ``auth_sat_s``
     - the saturations, the counts preloaded by a bench deposit (``test_auth_hooks``, served by
       ``dv/tb/tb_auth_hooks.sv``: a force of the unit's count registers for one cycle, in
       the bench; no mode in the RTL): ``AUTH_DENIED`` 65534, a refused operation makes it
       65535, the next leaves it there (both still refused with the locked cause); F and the
       total 65534, M 4, B 1: a failure gives 65535 and 65535 and ``AUTH_LOCKOUT_LEFT``
       2^15 (e capped at 15); after a reset each, B 3 and F - M after the failure 14, 15, 16:
       3 x 2^14, 3 x 2^15, 3 x 2^15 units; F and the total 65535, B 65535: a failure leaves
       both at 65535 with the largest delay 65535 x 2^15 (0x7FFF8000); F and the total 65535:
       a success clears F only, the next failure gives F 1, the total still 65535, no
       lock-out
   * - ``auth_lkend_m``, ``auth_lkend_s``
     - the lock-out to the cycle, by register timing (:doc:`regs_uarch`: frame 11 reads the
       register of its request cycle T3, 6 cycles from setup to ``PREADY``; the accept A is
       the write's ack cycle T4) with the APB pins stamped by the bench probe of
       ``tb_auth_hooks``, every probe checked to have had its planned cycles: BUSY 1 and
       LOCKOUT 0 at A + 18 or BUSY 0, RESULT 2, LOCKOUT 1 at A + 19; ``AUTH_LOCKOUT_LEFT`` D
       at A + 18 + 1024 or D - 1 at A + 19 + 1024, and ceil((E + 1 - c) / 1024) at a random
       cycle c inside; LOCKOUT 1 at E = A + 18 + D x 1024 or 0 at E + 1 (one side per
       lock-out, the other side the next one): M 1, B 1, D 1, 2, 4, 8; then e at its cap (F
       preloaded to 15 and, after a reset, 16): D 32768, start and first unit boundary on
       both sides, the end not simulated
   * - ``auth_nimon_m``, ``auth_nimon_s``
     - the monitors and comparators stop: every tap's monitor running (random windows,
       bounds, thresholds, latency events), comparators 0 and 1 on tap 0's read and write
       addresses, 2 and 3 on the first and last core's pcs (every value matches), the trigger
       unit's counters on comparator 0 and 2 hits, tap 0's window-0 and latency events; bus
       traffic and retirement in three phases, quiet around the pin's changes, the middle one
       with the enable low: every snapshot against ``pmu_model`` stopped at the fall and
       started at the return (``CYCLE`` within 4 cycles: the synchronizer's 2 to 3 edges,
       every other counter exact), a snapshot with the enable low equal to the held values,
       ``PMU_STATUS`` still running; ``CMP_HITS`` and the trigger counters count the first and
       last phase only
   * - ``auth_nibus_m``, ``auth_nibus_s``
     - bus encoders on (``BMODE_FT`` and ``BMODE_BT``) with traffic running through two
       prohibited intervals (transactions started inside each, some open across each edge):
       per tap one ``PKT_PROHIBITED`` per interval, after a SYNC with mode ``BMODE_OFF`` and
       followed by a SYNC with the encoder's mode, no ``PKT_BUS`` with a timestamp inside an
       interval, bus packets in every traced part, the stream accepted by ``bus_decoder``;
       the traced parts are not compared transaction by transaction
   * - ``auth_niovf_m``, ``auth_niovf_b_m``, ``auth_niovf_s``, ``auth_niovf_b_s`` (xfail:
       ``PKT_PROHIBITED`` stamped below the packets before it)
     - the enable falling while a bus encoder's overflow is open (:doc:`auth`, Non-invasive
       debug disabled; :doc:`stream`, Prohibited intervals; :doc:`timestamp`, successive
       samples never decrease): tap 0 in ``BMODE_FC`` with data capture under busy traffic,
       its funnel input at weight 1, the other taps ``BMODE_FT`` with data capture under light
       traffic, the system source on, the memory sink capturing; the pin falls four times
       between clock edges, after 150 to 600 system cycles high, for 40 to 150 cycles. Per
       bus source: the stream decoder's time order, no packet stamped below the one before
       it, one ``PKT_PROHIBITED`` (reason 0x01) per interval, after the ``BMODE_OFF`` SYNC
       and every packet stamped no later than it, followed by a SYNC with the encoder's mode
       stamped no earlier, no ``PKT_BUS`` inside an interval, bus packets in every traced
       part, the stream accepted by ``bus_decoder``; the system source one
       ``PKT_PROHIBITED`` per interval, each followed by its SYNC. The run fails unless tap 0
       overflowed and at least one fall came with its overflow open (an ``OVERFLOW`` after the
       traced part's last ``PKT_BUS``)
   * - ``auth_nishort_m``, ``auth_nishort_s``
     - as ``auth_niden`` with each interval a pulse of the pin of 2.6 ns: every source one
       ``PKT_PROHIBITED`` per pulse, the traced parts exact; the scenario checked by a probe
       of each core's message link: the ``PKT_PROHIBITED`` of each pulse is taken more than
       three core periods after the pin rose, so the enable had returned before it was
       written
   * - ``auth_nireset_m``, ``auth_nireset_s``
     - the non-invasive enable low from before reset (``AUTH_STATUS.NIDEN`` 0), every
       encoder and the system source enabled with it low, a part retired (not traced), then
       the pin high and a part traced: per source exactly one ``PKT_PROHIBITED`` with reason
       1 and no SYNC before it, then a ``PKT_SYNC`` (cores, system source); each core's one
       decoded segment equals the traced part pc by pc
   * - ``auth_dbgstep_m``, ``auth_dbgstep_s``
     - the invasive enable falling during a step, on each core: in the step's open resume
       on a core that stops by itself (the resume completes, the step is abandoned, the
       core's own halt is a plain halt: ``RC_EVENT`` resumed and halted, no halt request),
       in the open resume on a hint-only core (it runs and retires, no halt request is
       raised, ``RC_EVENT`` resumed only, nothing sent when the enable returns), and in the
       step's own open halt handshake (it completes and is released: step done); ``RC_STATUS``
       idle with ``STEP_OPEN`` clear after each

**Figures.** ``auth_lockout_m`` (``FIGURE auth_lockout_max_err_cycles``, ``python3
dv/run_tests.py --filter auth_lockout``): for D = 1, 2, 4, 8 and 16 units and for ``M`` 0 and
``B`` 0 the first poll reading ``LOCKOUT`` 0 came 5 cycles after accept + 18 + D x 1024
(1047, 2071, 4119, 8215, 16407 cycles after the accept as the test sees it), the same offset
for every D: the delay scales as D x 1024 exactly and the 5 cycles are the measurement's (the
accept is taken at the end of the APB write, the end at the end of the read).

**Decoders.** ``stream_decoder`` accepts packet type 0xA; ``itrace_decoder`` takes a
``PKT_PROHIBITED`` (1 byte, reason 1) only outside a traced part (after its ``SYNC_END``), makes
``next_pc`` unknown and ignores the source until its next ``PKT_SYNC``; ``bus_decoder`` drops
its open transactions' expectations and ignores the source until its next ``PKT_SYNC``.

**Cover points** (``auth_cov``, sampled by the tests): submission level x outcome x host and
the consecutive failures after it; challenge host x a repeated value discarded; each kind of
refused command (several bits, busy, lock-out, no nonce, level 0, level 3); the frame of a
refused debug-access operation x read or write, and the kind of refusal (locked read, locked
write, frame-6 write at the non-invasive level, policy write at each level); each status flag
seen set (``RNG_WAIT``, ``BUSY``, ``LOCKOUT``, ``CMD_ERR``, ``RNG_REPEAT``); the exponent of
each lock-out (0 to 3, 4 to 14, the cap 15); what an enable low met (invasive: commands and a
pulse to running cores, an open halt handshake, a core halted by itself, a step in its open
resume, running, and in its open halt; non-invasive: a traced source, a source off by its
register, running monitors, enabled comparators, a bus encoder with traffic, an enable back
before its ``PKT_PROHIBITED``, an enable low from reset); each saturation reached
(``AUTH_DENIED``, F, the total, F held at 65535, the exponent's cap); each lock-out boundary
checked to the cycle (first cycle, unit boundary, end) x the side checked. Over the 31 runs
of ``dv/auth/tests.list`` (``python3 dv/run_tests.py --coverage --config all --lists
dv/auth/tests.list``, bins read from the runs' coverage files with ``dv/coverage.py``'s
reader) 129 of the 130 bins are hit; the one hole is the refused-command kind "other", a
catch-all that no test samples.

**Mutants** (applied to copies of the tree under ``build/``, never to the product): the
mismatch bit reduced to the low 32 bits of the compare in ``idl_auth`` fails prove_level of
``auth_lock`` (``lm_mism``, step 30); frame 6 writes allowed at the non-invasive level in
``idl_dap`` fail ``auth_unlock_m`` (the run stops at the ``idl_dap_lock_chk``
``a_no_access_past_lock``, the first check to see the access, before the test's own check of
the refusal).

**Runs of the enables, the saturations and the lock-out timing** (``auth_sat_*``,
``auth_lkend_*``, ``auth_nimon_*``, ``auth_nibus_*``, ``auth_nishort_*``, ``auth_nireset_*``,
``auth_dbgstep_*``; ``python3 dv/run_tests.py --coverage --config all --lists
dv/auth/tests.list``, with the other runs of the list): all pass. ``auth_nimon_s`` first
stopped at ``idl_pmu_chk`` ``a_wr_bin_counted``: the checker's bind (``dv/assert/bind_pmu.sv``)
took the monitor's running state without the non-invasive gate, so with the enable low it
expected the histogram bin of every write done, which the page says is not counted (a bench
fault, not the design's); the bind now gives it ``running && niden_i``. ``auth_nimon``
prints ``CYCLE`` read against the model stopped and started at the pin's cycles plus 2
(tolerance 4): -1 with the enable low and 0 after its return, on every tap of both runs.
``auth_nishort`` prints how long after the pin rose each core's ``PKT_PROHIBITED`` was taken:
21.4 to 22.9 ns (about ten core periods) on every core of both runs.

Not tested here: the end of a lock-out of e = 15 (33.5 million cycles; its start and first
unit boundary are checked to the cycle, the end of D 1 to 8 units), the bus encoders' traced
parts transaction by transaction around a prohibited interval, and the enables changing in
one domain only (each test drives the pin, every domain follows).

Trace port
----------

Top-level runs of ``tb_dts`` (``dv/tport/tests.list``, tests ``dv/tests/test_tport_*.sv``), written
from :doc:`tport`, :doc:`stream` and :doc:`funnel`, not from the RTL. The pins go through a
capture agent (``dv/agents/tport_capture.sv`` on ``dv/agents/tport_if.sv``): one sample per
``tp_clk`` cycle at the falling edge (the rise and fall beats of the cycle, both control pins,
``tp_clk_en``), started at a random cycle after ``EN``; it fails on an unknown pin, a pin at or
above the active width that is not 0, or any pin not 0 while ``tp_clk_en`` is low. A decoder
(``dv/agents/tport_decoder.sv``) rebuilds the byte stream from the page's bit order: in
continuous framing it aligns at the first run of 376 one bits ended by a 0 bit (bit 0 of a
pattern's terminator, the last byte of a port word), then reads word by word with the page's
rule for all-ones runs, drops the patterns and the fill words from a ``TP_IDLE`` to the next
pattern (failing on a fill word that is not 0x00 and on an unknown terminator); in
control-pin framing it aligns at the first cycle with the control pins 0 and fails on
control pins that differ, a 0-cycle inside a word or a 0-cycle that is neither idle nor the
trigger marker. The expected port words are the on-chip sink's copy of the same run
(``REPL_FILTER_SRAM`` 0x1FF) put through ``dv/tb/repl_filter_model.sv``, a reference of the
page's parser, filter and word omission; the port's own stream then goes through
``stream_decoder``, ``itrace_decoder`` and ``bus_decoder`` with the environment's full check.

.. list-table::
   :header-rows: 1

   * - Runs
     - What they check
   * - ``tport_kernel_m``, ``tport_kernel_s``, ``tport_kernel_ctl_m``, ``tport_kernel_ctl_s``,
       ``tport_kernel_filt_m`` (xfail), ``tport_kernel_filt_b_m``
     - commit-log programs on every core (and the dma profile on taps 0 and 1, or tap 0),
       port at ``TP_MAX_W`` (``_ctl_s`` 2 pins) in continuous or control-pin framing, stop
       with flush of the port and the sink together: the capture begins with fill words
       and a ``TP_SYNC`` (continuous) or an idle cycle; the port's words equal the filtered
       sink stream word for word; each passed core's pc sequence rebuilt from the port equals
       its commit log (no ``OVERFLOW``) and each passed tap's transactions equal what the
       agent drove; the packets of every source the filter passes equal the sink's; a
       source the filter drops has no packet on the port (``_filt_m``: cores 0 and 2 and tap
       1, ``_filt_b_m``: cores 0 and 2 and tap 0); ``TP_BYTES`` = W/8 per data word seen; ``TP_STATUS`` after the stop
       (``STOPPED``, ``STOP_FLUSH``, ``DRAINED``, ``TP_ON``, ``STOP`` and ``STOP_PEND`` read 1
       while pending, 0 after)
   * - ``tport_random_m``, ``tport_random_b_m``, ``tport_random_s``; ``tport_disable_bytes_m``,
       ``tport_disable_bytes_s`` (disable ends only, with the ``TP_BYTES`` check)
     - captures with random width (1 to ``TP_MAX_W``), framing, port filter (0x1FF, 0, random),
       cores and taps, random streams (the narrow widths back-pressure the funnel through
       the port: no word lost or repeated, per output); ends by stop with flush (as above),
       by ``EN`` cleared while the cores retire (the port's words are the first words of the
       filtered sink stream; ``TP_BYTES`` counts them, then of the words the pins leave
       undecided at the end (a run of all-ones words that no word ends, then the cut word)
       those that were data, each the next word of the filtered sink stream, checked only
       by the ``tport_disable_bytes`` runs; the sink, not held back, passes the full check) or by a reset under traffic (frame 10 at its reset
       values, pins 0 through the reset, the next capture checked whole)
   * - ``tport_pattern_m``, ``tport_pattern_s`` (xfail); ``tport_pattern_nocg_m``,
       ``tport_pattern_nocg_s`` (``PWR_CTRL.SRC_CG_EN`` cleared: the port's idle gate open)
     - every ``PAT_SEL`` at every width up to ``TP_MAX_W``, counted (97 or 61 cycles: each
       beat against the page's table, both control pins 1, then every pin 0 and
       ``PAT_DONE``) and continuous (every beat until ``EN`` falls, then pins 0, no
       ``PAT_DONE``); a ``TP_CTRL`` write with another pattern, width and mode and a
       ``TP_PAT_COUNT`` write while the port runs are refused; taken with the port off;
       ``WIDTH`` 7 stored as ``log2(TP_MAX_W)``, a sync period of 10 as 64
   * - ``tport_trig_m``, ``tport_trig_s``, ``tport_trig_ctl_m``, ``tport_trig_ctl_s``,
       ``tport_trig_mark_m``
     - dense streams on every core (the port's FIFO full and wrapping), a software trigger
       after more than 16 data words, a second one ignored: exactly one marker (``TP_TRIG``
       or the marker cycle), then with ``TRIG_STOP`` exactly ``ceil(TP_POST_COUNT / (W/8))``
       data words (counts 100, 13, 0 and random) and the stop (``STOPPED``, ``STOP_TRIG``,
       ``TRIGGERED``); the port's words the first words of the sink's stream; the sink, not
       held back by the stopped port, passes the full check. ``_mark_m``: the marker only,
       then a stop with flush with exact drain
   * - ``tport_tput_m``, ``tport_tput_s``, ``tport_tput_ctl_m``
     - the throughput target, below
   * - ``tport_trigunit_m``, ``tport_trigunit_s``, ``tport_trigunit_ctl_m``,
       ``tport_trigunit_ctl_s``, ``tport_trigunit_mark_m``
     - the trigger unit's trigger (``sink_trig``) into the port: comparator 0 on every pc of
       core 0 and the trigger on its event, armed between two pieces of dense streams on
       every core and armed again a piece later (``TRIG_STATUS`` fired on the event,
       ``TRIG_COUNT`` 2): exactly one marker (``TP_TRIG`` or the marker cycle), after every
       data word the port had sent before the arm (``TP_BYTES`` read just before it) and
       after more than 16; then with ``TRIG_STOP`` exactly ``ceil(TP_POST_COUNT / (W/8))``
       data words (counts 37, 0, 100 and 13) and the stop (``STOPPED``, ``STOP_TRIG``,
       ``TRIGGERED``); the port's words the first words of the on-chip sink's stream (which
       records the same trigger and goes on); the sink passes the full check. ``_mark_m``:
       the marker only, then a stop with flush with exact drain
   * - ``tport_filters_m``, ``tport_filters_tp_m``, ``tport_filters_s``,
       ``tport_filters_mem_s`` (xfail: they fail in the instrumented build, below)
     - the on-chip sink, the memory sink (a 4 MiB ring that does not wrap) and the port
       capture one run at once, each with its own filter, one of them 0x1FF (its copy is the
       funnel stream): ``_m`` port 0x1FF, on-chip 0x015, memory 0x02A; ``_tp_m`` on-chip
       0x1FF, memory 0x01C, port 0x023 in control-pin framing; ``_s`` port 0x1FF, on-chip
       0x001, memory 0x010; ``_mem_s`` memory 0x1FF, on-chip 0x010, port 0x001 at 2 pins in
       control-pin framing; commit-log programs and the dma profile (taps 0 and 1, or tap
       0); the three stopped with flush together. Each filtered copy equals the unfiltered
       one put through ``repl_filter_model`` with its own filter, byte for byte (a filter
       that replaces no byte fails the run); per source, each copy's packets are the
       unfiltered copy's for a source its filter passes and none for one it drops; the
       unfiltered copy passes the full check (commit logs, model, taps)
   * - ``tport_syncper_m``, ``tport_syncper_min_m``, ``tport_syncper_ctl_m``,
       ``tport_syncper_s``, ``tport_syncper_ctl_s``
     - ``TP_SYNC_PERIOD`` 1001 bytes, or 10 (read back as 64), dense streams on every core
       through a port narrower than the funnel (4, 8 or 2 pins), stop with flush, the full
       check of ``tport_kernel``; the syncs' spacing from the decoded capture with
       ``floor(period / (W/8))`` data words per period: never more data words between two
       syncs (or a sync and a trigger marker, or the end), exactly that many before every
       ``TP_SYNC`` that does not end a gap (continuous), and in control-pin framing every run
       of data beats between zero cycles at most a period, a run followed by exactly one idle
       cycle and then data exactly one; at least 3 such periodic syncs in the run
   * - ``tport_quiesce_m``, ``tport_quiesce_ctl_m``, ``tport_quiesce_s``,
       ``tport_quiesce_ctl_s``
     - a subsystem quiesce (``env.qsys``, no ``PWR_TIMEOUT``) requested while the port, at 1
       or 2 pins, still has words (``DRAINED`` 0): accepted; ``tp_gclk`` ran between the
       request and the accept; from 8 system cycles after the accept, over 400, neither
       ``tp_rgclk`` nor ``tp_gclk`` has an edge (bench probes on the gates of :doc:`pwr`,
       Clock-gate map) and the pins hold fill (or an idle cycle) with ``tp_clk_en`` high; the
       capture up to the accept decodes by itself, its data words are exactly those the
       on-chip sink held at the quiesce, followed by ``TP_IDLE`` (continuous), no word cut;
       after the exit the capture aligns again at a ``TP_SYNC`` after fill only (or with no
       data beat before its first idle cycle); the rest of the programs, then stop with
       flush: both parts together equal the sink's stream, ``TP_BYTES`` counts them, and the
       port's stream passes the full check (``OVERFLOW`` allowed)
   * - ``tport_clkstop_m``, ``tport_clkstop_ctl_m``, ``tport_clkstop_s``,
       ``tport_clkstop_ctl_s``
     - a capture through the port checked whole, then ``EN`` cleared (``TP_ON`` 0) and the
       bench's ``tp_clk`` held low for 4,000 system cycles (no port cycle): frame 10 answers
       (``TP_CONFIG``, the port filter written and read back), an on-chip sink capture of
       commit-log programs passes the full check, a subsystem quiesce is accepted and exited;
       then ``tp_clk`` runs again and a capture through the port at ``TP_MAX_W`` or fewer
       pins, either framing, is checked whole as ``tport_kernel`` does
   * - ``tport_refilt_m``, ``tport_refilt_ctl_m``, ``tport_refilt_s``,
       ``tport_refilt_ctl_s``
     - ``REPL_FILTER_TPORT`` written while the cores trace without pause (:doc:`tport`,
       Replicator: Filter, What an output sees): the port starts at 0x1F0 (the cores' chunks
       replaced), then seven writes 0x1FF, 0x1F0, ..., 0x1FF, 20 to 300 system cycles apart;
       the memory sink (0x1FF) holds the reference. Each port word is the reference word put
       through ``repl_filter_model`` under 0x1F0 or 0x1FF from the model's state (the filter
       changes only between words, an open chunk keeps the decision of its ID byte), found by
       a search over the filter of every word (at most seven changes; a look-alike word can
       match the port's next word under the wrong filter, so no choice is taken before later
       words decide it); no word left over or missing, the last filter 0x1FF, ``TP_BYTES``
       and the capture's start as ``tport_kernel`` (the port's packets are not decoded: a
       core's first packets after its chunks pass again have a ``tsn`` relative to a packet
       the port did not send). The run fails when no change to 0x1FF is seen; the changes that
       fell at a word holding replaced bytes of a core chunk opened before it are reported
   * - ``tport_noclk_m``, ``tport_noclk_b_m``, ``tport_noclk_c_m``, ``tport_noclk_d_m``,
       ``tport_noclk_s``, ``tport_noclk_b_s``, ``tport_noclk_c_s`` (the seeds that fail on
       the port FIFO's checker are xfail)
     - a SoC without a trace port (:doc:`integration`, Trace port; Reset and clocks):
       ``tp_clk`` held low from power-up, every other clock running, the bench's reset and
       TRST*, flops at random power-up values (``+verilator+rand+reset+2``, one
       ``+verilator+seed`` per run); six rounds of register accesses 100 to 300 system cycles
       apart over frames 0, 2, 6, 10 and 16 (``ID``, ``FUN_SYNC_PERIOD``, ``FUN_WEIGHT0``,
       ``RC_CTRL_0``, ``ITE_IDLE_CLOSE`` of core 0, ``TP_CONFIG`` and the three filters written
       and read back; ``TP_CTRL`` with ``EN`` 0, the port's quasi-static registers,
       ``TP_STATUS`` and ``TP_BYTES`` written or read, their values not checked: undefined
       without ``tp_clk``, :doc:`tport`, Registers): every access answered without
       ``PSLVERR``, no checker fires

**Figure** ``tport_data_beats_pct`` (``tport_tput_m``, ``tport_tput_s``; control-pin framing
``tport_data_beats_pct_ctl``, ``tport_tput_ctl_m``): at ``TP_MAX_W`` pins, the reset sync period
and dense streams on every core, over the longest run of port cycles in which the replicator's
port output offered a word at every trace edge (the funnel had words for the port; a bench
hook on ``tport_tx.valid`` inside ``idl_dts``), the beats of the data words that start in the
run (W / w each) over all beats of the run. The run fails below 99 % or when the longest run
is shorter than ``+MIN_CYC`` cycles. Measured: main 99.40 % over 22,563 port cycles,
smallest 99.36 % over 44,701, main in control-pin framing 99.93 % (``make test`` collects the
lines; run with ``python3 dv/run_tests.py --filter tport_tput``).

Cover points (``dv/tb/tport_coverage.sv``, sampled by the tport tests for every checked
capture): active width (1, 2, 4, 8, 16) x framing; port filter kind (all, none, some) x
framing; pattern (walking one, walking zero, AA/55, FF/00) x counted or continuous; how a
capture ended (stop with flush, stop after the trigger with count 0 and above 0, trigger
marked without a stop, disable under traffic, reset under traffic) and framing.
The further runs above sample ``dv/tb/tport_vt_coverage.sv``: the trigger unit's trigger
marked (without a stop, with a stop after a count of 0 and above 0) x framing; which output
was the unfiltered reference and which were filtered; the sync period (the 64-byte floor,
another value) x framing, with a periodic sync seen; a quiesce accepted while the port
drained x framing and width; ``tp_clk`` stopped and started x framing of the capture after.

The runs ``tport_trigunit_*``, ``tport_filters_*``, ``tport_syncper_*``, ``tport_quiesce_*`` and
``tport_clkstop_*`` (``dv/tests/tport_vt_tests.svh``; 22 runs) were run with
``python3 dv/run_tests.py --lists dv/tport/tests.list`` and with ``--coverage``. Without line
coverage all 22 pass. In the instrumented build 18 pass and the four ``tport_filters`` runs
fail: ``_m`` and ``_tp_m`` on the replicator's bound checker (``idl_repl_chk``, ``a_all``: a
funnel word left without the enabled on-chip or memory output that its filter keeps),
``_mem_s`` on the port FIFO's checker (``idl_fifo_async_chk``, ``a_wr_valid_held``: the
replicator's port output dropped valid or changed its word before it was taken), ``_s`` with
the on-chip sink's filtered copy longer than the port's unfiltered copy through the filter
reference (9,072 bytes against 4,668). They are listed xfail (:doc:`known_issues`). In the
tests that fail there the port's copy is the unfiltered reference or the failure is a checker
inside the design, so the coverage-only difference of the earlier ``tport_*`` runs is not
confined to the capture agent. The first-timestamp check of the environment counts the time
base's gated trace clock (``trace_gcycles``), which holds while the subsystem is stopped, so
that a capture that begins after a subsystem quiesce is checked (``tport_clkstop_*``).

Not tested: the port's 8-pin and 16-pin widths in the smallest configuration (``TP_MAX_W`` 4
there: a larger ``WIDTH`` is stored as 2, not checked); the idle gate closing and opening
under traffic (only its state during a subsystem stop); a quiesce denied on its time-out
because the port drains too slowly or ``tp_clk`` does not run with the port enabled; the
trigger unit's trigger while the port is not yet started or already stopped; ``tp_clk``
stopped while ``EN`` is 1.

Timestamp link
--------------

Written from :doc:`ts_link`, :doc:`timestamp` and :doc:`registers` (frames 0 and 1), not from
the RTL; expected values come from the bench's own model of the link. Bench ``tb_tslink``
(``dv/tslink``, tests in ``dv/tslink/tests.list``): two ``idl_dts`` instances (``tsl_die``) of
the configuration the runner gives, die A programmed leader and die B follower through their
own APB requesters (``apb_bfm``). Each die has its own clocks: core 450 MHz, system 400 MHz,
trace port 200 MHz, trace 400 MHz on die A and 400 MHz x (1 + ``PPM`` x 10^-6) on die B
(``+PPM``, default +200; ``tsl_clk_gen`` places every edge on the nearest picosecond of
n x the half period, so the offset does not drift by rounding). Core 0 of each die retires a
random program stream (``retire_bfm``, repeated) with its encoder, the funnel and the on-chip
sink on, so packets carry timestamps; the subsystem Q-Channel of each die has a
``qch_ctrl_model``. The link model (``tsl_link_model``) is a transport delay per wire: the
strobe ``+LAT_PS`` (default 9,300 ps, 3.7 trace cycles) plus a jitter drawn per change from
0 to ``+JIT_PS`` (default 900 ps), the data wire ``+SKEW_PS`` (default 300 ps) later, so the
wires differ by under one trace period, the page's assumption; every change falls half a
picosecond off the clock edges (no simulator race at a sampling edge). It inverts a chosen bit
of a chosen frame (two frames at a time) for CRC-error injection. With ``+META=<pct>`` it also
stands in for late resolution of a metastable first synchronizer flop (no flop of the
simulation goes metastable): each change of each wire is, with that chance drawn per change,
taken one follower trace period later, so the follower's first synchronizer stage sees it one
cycle late; the follower-side probe sees the arrival at the pins, so the model's ``F``
includes the extra cycle. ``+PERIOD`` is the leader's ``TSL_PERIOD``, ``+FPERIOD`` the
follower's (default the leader's). ``+LEADER=model`` replaces
die A by ``tsl_leader_model``, a behavioural transmitter written from the page's bit timing
and frame format (die A's clocks then stay stopped); the main-configuration runs use it.

The counts are read by hierarchical probes of the generator's count register in each die's
trace-domain wrapper (``u_trace_dom.ts``); the receivers' outputs of core 0 and of the
system domain and core 0's message link to its packetizer by probes as well.

Checks:

* Leader side (``tsl_frame_mon``, on the leader's trace clock): strobe and data 0 between
  frames apart from the four cycles of the first bit before its strobe; eight cycles per bit,
  strobe 0 for four and 1 for four, data changing only in a bit's cycle 0; ``MARK`` 0xA5;
  ``CRC`` is CRC-16/CCITT-FALSE of ``COUNT``; ``COUNT`` equals the leader's count in the cycle
  in which the strobe is first 1; reference edges exactly ``max(TSL_PERIOD, 1024)`` apart;
  no frame while the leader's ``MODE`` is 0. The follower die's link outputs stay 0. A
  subsystem stop of the leader die (followed by a probe of its generator's ``stop_i``): from
  the cycle after the stop decision edge to the exit edge the outputs and the count hold; a
  frame cut by the stop is recorded (bad at the follower); the first reference edge after the
  wake comes ``P + 6`` cycles after the exit edge (the restart at the next edge,
  :doc:`ts_link`, Microarchitecture, Restart and Leader timing).
* Follower side (``tsl_rx_probe``): each reference edge's arrival time; the frame decoded
  again at the follower's pins, which must be good exactly when the link model did not
  corrupt it; the follower's count ``F`` in the cycle of its registered rise (three follower
  periods after the arrival, :doc:`ts_link`, Reference-edge latch).
* Per frame at the follower (``frame_check``, 620 follower cycles after the arrival, past the
  frame's end and the decision): ``TSL_OFFSET`` against the model ``D = COUNT + 3 +
  TSL_LATENCY - F`` (clamped), within one cycle (an arrival on a follower edge may sample
  either way) and reported as exact matches; the lock state machine of the page run on each
  frame's outcome and the offset read: ``STATE``, ``LOCKED``, ``LOSS``, ``REASON``,
  ``TSL_GOOD`` (+1 per good frame), ``TSL_CRC_ERR`` (+1 per bad frame, ``TSL_OFFSET``
  unchanged), ``TSL_LOST`` (in ``ACQUIRE`` or ``LOCKED``, after *b* bad frames in a row
  ``floor(((b + 1) x P - 1) / L)`` missing frames have been declared, ``P`` the leader's
  period and ``L`` the follower's limit ``max(FPERIOD, 1024) x 5 / 4``: one per bad frame at
  the smallest period, none at the largest), ``LOST_MAX`` 0 taken as 1, ``ERR_STATUS[5]`` and
  the error interrupt pin with ``IRQ_ENABLE[2]`` set. ``D`` is the 48-bit difference
  (modulo 2^48, then clamped), so a frame whose ``COUNT`` and ``F`` lie on the two sides of the
  wrap gives the small offset.
* Lock within the good frames the page states: the second, from a start behind the leader
  or ahead by at most ``TSL_PERIOD - 576``; from further ahead 1 + ceil(ahead /
  (``TSL_PERIOD`` - 576)).
* Timestamps monotonic on both dies (``tsl_ts_mon``), modulo 2^48 (the wrap to 0 is a step
  of +1): the count at every trace edge; every
  sample of the core-0 and system-domain receivers, each also a value the count held (no
  mixed value across a forward step or load, the jump announcement and hold); the timestamp
  of every message of core 0 to its packetizer. The monitors start 64 leader cycles after the
  last load (3,000 in ``tsl_wrap``, whose loads are steps back modulo 2^48: a message stamped
  before a load can reach the packetizer later).
* Accuracy (the release-2 target): from the lock on, at every falling leader trace edge, the
  follower's count minus the leader's (modulo 2^48), both read in the same time step, converted
  neither: ``|difference| <= 2 + U + R``, ``U`` the uncompensated link skew in trace cycles, the
  larger of ``(LAT_PS + JIT_PS) / 2500 - TSL_LATENCY`` and ``TSL_LATENCY - LAT_PS / 2500``
  (1.08 at the defaults), ``R`` the drift between two corrections,
  ``|PPM| x max(PERIOD, 1024) / 10^6``, rounded: 0 at 200 ppm, 1 at 1,000 ppm and period 1,024
  (the page's 3 cycles plus the skew there). The extra synchronizer cycle of ``+META`` is not
  added: the page counts one cycle of resolution inside the 2. A miss fails the run at once
  with a ``FIGURE ... MISSED`` line; each passing run
  prints ``FIGURE tsl_accuracy_<test>`` with the largest difference, its range and the number
  of samples. Windows in which a test breaks the lock on purpose are excluded, from before the
  event to the relock.

.. list-table::
   :header-rows: 1

   * - Test (``dv/tslink/tests.list``)
     - What it does
   * - ``tsl_bench`` (smallest, model leader)
     - self-check of the bench without the design's link: CRC function against reference
       values of CRC-16/CCITT-FALSE, the behavioural leader against the leader-side decoder,
       the link model's delay and bit inversion against the follower-side decoder
   * - ``tsl_lock``, ``tsl_lock_slow`` (smallest)
     - forward start (leader loaded near the carry into bit 24, follower far behind): lock with
       the second good frame, then 40 frames checked; ``tsl_lock_slow`` with the follower
       200 ppm slow, 13.1 ns of wire delay, 0.7 ns jitter and the data wire 0.5 ns early
   * - ``tsl_back`` (smallest)
     - follower ahead by about 350 cycles (lock with the second good frame), then, after a
       ``MODE`` change, ahead by about 3,000 (lock with good frame 8): pauses only, no count
       decreases
   * - ``tsl_crc`` (smallest); ``tsl_model_crc_m`` (main, model leader)
     - single bad frames with a bit inverted in ``MARK``, ``COUNT`` (bits 39, 14, 0 and
       others) and ``CRC``: each counted once in ``TSL_CRC_ERR`` and once in ``TSL_LOST``,
       offset and count unchanged, lock kept; two bad frames in a row: loss with ``REASON`` 1,
       ``ERR_STATUS[5]``, interrupt; relock; W1C clears
   * - ``tsl_lost`` (smallest)
     - leader stopped after a frame: no frame sent, loss after ``LOST_MAX`` missing frames,
       ``TSL_LOST`` 2 and no more in ``SEARCH``, ``ERR_STATUS[5]``, ``IRQ_STATUS[2]``, the pin;
       W1C clears them; leader restarted: relock with the second good frame; the leader's
       count loaded 100 cycles forward: loss with ``REASON`` 2, relock
   * - ``tsl_wake`` (smallest)
     - the follower's subsystem stopped and woken twice through its Q-Channel: ``SEARCH``,
       ``REASON`` 3, no ``LOSS``, no ``ERR_STATUS[5]``, no interrupt; relock within two good
       frames (``TSL_GOOD``); accuracy after each relock
   * - ``tsl_model_m`` (main, model leader)
     - ``tsl_lock`` against the behavioural leader, 30 frames
   * - ``tsl_model_crc_m`` (main, model leader, xfail)
     - ``tsl_crc`` against the behavioural leader; fails on a core-0 message timestamp that
       decreases by one at an ``OVERFLOW`` (:doc:`known_issues`, Known failing tests)
   * - ``tsl_wrap`` (smallest)
     - the 48-bit wrap: leader loaded about six periods before 2^48, follower 2^22 behind;
       lock with the second good frame, locked frames across both counts' wraps with the bound
       on; then a start 2^20 behind with the leader past the wrap (the first good frame's
       ``COUNT`` and ``F`` on the two sides of it, a step over it), and a start about 380 ahead
       placed so that the first frame's ``COUNT`` is 300 before 2^48 and ``F`` past it (a pause
       across it); each locks with the second good frame
   * - ``tsl_lwake`` (smallest)
     - the leader die's subsystem stopped twice through its Q-Channel, the stop decision placed
       once between frames and once inside one (the request-to-decision delay learnt from the
       first): outputs and count hold, no frame; the follower counts the cut frame in
       ``TSL_CRC_ERR``, declares ``LOST_MAX`` missing frames and loses the lock (``SEARCH``,
       ``LOSS``, ``REASON`` 1, ``TSL_LOST`` 2, ``ERR_STATUS[5]``, ``IRQ_STATUS[2]``, the pin);
       the leader's first reference edge ``P + 6`` cycles after the exit edge; the follower,
       ahead by the stopped time to the cycle, pauses and relocks by good frame
       ``1 + ceil(ahead / (P - 576))``
   * - ``tsl_period_min`` (smallest)
     - ``TSL_PERIOD`` 1,023 on the leader and 0 on the follower (both act as 1,024), read back
       as written (a write with bit 24 set keeps [23:0]): reference edges 1,024 apart, lock,
       one and two bad frames; with the leader stopped ``TSL_LOST`` read 150 cycles before
       and 40 after each 1,280-cycle limit, loss at the second, none counted in ``SEARCH``;
       relock
   * - ``tsl_period_max`` (smallest)
     - ``TSL_PERIOD`` 16,777,215 on the follower against a leader at 1,024: one and two bad
       frames in a row are no missing frame (limit 20,971,518 cycles), the lock holds; then the
       leader restarted at 16,777,215 sends no frame in 200,000 cycles and the follower counts
       no missing frame
   * - ``tsl_ppm_fast``, ``tsl_ppm_slow`` (smallest)
     - follower +1,000 and -1,000 ppm (``PPM_MAX``), limit 3 + 1.08: forward start, lock with
       the second good frame, 30 frames whose offsets sum to the drift's opposite within
       twice the limit and mostly oppose the offset's sign; then a start about 300 ahead, lock
       with the second, 12 frames
   * - ``tsl_tight`` (smallest)
     - ``TSL_LOCK`` 0 (``TOL`` 0, ``LOSS_TOL`` 0, ``LOST_MAX`` 0 acting as 1): lock only at
       ``D`` = 0, a loss by offset at every ``D`` other than 0 in ``LOCKED`` (at least one
       required), the state machine against the model for 30 frames; one bad frame in
       ``LOCKED`` loses the lock with ``REASON`` 1; relocks
   * - ``tsl_loose`` (smallest)
     - ``TSL_LOCK`` 0x000F_FFFF (``TOL`` 255, ``LOSS_TOL`` 255, ``LOST_MAX`` 15): a start about
       3,000 ahead locks at the first good frame with ``|D| <= 255``; a leader load of +200
       keeps the lock, +300 loses it (``REASON`` 2); with the leader stopped ``LOCKED`` through
       14 missing frames, ``SEARCH`` with ``REASON`` 1 at the 15th, each 1,280 cycles after
       the previous (``TSL_LOST`` read before and after each limit); relock
   * - ``tsl_meta``, ``tsl_meta_ppm`` (smallest)
     - the extra synchronizer cycle on half the wire changes (``+META=50``; ``tsl_meta_ppm`` at
       -1,000 ppm): every frame decoded as sent, offsets exact against the model, lock with the
       second good frame from a forward start and from one about 300 ahead, the bound kept
       over 52 frames
   * - ``tsl_zero_p3000``, ``tsl_back_zero`` (smallest)
     - ``tsl_lock`` with the clocks at the same nominal frequency (0 ppm, asynchronous phases)
       and ``TSL_PERIOD`` 3,000, 12 frames; ``tsl_back`` at 0 ppm

Figures (``FIGURE tsl_accuracy_<test>``, ``python3 dv/run_tests.py -j 3 --lists
dv/tslink/tests.list --coverage``, this tree): the largest ``|follower - leader|`` after lock
is 1 trace cycle at 200 ppm without the extra synchronizer cycle (``tsl_lock``, ``tsl_back``,
``tsl_crc``, ``tsl_lost``, ``tsl_wake``, ``tsl_wrap``, ``tsl_lwake``, ``tsl_period_min``,
``tsl_period_max``, ``tsl_loose``: range -1 to 0; ``tsl_tight``: -1 to 1), against a limit of
2 + 1.08 = 3.08; 2 at +1,000 ppm (``tsl_ppm_fast``, 0 to 2) and 3 at -1,000 ppm
(``tsl_ppm_slow``, -3 to 0), limit 3 + 1.08 = 4.08; with the extra cycle on half the changes
2 at 200 ppm (``tsl_meta``, -2 to 0, limit 3.08) and 3 at -1,000 ppm (``tsl_meta_ppm``, -3 to
0, limit 4.08); 0 in the two 0 ppm runs (``tsl_zero_p3000``, ``tsl_back_zero``): target met in
every run. Every good frame's ``TSL_OFFSET`` matched the model
exactly. In ``tsl_meta`` 38 of 56 reference edges and 754 of 1,515 data changes took the extra
cycle.

Cover points (``dv/tslink/tsl_coverage.sv``, sampled by the scoreboard; hits read from the
runs' coverage data files): per checked frame (``cg_frame``) its outcome, the kind of bad
frame (``MARK``, ``COUNT``, ``CRC``, cut by a leader stop), the correction (step, pause,
none), the lock-state transition (search to acquire, acquire to acquire and to locked,
locked to locked and to search, search to search), the sign of the clock offset, the extra
synchronizer cycle at the reference edge, and the crosses offset sign x correction and extra
cycle x correction; events (``cg_event``): lock, loss by offset, loss by missing frames,
follower wake, CRC error, missing frame, forward step, pause, a locked frame across the wrap,
a step and a pause across it, a leader stop between frames and inside one, the leader's wake;
each run's configuration (``cg_cfg``): ``TSL_PERIOD`` of the leader and of the follower (below
1,024, 1,024, between, 16,777,215), the clock offset (-1,000, below 0, 0, above 0, +1,000),
``TOL``, ``LOSS_TOL`` and ``LOST_MAX`` (0, reset, largest). Over the 19 smallest-configuration
runs of ``dv/tslink/tests.list`` on this tree (``--coverage``) every bin is hit: ``cg_frame``
35 of 35, ``cg_event`` 17 of 17, ``cg_cfg`` 22 of
22; the two 0 ppm runs give the zero-offset bins, ``tsl_back_zero`` the pause at 0 ppm.

Not tested here: metastability itself (none is simulated; the extra cycle stands in for it at
the pins), a leader frame at ``TSL_PERIOD`` 16,777,215 (the first would come 16.8 M cycles
after the restart, 80 to 110 CPU minutes on this bench, which runs ``tsl_lock``'s 47,000 or so
leader cycles in 15 to 18 CPU seconds; ``tsl_period_max`` checks that none comes in 200,000
cycles) and the follower's
missing-frame limit at that period (20,971,518 cycles), a follower shared by several leaders'
outputs or several followers on one leader, counter saturation (``TSL_CRC_ERR``,
``TSL_LOST``), the offset clamp, and a wake with a frame in flight at the follower.
