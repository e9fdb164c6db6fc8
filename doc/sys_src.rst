System message source
=====================

``idl_sys_src`` is the ninth trace source, in the system domain (``sys_clk_i``, 400 MHz). It
turns trigger-unit events, run-control events and software stimulus writes into messages,
adds periodic full-timestamp ``PKT_SYNC`` packets, answers the funnel's flush, and hands its
messages to its own ``idl_pktz`` and ``idl_fifo_async`` into funnel input ``NUM_SOURCES - 1``
(source number 8). It never stalls its inputs: events that find no room are counted and an
``OVERFLOW`` is emitted, as for the other encoders. Packet payloads are in :doc:`stream`
(System records); its registers are frame 8 (this page).

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/syssrc/idl_sys_src.sv``
     - event capture, overflow, event queue, message selection
   * - ``rtl/syssrc/idl_sys_src_regs.sv``
     - frame 8 registers, stimulus writes
   * - ``rtl/top/idl_sys_trace.sv``
     - ``idl_sys_src`` and its source link ``idl_src_link`` (packetizer, dual-clock FIFO into
       the trace domain and the flush crossings, the same module as for a core or a tap)
   * - ``dv/assert/idl_sys_src_chk.sv``, ``bind_trig.sv``
     - bound checker

Inputs
------

All in the system domain; every pulse is one cycle long and is one event.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``trig_i``, ``trig_cause_i[7:0]``
     - the trigger fired (``idl_trig.trig_o``), with the ``PKT_TRIGGER`` byte
   * - ``seq_chg_i``, ``seq_byte_i[7:0]``
     - the sequencer changed state or was armed, with the ``PKT_SEQ`` byte
   * - ``trig_state_i[3:0]``
     - ``{triggered, armed, state}`` for the ``PKT_SYNC`` byte
   * - ``rc_halted_i[NC]``, ``rc_resumed_i[NC]``
     - run-control events: core i halted, core i resumed (from the cross-trigger matrix and
       run control, :doc:`ctm`)
   * - ``ts_i[47:0]``
     - the system-domain timestamp (``idl_ts_sync`` of the system domain)
   * - ``flush`` (``idl_flush_if.source``)
     - the funnel's flush request with its SYNC flag
   * - ``regs`` (``idl_reg_if.dev``)
     - frame 8

Operation
---------

**Event capture.** In each cycle the source collects the events of that cycle into one
*entry* stamped with ``ts_i`` of that cycle:

* while ``SYS_CTRL.EN`` is set: ``trig_i``, ``seq_chg_i``, every set bit of ``rc_halted_i`` and
  ``rc_resumed_i``, a stimulus write (below), a periodic SYNC, and the SYNC due after
  ``EN`` rises;
* always: a flush request (a flush is answered also while disabled).

A cycle with at least one event writes its entry into the **event queue** (4 entries, a
single-clock FIFO). Events present while ``EN`` is 0 are ignored (not counted).

**Message order.** The entry at the head of the queue becomes one message per event, one
message per accepted transfer on the message link, in this fixed order: ``OVERFLOW``,
``SYNC`` (periodic, after enable, or after an overflow), ``SEQ``, ``TRIGGER``, ``RUNCTL`` (core 0
halted, core 0 resumed, core 1 halted, ...), ``SWSTIM``, then the flush message. Every message
of one entry carries the entry's timestamp. The entry leaves the queue with its last message.

**Periodic SYNC.** While enabled, a counter of system cycles counts from 0; when it reaches
``SYS_SYNC_PERIOD - 1`` a SYNC event is raised and it restarts at 0. Rising ``EN`` clears it
and raises the SYNC that starts the stream. The first periodic SYNC comes ``SYS_SYNC_PERIOD``
cycles after the enable's SYNC. ``SYS_SYNC_PERIOD = 0`` disables the periodic SYNC (the
enable SYNC stays). A SYNC packet carries the trigger unit's state of the cycle of its entry.

**Overflow.** When an event cycle finds the queue full, all its events are dropped and
counted (their number: one per event listed above except the flush), and the source enters
the dropping state. While dropping, every event is dropped and counted. In the first cycle in
which the queue has room again, the source writes an *overflow entry*: ``OVERFLOW`` with the
number of events dropped (those of that cycle included, saturating at 65535), followed by a
``SYNC``; the events of that cycle are among those dropped. A flush is never dropped: a flush
request that finds the queue full waits and goes into the next entry written (an overflow
entry if dropping). ``SYS_DROP_COUNT`` adds every dropped event; ``SYS_STATUS.OVF`` sets.

