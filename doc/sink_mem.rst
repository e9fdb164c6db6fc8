Replicator and memory sink
==========================

The funnel's output feeds two sinks: the on-chip sink (:doc:`sink_sram`, trace domain) and the
memory sink ``idl_sink_mem`` (system domain), an AXI4 64-bit write master that stores the
stream in a ring in system memory. ``idl_repl`` (trace domain) sits between the funnel and
both sinks. The memory sink's registers are frame 4 (system domain, no bridge); the stream
format is in :doc:`stream`.

.. contents::
   :local:

Data path
---------

::

   trace domain                                         | system domain
   funnel out --> idl_repl --+--> idl_sink_sram          |
                  (fork,     |                           |
                  flush      +--> idl_fifo_async ------------> idl_sink_mem --> m_axi_* (AW, W, B)
                  merge)          16 x {marker, word}    |     pack -> buffer -> AXI master
        sink_flush_req/done <---- idl_sync_pulse <------------ flush_req_o (STOP)
        mem_en (replicator) <---- idl_sync_2ff   <------------ capture_o

* ``idl_repl``: forks each funnel word to both sinks, merges the two sinks' stop requests into
  the funnel's ``sink_flush_req_i`` and returns ``sink_flush_done_o`` to the requesters.
* The memory branch crosses into the system domain through one ``idl_fifo_async`` of 16 entries
  of ``FUNNEL_W + 1`` bits (the word and a marker flag). The FIFO is written only while the
  memory sink captures (``capture_o`` through ``idl_sync_2ff``), and with the flush marker.
* ``idl_sink_mem``: beat packer and capture control (``idl_sink_mem_pack``), burst buffer
  (``idl_sink_mem_buf``, ``idl_rf_1r1w``), AXI write master (``idl_sink_mem_axi``), ring
  pointers, ring check, fill and threshold (``idl_sink_mem_ring``) and frame 4
  (``idl_sink_mem_regs``). Unit constants are in ``rtl/msink/idl_sink_mem_pkg.sv``.

Replicator
----------

The replicator has a third output, to the trace port, and a source filter per output; both are
specified in :doc:`tport` (Replicator). With the port disabled and the filters at their reset
values (every source passed) the two outputs below behave exactly as described here.

Ports of ``idl_repl`` (parameter ``W`` = ``FUNNEL_W``, 32 or 64):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - trace clock, synchronous reset
   * - ``in`` (``idl_word_if.rx``)
     - in/out
     - funnel output words, valid/ready
   * - ``sram_out`` (``idl_word_if.tx``)
     - out/in
     - words to the on-chip sink (all fields passed through)
   * - ``mem_out`` (``idl_word_if.tx``)
     - out/in
     - words to the memory-sink FIFO, and the flush marker (``marker`` 1, ``eop`` 1,
       ``nbytes`` 0, data 0)
   * - ``mem_en_i``
     - in
     - level: the memory sink captures (synchronized ``capture_o``)
   * - ``sram_flush_req_i``, ``sram_flush_done_o``
     - in/out
     - pulses: the on-chip sink's stop flush and its completion
   * - ``mem_flush_req_i``
     - in
     - pulse: the memory sink's stop flush (synchronized ``flush_req_o``); its completion
       is the marker on ``mem_out``
   * - ``fun_flush_req_o``, ``fun_flush_done_i``
     - out/in
     - pulses to and from the funnel's ``sink_flush_req_i`` / ``sink_flush_done_o``

**Fork.** Each branch takes the current word once. ``sram_out.valid`` is ``in.valid`` while the
on-chip branch has not yet taken the word; ``mem_out.valid`` likewise for the memory branch
while it is enabled. ``in.ready`` is high when each branch has taken the word or takes it in
this cycle, so a word leaves the funnel only when both branches hold it, and with both sinks
capturing the funnel runs at the slower one. A branch that has taken the word offers nothing
until the next word. ``in.ready`` depends on the sinks' ready signals and on replicator
registers only, never on ``in.valid``; a branch that offers a word keeps it (valid and data)
until taken.

