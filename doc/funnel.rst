Funnel
======

``idl_funnel`` (trace domain) merges the ``NUM_SOURCES = NUM_CORES + NUM_TAPS + 1`` packet
streams that arrive through the sources' dual-clock FIFOs into one stream of full
``FUNNEL_W``-bit words (:doc:`stream`, Funnel stream) for the sinks. Its registers are
frame 2 (:doc:`registers`).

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
     - trace clock, synchronous reset
   * - ``in`` (``idl_word_if.rx``, ``NUM_LINKS = NUM_SOURCES``)
     - in/out
     - FIFO read sides (first word fall through); input ``k`` is core ``k`` for
       ``k < NUM_CORES``, then the taps, then the system source
   * - ``out`` (``idl_word_if.tx``, one link)
     - out/in
     - full words only: ``nbytes = W/8``, ``eop = 0``, ``marker = 0``
   * - ``regs`` (``idl_reg_if.dev``, ``AW = 12``)
     - in/out
     - frame 2
   * - ``src_flush_req_o[NUM_SOURCES-1:0]``
     - out
     - one-cycle flush pulse per input, synchronized by the top into the source domain
   * - ``src_flush_sync_o[NUM_SOURCES-1:0]``
     - out
     - SYNC flag per input: set two cycles before the pulse, stable until the marker returns
   * - ``sink_flush_req_i``, ``sink_flush_done_o``
     - in, out
     - pulses: flush every enabled input with SYNC (sink stop), and its completion
   * - ``pwr_flush_req_i``, ``pwr_flush_done_o`` (``[NUM_SOURCES-1:0]``)
     - in, out
     - pulses per input from the power controller (with SYNC), and their completions
   * - ``empty_o``
     - out
     - no word held in the funnel and no input word valid

Parameters ``NUM_CORES`` and ``NUM_TAPS`` (1 to 4) and ``W`` (32 or 64) are checked at
elaboration. ``SRC_PRESENT[NUM_SOURCES-1:0]`` (default all ones) names the inputs whose source
is built; the top clears the bits of sources that are not built, whose links are tied off, so
that a flush of such an input (a sink stop flushes every enabled input) completes at once
instead of waiting for a marker that never comes. The ID byte of input ``k`` is ``idl_pkg::src_id_byte(k, NUM_CORES, NUM_TAPS)``:
``0xF0 + k`` for a core, ``0xF4 + j`` for tap ``j``, ``0xF8`` for the system source, in every
configuration.

Structure
---------

::

   in[0..N-1] --> idl_funnel_arb --> idl_skid --> idl_funnel_fmt --> out
                  (2-level WRR,       (cuts the     (ID bytes, packer,
                   grant per packet,   ready path)   sync frames, pads)
                   flush priority)                        | marker_done
   regs <--> idl_funnel_regs                              v
   flush requests --------------------------------> idl_funnel_flush --> src_flush_req/sync,
                                                                         done pulses

* ``idl_funnel_arb`` picks an input at each packet boundary, holds the grant to the packet's
  ``eop`` and forwards one word per cycle with its input number and a start-of-packet flag.
  Its path is arbitration plus a ``NUM_SOURCES``-way word multiplexer; no byte shifting.
* ``idl_skid`` (common cell) registers the selected word and has a registered ready, so the
  formatter's ready never reaches the FIFOs combinationally and the arbiter and the byte
  shifter sit in different cycles (400 MHz).
* ``idl_funnel_fmt`` places ID bytes and packet bytes into the accumulator, inserts sync
  frames and pads, and drives the output register.
* ``idl_funnel_flush`` runs the flush handshakes; ``idl_funnel_regs`` is frame 2.

Arbitration
-----------

Two levels of deficit round robin counted in words.

* **Candidates.** Input ``k`` requests when its FIFO offers a word and it is enabled
  (``FUN_CTRL.EN`` and ``FUN_SRC_EN[k]``), or when it is being flushed. Inputs without a word
  are not candidates, so they cost nothing.
* **Credits.** Each input has a signed credit; each group (instruction inputs, bus inputs,
  system input) has one too. Every word taken costs one credit of the input and one of its
  group, markers included. A packet is granted only to an input with positive credit, but it
  is then carried to its end, so the credit may go below zero by up to ``P - 1``, where ``P``
  is the longest packet in words (5 at ``W = 64``, 10 at ``W = 32``); that debt is carried
  into the next round.
* **Refill.** When every requesting member of a group (input level) or every requesting group
  (group level) has a credit of zero or less, all members are refilled in that cycle:
  ``credit := min(credit, 0) + weight``, and the refilled credits decide the same cycle's
  grant. A positive remainder is dropped at a refill (an input that stopped requesting keeps
  at most one round of credit).
* **Order.** The input (group) granted last keeps priority while its credit is positive and it
  requests, so a source sends several packets in one chunk; otherwise the next candidate in
  cyclic order after it wins. Weights come from ``FUN_WEIGHT0..2`` (input) and
  ``FUN_GROUP_WEIGHT`` (group).