**Flush.** A flush request from the funnel (``flush.req``) is queued like an event. Its
message is the last of its entry: a ``PKT_SYNC`` flagged ``flush`` when ``flush.sync`` is set,
otherwise a marker-only message (no payload, flagged ``flush``). The packetizer writes the
flush marker after it; ``flush.done`` pulses when that message is accepted. A second request
while one waits to be queued joins it (its SYNC flag ORed in).

**Stimulus.** A write to ``SYS_STIMn`` (n = 1 to 4) while ``EN`` is set with any ``PSTRB`` bit
set is an event whose ``PKT_SWSTIM`` payload is the low n bytes of the written data (a byte
whose strobe is clear is 0). A stimulus write never stalls ``PREADY``; one that finds the queue
full is dropped and counted like any event.

**Throughput.** The queue takes one entry per cycle and the message link moves one message
per cycle; the packetizer writes a 3- to 12-byte packet in one or two words. An entry with m
events takes m cycles at the link.

Latency
-------

An event pulse at the inputs in cycle t is written into the queue at edge t (entry stamped
with ``ts_i`` of cycle t) and is offered on the message link from cycle t + 1 when the queue
was empty; the packetizer's first word follows 2 cycles after acceptance (:doc:`pktz`).

Registers (frame 8, system domain)
----------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``SYS_CTRL``
     - RW
     - [0] ``EN`` (reset 0): capture events; rising raises the starting SYNC
   * - 0x004
     - ``SYS_SYNC_PERIOD``
     - RW
     - [23:0] system cycles between periodic SYNCs (reset 65536; 0 disables)
   * - 0x008
     - ``SYS_STATUS``
     - RO/W1C
     - [0] enabled, [1] ``OVF``: events were dropped (W1C), [2] queue empty and nothing
       pending
   * - 0x00C
     - ``SYS_DROP_COUNT``
     - RO
     - events dropped since reset, saturating at 0xFFFFFFFF
   * - 0x010
     - ``SYS_STIM1``
     - WO
     - write: ``PKT_SWSTIM`` with byte [7:0]; reads 0
   * - 0x014
     - ``SYS_STIM2``
     - WO
     - write: ``PKT_SWSTIM`` with bytes [15:0]
   * - 0x018
     - ``SYS_STIM3``
     - WO
     - write: ``PKT_SWSTIM`` with bytes [23:0]
   * - 0x01C
     - ``SYS_STIM4``
     - WO
     - write: ``PKT_SWSTIM`` with bytes [31:0]

Other offsets answer ``PSLVERR``. The slice answers in the cycle after ``req``; a write takes
effect at that ack edge, and a stimulus write's event belongs to the cycle that follows that
edge, so its entry carries that cycle's timestamp.

Crossings
---------

Through the source link ``idl_src_link`` in ``idl_sys_trace``, the module every source uses
(:doc:`architecture`, Clock-domain crossings): packet words into the trace domain through
``idl_fifo_async``; the funnel's flush request through one of two ``idl_sync_pulse`` (flush
with SYNC, flush without), so the SYNC flag arrives with the request. The inputs of ``idl_sys_src`` are
all system-domain signals.

What was run
------------

* ``make lint`` and ``make elab`` in both configurations: clean.
* With the source wired (funnel input ``NUM_SOURCES - 1`` present, disabled after reset), the
  existing top-level tests that flush every source (``top_flush*``, ``top_stop_flush_*``,
  ``top_trig_*``, ``top_random_*``) pass in both configurations: the source answers every
  flush with a marker.
* The source's packets are checked against the reference model by the trigger tests
  (``dv/trig/tests.list``, another author): ``trig_stim`` (stimulus packets and the overflow
  of the source), ``trig_sync`` (periodic SYNC), ``trig_reset`` (reset under traffic) and the
  SYNC, SEQ and TRIGGER packets of the other trigger tests pass in both configurations.
* The ``PKT_RUNCTL`` packets are checked against the system model, every one with its
  timestamp window, by every run of ``dv/ctm/tests.list`` and every capture of
  ``dv/pwr/tests.list`` (``runctl_scoreboard``, :doc:`testplan`, Cross-trigger and run
  control): the check passes in every run of both configurations (``pwr_latency_s``, xfail,
  fails its latency bound after the check).
* Not synthesized on its own; its packetizer and FIFO are the units timed in
  :doc:`synthesis`.