**Discard.** The on-chip sink keeps ready high whenever it does not capture (:doc:`sink_sram`).
The memory branch is disabled while ``mem_en_i`` is low: it then offers nothing and counts as
having taken every word, so a memory sink that is disabled, stopped, in error or refused its
start never backpressures the funnel. The enable is sampled only in a cycle in which the
memory branch is not holding an offered word, so a word once offered to the FIFO stays offered.
``mem_en_i`` lags the memory sink's state by the synchronizer (2 to 3 trace cycles); words
that reach the FIFO after the sink stopped are read and discarded there.

**Flush merge.** Either sink may request a stop flush (every enabled funnel input, with SYNC).
The replicator keeps one pending bit per requester:

* A request while neither bit is set sets the requester's bit and sends one
  ``fun_flush_req_o`` pulse in the next cycle.
* A request while a flush is pending joins it: the requester's bit is set and no second pulse
  is sent. Both requesters then complete together, at the one ``fun_flush_done_i``. The joined
  requester's stop point is therefore the pending flush's, which is at or after its request.
* At ``fun_flush_done_i`` every pending requester completes in that cycle and the bits clear:
  ``sram_flush_done_o`` is ``fun_flush_done_i`` and the on-chip bit (combinational, same
  cycle), and the memory requester's completion sets the marker pending. A request that arrives
  in the cycle of ``fun_flush_done_i`` starts a new flush (pulse in the next cycle).
* Both requests in the same cycle set both bits and send one pulse.

**Flush marker.** The memory sink learns that its flush is complete from a marker in the FIFO,
behind every word that left the funnel before ``fun_flush_done_i``, so the sink sees all of
those words before the marker and needs no separate crossing of the done pulse. While the
marker is pending the memory branch offers the marker in place of the next word (the data
word waits, and with it the funnel); if the memory branch is holding an offered word in the
cycle the marker becomes pending, that word goes first. The marker is written whether or not
``mem_en_i`` is high.

**Ordering for the on-chip sink.** A word leaves the funnel only after the on-chip sink took
it, so the funnel's ``sink_flush_done_o`` comes no earlier than the cycle in which the last
flushed word is accepted by the on-chip sink, as :doc:`sink_sram` (Stop) requires.

The trigger does not pass through the replicator: each sink has its own trigger input in its
own domain (both from the trigger unit, :doc:`trig`; each sink also has a software trigger
register).

Memory sink ports
-----------------

Parameters: ``W`` (``FUNNEL_W``, 32 or 64) and ``AXI_ID`` (the fixed ``AWID``, default 0; the
top level uses 0), checked at elaboration.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - system clock, synchronous reset
   * - ``in`` (``idl_word_if.rx``)
     - in/out
     - words from the FIFO's read side: ``data`` and ``marker``; ``nbytes`` and ``eop`` unused
   * - ``trig_i``
     - in
     - trigger pulse (system domain), from the trigger unit
   * - ``regs`` (``idl_reg_if.dev``, ``AW = FRAME_OFS_W``)
     - in/out
     - frame 4
   * - ``m_axi`` (``idl_axi_if.master``)
     - out/in
     - AXI4 write master; the read channels are idle
   * - ``flush_req_o``
     - out
     - one-cycle pulse: stop flush of every source (to the replicator through
       ``idl_sync_pulse``)
   * - ``capture_o``
     - out
     - level, registered: capture is running (``MSINK_STATUS[0]``)
   * - ``thresh_o``
     - out
     - level, registered: ``MSINK_FILL >= MSINK_THRESHOLD`` (frame 0 ``IRQ_STATUS[1]``)
   * - ``err_o``
     - out
     - one-cycle pulse, registered, in the cycle after the first failing response of a capture
       (frame 0 ``ERR_STATUS[1]``)
   * - ``prot_err_o``
     - out
     - one-cycle pulse, registered, in the cycle after a write response that is logged as a
       protocol error (Errors; frame 0 ``ERR_STATUS[4]``)
   * - ``idle_o``
     - out
     - not busy (``MSINK_STATUS[6]`` low), no stop pending and no register access open

Ring
----

The ring is ``MSINK_SIZE`` bytes at ``MSINK_BASE`` (40-bit byte address). Pointers are byte
offsets in the ring, ``0`` to ``MSINK_SIZE - 1``; ring offset ``o`` is at address
``MSINK_BASE + o``. Rules, checked at every start (``EN`` written from 0 to 1):