* **Weight 0.** An input or group of weight 0 is served, round robin, only when no member of
  its level with a nonzero weight requests; it is not charged credit.
* **Flush priority.** An input being flushed and offering a word wins at the next packet
  boundary over every other input (lowest index first among several), whatever its credit;
  it is still charged, so it repays the words in later rounds. Credits saturate at -512.
* **Grant held.** After the first word of a packet the same input is taken until its ``eop``;
  a word that is late inside a packet (FIFO momentarily empty) stalls the funnel input side
  but never lets another input in.

Fairness argument
^^^^^^^^^^^^^^^^^

Consider one group whose members in a set ``S`` request without pause. Between two refills of
the group every member of ``S`` is served while its credit is positive, and the next refill
happens only when all of them have reached zero or less. So in each round member ``k`` takes
its credit after the refill, ``w_k`` plus a carried debt of at most ``P - 1``, rounded up to a
packet: between ``w_k - (P - 1)`` and ``w_k + (P - 1)`` words. Summed over ``n`` rounds the
debts telescope, and member ``k`` takes ``n w_k`` words within a constant ``w_k + P - 1``:
its long-run share of the group is ``w_k / sum(w_j, j in S)``. The same argument at the group
level gives group ``g`` the share ``gw_g / sum(gw_h)`` of the requesting groups, so a
continuously requesting input gets about ``(gw_g / sum gw) x (w_k / sum w)`` of the output
words (flush-priority words aside).

No starvation: an enabled input with nonzero weight that keeps a word waiting gets positive
credit after at most ``ceil(P / w_k)`` refills of its group; in each round the other members
take at most ``w_j + P - 1`` words each. Its group, if its weight is nonzero, likewise reaches
positive credit after at most ``ceil(P / gw_g)`` group refills, the other groups taking at most
``gw_h + P - 1`` words each per round. Both bounds are finite, so the input is granted within
a bounded number of words, plus the words of flushes (each bounded by the flushed input's
FIFO contents) and the cycles the output is backpressured. A round in which every requesting
member is still in debt after a refill grants nothing from that group in that cycle; with
weights of at least ``P`` (and no debt left by a flush) this never happens.

Measured with the reset weights (input weight 4, group weights 8, 4, 1), all nine inputs
saturated with random packets, over 4,000 cycles at ``W = 64``: the four instruction inputs
took 599, 602, 598 and 602 words, the four bus inputs 304, 301, 300 and 302, the system input
300, a group ratio of 8.0 : 4.0 : 1 against 8 : 4 : 1.

Formatter
---------

The formatter holds a ``2 W/8``-byte accumulator and its byte count; bytes above the count
are zero. The output word is the accumulator's low ``W`` bits, offered while the count is at
least ``W/8``; when it is taken the accumulator shifts down one word. ``out.ready`` low only
stops that shift, so no byte is lost under backpressure.

* **Input words.** A word is appended at the current count (after this cycle's shift) when
  its bytes fit. Bytes beyond ``nbytes`` are cleared. The first word of a packet is preceded
  by the input's ID byte when it opens a chunk: when no chunk is open (after a pad or a sync
  frame) or the open chunk belongs to another input. A packet of the input whose chunk is
  open continues that chunk without an ID byte, which the stream grammar allows (the byte
  after a packet is a header of the same source or a chunk-boundary byte). So the packer
  takes up to ``W/8 + 1`` bytes per cycle; since a word is accepted whenever it fits and
  the accumulator then holds at least one full word, the output does not bubble when input
  words are full.
* **Sync frames.** At enable (``FUN_CTRL.EN`` rising) and once ``FUN_SYNC_PERIOD`` bytes (at
  least 64) have been appended since the last sync frame started, the next packet start
  waits: the current word is padded with ``FUN_PAD`` (the count rounded up to a word), then
  eight ``FUN_SYNC_BYTE`` are appended at the word boundary (one word at ``W = 64``, two at
  ``W = 32``) and the chunk is closed, so the next byte is an ID byte. A sync frame is
  therefore placed at a packet boundary, which is always a chunk boundary. Counted bytes are
  ID bytes, packet bytes and the sync frame; pads are not.
