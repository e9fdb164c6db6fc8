Packetizer
==========

``idl_pktz`` (one per source, in the source's clock domain) turns each message of its encoder
into one packet (:doc:`stream`, Packets) and writes the packet as ``W``-bit words into the
source's dual-clock FIFO (:doc:`stream`, Word link). It sits between the encoder's message
link (``idl_msg_if``) and the write side of ``idl_fifo_async``; the two sit together in the
source link ``idl_src_link`` that every source uses (:doc:`architecture`, Clock-domain
crossings).

.. contents::
   :local:

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - source clock, synchronous reset
   * - ``msg`` (``idl_msg_if.pktz``)
     - in/out
     - one message per transfer: type, 0 to 32 payload bytes, timestamp, flush flag
   * - ``out`` (``idl_word_if.tx``, ``NUM_LINKS = 1``)
     - out/in
     - words into the FIFO; ``out.ready`` is the FIFO's write ready
   * - ``fifo_free_i[7:0]``
     - in
     - free words of the FIFO seen from its write side: a registered, conservative count
       (never above the true free space, not counting a word written in the same cycle)
   * - ``idle_o``
     - out
     - no message and no packet held

Parameter ``W`` (32 or 64) is checked at elaboration.

Packet building
---------------

For every message the packetizer writes

* byte 0: ``{type[3:0], 0, tsn[2:0]}``;
* byte 1: the payload length ``L``;
* ``tsn`` timestamp bytes, least significant first;
* the ``L`` payload bytes.

``tsn`` is the position of the highest timestamp byte that differs from the timestamp of the
previous packet of this packetizer, plus one (0 when all six bytes are equal). It is 6 for a
``PKT_SYNC`` message and for the first packet after reset. A message with ``flush`` set is
followed by a flush marker word (``marker``, ``eop``, ``nbytes = 0``); a message with
``flush`` set and ``nbytes = 0`` produces only the marker and does not change the reference
timestamp. The packet starts at byte 0 of a word; every word but the last is full, the last
carries ``eop`` and its byte count.

Pipeline
--------

::

   msg --> stage 1: message register          --> stage 2: packet buffer          --> out
           {type, L, payload, ts, flush, tsn}      PKT_W words, shifts one word
           tsn compared at acceptance              down per word written

* **Stage 1** takes the message when it is empty or moves on in the same cycle; a message
  taken while stage 1 is empty and stage 2 is free (or writing its last word) skips it and is
  assembled straight into stage 2, with the same ``tsn``, so no packet is ever ahead of it. At
  acceptance
  the six timestamp bytes are compared with the previous packet's timestamp (six 8-bit
  comparators and a 6-way priority), so ``tsn`` is registered with the message; the reference
  timestamp is updated at the same edge, so consecutive messages compare correctly without a
  bypass.
* **Stage 2** receives the assembled packet: header, length, then for each byte position a
  7-way multiplexer selected by ``tsn`` (timestamp byte, or payload byte ``k - 2 - tsn``),
  bytes beyond the length cleared. The word count is ``ceil((2 + tsn + L) / (W/8))`` (a 6-bit
  add and a shift). The buffer is ``PKT_W = MAX_PKT_BYTES / (W/8)`` words (5 at ``W = 64``,
  10 at ``W = 32``); ``out.data`` is always its low word, and the buffer shifts down by one
  word for each word written, so there is no word-select multiplexer on the output.

A message that skips stage 1 goes through the timestamp comparison and the variable byte
shift (the multiplexer selected by ``tsn``) in one cycle, from the encoder's message
register; the FIFO handshake (``msg.ready``) stays apart from both.

Write rule and flow control
---------------------------

A packet is started only when ``fifo_free_i`` is at least its word count plus one for a
marker that follows it; the first word is offered in that cycle. The remaining words and the
marker follow on consecutive cycles. ``fifo_free_i`` only decreases by this packetizer's own
writes while the packet is written, so the FIFO has room for every word and ``out.ready``
stays high; the packetizer still honours ``out.ready`` (a word is held with stable fields
until taken). A 40-byte packet therefore needs 5 free words at ``W = 64`` and 10 at ``W = 32``;
the FIFO must be at least that deep (plus one for a marker).

Latency and throughput
----------------------

* Latency: the first word of a packet is offered in the cycle after the packet enters
  stage 2, when the FIFO has room: 1 cycle after the message is taken when both stages are
  free, 2 or more when it waits in stage 1 behind the packet being written.
* Throughput: one word per cycle. Stage 2 loads the next packet in the cycle its last word
  (or marker) is written, and stage 1 takes the next message in that cycle, so back-to-back
  packets leave no gap. A 32-byte message with a full timestamp is 40 bytes: 5 words at
  ``W = 64``, 10 at ``W = 32``; a message is taken every 5 (or 10) cycles under full load.
* ``msg.ready`` depends combinationally on ``out.ready`` and ``fifo_free_i`` through the
  stage-2 advance condition; neither path contains byte shifting.

Assertions
----------

``dv/assert/idl_pktz_chk.sv`` (bound in ``dv/assert/bind_trace.sv``) checks: message held with
stable fields until taken and at most ``MSG_BYTES`` long; words held stable until taken; packet
words and marker on consecutive cycles; no word offered while the FIFO is not ready; a packet
started only when ``fifo_free_i`` covers its words (computed from the header in the checker);
full words before ``eop``; marker format; header fields in range; ``idle_o`` only with no word
offered.

What was run
------------

A smoke bench (not part of the repository's test suite; the unit's tests are
written separately from this page) drove 3,040 random messages (types ``PKT_SYNC`` and
``PKT_INST``, 0 to 32 bytes, random timestamp changes, one in ten with ``flush``) through
``idl_pktz`` into a FIFO model of depth 16 with random read rates, decoded the words and
compared every byte, ``eop`` and marker with packets built from this page, at ``W = 64`` and
``W = 32``, with the checkers bound; it passed on three seeds. Forty back-to-back 32-byte
``PKT_SYNC`` messages took 200 cycles from first to last word at ``W = 64`` (200 words) and 400
cycles at ``W = 32`` (400 words).

``make synth-unit`` (``UNIT=pktz``; :doc:`synthesis`, per-unit synthesis and timing) synthesized
the unit alone on ASAP7 at the core clock (2220 ps) with 30 % of the period outside the unit at
each port. It meets before placement at both corners: at ``W = 64`` the worst path is the one
named above, ``fifo_free_i`` through the start compare to ``msg.ready`` (+335 ps at the slow
corner), the message's timestamp through the comparison and the byte shift into stage 2
+837 ps, and the worst register path +1394 ps (``make synth-unit UNIT=pktz CONFIG=main``,
with the stage-1 bypass). The two enables of the stage registers each load
about 320 flip-flops; the buffer tree placement adds to them is not in these figures. The
encoder's output into ``msg.ready`` and the FIFO count into ``fifo_free_i`` were not timed
together with this unit.