* ``MSINK_BASE`` is a multiple of 128 (the 16-beat burst); otherwise start code 1.
* ``MSINK_SIZE`` is a power of two from 4096 to 2^31; otherwise start code 2. The minimum
  holds the 512 bytes of four outstanding bursts and the 512 bytes of the burst buffer many
  times over, so that ``MSINK_THRESHOLD`` and the read pointer are usable, and makes the ring at
  least one 4 KiB page.
* ``MSINK_BASE + MSINK_SIZE`` is at most 2^40 (the ring ends inside the address space);
  otherwise start code 3. A ring whose last byte is at address 2^40 - 1 (for example base
  0xFF80000000 with size 2^31) is valid and starts.

A misconfigured ring refuses to start: capture does not run, ``MSINK_STATUS[11:9]`` gives the
code, and nothing is written to memory. ``MSINK_BASE_LO``, ``MSINK_BASE_HI`` and ``MSINK_SIZE``
are written only while ``EN`` is 0; a write while ``EN`` is 1 is ignored and answers without
error, so the ring cannot change under a capture.

**Bursts.** The ring is divided into 128-byte blocks (aligned in memory, since the base is).
Every burst lies inside one block: INCR, 8-byte beats (``AWSIZE`` 3), ``AWLEN`` = beats - 1.
A burst closes when its beat fills the last 8 bytes of a block (16 beats, ``AWLEN`` 15), or when
capture ends (a shorter final burst). Since capture always starts at offset 0, every burst but
the last of a capture is a full, block-aligned 16-beat burst, and no burst ever crosses a
4 KiB boundary (nor the ring's end, which is a block boundary).

**Byte order.** Stream byte ``k`` after the start is at ring offset ``k`` (modulo the size):
byte 0 of a funnel word (``data[7:0]``) at the lowest address. With ``FUNNEL_W`` 32 two words
make one beat, the earlier in ``WDATA[31:0]``.

**Strobes.** Every beat has ``WSTRB`` 0xFF, except the last beat of a final burst that holds
only one 32-bit word (``FUNNEL_W`` 32), which has ``WSTRB`` 0x0F. With ``FUNNEL_W`` 64 every
beat is full.

Capture
-------

A start (``MSINK_CTRL`` written with ``EN`` 1 while ``EN`` is 0) is refused with the first
code that applies: 1, 2, 3 (ring rules above), 4 (``MSINK_ERR[0]`` is set: a bus error not
cleared, or ``MSINK_ERR[3]``: a protocol error not cleared), 5 (the memory sink is still busy:
``MSINK_STATUS[6]``, the previous capture has bursts
in flight or a flush marker outstanding). A refused start leaves ``EN`` reading 1; software
writes ``EN`` 0, fixes the cause and writes ``EN`` 1 again. A successful start sets code 0,
resets the accept, issue and write pointers to offset 0, clears the wrapped flag, the trigger
record, the stopped flag and the burst buffer, and sets ``MSINK_RPTR`` to 0. Capture runs from
the cycle after the write.

While capture runs, each word read from the FIFO is stored (accepted into the packer) at the
accept pointer, which advances by ``W / 8`` bytes and wraps from the ring's end to 0. The FIFO
is read while capture runs and the burst buffer has room for a beat (see Buffer), and always
while capture does not run (words are discarded).

Capture ends, and the partial burst (if any) is closed as the final burst, when:

* the flush marker of a stop is read (``MSINK_CTRL.STOP``, below);
* mode 1 has stored ``MSINK_POST_COUNT`` words past the trigger;
* ``EN`` is written 0;
* a bus error or a protocol error is detected (then the partial burst and every burst not yet
  issued are dropped).

Capture end is the cycle after the event. The capture is **stopped** (``MSINK_STATUS[3]``) once
capture has ended and nothing is busy: every burst closed before the end (except after a bus
error) has been issued, its data sent and its response received.

Modes (``MSINK_CTRL.MODE``, meant to be written while ``EN`` is 0; it takes effect at once):

* 0, circular: the ring is overwritten; capture runs until stopped. A trigger is recorded but
  does not stop.
* 1, circular, stop after count: after the trigger, ``MSINK_POST_COUNT`` more words are
  stored, then capture ends. With a count of 0 nothing is stored after the trigger cycle.
* 2, stop on full: a burst is issued only when it leaves at least 8 bytes of the ring neither
  written nor read, against the software read pointer: with ``used = (issue pointer -
  MSINK_RPTR) mod MSINK_SIZE``, the burst of ``n`` bytes is issued when ``used + n <=
  MSINK_SIZE - 8``. Otherwise it waits; the buffer fills, the sink stops reading the FIFO and
  the funnel is backpressured (sources overflow, as :doc:`architecture` describes). The ring
  therefore never fills completely, and ``MSINK_WPTR == MSINK_RPTR`` means empty. A trigger
  is recorded but does not stop.
* 3 is reserved and behaves as mode 0.

**Pointers.** The *accept pointer* is the stream position (bytes stored since the start). The
*issue pointer* is the end of the last burst issued. ``MSINK_WPTR`` is the *write pointer*: the
end of the last burst whose response was OKAY (responses come in issue order, one ID), so the
bytes before it are in memory. After a bus error it stays at the first byte of the failing
burst, where valid data ends. ``MSINK_STATUS[1]`` (wrapped) is set when a burst that ends at
the ring's end completes with OKAY.

**Read pointer.** ``MSINK_RPTR`` is software's offset of the next byte it will read (bits
[2:0] read 0 and are ignored; bits at and above log2(``MSINK_SIZE``) are ignored). It may be
written at any time; in mode 2 a higher read pointer lets waiting bursts go out. The space
check uses a registered copy of ``used`` refreshed two cycles after each issue, so in mode 2
bursts are issued at most one every three cycles (no effect on throughput: a burst takes 16
data cycles).