* **Flush markers.** A marker appends nothing: the current word is padded to the word
  boundary and the chunk closed; the formatter then takes no input until every word has left
  (at most two words), and pulses ``marker_done`` for the marker's input. Any marker pads,
  also one that a source wrote on its own (a flush through the encoder's ``ITE_FLUSH``).

Flush protocol
--------------

Requests come from a ``FUN_FLUSH`` write (named inputs, SYNC if bit 31), from the sink
(``sink_flush_req_i``: every enabled input, with SYNC) and from the power controller
(``pwr_flush_req_i[k]``, with SYNC). Per input:

#. Idle input, request: ``src_flush_sync_o[k]`` takes the request's SYNC flag; two cycles
   later ``src_flush_req_o[k]`` pulses. The lead keeps the level, which the top synchronizes
   with ``idl_sync_2ff`` (2 cycles), ahead of the pulse, which ``idl_sync_pulse`` delivers in
   3 cycles, so the source sees a stable flag when the pulse arrives.
#. From the request on, the input has arbitration priority.
#. The source closes its message (with ``SYNC_END`` when asked), the packetizer writes the
   flush marker; when the marker reaches the formatter, the word is padded and written, and
   once the accumulator is empty the flush of ``k`` completes: ``pwr_flush_done_o[k]`` pulses
   if the power controller asked, ``FUN_FLUSH`` reads the bit clear, and
   ``sink_flush_done_o`` pulses once every input flushed for the sink has completed.
#. A request for an input already in flush joins it when it needs no SYNC or the flush in
   progress has one; otherwise it is queued and started right after, so a source never gets
   a second pulse before its marker came back.
#. A request for an input that is disabled (``FUN_CTRL.EN`` or ``FUN_SRC_EN[k]`` low) or
   absent (``SRC_PRESENT[k]`` clear) and not in flush completes at once (power done in the
   next cycle), because no marker of it would be read. A sink flush with no enabled input
   completes at once.

Latency from a power request to the pulse: 3 cycles. From the marker taken by the arbiter to
``pwr_flush_done_o``: skid register 1, formatter pad 1, drain of at most 2 words, done
registers 2, about 6 cycles with ``out.ready`` high.

``empty_o`` (and ``FUN_STATUS[0]``) is high when no input offers a word, the arbiter is not
inside a packet, the skid buffer is empty and the accumulator holds no byte. A partial word
in the accumulator keeps the funnel non-empty until a flush pads it out.

Latency and throughput
----------------------

* An input word taken in cycle ``t`` is in the skid register in ``t + 1`` and in the
  accumulator in ``t + 2``; if it completes a word, that word is offered in ``t + 2``.
* The arbiter takes at most one input word per cycle. The output rate is therefore one word
  per cycle when the input words are full, and the byte rate of the input words otherwise:
  every packet's last word is partial. Measured with all inputs saturated (4,000 cycles):
  packets of whole words, 0.99 output words per cycle at ``W = 64`` and 0.98 at ``W = 32``;
  random packet lengths of 2 to 40 bytes, 0.88 at ``W = 64`` and 0.93 at ``W = 32``. The sync
  frame costs the rest (1 to 3 cycles per ``FUN_SYNC_PERIOD`` bytes).
* At ``W = 64`` and 400 MHz, 0.88 words per cycle is 2.8 GB/s, above the 1.4 GB/s the
  architecture's budget needs for the main configuration.

Timing
------

The arbiter's cycle holds: credit comparisons (10-bit adds for the refilled credits), the two
levels of priority selection over at most nine inputs and three groups, and the word
multiplexer, into the skid register. The formatter's cycle holds: the ID-byte multiplexer, a
byte shifter of ``W + 8`` bits by 0 to ``2 W/8`` byte positions, the fit compare and the
count update, into the accumulator. The output word is a register. Neither unit has been
synthesized yet; these depths are the design intent for 2.5 ns.

Assertions
----------

In ``dv/assert``, bound by ``bind_trace.sv``:

* ``idl_funnel_arb_chk``: ``in.ready`` one-hot or zero; each input's word held stable until
  taken; grant held from a packet's first word to its ``eop``; packets started only on an
  enabled input or one in flush; an input in flush with a word is not passed over at a
  boundary; words offered to the skid buffer only when it has room.
* ``idl_funnel_fmt_chk``: output word stable until taken and offered exactly when a full
  word is held; byte count within capacity, reduced by one word per word out, increased by
  exactly the bytes appended, otherwise changed only by a pad to the next word boundary;
  bytes above the count zero; appended bytes placed at the count; sync frames at a word
  boundary and followed by an ID byte; no packet start while a sync frame is due; a marker
  leaves the count at a word boundary; ``marker_done`` one-hot and only with nothing held.
* ``idl_funnel_flush_chk``: flush pulses of one cycle; no second pulse to an input before
  its marker returned; the SYNC level stable for two cycles before the pulse and until the
  marker returns; a power done only for an open power request; sink done of one cycle.

No liveness (starvation) property is asserted; the bound above is argued, not checked.

What was run
------------

A designer's smoke bench (not in the repository; the funnel's tests are written separately)
fed random packets on every input with a word-level FIFO model that holds each word until
taken, random output backpressure, power, register and sink flushes, and changes of
``FUN_SYNC_PERIOD``; it decoded the output stream from its first sync frame (sync frames at
word boundaries, ID bytes, packets by their length) and compared every byte per source,
checked that each power flush completed only after that source's data before the marker had
left, and that the funnel ends empty. With the checkers bound it passed on six seeds in the
main configuration (``W = 64``, four cores, four taps) and on six in the smallest
(``W = 32``, one core, one tap). Three deliberate one-line faults (no pad at a marker, grant
released inside a packet, no SYNC lead before the flush pulse) were each caught by a checker.

The checkers of this page, of :doc:`pktz` and of :doc:`timestamp` were also bound into the
top-level testbench (``dv/tb``) and its test list run in both configurations: no checker
fired, and every test listed as passing passed.