**Fill and threshold.** ``MSINK_FILL`` is, in modes 0, 1 and 3, the bytes written with OKAY since
the start, saturating at ``MSINK_SIZE`` (``MSINK_SIZE`` once wrapped, else ``MSINK_WPTR``); in
mode 2, ``(MSINK_WPTR - MSINK_RPTR) mod MSINK_SIZE``. ``thresh_o`` and ``MSINK_STATUS[4]`` are
``MSINK_FILL >= MSINK_THRESHOLD``, registered from the registered fill (three cycles behind a
response); the level goes to frame 0 ``IRQ_STATUS[1]`` together with the on-chip sink's.

Trigger position
----------------

The first trigger (``trig_i`` or a write of 1 to ``MSINK_TRIGGER``) while capture runs is
recorded; later ones are ignored until the next start. As in the on-chip sink the record is the
state after the trigger cycle's store: ``MSINK_TRIG_PTR[30:0]`` is the accept pointer after that
cycle (the offset of the first byte stored after the trigger cycle) and ``[31]`` is the accept
pointer's wrapped flag after that cycle. A trigger in the cycle whose store fills the last
bytes of the ring records 0 with ``[31]`` set and sets ``MSINK_STATUS[5]``. The word stored in
the trigger cycle precedes the trigger and is not counted in ``MSINK_POST_COUNT``. The record is
a stream position: the data at it is in memory once ``MSINK_WPTR`` has passed it.

Stop and flush
--------------

Writing ``MSINK_CTRL`` with ``EN`` 1 and ``STOP`` 1 while capture runs and no stop is pending sends
``flush_req_o`` (one pulse) and sets stop pending (``MSINK_STATUS[7]``); otherwise ``STOP`` is
ignored (also in the write that starts a capture). The pulse crosses to the replicator, which
flushes every enabled funnel input with SYNC (merged with an on-chip sink request as above) and
writes the marker into the FIFO. Capture continues until the marker is read; every word ahead
of it is stored. Then the partial burst is closed as a short final burst with exact strobes,
and the stop completes (``MSINK_STATUS[3]``) when every burst's response is back.

**End of the stored stream.** The stream holds each flushed source's packets up to its flush
(its ``SYNC_END`` where the source is an instruction encoder) and the padded word that closes
it. The funnel signals completion a few cycles after the last flushed word has left, and a
source whose flush completed first may have resumed meanwhile, so the words that left the
funnel in those cycles (a few words: the funnel's completion registers, :doc:`funnel`, Flush
protocol, and the word taken in the cycle of ``fun_flush_done_i``) are stored too and may end
inside a packet. A decoder treats a packet cut by
the end of the data as the end of the stream. The on-chip sink's stop stores the same way
(:doc:`sink_sram`, Stop: the word accepted with ``flush_done_i`` is still stored).

Writing ``EN`` 0 while a stop is pending ends capture at once and clears stop pending; the
marker is still outstanding and is discarded when it arrives, and a new start is refused
(code 5) until it has arrived, so an old marker never ends a later capture. A stop whose
flush does not complete (a funnel input enabled whose source does not answer, see
:doc:`sink_sram`) stays pending. In mode 2 a full ring delays the marker and the stop until
software moves ``MSINK_RPTR``.

Errors
------

A write response of SLVERR or DECERR (``BRESP[1]`` set) on any burst:

* no new burst is issued (the address channel stops after any address already offered,
  which is held until accepted as AXI requires);
* every burst already issued sends all its data and its response is received (``BREADY`` is
  always high);
* the first failing burst of the capture is logged: ``MSINK_ERR_ADDR_LO/HI`` its ``AWADDR``,
  ``MSINK_ERR[2:1]`` its ``BRESP``, ``MSINK_ERR[0]`` set; ``err_o`` pulses once, which sets
  frame 0 ``ERR_STATUS[1]`` and so ``IRQ_STATUS[2]``;
* capture ends; the partial burst and every closed burst not yet issued are dropped;
* ``MSINK_WPTR`` stays at the first byte of the failing burst: valid data is the ring from the
  start (or, once wrapped, the whole ring) up to ``MSINK_WPTR``. Later responses, OKAY or not,
  change neither ``MSINK_WPTR`` nor the log.

A new start needs ``MSINK_ERR[0]`` cleared (write 1; it clears ``[2:1]`` too; the address log
keeps its value until the next logged error) and nothing busy. ``OKAY`` and ``EXOKAY`` count as
success.

**Protocol errors.** Every write-response handshake (``BVALID`` with ``BREADY``, which is
always 1) is checked: ``BID`` must equal the sink's ``AWID`` (``AXI_ID``) and a burst must be
outstanding (the response queue not empty). A response that fails either check is a
**protocol error**; it does not retire any burst. In the cycle after it (edge ``t + 1`` for a
response in cycle ``t``):

* no new burst is issued, exactly as after a bus error (the halt is shared: an address already
  offered is held until accepted, and nothing is issued in the cycle of the response either);
* every burst already issued sends all its data, and its response (with the sink's ``BID``) is
  received and retires it; those responses, OKAY or not, change neither ``MSINK_WPTR`` nor the
  bus-error log, so valid data is the ring up to ``MSINK_WPTR`` as it was when the protocol
  error came;
* capture ends (capture end is the cycle after the response); the partial burst and every
  closed burst not yet issued are dropped; the capture is stopped (``MSINK_STATUS[3]``) once
  the issued bursts' responses are back;
* if ``MSINK_ERR[3]`` is 0 the response is logged: ``MSINK_ERR[3]`` set, ``MSINK_ERR[4]`` the
  cause (1: ``BID`` is not the sink's ``AWID``, whether or not a burst is outstanding; 0: the
  ``BID`` is the sink's but no burst is outstanding), ``MSINK_ERR[6:5]`` its ``BRESP``,
  ``MSINK_ERR[15:8]`` its ``BID``; ``prot_err_o`` pulses once, which sets frame 0
  ``ERR_STATUS[4]`` and so ``IRQ_STATUS[2]``. While ``MSINK_ERR[3]`` is set, later protocol
  errors are not logged and do not pulse ``prot_err_o`` (no capture can start meanwhile: a
  start is refused with code 4).

A protocol error is detected whether or not capture runs (a response to a stopped or idle sink
is checked too), while the sink's clock runs: with the idle gate closed (no capture, nothing
outstanding or buffered, :doc:`pwr`, Idle gating) a response is not seen
(:doc:`known_issues`). Writing 1 to ``MSINK_ERR[3]`` clears ``[15:3]``. A bus error and a
protocol error are logged independently, each the first of its kind. The bound checker flags a
response without an outstanding burst as the slave's fault, not the design's: it checks that the
sink logs it.

Buffer and AXI master
---------------------

**Beat packer** (``idl_sink_mem_pack``). A stored word is written into the burst buffer in the
same cycle (``FUNNEL_W`` 64), or held as the low half until the next word (32). At capture end
a held low half is written as a beat of its own with ``WSTRB`` 0x0F. A closing beat, or the
end, pushes a burst descriptor (ring offset, end offset, beats, half flag) into an 8-entry
descriptor queue.

**Burst buffer** (``idl_sink_mem_buf``). ``idl_rf_1r1w`` of 64 beats x 64 bits (4,096 bits, four
bursts), written by the packer, read in order into a four-entry output queue that feeds
``WDATA``. Beats are read ahead as soon as they are written, so the first beat of a burst is at
the head of the output queue when its address is issued. A RAM word is free again once its beat
has moved into the output queue. The packer reads a word from the FIFO only while the RAM holds
fewer than 64 beats not yet moved (a count register), so a word is never refused after it is
taken.

**Address channel.** The burst at the head of the descriptor queue is issued when the address
register is free (``AWVALID`` low or accepted in this cycle), fewer than four bursts are
outstanding, no bus error was logged in this capture and, in mode 2, the space check passes.
Issue loads ``AWADDR = MSINK_BASE + offset``, ``AWLEN``, the attributes of ``MSINK_AXI``, and
pushes the burst onto the write-data queue and the response queue (four entries each). The
address of a burst is thus issued only when all its data is in the buffer.

**Write data.** ``WVALID`` is high while a burst is on the write-data queue and its next beat
is at the head of the output queue; the beats of one burst go out on consecutive cycles while
``WREADY`` is high (no bubble inside a burst: its data is buffered before its address is
issued). ``WVALID`` may rise in the cycle after the burst's issue, before ``AWREADY``, as AXI4
allows; the master never waits for ``AWREADY`` or ``WREADY`` to raise ``AWVALID`` or
``WVALID``. ``WLAST`` marks beat ``AWLEN``.

**Responses and outstanding count.** A burst is outstanding from its issue to its response;
at most four (``MSINK_MAX_OUTSTANDING``) are. ``BREADY`` is always 1. Responses retire the
response queue in order (one ID: AXI keeps order).

**Utilization.** Requirement: at least 95 % of write-data cycles busy under full funnel load
with 40-cycle write responses. With the W channel busy, burst ``k`` sends data in cycles
``16k .. 16k+15``; its response comes 40 cycles after its last beat, and the slot is free one
cycle later, at ``16k + 57``. Burst ``k + 4`` must have its address issued by ``16k + 63`` to
follow without a gap; it is issued in the cycle after the slot frees (``16k + 58``) with its first
beat on ``WDATA`` in the cycle after, so there are about 5 cycles of slack per round trip. The
buffer of four bursts absorbs the input while all four slots are busy and while a burst fills.
The figure is measured by the verification (:doc:`testplan`), with equal trace and system
clock periods; with ``FUNNEL_W`` 32 the funnel supplies half a beat per cycle, so the W channel
is at most 50 % busy.

**AXI attributes.** ``AWID`` = ``AXI_ID`` (parameter, 0 at the top level), ``AWSIZE`` 3,
``AWBURST`` INCR, ``AWLOCK`` 0, ``AWCACHE``/``AWPROT``/``AWQOS`` from ``MSINK_AXI`` (taken at
each issue). Read channels: ``ARVALID`` 0 and every AR field 0, ``RREADY`` 1; the read data
channel is not observed.

Latency
-------

A word read from the FIFO in cycle ``t`` is in the buffer from ``t + 1``. If it completes a
burst, the burst's descriptor is at the head of its queue in ``t + 1``, is issued in ``t + 1`` at
the earliest, and ``AWVALID`` rises in ``t + 2``; ``WVALID`` for its first beat rises at the
earliest in the same cycle as ``AWVALID`` (the beats are already read ahead). The FIFO adds 3
to 4 system cycles from the replicator. A response in cycle ``t`` updates ``MSINK_WPTR`` in
``t + 1``, ``MSINK_FILL`` in ``t + 2`` and ``thresh_o`` in ``t + 3``.

Registers (frame 4, system domain)
----------------------------------

Offsets in frame 4 (base 0x04000). Offsets not listed (also 0x018) answer ``PSLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``MSINK_CTRL``
     - RW
     - [0] EN: capture (a 0 to 1 write starts, see Capture); [2:1] MODE: 0 circular, 1 circular
       and stop ``MSINK_POST_COUNT`` words past the trigger, 2 stop on full, 3 reserved (as 0);
       [3] STOP: write 1 with EN 1 flushes every source with SYNC, then stops (reads 0)
   * - 0x004
     - ``MSINK_STATUS``
     - RO
     - [0] capturing, [1] wrapped (``MSINK_WPTR``), [2] triggered, [3] stopped, [4] fill at or
       above threshold, [5] trigger came on the wrap cycle, [6] busy: data accepted and not yet
       written with its response, a burst outstanding, or a flush marker outstanding, [7] stop
       pending, [8] bus error (``MSINK_ERR[0]``), [11:9] code of the last start: 0 started,
       1 base not a multiple of 128, 2 size not a power of two from 4096 to 2^31, 3 ring past
       the end of the 40-bit address space, 4 bus error or protocol error not cleared, 5 busy;
       [12] protocol error (``MSINK_ERR[3]``)
   * - 0x008
     - ``MSINK_WPTR``
     - RO
     - [30:0] write pointer: ring offset after the last burst written with OKAY
   * - 0x00C
     - ``MSINK_TRIG_PTR``
     - RO
     - [30:0] accept pointer after the trigger cycle; [31] its wrapped flag
   * - 0x010
     - ``MSINK_POST_COUNT``
     - RW
     - [31:0] words (``FUNNEL_W``) to store after the trigger in mode 1
   * - 0x014
     - ``MSINK_RPTR``
     - RW
     - [30:3] software read offset (mode 2 space check, mode 2 fill); [2:0] read 0
   * - 0x01C
     - ``MSINK_THRESHOLD``
     - RW
     - [31:0] fill level in bytes at which ``MSINK_STATUS[4]`` and the sink-threshold
       interrupt set
   * - 0x020
     - ``MSINK_FILL``
     - RO
     - fill in bytes (see Capture)
   * - 0x024
     - ``MSINK_TRIGGER``
     - WO
     - write 1: software trigger
   * - 0x028
     - ``MSINK_BASE_LO``
     - RW
     - ring base address [31:0] (multiple of 128); writable while EN is 0
   * - 0x02C
     - ``MSINK_BASE_HI``
     - RW
     - [7:0] ring base address [39:32]; writable while EN is 0
   * - 0x030
     - ``MSINK_SIZE``
     - RW
     - ring size in bytes (power of two, 4096 to 2^31); writable while EN is 0
   * - 0x034
     - ``MSINK_AXI``
     - RW
     - [3:0] ``AWCACHE``, [6:4] ``AWPROT``, [11:8] ``AWQOS``; used from the next issued burst
   * - 0x038
     - ``MSINK_ERR``
     - RO/W1C
     - [0] bus error (W1C; writing 1 also clears [2:1]), [2:1] ``BRESP`` of the first failing
       burst; [3] protocol error (W1C; writing 1 also clears [15:4]), [4] its cause (1 ``BID``
       not the sink's ``AWID``, 0 no burst outstanding), [6:5] ``BRESP`` and [15:8] ``BID`` of
       the logged response (Errors, Protocol errors); [7] and [31:16] 0
   * - 0x03C
     - ``MSINK_ERR_ADDR_LO``
     - RO
     - ``AWADDR[31:0]`` of the first failing burst
   * - 0x040
     - ``MSINK_ERR_ADDR_HI``
     - RO
     - [7:0] ``AWADDR[39:32]`` of the first failing burst

Reset values: ``MSINK_CTRL`` 0, ``MSINK_POST_COUNT`` 0, ``MSINK_RPTR`` 0, ``MSINK_THRESHOLD``
0xFFFFFFFF (never reached), ``MSINK_BASE`` 0, ``MSINK_SIZE`` 0 (a start before it is written
is refused with code 2), ``MSINK_AXI`` 0x023 (``AWCACHE`` 0011 normal non-cacheable bufferable,
``AWPROT`` 010 unprivileged non-secure data, ``AWQOS`` 0), pointers and status 0, error log 0.
Register access: ``regs.ack`` one cycle after ``regs.req``; after each ack the frame ignores
``req`` for one cycle, so a write's side effect happens once.

Checkers
--------

``dv/assert/idl_repl_chk.sv`` and ``dv/assert/idl_sink_mem_chk.sv``, bound by
``dv/assert/bind_msink.sv``: replicator outputs held (valid and word) until taken, each funnel
word taken once by each enabled branch, flush pulses one cycle, ``fun_flush_req_o`` never while
a flush is pending; memory sink: AW and W held stable until accepted, ``AWLEN`` at most 15,
``AWSIZE`` 3, INCR, no burst across a 128-byte (hence 4 KiB) boundary, beats per burst equal to
``AWLEN + 1`` with ``WLAST`` on the last, outstanding count at most four and never below zero,
a response without an outstanding burst or with another ``BID`` answered by the protocol-error
log (``MSINK_ERR[3]`` set in the next cycle), buffer count at most 64, descriptor and queue
counts within their depths, no issue after a logged error or a protocol error within the
capture, ``err_o``, ``prot_err_o`` and ``flush_req_o`` one-cycle pulses, ``capture_o`` low
whenever stopped.

Synthesis
---------

``make synth-unit UNIT=sink_mem`` (:doc:`synthesis`, per-unit synthesis and timing) ran the unit
under ``syn/idl_sink_mem_flat.sv`` on ASAP7 at the system clock (2500 ps, 30 % of the period
as delay on every port), before placement. The burst buffer maps to flops (4,096 bits, within
the flow's array limit). Both configurations meet at both corners:

* main (``W`` 64): 33,605 cells, 4,551 um^2; WC worst slack +1184.5 ps (input to register:
  ``reg_req_i`` through the software-trigger decode to the post-trigger counter); register to
  register +1623.8 ps (accept pointer to the trigger record's wrapped flag); register to
  output +1260.8 ps (``idle_o``); no input-to-output path; WC hold +94.7 ps with ideal clocks;
  BC worst slack +1480.2 ps.
* smallest (``W`` 32): 34,219 cells, 4,616 um^2; WC worst slack +1176.7 ps (the same input
  path); register to register +1603.9 ps (descriptor-queue read index through the base-plus-
  offset adder to ``AWADDR``); register to output +1245.9 ps; no input-to-output path.

The replicator was not synthesized on its own; it adds an AND/OR level on the funnel's
``out.ready`` and the fork's valid outputs. Placement, routing and the whole top level were not
run.

What was run
------------

* ``make lint`` (Verilator ``-Wall``, slang, Verible format on these files) and ``make elab``
  in both configurations: clean, no waiver added.
* ``tb_dts`` with the checkers of this page bound: the existing top-level tests of both
  configurations (``top_discovery``, ``top_kernels``, ``top_reset``, ``top_random_*``,
  ``top_wrap``, ``top_trig_*``, ``top_flush*``, ``top_stop_flush``, ``top_readout``,
  ``top_overflow``, ``top_slices``, ``top_traps``, ``top_multi_*``) pass with the memory sink
  disabled; the memory-sink tests of ``dv/msink/tests.list`` (written from this page by the
  verification) pass in both configurations, among them ``top_msink_util_m``:
  ``FIGURE msink_wdata_util 99.91`` (per cent of window cycles with ``WVALID`` and ``WREADY``,
  40-cycle responses, equal clock periods, target 95).
* ``make formal`` proves the write master ``idl_sink_mem_axi`` (outstanding-burst count, queue
  room, error halt, W channel) under the AXI4 write-response rule (:doc:`formal`).
* With the protocol-error check: every run of ``dv/msink/tests.list`` passes in both
  configurations, and ``make formal-sink_mem_axi`` proves the harness's properties with the
  stray-response rules (a response with another ``BID`` or none outstanding is flagged, halts
  the issue and retires nothing) and covers a wrong-ID response with bursts outstanding. No
  simulation test yet drives a stray or wrong-ID response; ``make synth-unit UNIT=sink_mem``
  was not run on this RTL.
* Not run: coverage closure, and a unit bench of the replicator or of ``idl_sink_mem`` alone
  (both are exercised only through ``tb_dts``).
